# ---------------------------------------------------------------------------
# ratercv.py : bit-exact rate recovery into a store slot
# ---------------------------------------------------------------------------
"""Rate recovery as the block performs it.

Memory bytes are saturated to the 6-bit channel range, accumulated per
circular-buffer position with saturation at every add (primary buffer, then
linked buffer), and drained through the sub-block de-interleaver. Works on a
single job (E,) or a batch (jobs, E).
"""

import numpy as np

from .construct import PUNCTURING, REPETITION, rate_matching_mode, subblock_indices
from .ratematch import buffer_positions

CHANNEL_MAX = 31
SHORTENED_LLR = 31


def saturate(values, limit=CHANNEL_MAX):
    return np.clip(np.asarray(values, dtype=np.int64), -limit, limit)


def recover(llr_bytes, K, N, linked_bytes=None):
    """Signed LLR bytes (..., E) to N channel LLRs in codeword order.

    Returns (llr6, empty). A slot is empty when fewer than K of its received
    positions (neither punctured nor shortened) hold a nonzero LLR.
    """
    primary = saturate(np.asarray(llr_bytes, dtype=np.int64))
    E = primary.shape[-1]
    batch = primary.shape[:-1]
    mode = rate_matching_mode(K, E, N)
    sources = [primary]
    if linked_bytes is not None:
        sources.append(saturate(np.asarray(linked_bytes, dtype=np.int64)))

    accumulator = np.zeros(batch + (N,), dtype=np.int64)
    positions = buffer_positions(K, E, N)
    for source in sources:
        # positions repeat only every N bits, so each pass of N adds at most once
        for start in range(0, E, N):
            stop = min(start + N, E)
            where = positions[start:stop]
            accumulator[..., where] = saturate(accumulator[..., where]
                                               + source[..., start:stop])

    if mode not in (REPETITION, PUNCTURING):
        accumulator[..., E:] = SHORTENED_LLR

    slot = np.empty_like(accumulator)
    slot[..., subblock_indices(N)] = accumulator
    return slot, is_empty(slot, K, E, N)


def is_empty(slot, K, E, N):
    """Fewer than K nonzero LLRs at the positions that are neither punctured nor shortened."""
    received = np.zeros(N, dtype=bool)
    received[buffer_positions(K, E, N)] = True
    accumulator = np.asarray(slot)[..., subblock_indices(N)]
    return np.count_nonzero(accumulator[..., received], axis=-1) < K
