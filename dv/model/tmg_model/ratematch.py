# ---------------------------------------------------------------------------
# ratematch.py : NR polar rate matching and float recovery
# ---------------------------------------------------------------------------
"""Rate matching of TS 38.212 clause 5.4.1 and its floating-point inverse.

Soft values follow the convention of the block: a positive LLR means bit 0.
"""

from functools import lru_cache

import numpy as np

from .construct import (PUNCTURING, REPETITION, rate_matching_mode,
                        subblock_indices)

KNOWN_ZERO_LLR = 1.0e6


# ---------------------------------------------------------------------------
# Bit selection (5.4.1.2)
# ---------------------------------------------------------------------------
def buffer_positions(K, E, N):
    """Circular-buffer position of every rate-matched bit e_k."""
    k = np.arange(E)
    mode = rate_matching_mode(K, E, N)
    if mode == REPETITION:
        return k % N
    if mode == PUNCTURING:
        return k + N - E
    return k


# ---------------------------------------------------------------------------
# Coded-bit interleaver (5.4.1.3)
# ---------------------------------------------------------------------------
@lru_cache(maxsize=None)
def _triangle_order(E):
    T = 0
    while T * (T + 1) // 2 < E:
        T += 1
    # row-major write: cell (i, j) of row i holds e_k for k counted along rows
    row_start = np.concatenate([[0], np.cumsum(np.arange(T, 0, -1))])
    order = []
    for j in range(T):
        i = np.arange(T - j)
        k = row_start[i] + j
        order.append(k[k < E])
    order = np.concatenate(order).astype(np.int64)
    order.setflags(write=False)
    return order


def channel_interleaver_order(E):
    """f_k = e_order[k] for the triangular interleaver."""
    return _triangle_order(int(E))


def channel_interleave(e):
    e = np.asarray(e)
    return e[..., channel_interleaver_order(e.shape[-1])]


def channel_deinterleave(f):
    f = np.asarray(f)
    out = np.empty_like(f)
    out[..., channel_interleaver_order(f.shape[-1])] = f
    return out


# ---------------------------------------------------------------------------
# Transmit side
# ---------------------------------------------------------------------------
def rate_match(d, K, E, channel_interleaved=False):
    """N-bit codeword d to the E transmitted bits."""
    d = np.asarray(d)
    N = d.shape[-1]
    y = d[..., subblock_indices(N)]
    e = y[..., buffer_positions(K, E, N)]
    if channel_interleaved:
        e = channel_interleave(e)
    return e


# ---------------------------------------------------------------------------
# Receive side
# ---------------------------------------------------------------------------
def rate_recover(llr, K, N, channel_interleaved=False,
                 known_zero=KNOWN_ZERO_LLR):
    """E received LLRs to N codeword LLRs (punctured 0, shortened known zero)."""
    llr = np.asarray(llr, dtype=np.float64)
    E = llr.shape[-1]
    batch = llr.shape[:-1]
    if channel_interleaved:
        llr = channel_deinterleave(llr)
    mode = rate_matching_mode(K, E, N)

    y = np.zeros(batch + (N,), dtype=np.float64)
    if mode == REPETITION:
        for start in range(0, E, N):
            stop = min(start + N, E)
            y[..., :stop - start] += llr[..., start:stop]
    elif mode == PUNCTURING:
        y[..., N - E:] = llr
    else:
        y[..., :E] = llr
        y[..., E:] = known_zero

    d = np.empty_like(y)
    d[..., subblock_indices(N)] = y
    return d
