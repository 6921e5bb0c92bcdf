# ---------------------------------------------------------------------------
# construct.py : NR polar code construction and encoding
# ---------------------------------------------------------------------------
"""Code construction of TS 38.212 clauses 5.3.1 and 5.4.1.

All functions take K as the number of bits to encode (payload plus CRC), as
the standard does. Parity-check bits (n_PC) come on top of K.
"""

from dataclasses import dataclass, field

import numpy as np

from .tables import (INTERLEAVER_MAX, INTERLEAVER_PATTERN, RELIABILITY,
                     SUBBLOCK_PATTERN)

N_MIN_LOG = 5
N_MAX_DOWNLINK = 9
N_MAX_UPLINK = 10

REPETITION = "repetition"
PUNCTURING = "puncturing"
SHORTENING = "shortening"


def _ceil_log2(value):
    return int(value - 1).bit_length()


# ---------------------------------------------------------------------------
# Mother code length (5.3.1)
# ---------------------------------------------------------------------------
def select_n(K, E, n_max):
    """Mother code length N for K bits to encode and E rate-matched bits."""
    log_e = _ceil_log2(E)
    # E <= (9/8) 2^(ceil(log2 E) - 1) and K/E < 9/16, in integers
    if 16 * E <= 9 * (1 << log_e) and 16 * K < 9 * E:
        n1 = log_e - 1
    else:
        n1 = log_e
    n2 = _ceil_log2(8 * K)
    return 1 << max(min(n1, n2, n_max), N_MIN_LOG)


def rate_matching_mode(K, E, N):
    if E >= N:
        return REPETITION
    if 16 * K <= 7 * E:
        return PUNCTURING
    return SHORTENING


# ---------------------------------------------------------------------------
# Sub-block interleaver (5.4.1.1)
# ---------------------------------------------------------------------------
def subblock_indices(N):
    """J(n): the circular buffer holds y_n = d_J(n)."""
    n = np.arange(N)
    block = N // 32
    return SUBBLOCK_PATTERN[(32 * n) // N] * block + n % block


# ---------------------------------------------------------------------------
# Input-bit interleaver (5.3.1.1)
# ---------------------------------------------------------------------------
def interleaver_pattern(K):
    """Pi(k): the encoder input is c'_k = c_Pi(k)."""
    if K > INTERLEAVER_MAX:
        raise ValueError("input interleaver needs K <= 164")
    offset = INTERLEAVER_MAX - K
    kept = INTERLEAVER_PATTERN[INTERLEAVER_PATTERN >= offset]
    return kept - offset


# ---------------------------------------------------------------------------
# Frozen set (5.3.1.2 with the pre-frozen set of 5.4.1.1)
# ---------------------------------------------------------------------------
def reliability_order(N):
    """Q_0^{N-1}: indices below N in ascending reliability."""
    return RELIABILITY[RELIABILITY < N]


def prefrozen_mask(K, E, N):
    """Positions that rate matching removes (Q_F,tmp)."""
    mask = np.zeros(N, dtype=bool)
    if E >= N:
        return mask
    J = subblock_indices(N)
    if 16 * K <= 7 * E:
        mask[J[:N - E]] = True
        if 4 * E >= 3 * N:
            count = -((2 * E - 3 * N) // 4)      # ceil(3N/4 - E/2)
        else:
            count = -((4 * E - 9 * N) // 16)     # ceil(9N/16 - E/4)
        mask[:count] = True
    else:
        mask[J[E:]] = True
    return mask


def row_weight_log(index):
    """log2 of the weight of row `index` of G_N (its popcount)."""
    return bin(int(index)).count("1")


@dataclass
class PolarCode:
    """One polar code instance: N, K, E and the sets derived from them."""

    K: int
    E: int
    N: int
    n_pc: int = 0
    n_pc_wm: int = 0
    mode: str = ""
    info_mask: np.ndarray = field(default=None, repr=False)
    pc_mask: np.ndarray = field(default=None, repr=False)
    prefrozen: np.ndarray = field(default=None, repr=False)

    @property
    def info_positions(self):
        """Positions carrying c'_k, ascending (decoding order)."""
        return np.flatnonzero(self.info_mask & ~self.pc_mask)

    @property
    def frozen_mask(self):
        return ~self.info_mask

    @property
    def n_log(self):
        return self.N.bit_length() - 1


def build_code(K, E, n_max, n_pc=0, n_pc_wm=0, N=None):
    """Frozen, information and PC sets for K bits to encode."""
    if N is None:
        N = select_n(K, E, n_max)
    order = reliability_order(N)
    prefrozen = prefrozen_mask(K, E, N)
    candidates = order[~prefrozen[order]]
    if K + n_pc > candidates.size:
        raise ValueError("K + n_PC exceeds the unfrozen positions")

    # most reliable K + n_PC positions, still in ascending reliability
    info_sorted = candidates[candidates.size - (K + n_pc):]
    info_mask = np.zeros(N, dtype=bool)
    info_mask[info_sorted] = True

    pc_mask = np.zeros(N, dtype=bool)
    if n_pc:
        pc_mask[info_sorted[:n_pc - n_pc_wm]] = True
        if n_pc_wm:
            # among the K most reliable, minimum row weight, then highest reliability
            top = info_sorted[n_pc:]
            weights = np.array([row_weight_log(i) for i in top])
            lightest = top[weights == weights.min()]
            pc_mask[lightest[::-1][:n_pc_wm]] = True

    return PolarCode(K=K, E=E, N=N, n_pc=n_pc, n_pc_wm=n_pc_wm,
                     mode=rate_matching_mode(K, E, N), info_mask=info_mask,
                     pc_mask=pc_mask, prefrozen=prefrozen)


# ---------------------------------------------------------------------------
# Polar encoding
# ---------------------------------------------------------------------------
def polar_transform(u):
    """x = u G_N over GF(2); works on any leading batch shape."""
    x = np.array(u, dtype=np.uint8, copy=True)
    N = x.shape[-1]
    batch = x.shape[:-1]
    half = 1
    while half < N:
        view = x.reshape(batch + (N // (2 * half), 2, half))
        view[..., 0, :] ^= view[..., 1, :]
        half *= 2
    return x


def place_bits(code, bits):
    """u vector from c' (already input-interleaved), with PC bits (5.3.1.2)."""
    bits = np.asarray(bits, dtype=np.uint8)
    batch = bits.shape[:-1]
    u = np.zeros(batch + (code.N,), dtype=np.uint8)
    if code.n_pc == 0:
        u[..., code.info_positions] = bits
        return u

    register = np.zeros(batch + (5,), dtype=np.uint8)
    k = 0
    for n in range(code.N):
        register = np.roll(register, -1, axis=-1)
        if not code.info_mask[n]:
            continue
        if code.pc_mask[n]:
            u[..., n] = register[..., 0]
        else:
            u[..., n] = bits[..., k]
            k += 1
            register[..., 0] ^= u[..., n]
    return u


def encode(code, bits, interleave=False):
    """Encode K bits c (payload and CRC) into the N-bit codeword d."""
    bits = np.asarray(bits, dtype=np.uint8)
    if interleave:
        bits = bits[..., interleaver_pattern(code.K)]
    return polar_transform(place_bits(code, bits))
