# ---------------------------------------------------------------------------
# ratercv.py : bit-exact rate recovery into a store slot
# ---------------------------------------------------------------------------
"""Rate recovery as the block performs it.

Mode 0 saturates memory bytes to the 6-bit channel range and accumulates
them per circular-buffer position with saturation to +-31 at every add
(primary buffer, then linked buffer). The adaptive mode (QUANT 1) saturates
bytes to +-127, accumulates with saturation to +-511 at every add in the same
order, sums the byte magnitudes, chooses a shift s from -2 to +4 and drains
each value v as a 6-bit channel LLR after the gain 2^-s. Both drain through
the sub-block de-interleaver. Works on a single job (E,) or a batch (jobs, E).
"""

import numpy as np

from .construct import PUNCTURING, REPETITION, rate_matching_mode, subblock_indices
from .ratematch import buffer_positions

CHANNEL_MAX = 31
SHORTENED_LLR = 31
BYTE_MAX = 127
ACC_MAX = 511
SHIFT_MIN = -2
SHIFT_MAX = 4
TARGET_RESET = 4


def saturate(values, limit=CHANNEL_MAX):
    return np.clip(np.asarray(values, dtype=np.int64), -limit, limit)


def choose_shift(magnitude_sum, positions, target):
    """Largest j in -2..4 with 4 S >= P M 2^(j + 2), else -2 (exact integers)."""
    total = np.asarray(magnitude_sum, dtype=np.int64)
    shift = np.full(total.shape, SHIFT_MIN, dtype=np.int64)
    for j in range(SHIFT_MIN, SHIFT_MAX + 1):
        holds = 4 * total >= positions * target * (1 << (j + 2))
        shift = np.where(holds, j, shift)
    return shift


def apply_gain(values, shift):
    """sign(v) ((|v| + r) >> s) for s > 0, v 2^-s for s <= 0, saturated to +-31."""
    values = np.asarray(values, dtype=np.int64)
    shift = np.asarray(shift, dtype=np.int64)
    magnitude = np.abs(values)
    right = np.maximum(shift, 0)
    left = np.maximum(-shift, 0)
    rounding = np.where(right > 0, np.left_shift(1, np.maximum(right - 1, 0)), 0)
    scaled = np.where(shift > 0, np.right_shift(magnitude + rounding, right),
                      np.left_shift(magnitude, left))
    return np.sign(values) * np.minimum(scaled, CHANNEL_MAX)


def recover(llr_bytes, K, N, linked_bytes=None, quant=0, target=TARGET_RESET,
            with_shift=False):
    """Signed LLR bytes (..., E) to N channel LLRs in codeword order.

    Returns (llr6, empty), or (llr6, empty, shift) with ``with_shift``. A slot
    is empty when fewer than K of its received positions (neither punctured
    nor shortened) hold a nonzero final LLR. The shift is 0 in mode 0.
    """
    byte_limit, add_limit = (BYTE_MAX, ACC_MAX) if quant else (CHANNEL_MAX, CHANNEL_MAX)
    primary = saturate(np.asarray(llr_bytes, dtype=np.int64), byte_limit)
    E = primary.shape[-1]
    batch = primary.shape[:-1]
    mode = rate_matching_mode(K, E, N)
    sources = [primary]
    if linked_bytes is not None:
        sources.append(saturate(np.asarray(linked_bytes, dtype=np.int64), byte_limit))

    accumulator = np.zeros(batch + (N,), dtype=np.int64)
    positions = buffer_positions(K, E, N)
    for source in sources:
        # positions repeat only every N bits, so each pass of N adds at most once
        for start in range(0, E, N):
            stop = min(start + N, E)
            where = positions[start:stop]
            accumulator[..., where] = saturate(accumulator[..., where]
                                               + source[..., start:stop], add_limit)

    if quant:
        magnitude_sum = sum(np.abs(source).sum(axis=-1) for source in sources)
        shift = choose_shift(magnitude_sum, min(E, N), target)
        accumulator = apply_gain(accumulator, shift[..., np.newaxis])
    else:
        shift = np.zeros(batch, dtype=np.int64)

    if mode not in (REPETITION, PUNCTURING):
        accumulator[..., E:] = SHORTENED_LLR

    slot = np.empty_like(accumulator)
    slot[..., subblock_indices(N)] = accumulator
    empty = is_empty(slot, K, E, N)
    if with_shift:
        return slot, empty, shift if batch else int(shift)
    return slot, empty


def is_empty(slot, K, E, N):
    """Fewer than K nonzero LLRs at the positions that are neither punctured nor shortened."""
    received = np.zeros(N, dtype=bool)
    received[buffer_positions(K, E, N)] = True
    accumulator = np.asarray(slot)[..., subblock_indices(N)]
    return np.count_nonzero(accumulator[..., received], axis=-1) < K
