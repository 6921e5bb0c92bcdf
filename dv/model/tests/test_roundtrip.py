# ---------------------------------------------------------------------------
# test_roundtrip.py : noise-free encode and float decode
# ---------------------------------------------------------------------------
import numpy as np
import pytest

from tmg_model import chains, construct, ratematch, scl_float

SEED = 7001
RNTI = 0x4601


def dci_cases():
    cases = []
    for K in range(42, 165, 7):
        E = 16 * K // 7
        cases += [(K, E), (K, E - 1), (K, E + 1)]
    for K in (36, 64, 100, 164):
        cases += [(K, K), (K, 2 * K), (K, 432), (K, 864), (K, 1728), (K, 8192)]
    return sorted(set(cases))


def decode_dci(e_llr, A, E, rntis, list_size=8):
    code = chains.dci_code(A, E)
    llr = ratematch.rate_recover(e_llr, code.K, code.N)
    result = scl_float.scl_decode(llr, code, list_size)
    return scl_float.select_dci(result, rntis)


# ---------------------------------------------------------------------------
# Mode boundary
# ---------------------------------------------------------------------------
def test_boundary_is_puncturing():
    seen = 0
    for K in range(42, 165, 7):
        E = 16 * K // 7
        N = construct.select_n(K, E, 9)
        if E < N:
            seen += 1
            assert construct.rate_matching_mode(K, E, N) == construct.PUNCTURING
            assert construct.rate_matching_mode(K, E - 1, N) == construct.SHORTENING
    assert seen > 5


def test_frozen_set_counts():
    for K, E in dci_cases():
        code = chains.dci_code(K - 24, E)
        assert code.info_mask.sum() == K
        assert not (code.info_mask & code.prefrozen).any()


# ---------------------------------------------------------------------------
# DCI
# ---------------------------------------------------------------------------
@pytest.mark.parametrize("K,E", dci_cases())
def test_dci_roundtrip(K, E):
    rng = np.random.default_rng(SEED + K * 10000 + E)
    A = K - 24
    payload = rng.integers(0, 2, (8, A)).astype(np.uint8)
    bits = chains.dci_encode(payload, RNTI, E)
    selection = decode_dci(1.0 - 2.0 * bits, A, E, [0x1111, RNTI])
    assert selection.found.all()
    assert (selection.rnti_index == 1).all()
    assert np.array_equal(selection.block[:, :A], payload)


def test_dci_wrong_rnti_not_found():
    rng = np.random.default_rng(SEED + 1)
    payload = rng.integers(0, 2, (8, 40)).astype(np.uint8)
    bits = chains.dci_encode(payload, RNTI, 216)
    selection = decode_dci(1.0 - 2.0 * bits, 40, 216, [RNTI ^ 1])
    assert not selection.found.any()


def test_exact_metric_decoder():
    rng = np.random.default_rng(SEED + 2)
    payload = rng.integers(0, 2, (8, 64)).astype(np.uint8)
    bits = chains.dci_encode(payload, RNTI, 256)
    code = chains.dci_code(64, 256)
    llr = ratematch.rate_recover(4.0 * (1.0 - 2.0 * bits), code.K, code.N)
    result = scl_float.scl_decode(llr, code, 4, metric=scl_float.EXACT)
    selection = scl_float.select_dci(result, [RNTI])
    assert selection.found.all()
    assert np.array_equal(selection.block[:, :64], payload)


# ---------------------------------------------------------------------------
# PBCH
# ---------------------------------------------------------------------------
def test_pbch_roundtrip():
    rng = np.random.default_rng(SEED + 3)
    payload = rng.integers(0, 2, (16, 32)).astype(np.uint8)
    bits = chains.pbch_encode(payload)
    code = chains.pbch_code()
    assert (code.N, code.K, code.mode) == (512, 56, construct.REPETITION)
    llr = ratematch.rate_recover(1.0 - 2.0 * bits, code.K, code.N)
    selection = scl_float.select_crc(scl_float.scl_decode(llr, code, 8), "24C", True)
    assert selection.found.all()
    assert np.array_equal(selection.block[:, :32], payload)


# ---------------------------------------------------------------------------
# UCI
# ---------------------------------------------------------------------------
UCI_CASES = [(12, 32), (12, 40), (14, 100), (19, 250), (19, 400), (20, 60), (25, 1000),
             (64, 120), (200, 400), (359, 1500), (360, 1087), (360, 1088), (500, 2000),
             (1012, 3000), (1013, 3000), (1013, 3001), (1706, 6000), (1706, 8192)]


def decode_uci(received, A, E, list_size=8):
    layout = chains.uci_layout(A, E)
    code = chains.uci_code(layout)
    blocks = []
    for r in range(layout.segments):
        segment = received[..., r * layout.E_segment:(r + 1) * layout.E_segment]
        llr = ratematch.rate_recover(segment, code.K, code.N, channel_interleaved=True)
        result = scl_float.scl_decode(llr, code, list_size)
        selection = scl_float.select_crc(result, layout.crc_poly, False)
        assert selection.found.all()
        blocks.append(selection.block[..., :layout.segment_payload])
    joined = np.concatenate(blocks, axis=-1)
    assert not joined[..., :layout.filler].any()
    return joined[..., layout.filler:]


@pytest.mark.parametrize("A,E", UCI_CASES)
def test_uci_roundtrip(A, E):
    rng = np.random.default_rng(SEED + A * 10000 + E)
    payload = rng.integers(0, 2, (4, A)).astype(np.uint8)
    bits = chains.uci_encode(payload, E)
    assert bits.shape == (4, E)
    decoded = decode_uci(1.0 - 2.0 * bits, A, E)
    assert np.array_equal(decoded, payload)


def test_uci_layout_rules():
    assert chains.uci_layout(1013, 100).segments == 2
    assert chains.uci_layout(1012, 100).segments == 1
    assert chains.uci_layout(360, 1088).segments == 2
    assert chains.uci_layout(360, 1087).segments == 1
    assert chains.uci_layout(359, 5000).segments == 1
    small = chains.uci_layout(19, 400)
    assert (small.crc_poly, small.K, small.n_pc, small.n_pc_wm) == ("6", 25, 3, 1)
    assert chains.uci_layout(19, 214).n_pc_wm == 0
    assert chains.uci_layout(19, 215).n_pc_wm == 1
    odd = chains.uci_layout(1013, 3001)
    assert (odd.padded_length, odd.K, odd.E_segment) == (1014, 507 + 11, 1500)


def test_uci_pc_positions():
    layout = chains.uci_layout(12, 400)
    code = chains.uci_code(layout)
    assert code.pc_mask.sum() == 3 and code.n_pc_wm == 1
    order = construct.reliability_order(code.N)
    info_by_reliability = [p for p in order if code.info_mask[p]]
    assert set(info_by_reliability[:2]) <= set(np.flatnonzero(code.pc_mask))


def test_channel_interleaver_is_permutation():
    for E in (1, 2, 3, 10, 100, 1000, 8192):
        order = ratematch.channel_interleaver_order(E)
        assert sorted(order.tolist()) == list(range(E))
    # T = 3 for E = 6: rows (0 1 2) (3 4) (5) read by columns
    assert ratematch.channel_interleaver_order(6).tolist() == [0, 3, 5, 1, 4, 2]
