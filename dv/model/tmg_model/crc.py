# ---------------------------------------------------------------------------
# crc.py : NR CRC polynomials as GF(2) generator matrices
# ---------------------------------------------------------------------------
"""CRC24C, CRC11 and CRC6 of TS 38.212 clause 5.1, with the DCI rules of
clause 7.3.2.

Every CRC is linear with a zero initial state, so the parity of an A-bit
message is ``bits @ crc_matrix(poly, A) mod 2``. Row i of that matrix is the
parity contribution of message bit i (bit 0 is sent first), which is also the
CRC column that code construction hands to the distributed-CRC tracker.
Parity bit p_0 is the coefficient of D^(L-1) and is sent first.
"""

from functools import lru_cache

import numpy as np

from .tables import CRC_POLYNOMIALS

DCI_CRC = "24C"
DCI_LEADING_ONES = 24
RNTI_BITS = 16


def crc_length(poly):
    return CRC_POLYNOMIALS[poly][0]


def _poly_mask(poly):
    length, terms = CRC_POLYNOMIALS[poly]
    mask = 0
    for exponent in terms:
        mask |= 1 << exponent
    return length, mask


@lru_cache(maxsize=None)
def _crc_matrix_cached(poly, message_length):
    length, mask = _poly_mask(poly)
    top = 1 << length
    matrix = np.zeros((message_length, length), dtype=np.uint8)

    # remainder of D^(L + j) for j = 0 upwards, j counted from the last bit
    remainder = mask
    for j in range(message_length):
        row = message_length - 1 - j
        for bit in range(length):
            matrix[row, bit] = (remainder >> (length - 1 - bit)) & 1
        remainder <<= 1
        if remainder & top:
            remainder ^= top | mask
    matrix.setflags(write=False)
    return matrix


def crc_matrix(poly, message_length):
    """(message_length, L) matrix whose row i is the parity of message bit i."""
    return _crc_matrix_cached(poly, int(message_length))


def crc_bits(bits, poly):
    """Parity bits p_0..p_{L-1} of ``bits`` (any leading batch shape)."""
    bits = np.asarray(bits, dtype=np.uint8)
    matrix = crc_matrix(poly, bits.shape[-1]).astype(np.int32)
    return ((bits.astype(np.int32) @ matrix) & 1).astype(np.uint8)


def crc_bits_serial(bits, poly):
    """Bit-serial LFSR, kept as an independent check of the matrix form."""
    length, mask = _poly_mask(poly)
    state = 0
    for bit in np.asarray(bits, dtype=np.uint8).ravel():
        feedback = ((state >> (length - 1)) & 1) ^ int(bit)
        state = (state << 1) & ((1 << length) - 1)
        if feedback:
            state ^= mask
    return np.array([(state >> (length - 1 - i)) & 1 for i in range(length)],
                    dtype=np.uint8)


def attach_crc(bits, poly):
    bits = np.asarray(bits, dtype=np.uint8)
    return np.concatenate([bits, crc_bits(bits, poly)], axis=-1)


# ---------------------------------------------------------------------------
# DCI rules
# ---------------------------------------------------------------------------
def rnti_bits(rnti):
    """16 RNTI bits, x_rnti,0 (the MSB) first; rnti may be an array."""
    rnti = np.asarray(rnti, dtype=np.int64)
    shifts = np.arange(RNTI_BITS - 1, -1, -1)
    return ((rnti[..., None] >> shifts) & 1).astype(np.uint8)


def dci_leading_ones_parity(payload_length):
    """Parity of 24 ones followed by A zero bits (the leading-ones constant)."""
    matrix = crc_matrix(DCI_CRC, payload_length + DCI_LEADING_ONES)
    return (matrix[:DCI_LEADING_ONES].sum(axis=0) & 1).astype(np.uint8)


def dci_payload_matrix(payload_length):
    """Rows of the payload bits when 24 leading ones are prepended."""
    matrix = crc_matrix(DCI_CRC, payload_length + DCI_LEADING_ONES)
    return matrix[DCI_LEADING_ONES:]


def dci_parity(payload, rnti):
    """The 24 transmitted parity bits of a DCI: leading ones, RNTI-scrambled tail."""
    payload = np.asarray(payload, dtype=np.uint8)
    length = payload.shape[-1]
    matrix = dci_payload_matrix(length).astype(np.int32)
    parity = (payload.astype(np.int32) @ matrix) & 1
    parity ^= dci_leading_ones_parity(length)
    mask = np.zeros(parity.shape, dtype=np.int32)
    mask[..., DCI_LEADING_ONES - RNTI_BITS:] = rnti_bits(rnti)
    return (parity ^ mask).astype(np.uint8)


def dci_attach(payload, rnti):
    payload = np.asarray(payload, dtype=np.uint8)
    return np.concatenate([payload, dci_parity(payload, rnti)], axis=-1)


def dci_check(block, rnti):
    """True where a K-bit block (payload then 24 parity bits) passes with rnti."""
    block = np.asarray(block, dtype=np.uint8)
    payload = block[..., :-24]
    return np.all(dci_parity(payload, rnti) == block[..., -24:], axis=-1)


def crc_check(block, poly):
    block = np.asarray(block, dtype=np.uint8)
    length = crc_length(poly)
    return np.all(crc_bits(block[..., :-length], poly) == block[..., -length:],
                  axis=-1)
