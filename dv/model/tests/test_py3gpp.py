# ---------------------------------------------------------------------------
# test_py3gpp.py : reference code against py3gpp 0.6.0
# ---------------------------------------------------------------------------
import numpy as np
import pytest

from py3gpp.helper import frozen_pos_table, generate_5g_ranking, polar_precode_interleave
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrPolarDecode import nrPolarDecode
from py3gpp.nrPolarEncode import nrPolarEncode
from py3gpp.nrRateMatchPolar import nrRateMatchPolar, subblock_interleaving
from py3gpp.nrRateRecoverPolar import nrRateRecoverPolar

from tmg_model import chains, construct, crc, ratematch, scl_float
from tmg_model.tables import RELIABILITY

SEED = 20240611


# ---------------------------------------------------------------------------
# Tables
# ---------------------------------------------------------------------------
def test_reliability_sequence():
    assert sorted(RELIABILITY.tolist()) == list(range(1024))
    assert np.array_equal(RELIABILITY, np.asarray(frozen_pos_table))


@pytest.mark.parametrize("N", [32, 64, 128, 256, 512, 1024])
def test_info_set_without_rate_matching(N):
    for K in range(1, N + 1, max(1, N // 64)):
        code = construct.build_code(K, N, n_max=N.bit_length() - 1, N=N)
        _, info = generate_5g_ranking(K, N)
        assert np.array_equal(code.info_positions, info), K


def test_input_interleaver():
    for K in range(1, 165):
        assert np.array_equal(construct.interleaver_pattern(K), polar_precode_interleave(K)), K


@pytest.mark.parametrize("N", [32, 64, 128, 256, 512, 1024])
def test_subblock_interleaver(N):
    assert np.array_equal(construct.subblock_indices(N), subblock_interleaving(np.arange(N)))


# ---------------------------------------------------------------------------
# CRC
# ---------------------------------------------------------------------------
@pytest.mark.parametrize("poly", ["24C", "11", "6"])
def test_crc(poly):
    rng = np.random.default_rng(SEED)
    for length in (1, 7, 12, 40, 140, 853):
        bits = rng.integers(0, 2, length).astype(np.uint8)
        expected = nrCRCEncode(bits.astype(int), poly)[length:, 0]
        assert np.array_equal(crc.crc_bits(bits, poly), expected)
        assert np.array_equal(crc.crc_bits_serial(bits, poly), expected)


def test_dci_crc_with_rnti_mask():
    rng = np.random.default_rng(SEED + 1)
    for A in (12, 39, 100, 140):
        payload = rng.integers(0, 2, A).astype(np.uint8)
        rnti = int(rng.integers(0, 1 << 16))
        prefixed = np.concatenate([np.ones(24, dtype=int), payload])
        expected = nrCRCEncode(prefixed, "24C", rnti)[24:, 0]
        assert np.array_equal(crc.dci_attach(payload, rnti), expected)


# ---------------------------------------------------------------------------
# Encoder and repetition rate matching
# ---------------------------------------------------------------------------
@pytest.mark.parametrize("n_max", [9, 10])
def test_polar_encoding(n_max):
    rng = np.random.default_rng(SEED + n_max)
    N = 1 << n_max
    for K in (36, 56, 100, 164):
        bits = rng.integers(0, 2, K).astype(np.uint8)
        code = construct.build_code(K, N, n_max, N=N)
        for interleave in (False, True):
            ours = construct.encode(code, bits, interleave=interleave)
            theirs = nrPolarEncode(bits.astype(int), N, nmax=n_max, iil=interleave)
            assert np.array_equal(ours, theirs), (K, interleave)


def test_repetition_rate_matching():
    rng = np.random.default_rng(SEED + 2)
    for N, E in ((128, 128), (128, 300), (512, 864), (256, 2000)):
        d = rng.integers(0, 2, N).astype(np.uint8)
        ours = ratematch.rate_match(d, 40, E)
        assert np.array_equal(ours, nrRateMatchPolar(d.astype(int), 40, E))
        llr = rng.normal(0, 4, E)
        recovered = ratematch.rate_recover(llr, 40, N)
        expected = nrRateRecoverPolar(llr, 40, N, False, discardRepetition=False)
        assert np.allclose(recovered, expected)


def test_pbch_chain():
    rng = np.random.default_rng(SEED + 3)
    payload = rng.integers(0, 2, (4, 32)).astype(np.uint8)
    ours = chains.pbch_encode(payload)
    for row in range(4):
        block = nrCRCEncode(payload[row].astype(int), "24C")[:, 0]
        encoded = nrPolarEncode(block, 864, nmax=9, iil=True)
        theirs = nrRateMatchPolar(encoded, 56, 864)
        assert np.array_equal(ours[row], theirs)


def test_sc_decoder_matches_py3gpp():
    """Float list decoder at L = 1 with min-sum is plain SC, as py3gpp decodes."""
    rng = np.random.default_rng(SEED + 4)
    K = 56
    code = construct.build_code(K, 864, 9, N=512)
    for _ in range(6):
        llr = rng.normal(0.6, 2.0, 512)
        theirs = nrPolarDecode(llr, K, 864, 8, nmax=9, iil=True)
        result = scl_float.scl_decode(llr, code, 1)
        ours = scl_float.deinterleave(result.bits[0, 0], K)
        assert np.array_equal(ours, theirs)
