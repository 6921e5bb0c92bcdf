# ---------------------------------------------------------------------------
# demapper.py : QPSK over AWGN to 8-bit LLR bytes
# ---------------------------------------------------------------------------

import numpy as np

# Bits 2m and 2m + 1 ride the I and Q rails of a unit-energy QPSK symbol, and
# the byte of a rail sample y is round(clip(LLR_SCALE * 2 sqrt(2) y / N0)).
LLR_SCALE = 2.0
NOISE_FREE_MAGNITUDE = 24


def noise_free(bits, magnitude=NOISE_FREE_MAGNITUDE):
    """Bytes of +magnitude for bit 0 and -magnitude for bit 1."""
    bits = np.asarray(bits, dtype=np.int64)
    return (magnitude * (1 - 2 * bits)).astype(np.int8)


def awgn(bits, es_n0_db, rng, scale=LLR_SCALE):
    """Bytes of one frame over QPSK and AWGN at Es/N0 in dB."""
    bits = np.asarray(bits, dtype=np.int64)
    n0 = 10.0 ** (-es_n0_db / 10.0)
    rail = (1.0 - 2.0 * bits) / np.sqrt(2.0)
    received = rail + rng.normal(0.0, np.sqrt(n0 / 2.0), bits.shape)
    llr = 2.0 * np.sqrt(2.0) * received / n0
    return np.clip(np.round(scale * llr), -128, 127).astype(np.int8)


def blank(length):
    """A blanked occasion: every LLR is 0."""
    return np.zeros(length, dtype=np.int8)
