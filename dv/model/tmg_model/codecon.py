# ---------------------------------------------------------------------------
# codecon.py : decode tables of the code construction unit
# ---------------------------------------------------------------------------
"""Frozen mask, info table and parity constant as the block builds them.

N comes from the descriptor (LOG2N) and is never recomputed. The info table
has one entry per information position in increasing u-position order, and
each entry names either a payload bit with its CRC24C column, or the parity
bit that the position carries.
"""

from dataclasses import dataclass

import numpy as np

from . import crc
from .construct import build_code, interleaver_pattern

JOB_DCI = 1
JOB_PBCH = 2
JOB_UCI = 3

PARITY_BITS = 24
SCRAMBLED_FROM = 8

INFO_COLUMN_LSB = 0
INFO_INDEX_LSB = 24
INFO_IS_CRC_BIT = 32


def column_word(parity_bits):
    """24-bit integer with bit t = p_t."""
    bits = np.asarray(parity_bits, dtype=np.int64)
    return int((bits << np.arange(bits.shape[-1])).sum())


def rnti_parity_mask(rnti):
    """24-bit mask that the RNTI XORs onto p_8..p_23 (bit t = p_t)."""
    mask = 0
    for t in range(SCRAMBLED_FROM, PARITY_BITS):
        mask |= ((int(rnti) >> (23 - t)) & 1) << t
    return mask


@dataclass
class CodeTables:
    job_type: int
    N: int
    K: int
    E: int
    frozen: np.ndarray          # (N,) bool
    info_positions: np.ndarray  # (K,) ascending u-positions
    is_crc: np.ndarray          # (K,) bool
    index: np.ndarray           # (K,) payload bit or parity bit index
    column: np.ndarray          # (K,) int64, bit t = p_t contribution
    constant: int               # initial parity accumulator

    @property
    def A(self):
        return self.K - PARITY_BITS

    @property
    def n_log(self):
        return self.N.bit_length() - 1

    @property
    def scrambled(self):
        return self.job_type == JOB_DCI

    def frozen_rows(self):
        """N/16 words, bit b of row r set when u-position 16r + b is frozen."""
        rows = self.frozen.reshape(-1, 16).astype(np.int64)
        return [int(v) for v in (rows << np.arange(16)).sum(axis=1)]

    def info_words(self):
        """33-bit info entries: IS_CRC, INDEX and COLUMN."""
        words = []
        for j in range(self.K):
            word = int(self.column[j]) << INFO_COLUMN_LSB
            word |= int(self.index[j]) << INFO_INDEX_LSB
            word |= int(self.is_crc[j]) << INFO_IS_CRC_BIT
            words.append(word)
        return words

    def parity(self, payload):
        """p_0..p_23 as an integer (bit t = p_t), before RNTI scrambling."""
        payload = np.asarray(payload, dtype=np.int64)
        columns = crc_columns(self.A)
        value = self.constant
        for i in np.flatnonzero(payload):
            value ^= int(columns[i])
        return value


def crc_columns(A):
    matrix = crc.crc_matrix(crc.DCI_CRC, A)
    return (matrix.astype(np.int64) << np.arange(PARITY_BITS)).sum(axis=1)


def decode_constant(job_type, A):
    if job_type == JOB_DCI:
        return column_word(crc.dci_leading_ones_parity(A))
    return 0


def build_tables(job_type, log2n, K, E):
    """Tables of one decode job (DCI or PBCH) for the descriptor's N, K and E."""
    N = 1 << int(log2n)
    code = build_code(K, E, n_max=int(log2n), N=N)
    positions = np.flatnonzero(code.info_mask)
    A = K - PARITY_BITS
    pattern = interleaver_pattern(K)
    columns = crc_columns(A)

    is_crc = pattern >= A
    index = np.where(is_crc, pattern - A, pattern)
    column = np.where(is_crc, 0, columns[np.minimum(pattern, A - 1)])
    return CodeTables(job_type=job_type, N=N, K=K, E=E, frozen=~code.info_mask,
                      info_positions=positions, is_crc=is_crc,
                      index=index.astype(np.int64), column=column.astype(np.int64),
                      constant=decode_constant(job_type, A))
