# ---------------------------------------------------------------------------
# scl_fixed.py : bit-exact fixed-point SCL decoder
# ---------------------------------------------------------------------------
"""Fixed-point SCL decoder with fast nodes and distributed CRC.

One implementation serves a single job (with its trace) and a batch of jobs
for error-rate sweeps. Metrics are kept normalized, m_p = M_p - OFS, which is
what the hardware's M_p and OFS registers represent between updates; every
saturation of the specification acts on that value, so the two are exact
equivalents.
"""

from dataclasses import dataclass, field

import numpy as np

from . import crc
from .codecon import JOB_DCI, PARITY_BITS, SCRAMBLED_FROM, rnti_parity_mask

LLR_MAX = 127
CHANNEL_MAX = 31
METRIC_MAX = 1023
FAST_MAX = 32
INVALID = 1 << 20

RATE0 = "rate0"
RATE1 = "rate1"
REPETITION = "rep"
SPC = "spc"


# ---------------------------------------------------------------------------
# Node plan
# ---------------------------------------------------------------------------
@dataclass(frozen=True)
class Leaf:
    start: int
    size: int
    kind: str


def classify(frozen, start, size):
    node = frozen[start:start + size]
    if node.all():
        return RATE0
    if size <= FAST_MAX:
        if not node.any():
            return RATE1
        if size >= 2 and node[:-1].all() and not node[-1]:
            return REPETITION
        if size >= 4 and node[0] and not node[1:].any():
            return SPC
    return None


def plan_leaves(frozen):
    """Leaves of the code tree in decoding order."""
    frozen = np.asarray(frozen, dtype=bool)
    leaves = []

    def visit(start, size):
        kind = classify(frozen, start, size)
        if kind is not None:
            leaves.append(Leaf(start, size, kind))
            return
        visit(start, size // 2)
        visit(start + size // 2, size // 2)

    visit(0, frozen.size)
    return leaves


def split_steps(leaf, list_size):
    if leaf.kind == RATE1:
        return min(list_size - 1, leaf.size)
    if leaf.kind == REPETITION:
        return 1
    if leaf.kind == SPC:
        return max(min(list_size, leaf.size) - 1, 0)
    return 0


# ---------------------------------------------------------------------------
# Trace and results
# ---------------------------------------------------------------------------
@dataclass(frozen=True)
class PathState:
    slot: int
    parent: int       # slot the path came from (itself after a check)
    candidate: int    # sorter candidate index 2p or 2p + 1, -1 after a check
    metric: int       # normalized metric M_p - OFS
    alive: int        # alive mask, empty for a dead path

    @property
    def dead(self):
        return self.alive == 0


@dataclass(frozen=True)
class TraceEvent:
    kind: str         # "sort", "kill" or "mask" (alive bits cleared, none killed)
    leaf: Leaf
    step: int         # split step t within the leaf (0 for a check)
    paths: tuple      # every path of the list in slot order, dead ones included
    killed: tuple = ()  # slots whose path died at this check

    @property
    def alive_paths(self):
        return sum(1 for path in self.paths if not path.dead)


@dataclass
class SclResult:
    found: bool
    payload: np.ndarray
    rnti_index: int
    metric: int
    internal_error: bool
    early_stop: bool
    slot: int
    trace: list = field(default_factory=list)
    alive_paths: list = field(default_factory=list)
    dead_paths: list = field(default_factory=list)


@dataclass
class SclBatchResult:
    found: np.ndarray
    payload: np.ndarray
    rnti_index: np.ndarray
    metric: np.ndarray
    internal_error: np.ndarray
    early_stop: np.ndarray
    alive_paths: np.ndarray
    dead_paths: np.ndarray


# ---------------------------------------------------------------------------
# Kernels
# ---------------------------------------------------------------------------
def _f(a, b):
    magnitude = np.minimum(np.abs(a), np.abs(b))
    negative = (a < 0) ^ (b < 0)
    return np.where(negative, -magnitude, magnitude).astype(np.int16)


def _g(a, b, beta):
    value = np.where(beta == 1, b.astype(np.int32) - a, b.astype(np.int32) + a)
    return np.clip(value, -LLR_MAX, LLR_MAX).astype(np.int16)


def _transform(bits):
    x = bits.copy()
    size = x.shape[-1]
    lead = x.shape[:-1]
    half = 1
    while half < size:
        view = x.reshape(lead + (size // (2 * half), 2, half))
        view[..., 0, :] ^= view[..., 1, :]
        half *= 2
    return x


# ---------------------------------------------------------------------------
# Decoder core
# ---------------------------------------------------------------------------
class _Decoder:

    def __init__(self, llr6, tables, list_size, rntis, keep_trace):
        llr6 = np.asarray(llr6)
        if llr6.ndim == 1:
            llr6 = llr6[None, :]
        if np.abs(llr6).max(initial=0) > CHANNEL_MAX:
            raise ValueError("channel LLRs must be within -31..31")
        if list_size not in (1, 2, 4, 8):
            raise ValueError("list size must be 1, 2, 4 or 8")
        self.tables = tables
        self.L = list_size
        self.B, self.N = llr6.shape
        if self.N != tables.N:
            raise ValueError("LLR vector length differs from N")
        self.scrambled = tables.job_type == JOB_DCI
        self.rntis = list(rntis) if self.scrambled else []
        if self.scrambled and not 1 <= len(self.rntis) <= 4:
            raise ValueError("a DCI job needs 1 to 4 RNTIs")
        self.rnti_masks = [rnti_parity_mask(r) for r in self.rntis]
        self.keep_trace = keep_trace
        self.trace = []

        B, L = self.B, self.L
        self.entry_of = np.full(self.N, -1, dtype=np.int64)
        self.entry_of[tables.info_positions] = np.arange(tables.K)
        self.alpha = {0: llr6.astype(np.int16)[:, None, :]}
        self.left = {}
        self.metric = np.zeros((B, L), dtype=np.int64)
        self.offset = np.zeros(B, dtype=np.int64)
        self.valid = np.zeros((B, L), dtype=bool)
        self.valid[:, 0] = True
        self.leaf_alive = []
        self.leaf_dead = []
        self.ended = False
        self.info_bits = np.zeros((B, L, tables.K), dtype=np.uint8)
        self.acc = np.full((B, L), tables.constant, dtype=np.int64)
        # a PBCH path carries one alive bit
        full_mask = (1 << len(self.rntis)) - 1 if self.scrambled else 1
        self.alive = np.full((B, L), full_mask, dtype=np.int64)
        self.rows = np.arange(B)[:, None]

    def _living(self):
        return self.valid & (self.alive != 0)

    def _check_end(self):
        """The single job ends once no path of the list is alive."""
        if self.keep_trace and not self._living()[0].any():
            self.ended = True

    # survivors ---------------------------------------------------------------
    def _gather(self, parents, depth, leaf_state):
        rows = self.rows
        for d in list(self.alpha):
            if 0 < d <= depth:
                self.alpha[d] = self.alpha[d][rows, parents]
        for d in list(self.left):
            if d <= depth:
                self.left[d] = self.left[d][rows, parents]
        self.info_bits = self.info_bits[rows, parents]
        self.acc = self.acc[rows, parents]
        self.alive = self.alive[rows, parents]
        for name in leaf_state:
            leaf_state[name] = leaf_state[name][rows, parents]

    def _sort(self, extra, depth, leaf_state, leaf, step):
        """One split step: candidates 2p (D = 0) and 2p + 1 (D = extra)."""
        keep = np.minimum(self.metric, METRIC_MAX)
        flip = np.minimum(self.metric + extra, METRIC_MAX)
        values = np.stack([keep, flip], axis=-1)
        values = np.where(self.valid[..., None], values, INVALID)
        return self._select(values.reshape(self.B, 2 * self.L), depth,
                            leaf_state, leaf, step)

    def _sort_pair(self, cost_zero, cost_one, depth, leaf_state, leaf, step):
        values = np.stack([np.minimum(self.metric + cost_zero, METRIC_MAX),
                           np.minimum(self.metric + cost_one, METRIC_MAX)], axis=-1)
        values = np.where(self.valid[..., None], values, INVALID)
        return self._select(values.reshape(self.B, 2 * self.L), depth,
                            leaf_state, leaf, step)

    def _select(self, values, depth, leaf_state, leaf, step):
        order = np.argsort(values, axis=1, kind="stable")[:, :self.L]
        chosen = np.take_along_axis(values, order, axis=1)
        parents = order // 2
        choice = (order % 2).astype(np.uint8)
        self._gather(parents, depth, leaf_state)
        self.valid = chosen < INVALID
        best = chosen[:, :1]
        self.offset = self.offset + best[:, 0]
        self.metric = np.where(self.valid, chosen - best, 0)
        if self.keep_trace:
            self._record("sort", leaf, step, parents[0], order[0])
            self._check_end()
        return choice

    def _record(self, kind, leaf, step, parents=None, order=None, killed=()):
        paths = []
        for slot in range(self.L):
            if not self.valid[0, slot]:
                continue
            paths.append(PathState(
                slot=slot,
                parent=int(parents[slot]) if parents is not None else slot,
                candidate=int(order[slot]) if order is not None else -1,
                metric=int(self.metric[0, slot]),
                alive=int(self.alive[0, slot])))
        self.trace.append(TraceEvent(kind=kind, leaf=leaf, step=step,
                                     paths=tuple(paths), killed=tuple(killed)))

    def _update(self, cost):
        self.metric = np.where(self.valid, np.minimum(self.metric + cost, METRIC_MAX), 0)

    # leaves ------------------------------------------------------------------
    def _leaf(self, depth, leaf):
        alpha = self.alpha[depth]
        if alpha.shape[1] != self.L:
            alpha = np.broadcast_to(alpha, (self.B, self.L, alpha.shape[-1]))
        magnitude = np.abs(alpha.astype(np.int64))
        hard = (alpha < 0).astype(np.uint8)
        size = leaf.size

        if leaf.kind == RATE0:
            self._update(np.where(alpha < 0, magnitude, 0).sum(axis=-1))
            bits = np.zeros((self.B, self.L, size), dtype=np.uint8)
            return bits, bits

        if leaf.kind == REPETITION:
            cost_zero = np.where(alpha < 0, magnitude, 0).sum(axis=-1)
            cost_one = np.where(alpha > 0, magnitude, 0).sum(axis=-1)
            choice = self._sort_pair(cost_zero, cost_one, depth, {}, leaf, 1)
            bits = np.repeat(choice[..., None], size, axis=-1)
            u = np.zeros_like(bits)
            u[..., -1] = choice
            return bits, u

        order = np.argsort(magnitude, axis=-1, kind="stable")
        state = {"bits": hard.copy(), "hard": hard, "order": order,
                 "magnitude": magnitude}

        if leaf.kind == RATE1:
            for step in range(1, min(self.L - 1, size) + 1):
                if self.ended:
                    break
                position = state["order"][..., step - 1]
                cost = np.take_along_axis(state["magnitude"], position[..., None], -1)[..., 0]
                choice = self._sort(cost, depth, state, leaf, step)
                position = state["order"][..., step - 1]
                self._flip(state["bits"], position, choice)
        else:
            first = state["order"][..., 0]
            first_cost = np.take_along_axis(magnitude, first[..., None], -1)[..., 0]
            odd = (state["bits"].sum(axis=-1) & 1).astype(np.uint8)
            self._flip(state["bits"], first, odd)
            self._update(np.where(odd == 1, first_cost, 0))
            for step in range(2, min(self.L, size) + 1):
                if self.ended:
                    break
                first = state["order"][..., 0]
                position = state["order"][..., step - 1]
                cost_t = np.take_along_axis(state["magnitude"], position[..., None], -1)[..., 0]
                cost_1 = np.take_along_axis(state["magnitude"], first[..., None], -1)[..., 0]
                agrees = (np.take_along_axis(state["bits"], first[..., None], -1)[..., 0]
                          == np.take_along_axis(state["hard"], first[..., None], -1)[..., 0])
                cost = np.where(agrees, cost_t + cost_1, cost_t - cost_1)
                choice = self._sort(cost, depth, state, leaf, step)
                first = state["order"][..., 0]
                position = state["order"][..., step - 1]
                self._flip(state["bits"], position, choice)
                self._flip(state["bits"], first, choice)

        bits = state["bits"]
        return bits, _transform(bits)

    @staticmethod
    def _flip(bits, position, choice):
        current = np.take_along_axis(bits, position[..., None], -1)
        np.put_along_axis(bits, position[..., None], current ^ choice[..., None], -1)

    # distributed CRC ---------------------------------------------------------
    def _crc(self, leaf, u):
        tables = self.tables
        entries = self.entry_of[leaf.start:leaf.start + leaf.size]
        offsets = np.flatnonzero(entries >= 0)
        if offsets.size == 0:
            return
        before_living = self._living()
        before_alive = self.alive.copy()

        for offset in offsets:
            j = entries[offset]
            self.info_bits[..., j] = u[..., offset]
        for offset in offsets:
            j = entries[offset]
            if not tables.is_crc[j]:
                self.acc ^= np.where(u[..., offset] == 1, tables.column[j], 0)
        for offset in offsets:
            j = entries[offset]
            if not tables.is_crc[j]:
                continue
            t = int(tables.index[j])
            decided = u[..., offset].astype(np.int64)
            expected = (self.acc >> t) & 1
            if self.scrambled and t >= SCRAMBLED_FROM:
                for r, mask in enumerate(self.rnti_masks):
                    wrong = decided != (expected ^ ((mask >> t) & 1))
                    self.alive = np.where(wrong, self.alive & ~(1 << r), self.alive)
            else:
                self.alive = np.where(decided != expected, 0, self.alive)

        # a dead path keeps its slot and its metric
        if self.keep_trace:
            killed = tuple(int(s) for s in np.flatnonzero(before_living[0] & ~self._living()[0]))
            if killed:
                self._record("kill", leaf, 0, killed=killed)
            elif np.any((before_alive[0] != self.alive[0]) & self.valid[0]):
                self._record("mask", leaf, 0)
            self._check_end()

    # tree --------------------------------------------------------------------
    def _node(self, depth, start, size):
        if self.ended:
            return np.zeros((self.B, self.L, size), dtype=np.uint8)
        kind = classify(self.tables.frozen, start, size)
        if kind is not None:
            leaf = Leaf(start, size, kind)
            bits, u = self._leaf(depth, leaf)
            if self.ended:
                return bits
            self._crc(leaf, u)
            if self.keep_trace:
                living = self._living()[0]
                self.leaf_alive.append(int(living.sum()))
                self.leaf_dead.append(int((self.valid[0] & ~living).sum()))
            return bits

        half = size // 2
        parent = self.alpha[depth]
        child = _f(parent[..., :half], parent[..., half:])
        if child.shape[1] != self.L:
            child = np.broadcast_to(child, (self.B, self.L, half)).copy()
        self.alpha[depth + 1] = child
        self.left[depth + 1] = self._node(depth + 1, start, half)

        parent = self.alpha[depth]
        self.alpha[depth + 1] = _g(parent[..., :half], parent[..., half:],
                                   self.left[depth + 1])
        right = self._node(depth + 1, start + half, half)
        left = self.left.pop(depth + 1)
        return np.concatenate([left ^ right, right], axis=-1)

    # final selection -----------------------------------------------------------
    def run(self):
        self._node(0, 0, self.N)
        tables = self.tables
        B, L = self.B, self.L

        living = self._living()
        early = ~living.any(axis=1)
        key = np.where(living, self.metric, INVALID)
        slot = np.argmin(key, axis=1)
        rows = np.arange(B)
        bits = self.info_bits[rows, slot]
        alive = self.alive[rows, slot]
        # reported metric: normalization offsets added back, saturated
        metric = np.minimum(self.metric[rows, slot] + self.offset, METRIC_MAX)

        payload = np.zeros((B, tables.A), dtype=np.uint8)
        payload_entries = np.flatnonzero(~tables.is_crc)
        payload[:, tables.index[payload_entries]] = bits[:, payload_entries]
        decided = np.zeros(B, dtype=np.int64)
        for j in np.flatnonzero(tables.is_crc):
            decided |= bits[:, j].astype(np.int64) << int(tables.index[j])

        if self.scrambled:
            lowest = alive & -alive
            rnti_index = np.zeros(B, dtype=np.int64)
            for r in range(len(self.rntis) - 1, -1, -1):
                rnti_index = np.where(lowest == (1 << r), r, rnti_index)
            rnti = np.array(self.rntis, dtype=np.int64)[rnti_index]
            expected = crc.dci_parity(payload, rnti)
        else:
            rnti_index = np.zeros(B, dtype=np.int64)
            expected = crc.crc_bits(payload, crc.DCI_CRC)
        expected = (expected.astype(np.int64) << np.arange(PARITY_BITS)).sum(axis=-1)
        recheck = expected == decided
        found = ~early & recheck
        internal = ~early & ~recheck
        payload[~found] = 0
        return SclBatchResult(found=found, payload=payload,
                              rnti_index=np.where(found, rnti_index, 0),
                              metric=np.where(found, metric, 0),
                              internal_error=internal, early_stop=early,
                              alive_paths=living.sum(axis=1),
                              dead_paths=(self.valid & ~living).sum(axis=1)), slot


# ---------------------------------------------------------------------------
# Public interface
# ---------------------------------------------------------------------------
def decode_scl(llr6, tables, list_size, rntis=(), trace=True):
    """Decode one job from its N channel LLRs (codeword order, -31..31)."""
    decoder = _Decoder(llr6, tables, list_size, rntis, keep_trace=trace)
    batch, slot = decoder.run()
    return SclResult(found=bool(batch.found[0]), payload=batch.payload[0],
                     rnti_index=int(batch.rnti_index[0]), metric=int(batch.metric[0]),
                     internal_error=bool(batch.internal_error[0]),
                     early_stop=bool(batch.early_stop[0]), slot=int(slot[0]),
                     trace=decoder.trace, alive_paths=decoder.leaf_alive,
                     dead_paths=decoder.leaf_dead)


def decode_scl_batch(llr6, tables, list_size, rntis=()):
    """Decode a batch (jobs, N) of one code; no trace."""
    decoder = _Decoder(llr6, tables, list_size, rntis, keep_trace=False)
    batch, _ = decoder.run()
    return batch
