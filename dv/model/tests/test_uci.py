# ---------------------------------------------------------------------------
# test_uci.py : UCI encoder model against py3gpp and the reference
# ---------------------------------------------------------------------------
import numpy as np
import pytest
from py3gpp.helper import generate_5g_ranking
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrPolarEncode import nrPolarEncode
from py3gpp.nrRateMatchPolar import nrRateMatchPolar, subblock_interleaving

from tmg_model import chains, checks, construct, ratematch, scl_float, uci
from tmg_model.tables import RELIABILITY

SEED = 31337


def standard_log2n(A, E):
    """N that firmware picks by the standard's rule for the first block."""
    job = uci.plan(A, E, 10)
    return construct.select_n(job.K_r, job.E_r, construct.N_MAX_UPLINK).bit_length() - 1


def reference_encode(A, E, log2n, payload):
    """Project reference chain (chains, construct, ratematch) at a given N."""
    layout = chains.uci_layout(A, E)
    code = construct.build_code(layout.K, layout.E_segment, log2n, n_pc=layout.n_pc,
                                n_pc_wm=layout.n_pc_wm, N=1 << log2n)
    blocks = chains.uci_segments(layout, payload)
    d = construct.encode(code, blocks)
    f = ratematch.rate_match(d, code.K, layout.E_segment, channel_interleaved=True)
    out = np.zeros(E, dtype=np.uint8)
    out[:layout.segments * layout.E_segment] = f.reshape(-1)
    return out


# Cases: (A, E, log2n or None for the standard's N)
CASES = [
    (12, 18 + 3, 5), (12, 32, None), (12, 40, None), (12, 44, 6), (12, 47, 6), (12, 48, 6),
    (14, 100, None), (19, 214, None), (19, 215, None), (19, 400, None), (19, 400, 10),
    (20, 60, None), (20, 31, 5), (25, 1000, None), (64, 120, None), (64, 120, 10),
    (100, 260, 9), (200, 400, None), (359, 1500, None), (360, 1087, None),
    (360, 1088, None), (361, 1088, None), (500, 2000, None), (1012, 3000, None),
    (1013, 3000, None), (1013, 3001, None), (1706, 3434, 10), (1706, 6000, None),
    (1706, 8192, None), (700, 700 + 22, 10), (21, 64, 5), (40, 1024, 10),
]


def case_log2n(A, E, log2n):
    return standard_log2n(A, E) if log2n is None else log2n


# ---------------------------------------------------------------------------
# Code-block parameters
# ---------------------------------------------------------------------------
def test_plan_rules():
    assert uci.plan(1013, 100, 10).C == 2
    assert uci.plan(1012, 10000, 10).C == 2 and uci.plan(1012, 1087, 10).C == 1
    assert uci.plan(360, 1088, 10).C == 2 and uci.plan(360, 1087, 10).C == 1
    assert uci.plan(359, 8192, 10).C == 1
    assert (uci.plan(19, 400, 9).crc_length, uci.plan(20, 400, 9).crc_length) == (6, 11)
    assert (uci.plan(12, 400, 9).n_pc, uci.plan(20, 400, 9).n_pc) == (3, 0)
    # n_PC_wm when E - K + 3 > 192, K = 25 for A = 19
    assert uci.plan(19, 214, 9).n_pc_wm == 0
    assert uci.plan(19, 215, 9).n_pc_wm == 1
    odd = uci.plan(1013, 3001, 10)
    assert (odd.K_r, odd.E_r, odd.filler, odd.coded_bits) == (507 + 11, 1500, 1, 3000)
    even = uci.plan(1014, 3000, 10)
    assert even.filler == 0 and even.K_r == 507 + 11


def test_plan_matches_field_check_rule():
    """Every A and a spread of E and N against the command processor's rule."""
    rng = np.random.default_rng(SEED)
    for A in range(12, 1707):
        for E in rng.integers(A, 8193, 3).tolist() + [A + 6, 1088, 8192]:
            blocks = checks.uci_blocks(A, E)
            for log2n in range(5, 11):
                job = uci.plan(A, E, log2n)
                assert (job.C, job.crc_length, job.n_pc, job.K_r, job.E_r) == (
                    blocks.segments, blocks.crc_length, blocks.n_pc, blocks.K_r, blocks.E_r)
                need = blocks.K_r + blocks.n_pc
                rule = need <= job.N and need <= blocks.E_r and blocks.E_r <= 8192
                assert job.valid == rule


def test_every_valid_code_builds():
    """Construction succeeds for every job that passes the code-block rule."""
    rng = np.random.default_rng(SEED + 1)
    seen = 0
    for A in list(range(12, 40)) + rng.integers(40, 1707, 60).tolist():
        for log2n in range(5, 11):
            N = 1 << log2n
            for E in sorted(set([A + 9, N - 1, N, N + 1, 7 * N // 16, 3 * N // 4,
                                 int(rng.integers(A, 8193))])):
                job = uci.plan(A, E, log2n)
                if not job.valid:
                    continue
                table = uci.tables(job)
                assert (~table.frozen).sum() == job.info_bits
                assert len(table.pc_positions) == job.n_pc
                seen += 1
    assert seen > 300


# ---------------------------------------------------------------------------
# Steps against py3gpp
# ---------------------------------------------------------------------------
@pytest.mark.parametrize("poly,lengths", [("6", range(6, 14)), ("11", [10, 20, 100, 507, 853])])
def test_crc_against_py3gpp(poly, lengths):
    rng = np.random.default_rng(SEED + 2)
    for length in lengths:
        for _ in range(4):
            bits = rng.integers(0, 2, length).astype(np.uint8)
            expected = nrCRCEncode(bits.astype(int), poly)[length:, 0]
            assert uci.crc_register(bits, poly) == expected.tolist()


@pytest.mark.parametrize("log2n", range(5, 11))
def test_subblock_map_against_py3gpp(log2n):
    N = 1 << log2n
    assert list(uci.subblock_map(N)) == subblock_interleaving(np.arange(N)).tolist()


def test_reliability_order_against_py3gpp():
    """The UCI info set without rate-matching freezing is py3gpp's ranking."""
    for A, E, log2n in ((20, 64, 6), (40, 1024, 10), (200, 512, 9), (500, 1024, 10)):
        job = uci.plan(A, E, log2n)
        assert job.mode == uci.REPETITION and job.n_pc == 0
        table = uci.tables(job)
        _, info = generate_5g_ranking(job.K_r, job.N)
        assert np.flatnonzero(~table.frozen).tolist() == sorted(int(v) for v in info)


@pytest.mark.parametrize("A,E,log2n", [(20, 64, 6), (40, 1024, 10), (200, 512, 9),
                                       (500, 1024, 10), (1706, 8192, 10), (100, 300, 8)])
def test_polar_and_repetition_against_py3gpp(A, E, log2n):
    """Polar transform and repetition rate matching where py3gpp has them."""
    rng = np.random.default_rng(SEED + A)
    job = uci.plan(A, E, log2n)
    assert job.mode == uci.REPETITION and job.n_pc == 0
    table = uci.tables(job)
    payload = rng.integers(0, 2, A).astype(np.uint8)
    for block in uci.code_blocks(job, payload):
        expected_block = nrCRCEncode(block[:job.block_payload].astype(int), job.poly)[:, 0]
        assert np.array_equal(block, expected_block)
        d = uci.transform(uci.place(table, block))
        theirs = nrPolarEncode(block.astype(int), job.N, nmax=job.log2n, iil=False)
        assert np.array_equal(d, theirs)
        y = np.array([d[j] for j in uci.subblock_map(job.N)], dtype=np.uint8)
        e = uci.select(job, y)
        assert np.array_equal(e, nrRateMatchPolar(d.astype(int), job.K_r, job.E_r))


# ---------------------------------------------------------------------------
# Steps against the project reference
# ---------------------------------------------------------------------------
def test_segmentation_against_reference():
    rng = np.random.default_rng(SEED + 3)
    for A, E in ((12, 40), (359, 1500), (360, 1088), (1013, 3001), (1706, 8192), (1705, 4000)):
        payload = rng.integers(0, 2, A).astype(np.uint8)
        job = uci.plan(A, E, 10)
        ours = np.stack(uci.code_blocks(job, payload))
        theirs = chains.uci_segments(chains.uci_layout(A, E), payload)
        assert np.array_equal(ours, theirs)
        if job.filler:
            assert ours[0, 0] == 0


def test_pc_positions_from_the_standard_text():
    """PC positions written out from 5.3.1.2 without the construction code."""
    for A, E, log2n in ((12, 21, 5), (12, 100, 7), (19, 214, 8), (19, 215, 8), (15, 400, 9),
                        (19, 1000, 10), (13, 44, 6), (17, 8192, 10)):
        job = uci.plan(A, E, log2n)
        table = uci.tables(job)
        order = [int(p) for p in RELIABILITY if p < job.N]
        info = [p for p in order if not table.frozen[p]]     # ascending reliability
        assert len(info) == job.K_r + job.n_pc
        least = info[:job.n_pc - job.n_pc_wm]
        expected = set(least)
        if job.n_pc_wm:
            top = info[job.n_pc:]
            weight = min(bin(p).count("1") for p in top)
            expected.add([p for p in top if bin(p).count("1") == weight][-1])
        assert set(table.pc_positions) == expected, (A, E, log2n)


def test_pc_bit_values_against_reference():
    rng = np.random.default_rng(SEED + 4)
    for A, E, log2n in ((12, 21, 5), (14, 100, 7), (19, 215, 8), (16, 600, 10)):
        job = uci.plan(A, E, log2n)
        table = uci.tables(job)
        code = construct.build_code(job.K_r, job.E_r, log2n, n_pc=job.n_pc,
                                    n_pc_wm=job.n_pc_wm, N=job.N)
        for _ in range(8):
            block = uci.code_blocks(job, rng.integers(0, 2, A).astype(np.uint8))[0]
            u = uci.place(table, block)
            assert np.array_equal(u, construct.place_bits(code, block))
            assert np.array_equal(uci.transform(u), construct.polar_transform(u))


def test_channel_interleaver_against_reference():
    for E in (1, 2, 3, 6, 10, 21, 100, 1000, 4096, 8191, 8192):
        assert list(uci.triangle_order(E)) == ratematch.channel_interleaver_order(E).tolist()
    assert uci.triangle_order(6) == (0, 3, 5, 1, 4, 2)


@pytest.mark.parametrize("A,E,log2n", CASES)
def test_whole_chain_against_reference(A, E, log2n):
    log2n = case_log2n(A, E, log2n)
    rng = np.random.default_rng(SEED + 7 * A + E)
    for _ in range(3):
        payload = rng.integers(0, 2, A).astype(np.uint8)
        result = uci.encode(A, E, log2n, payload)
        assert np.array_equal(result.coded, reference_encode(A, E, log2n, payload))
        if log2n == standard_log2n(A, E):
            assert np.array_equal(result.coded, chains.uci_encode(payload, E))


def test_random_jobs_against_reference():
    rng = np.random.default_rng(SEED + 6)
    done = 0
    while done < 60:
        A = int(rng.integers(12, 1707))
        log2n = int(rng.integers(5, 11))
        E = int(rng.integers(A, 8193))
        if not uci.plan(A, E, log2n).valid:
            continue
        payload = rng.integers(0, 2, A).astype(np.uint8)
        result = uci.encode(A, E, log2n, payload)
        assert np.array_equal(result.coded, reference_encode(A, E, log2n, payload)), (A, E, log2n)
        done += 1


def test_modes_covered():
    modes = {uci.plan(A, E, case_log2n(A, E, n)).mode for A, E, n in CASES}
    assert modes == {uci.REPETITION, uci.PUNCTURING, uci.SHORTENING}
    assert {case_log2n(A, E, n) for A, E, n in CASES} == set(range(5, 11))


def test_mode_uses_k_without_pc_bits():
    """A = 12, E = 44, N = 64: 16 K_r <= 7 E punctures, 16 (K_r + n_PC) would not."""
    job = uci.plan(12, 44, 6)
    assert job.K_r == 18 and 16 * 18 <= 7 * 44 < 16 * 21
    assert job.mode == uci.PUNCTURING


# ---------------------------------------------------------------------------
# Output image
# ---------------------------------------------------------------------------
def test_output_image_and_beats():
    rng = np.random.default_rng(SEED + 5)
    for A, E, log2n in ((1013, 3001, 10), (20, 60, 6), (500, 2000, 10), (12, 129, 8)):
        payload = rng.integers(0, 2, A).astype(np.uint8)
        data = uci.payload_to_bytes(payload)
        assert len(data) == -(-A // 8)
        assert np.array_equal(uci.payload_from_bytes(data + b"\xff", A), payload)
        result = uci.encode_bytes(A, E, log2n, data)
        image = result.image
        assert len(image) == -(-E // 8)
        bits = np.unpackbits(np.frombuffer(image, dtype=np.uint8), bitorder="little")
        assert np.array_equal(bits[:E], result.coded)
        assert not bits[E:].any()
        if result.job.coded_bits < E:
            assert bits[E - 1] == 0
        beats = result.beats()
        assert len(beats) == -(-len(image) // 16)
        assert all(strobe == 0xFFFF for _, strobe in beats[:-1])
        tail = len(image) % 16 or 16
        assert beats[-1][1] == (1 << tail) - 1
        joined = b"".join(data.to_bytes(16, "little") for data, _ in beats)
        assert joined[:len(image)] == image


# ---------------------------------------------------------------------------
# Noise-free float decode
# ---------------------------------------------------------------------------
@pytest.mark.parametrize("A,E,log2n", [(12, 44, 6), (19, 215, 8), (19, 400, 10),
                                       (64, 120, 10), (360, 1088, 10), (1013, 3001, 10),
                                       (100, 150, 8)])
def test_float_decode_returns_payload(A, E, log2n):
    rng = np.random.default_rng(SEED + 11 * A + E)
    payload = rng.integers(0, 2, A).astype(np.uint8)
    result = uci.encode(A, E, log2n, payload)
    job = result.job
    code = construct.build_code(job.K_r, job.E_r, log2n, n_pc=job.n_pc, n_pc_wm=job.n_pc_wm,
                                N=job.N)
    llr = 1.0 - 2.0 * result.coded.astype(np.float64)
    decoded = []
    for r in range(job.C):
        segment = llr[r * job.E_r:(r + 1) * job.E_r]
        recovered = ratematch.rate_recover(segment, job.K_r, job.N, channel_interleaved=True)
        selection = scl_float.select_crc(scl_float.scl_decode(recovered[None], code, 8),
                                         job.poly, False)
        assert selection.found.all()
        decoded.append(selection.block[0, :job.block_payload])
    joined = np.concatenate(decoded)
    assert not joined[:job.filler].any()
    assert np.array_equal(joined[job.filler:], payload)
