# ---------------------------------------------------------------------------
# channel.py : QPSK over AWGN with 8-bit LLR output
# ---------------------------------------------------------------------------
"""Demapper model: coded bits to the signed LLR bytes that the block reads.

Two consecutive bits form one QPSK symbol of unit energy. The exact LLR of a
bit is 2 sqrt(2) y / sigma^2 with sigma^2 the complex noise variance, and the
byte is round(scale x LLR) saturated to -128..127.
"""

import numpy as np

LLR_SCALE = 4.0


def qpsk_llr(bits, es_n0_db, rng):
    bits = np.asarray(bits)
    variance = 10.0 ** (-es_n0_db / 10.0)
    symbol = (1.0 - 2.0 * bits) / np.sqrt(2.0)
    received = symbol + rng.normal(0.0, np.sqrt(variance / 2.0), bits.shape)
    return 2.0 * np.sqrt(2.0) * received / variance


def quantize(llr, scale=LLR_SCALE):
    return np.clip(np.round(np.asarray(llr) * scale), -128, 127).astype(np.int8)


def llr_bytes(bits, es_n0_db, rng, scale=LLR_SCALE):
    return quantize(qpsk_llr(bits, es_n0_db, rng), scale)
