# ---------------------------------------------------------------------------
# scl_float.py : floating-point CA-SCL reference decoder
# ---------------------------------------------------------------------------
"""Floating-point CRC-aided successive-cancellation list decoder.

The decoder visits the leaves in plain SC order, one bit at a time, and
works on a whole batch of codewords at once. Frozen bits are zero, PC bits
take the value of the PC shift register of TS 38.212 clause 5.3.1.2, and
every information bit doubles each path. The list keeps the L smallest path
metrics, ties going to the lower candidate index (path-major, bit 0 first).
"""

from dataclasses import dataclass

import numpy as np

from . import crc
from .construct import interleaver_pattern

MIN_SUM = "min-sum"
EXACT = "exact"


@dataclass
class ListResult:
    """Final list, best metric first."""

    bits: np.ndarray       # (batch, L, K) information bits in decoding order
    metrics: np.ndarray    # (batch, L)
    u: np.ndarray = None   # (batch, L, N) when requested


# ---------------------------------------------------------------------------
# Kernels
# ---------------------------------------------------------------------------
def _sign(x):
    return np.where(x < 0, -1.0, 1.0)


def _f_min_sum(a, b):
    return _sign(a) * _sign(b) * np.minimum(np.abs(a), np.abs(b))


def _f_exact(a, b):
    return (_f_min_sum(a, b) + np.log1p(np.exp(-np.abs(a + b)))
            - np.log1p(np.exp(-np.abs(a - b))))


def _g(a, b, beta):
    return b + (1.0 - 2.0 * beta) * a


def _penalty_min_sum(alpha, bit):
    return np.where((alpha < 0) != (bit == 1), np.abs(alpha), 0.0)


def _penalty_exact(alpha, bit):
    return np.logaddexp(0.0, -(1.0 - 2.0 * bit) * alpha)


def _trailing_zeros(value):
    return (value & -value).bit_length() - 1


# ---------------------------------------------------------------------------
# Decoder
# ---------------------------------------------------------------------------
def scl_decode(llr, code, list_size, metric=MIN_SUM, keep_u=False):
    """Decode N-bit LLR vectors (batch, N) of one PolarCode."""
    llr = np.atleast_2d(np.asarray(llr, dtype=np.float64))
    batch, N = llr.shape
    if N != code.N:
        raise ValueError("LLR length differs from N")
    n = code.n_log
    L = int(list_size)
    f_node = _f_exact if metric == EXACT else _f_min_sum
    penalty = _penalty_exact if metric == EXACT else _penalty_min_sum

    info = code.info_mask & ~code.pc_mask
    pc = code.pc_mask
    K = int(info.sum())

    # per-path state
    alpha = [llr[:, None, :]] + [np.zeros((batch, L, N >> d)) for d in range(1, n + 1)]
    left_sums = [None] + [np.zeros((batch, L, N >> d), dtype=np.uint8)
                          for d in range(1, n + 1)]
    metrics = np.full((batch, L), np.inf)
    metrics[:, 0] = 0.0
    bits = np.zeros((batch, L, K), dtype=np.uint8)
    register = np.zeros((batch, L, 5), dtype=np.uint8)
    u_all = np.zeros((batch, L, N), dtype=np.uint8) if keep_u else None
    rows = np.arange(batch)[:, None]

    k = 0
    for i in range(N):
        # LLRs down to leaf i
        if i == 0:
            top = 0
        else:
            top = n - _trailing_zeros(i) - 1
            parent = alpha[top]
            half = parent.shape[-1] // 2
            alpha[top + 1] = _g(parent[..., :half], parent[..., half:],
                                left_sums[top + 1])
            top += 1
        for d in range(top + 1, n + 1):
            parent = alpha[d - 1]
            half = parent.shape[-1] // 2
            alpha[d] = f_node(parent[..., :half], parent[..., half:])
            if d == 1 and alpha[d].shape[1] != L:
                alpha[d] = np.broadcast_to(alpha[d], (batch, L, half)).copy()
        leaf = alpha[n][..., 0]

        # decision
        register = np.roll(register, -1, axis=-1)
        if info[i]:
            both = metrics[..., None] + np.stack(
                [penalty(leaf, 0), penalty(leaf, 1)], axis=-1)
            flat = both.reshape(batch, 2 * L)
            order = np.argsort(flat, axis=1, kind="stable")[:, :L]
            survivors = order // 2
            decided = (order % 2).astype(np.uint8)
            metrics = np.take_along_axis(flat, order, axis=1)
            for d in range(1, n + 1):
                alpha[d] = alpha[d][rows, survivors]
                left_sums[d] = left_sums[d][rows, survivors]
            bits = bits[rows, survivors]
            register = register[rows, survivors]
            if keep_u:
                u_all = u_all[rows, survivors]
            bits[..., k] = decided
            register[..., 0] ^= decided
            k += 1
        elif pc[i]:
            decided = register[..., 0].copy()
            metrics = metrics + penalty(leaf, decided)
        else:
            decided = np.zeros((batch, L), dtype=np.uint8)
            metrics = metrics + penalty(leaf, 0)
        if keep_u:
            u_all[..., i] = decided

        # partial sums up the tree
        current = decided[..., None]
        depth = n
        while True:
            if (i >> (n - depth)) & 1 == 0:
                left_sums[depth] = current
                break
            combined = np.concatenate([left_sums[depth] ^ current, current], axis=-1)
            depth -= 1
            if depth == 0:
                break
            current = combined

    order = np.argsort(metrics, axis=1, kind="stable")
    metrics = np.take_along_axis(metrics, order, axis=1)
    bits = bits[rows, order]
    if keep_u:
        u_all = u_all[rows, order]
    return ListResult(bits=bits, metrics=metrics, u=u_all)


# ---------------------------------------------------------------------------
# CRC-aided selection
# ---------------------------------------------------------------------------
@dataclass
class Selection:
    found: np.ndarray      # (batch,) bool
    path: np.ndarray       # (batch,) index into the list, -1 when not found
    block: np.ndarray      # (batch, K) chosen block in transmission order
    rnti_index: np.ndarray = None


def deinterleave(bits, K):
    """Input-bit interleaver inverse: c_Pi(k) = c'_k."""
    out = np.empty_like(bits)
    out[..., interleaver_pattern(K)] = bits
    return out


def _pick(passes, blocks):
    found = passes.any(axis=1)
    path = np.where(found, np.argmax(passes, axis=1), -1)
    chosen = blocks[np.arange(blocks.shape[0]), np.maximum(path, 0)]
    return found, path, chosen


def select_dci(result, rntis):
    """Best path whose CRC passes with any RNTI of the list."""
    K = result.bits.shape[-1]
    blocks = deinterleave(result.bits, K)
    checks = np.stack([crc.dci_check(blocks, rnti) for rnti in rntis], axis=-1)
    found, path, chosen = _pick(checks.any(axis=-1), blocks)
    batch = np.arange(blocks.shape[0])
    rnti_index = np.where(found, np.argmax(checks[batch, np.maximum(path, 0)], axis=-1), -1)
    return Selection(found=found, path=path, block=chosen, rnti_index=rnti_index)


def select_crc(result, poly, interleaved):
    K = result.bits.shape[-1]
    blocks = deinterleave(result.bits, K) if interleaved else result.bits
    found, path, chosen = _pick(crc.crc_check(blocks, poly), blocks)
    return Selection(found=found, path=path, block=chosen)
