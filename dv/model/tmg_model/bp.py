# ---------------------------------------------------------------------------
# bp.py : bit-exact belief-propagation pass
# ---------------------------------------------------------------------------
"""Scaled min-sum BP on the polar factor graph, with the input shift, the
per-iteration checks and the termination rules of the BP engine.

Two implementations of the same rules are kept. The scalar one works on
Python integers, one job at a time, and records the iteration trace that
the engine's trace port shows. The batch one works on NumPy arrays of many
jobs of one code and is used for error-rate sweeps. Both give the same
messages, decisions, classes and iteration counts.

A job with BP_LIST above 0 runs up to BP_LIST further attempts after a miss
that the gate lets through, each on the channel LLRs with the perturbation of
its attempt added.
"""

from dataclasses import dataclass, field, replace

import numpy as np

from . import crc
from .codecon import JOB_DCI, PARITY_BITS, rnti_parity_mask
from .construct import SUBBLOCK_PATTERN, polar_transform

# ---------------------------------------------------------------------------
# Constants
# ---------------------------------------------------------------------------
MSG_MAX = 63
FROZEN_PRIOR = 63
CHANNEL_MAX = 31
SCALE_ONE = 16
SHIFT_MAX = 3
ITER_MAX = 63
THRESHOLD_MAX = 63

TERM_G = 0
TERM_CRC = 1
TERM_BOTH = 2

CLASS_NOT_RUN = 0
CLASS_RESOLVED = 1
CLASS_CONVERGED = 2
CLASS_OSCILLATION = 3
CLASS_UNCONVERGED = 4
CLASS_WATCHDOG = 5

CLASS_NAMES = {
    CLASS_NOT_RUN: "not run",
    CLASS_RESOLVED: "resolved",
    CLASS_CONVERGED: "converged",
    CLASS_OSCILLATION: "oscillation",
    CLASS_UNCONVERGED: "unconverged",
    CLASS_WATCHDOG: "watchdog",
}

ST_OK = 0x00
ST_NOT_FOUND = 0x01

# Register reset values
RESET_SHIFT = 0
RESET_STABLE = 2
RESET_OSC = 2
RESET_NOPROG = 5

# List mode: BP_AMP, BP_SEED and BP_GATE reset values, field limits
RESET_AMP = 2
RESET_SEED = 0xACE1
RESET_GATE_FLIPS = 4
RESET_GATE_CONV = 1
RESET_GATE_OSC = 1
LIST_MAX = 3
AMP_MAX = 31
SEED_MAX = 0xFFFF
FLIPS_MAX = 1023

# Perturbation hash rounds: (rotation, constant)
HASH_ROUNDS = ((5, 0x9E37), (9, 0x79B9), (3, 0x7F4A))


@dataclass(frozen=True)
class BpSettings:
    term: int = TERM_BOTH
    iter_cap: int = 30
    scale: int = 12
    shift: int = RESET_SHIFT
    stable: int = RESET_STABLE
    osc: int = RESET_OSC
    noprog: int = RESET_NOPROG
    bp_list: int = 0
    amp: int = RESET_AMP
    seed: int = RESET_SEED
    gate_flips: int = RESET_GATE_FLIPS
    gate_conv: int = RESET_GATE_CONV
    gate_osc: int = RESET_GATE_OSC


# ---------------------------------------------------------------------------
# Arithmetic
# ---------------------------------------------------------------------------
def sat(value):
    return MSG_MAX if value > MSG_MAX else -MSG_MAX if value < -MSG_MAX else value


def check(a, b, scale):
    """g(a, b): scaled min-sum check, rounded on the magnitude."""
    magnitude = (min(abs(a), abs(b)) * scale + 8) >> 4
    return -magnitude if (a < 0) != (b < 0) else magnitude


def bp_shift(llr6, shift):
    """Channel LLRs as they enter BP: sign(y) ((|y| + r) >> k)."""
    if not 0 <= shift <= SHIFT_MAX:
        raise ValueError(f"BP_SHIFT {shift} outside 0..{SHIFT_MAX}")
    values = np.asarray(llr6, dtype=np.int64)
    if shift == 0:
        return values.copy()
    magnitude = (np.abs(values) + (1 << (shift - 1))) >> shift
    return np.where(values < 0, -magnitude, magnitude)


def _check_array(a, b, scale):
    magnitude = (np.minimum(np.abs(a), np.abs(b)) * scale + 8) >> 4
    return np.where((a < 0) != (b < 0), -magnitude, magnitude)


def _sat_array(values):
    return np.clip(values, -MSG_MAX, MSG_MAX)


# ---------------------------------------------------------------------------
# List mode: perturbation, fixed positions and gate
# ---------------------------------------------------------------------------
def _rotl16(value, amount):
    return ((value << amount) | (value >> (16 - amount))) & 0xFFFF


def perturbation_hash(seed, attempt, positions):
    """v3 of the counter hash for codeword positions i (array or int)."""
    positions = np.asarray(positions, dtype=np.int64)
    value = (((int(attempt) & 3) << 9) | (positions & 0x1FF)) ^ (int(seed) & 0xFFFF)
    for amount, constant in HASH_ROUNDS:
        value = ((value + _rotl16(value, amount)) & 0xFFFF) ^ constant
    return value


def perturbation(seed, attempt, N, amp):
    """d(seed, attempt, i) for i = 0..N-1, triangular on -15..15 scaled by amp/16."""
    if not 0 <= amp <= AMP_MAX:
        raise ValueError(f"BP_AMP {amp} outside 0..{AMP_MAX}")
    value = perturbation_hash(seed, attempt, np.arange(int(N)))
    first = (value & 0xF) ^ ((value >> 8) & 0xF)
    second = ((value >> 4) & 0xF) ^ ((value >> 12) & 0xF)
    triangle = first + second - 15
    magnitude = (np.abs(triangle) * int(amp) + 8) >> 4
    return np.where(triangle < 0, -magnitude, magnitude)


_PATTERN_INVERSE = np.argsort(np.asarray(SUBBLOCK_PATTERN))


def fixed_positions(N, E, K):
    """Codeword positions that rate matching punctures or shortens, (N,) bool.

    Position i sits in sub-block b = i / (N/32); with p its place in the
    sub-block pattern, j = p N/32 + i mod N/32 is its circular-buffer index.
    """
    N, E, K = int(N), int(E), int(K)
    if E >= N:
        return np.zeros(N, dtype=bool)
    block = N // 32
    i = np.arange(N)
    j = _PATTERN_INVERSE[i // block] * block + i % block
    if 16 * K <= 7 * E:
        return j < N - E
    return j >= E


def perturb(llr6, seed, attempt, amp, fixed):
    """Channel LLRs of an attempt: d added and saturated, fixed positions kept."""
    values = np.asarray(llr6, dtype=np.int64)
    d = perturbation(seed, attempt, values.shape[-1], amp)
    moved = np.clip(values + d, -CHANNEL_MAX, CHANNEL_MAX)
    return np.where(fixed, values, moved)


def attempt_input(llr6, tables, settings, attempt):
    """6-bit LLRs that attempt `attempt` loads, before the input shift."""
    if attempt == 0:
        return np.asarray(llr6, dtype=np.int64).copy()
    fixed = fixed_positions(tables.N, tables.E, tables.K)
    return perturb(llr6, settings.seed, attempt, settings.amp, fixed)


def gate_allows(settings, cls, min_flips):
    """An extra attempt may follow an attempt that ended with cls."""
    if cls == CLASS_CONVERGED:
        return bool(settings.gate_conv)
    if cls == CLASS_OSCILLATION:
        return bool(settings.gate_osc)
    if cls == CLASS_UNCONVERGED:
        return min_flips <= settings.gate_flips
    return False


def gate_mask(settings, cls, min_flips):
    """gate_allows on arrays."""
    return (((cls == CLASS_CONVERGED) & bool(settings.gate_conv))
            | ((cls == CLASS_OSCILLATION) & bool(settings.gate_osc))
            | ((cls == CLASS_UNCONVERGED) & (min_flips <= settings.gate_flips)))


# ---------------------------------------------------------------------------
# Scalar core
# ---------------------------------------------------------------------------
class ScalarCore:
    """Message banks of one job; step() runs one round-trip iteration."""

    def __init__(self, ch, frozen, log2n, scale):
        self.n = int(log2n)
        self.N = 1 << self.n
        self.scale = int(scale)
        ch = [int(v) for v in ch]
        frozen = [bool(v) for v in frozen]
        if len(ch) != self.N or len(frozen) != self.N:
            raise ValueError("ch and frozen must have N entries")
        if not 1 <= self.scale <= SCALE_ONE:
            raise ValueError(f"BP_SCALE {scale} outside 1..{SCALE_ONE}")
        self.frozen = frozen

        # stages 1..n+1, index 0 unused
        self.left = [[0] * self.N for _ in range(self.n + 2)]
        self.right = [[0] * self.N for _ in range(self.n + 2)]
        self.left[self.n + 1] = ch
        self.right[1] = [FROZEN_PRIOR if f else 0 for f in frozen]

    def _pairs(self, stage):
        h = 1 << (stage - 1)
        for i in range(self.N):
            if not i & h:
                yield i, i + h

    def step(self):
        c = self.scale
        left, right = self.left, self.right

        # leftward sweep
        for s in range(self.n, 0, -1):
            out, upper, prior = left[s], left[s + 1], right[s]
            for i, j in self._pairs(s):
                out[i] = sat(check(upper[i], upper[j] + prior[j], c))
                out[j] = sat(check(prior[i], upper[i], c) + upper[j])

        # rightward sweep
        for s in range(1, self.n + 1):
            out, upper, prior = right[s + 1], left[s + 1], right[s]
            for i, j in self._pairs(s):
                out[i] = sat(check(prior[i], upper[j] + prior[j], c))
                out[j] = sat(check(prior[i], upper[i], c) + prior[j])

        u = [1 if (not f and v < 0) else 0 for f, v in zip(self.frozen, left[1])]
        x = [1 if a + b < 0 else 0 for a, b in zip(left[self.n + 1], right[self.n + 1])]
        return u, x


def bp_core_iterations(ch, frozen, log2n, scale, count):
    """(u_t, x_t) for t = 1..count, as the core shows them on iter_u and iter_x."""
    core = ScalarCore(ch, frozen, log2n, scale)
    return [core.step() for _ in range(int(count))]


# ---------------------------------------------------------------------------
# Per-iteration checks
# ---------------------------------------------------------------------------
def _transform_list(u):
    x = list(u)
    N = len(x)
    h = 1
    while h < N:
        for i in range(N):
            if not i & h:
                x[i] ^= x[i + h]
        h <<= 1
    return x


def _targets(tables, rntis):
    """Parity differences p XOR decided that pass, one per RNTI (bit 0 for PBCH)."""
    if tables.job_type == JOB_DCI:
        if not 1 <= len(rntis) <= 4:
            raise ValueError("a DCI job needs 1 to 4 RNTIs")
        return [rnti_parity_mask(r) for r in rntis]
    return [0]


def zero_word(info_bits, tables):
    """A PBCH word of K zero bits, whose CRC passes on any input and never counts."""
    return tables.job_type != JOB_DCI and not any(info_bits)


def crc_test(info_bits, tables, targets):
    """Bit r set when RNTI r passes; info_bits in info-table order."""
    if zero_word(info_bits, tables):
        return 0
    parity = int(tables.constant)
    decided = 0
    for j, bit in enumerate(info_bits):
        if not bit:
            continue
        if tables.is_crc[j]:
            decided |= 1 << int(tables.index[j])
        else:
            parity ^= int(tables.column[j])
    difference = parity ^ decided
    return sum(1 << r for r, target in enumerate(targets) if difference == target)


def final_check(payload, decided_parity, tables, rnti):
    """CRC unit recheck: CRC24C of the payload against the decided parity bits."""
    if tables.job_type == JOB_DCI:
        expected = crc.dci_parity(payload, rnti)
    else:
        expected = crc.crc_bits(payload, crc.DCI_CRC)
    return bool(np.array_equal(expected.astype(np.int64), decided_parity))


def extract_payload(info_bits, tables):
    payload = np.zeros(tables.A, dtype=np.uint8)
    decided = np.zeros(PARITY_BITS, dtype=np.int64)
    for j, bit in enumerate(info_bits):
        if tables.is_crc[j]:
            decided[int(tables.index[j])] = bit
        else:
            payload[int(tables.index[j])] = bit
    return payload, decided


def qualified(g_pass, unchanged):
    """A CRC pass counts only for a word that passed a test independent of the CRC."""
    return g_pass | unchanged


# ---------------------------------------------------------------------------
# Termination counters
# ---------------------------------------------------------------------------
class Termination:
    """Stable, oscillation and no-progress counts of section 7.5."""

    def __init__(self, settings):
        self.settings = settings
        self.stable = 0
        self.oscillation = 0
        self.noprog = 0
        self.min_flips = None

    def update(self, t, flips, repeats):
        self.stable = self.stable + 1 if flips == 0 else 0
        self.oscillation = self.oscillation + 1 if (t >= 3 and flips > 0 and repeats) else 0
        if t == 1 or flips < self.min_flips:
            self.noprog = 0
        else:
            self.noprog += 1
        self.min_flips = flips if self.min_flips is None else min(self.min_flips, flips)

    def decide(self, t, g_pass, crc_pass, flips):
        """Class at iteration t, or None to go on."""
        s = self.settings
        crc_pass = crc_pass and qualified(g_pass, t > 1 and flips == 0)
        if s.term == TERM_CRC:
            resolved = crc_pass
        else:
            resolved = g_pass and crc_pass
        if resolved:
            return CLASS_RESOLVED
        if (s.term == TERM_G and g_pass) or (s.stable and self.stable >= s.stable):
            return CLASS_CONVERGED
        if s.osc and self.oscillation >= s.osc:
            return CLASS_OSCILLATION
        if t >= s.iter_cap or (s.noprog and self.noprog >= s.noprog):
            return CLASS_UNCONVERGED
        return None


# ---------------------------------------------------------------------------
# Scalar decode
# ---------------------------------------------------------------------------
@dataclass
class BpIteration:
    t: int
    u: list
    x: list
    flips: int
    g_pass: bool
    crc_pass: int     # bit r set when RNTI r passes, bit 0 for PBCH
    attempt: int = 0


@dataclass
class BpAttempt:
    attempt: int
    cls: int
    iters: int
    min_flips: int


@dataclass
class BpResult:
    cls: int
    iters: int
    found: bool
    rnti_idx: int
    payload: np.ndarray
    internal_error: bool = False
    trace: list = field(default_factory=list)
    extra: int = 0
    attempts: list = field(default_factory=list)

    @property
    def status(self):
        return ST_OK if self.found else ST_NOT_FOUND

    @property
    def class_name(self):
        return CLASS_NAMES[self.cls]

    @property
    def total_iters(self):
        """Iterations of every attempt that ran."""
        return sum(attempt.iters for attempt in self.attempts)


def _validate(settings):
    if settings.term not in (TERM_G, TERM_CRC, TERM_BOTH):
        raise ValueError(f"TERM {settings.term} is reserved")
    if not 1 <= settings.iter_cap <= ITER_MAX:
        raise ValueError(f"BP_ITER {settings.iter_cap} outside 1..{ITER_MAX}")
    for name in ("stable", "osc", "noprog"):
        if not 0 <= getattr(settings, name) <= THRESHOLD_MAX:
            raise ValueError(f"{name} threshold outside 0..{THRESHOLD_MAX}")
    limits = (("bp_list", LIST_MAX), ("amp", AMP_MAX), ("seed", SEED_MAX),
              ("gate_flips", FLIPS_MAX), ("gate_conv", 1), ("gate_osc", 1))
    for name, limit in limits:
        if not 0 <= getattr(settings, name) <= limit:
            raise ValueError(f"{name} {getattr(settings, name)} outside 0..{limit}")


def _single_pass(ch, tables, targets, settings, attempt):
    """One attempt on shifted channel LLRs: (class, t, bits, crc_pass, min_flips, trace)."""
    K = tables.K
    info = [int(p) for p in tables.info_positions]
    core = ScalarCore(ch, tables.frozen, tables.n_log, settings.scale)
    rules = Termination(settings)
    history = []
    trace = []
    t = 0
    while True:
        t += 1
        u, x = core.step()
        bits = [u[p] for p in info]
        flips = K if t == 1 else sum(a != b for a, b in zip(bits, history[-1]))
        repeats = t >= 3 and bits == history[-2]
        history.append(bits)
        g_pass = _transform_list(u) == x
        crc_pass = crc_test(bits, tables, targets)
        trace.append(BpIteration(t, u, x, flips, g_pass, crc_pass, attempt))
        rules.update(t, flips, repeats)
        cls = rules.decide(t, g_pass, crc_pass != 0, flips)
        if cls is not None:
            return cls, t, bits, crc_pass, rules.min_flips, trace


def bp_decode(llr6, tables, rntis=(), settings=None, start_attempt=0, **overrides):
    """BP pass of one job from its store slot (N channel LLRs, -31..31).

    ``tables`` is a ``codecon.CodeTables`` (N, K, E and the job type),
    ``rntis`` the job's RNTIs (ignored for PBCH), and the settings come from a
    ``BpSettings`` or keywords (term, iter_cap, scale, shift, stable, osc,
    noprog, and bp_list, amp, seed, gate_flips, gate_conv, gate_osc of the
    list mode). ``start_attempt`` is the attempt that a retry after a store
    error on its reload resumes at; it runs without the gate.
    """
    settings = replace(settings or BpSettings(), **overrides)
    _validate(settings)
    if not 0 <= start_attempt <= settings.bp_list:
        raise ValueError(f"start attempt {start_attempt} outside 0..{settings.bp_list}")
    targets = _targets(tables, list(rntis))
    miss_payload = np.zeros(tables.A, dtype=np.uint8)
    llr6 = np.asarray(llr6, dtype=np.int64)
    if len(llr6) != tables.N:
        raise ValueError("llr6 must hold N LLRs")

    trace = []
    attempts = []
    internal = False
    attempt = start_attempt
    while True:
        ch = bp_shift(attempt_input(llr6, tables, settings, attempt), settings.shift)
        if attempt == 0 and not ch.any():
            return BpResult(CLASS_NOT_RUN, 0, False, 0, miss_payload)

        cls, t, bits, crc_pass, min_flips, steps = _single_pass(ch, tables, targets, settings,
                                                               attempt)
        trace += steps
        if cls == CLASS_RESOLVED:
            rnti_idx = (crc_pass & -crc_pass).bit_length() - 1
            payload, decided = extract_payload(bits, tables)
            rnti = rntis[rnti_idx] if tables.job_type == JOB_DCI else 0
            if final_check(payload, decided, tables, rnti):
                attempts.append(BpAttempt(attempt, cls, t, min_flips))
                return BpResult(CLASS_RESOLVED, t, True, rnti_idx, payload,
                                internal_error=internal, trace=trace, extra=attempt,
                                attempts=attempts)
            # a recheck mismatch ends the attempt as a converged miss
            cls = CLASS_CONVERGED
            internal = True
        attempts.append(BpAttempt(attempt, cls, t, min_flips))
        if attempt >= settings.bp_list or not gate_allows(settings, cls, min_flips):
            return BpResult(cls, t, False, 0, miss_payload, internal_error=internal,
                            trace=trace, extra=attempt, attempts=attempts)
        attempt += 1


# ---------------------------------------------------------------------------
# Batch core and decode
# ---------------------------------------------------------------------------
class BatchCore:
    """The scalar core's rules on arrays of shape (jobs, N)."""

    def __init__(self, ch, frozen, log2n, scale):
        self.n = int(log2n)
        self.N = 1 << self.n
        self.scale = int(scale)
        ch = np.asarray(ch, dtype=np.int16)
        if ch.ndim != 2 or ch.shape[1] != self.N:
            raise ValueError("ch must have shape (jobs, N)")
        if not 1 <= self.scale <= SCALE_ONE:
            raise ValueError(f"BP_SCALE {scale} outside 1..{SCALE_ONE}")
        self.frozen = np.asarray(frozen, dtype=bool)
        shape = (self.n + 2, ch.shape[0], self.N)
        self.left = np.zeros(shape, dtype=np.int16)
        self.right = np.zeros(shape, dtype=np.int16)
        self.left[self.n + 1] = ch
        self.right[1] = np.where(self.frozen, FROZEN_PRIOR, 0)[None, :]

    @property
    def B(self):
        return self.left.shape[1]

    def keep(self, rows):
        """Drop the jobs not selected by the boolean mask rows."""
        self.left = np.ascontiguousarray(self.left[:, rows])
        self.right = np.ascontiguousarray(self.right[:, rows])

    def _view(self, bank, stage):
        h = 1 << (stage - 1)
        view = bank.reshape(self.B, self.N // (2 * h), 2, h)
        return view[:, :, 0, :], view[:, :, 1, :]

    def step(self):
        c = self.scale
        for s in range(self.n, 0, -1):
            out_i, out_j = self._view(self.left[s], s)
            up_i, up_j = self._view(self.left[s + 1], s)
            pr_i, pr_j = self._view(self.right[s], s)
            new_i = _sat_array(_check_array(up_i, up_j + pr_j, c))
            new_j = _sat_array(_check_array(pr_i, up_i, c) + up_j)
            out_i[...] = new_i
            out_j[...] = new_j

        for s in range(1, self.n + 1):
            out_i, out_j = self._view(self.right[s + 1], s)
            up_i, up_j = self._view(self.left[s + 1], s)
            pr_i, pr_j = self._view(self.right[s], s)
            new_i = _sat_array(_check_array(pr_i, up_j + pr_j, c))
            new_j = _sat_array(_check_array(pr_i, up_i, c) + pr_j)
            out_i[...] = new_i
            out_j[...] = new_j

        u = ((self.left[1] < 0) & ~self.frozen[None, :]).astype(np.uint8)
        x = ((self.left[self.n + 1].astype(np.int32) + self.right[self.n + 1]) < 0)
        return u, x.astype(np.uint8)


def bp_core_batch(ch, frozen, log2n, scale, count):
    """Arrays u, x of shape (count, jobs, N)."""
    core = BatchCore(ch, frozen, log2n, scale)
    steps = [core.step() for _ in range(int(count))]
    return np.stack([s[0] for s in steps]), np.stack([s[1] for s in steps])


@dataclass
class BpBatchResult:
    cls: np.ndarray
    iters: np.ndarray
    found: np.ndarray
    rnti_idx: np.ndarray
    payload: np.ndarray
    internal_error: np.ndarray
    extra: np.ndarray = None
    min_flips: np.ndarray = None
    total_iters: np.ndarray = None
    # per attempt that ran on any job: (attempt, jobs, cls, iters, min_flips)
    attempts: list = field(default_factory=list)


def _column_matrix(tables):
    """(K, 24) 0/1 matrix: payload entries give their column, parity entries 1 at t."""
    matrix = np.zeros((tables.K, PARITY_BITS), dtype=np.int32)
    bit = np.arange(PARITY_BITS)
    for j in range(tables.K):
        if tables.is_crc[j]:
            matrix[j, int(tables.index[j])] = 1
        else:
            matrix[j] = (int(tables.column[j]) >> bit) & 1
    return matrix


def _batch_pass(ch, tables, targets, rntis, settings, zero_rule):
    """One attempt on shifted LLRs (jobs, N): class, iterations, smallest flip
    count, rechecked result and final info bits of every job."""
    K = tables.K
    info = np.asarray(tables.info_positions)
    B = ch.shape[0]
    cls = np.zeros(B, dtype=np.int64)
    iters = np.zeros(B, dtype=np.int64)
    lowest_pass = np.zeros(B, dtype=np.int64)
    final_flips = np.zeros(B, dtype=np.int64)
    final_bits = np.zeros((B, K), dtype=np.uint8)

    matrix = _column_matrix(tables)
    weights = np.int64(1) << np.arange(PARITY_BITS, dtype=np.int64)
    constant = np.int64(tables.constant)

    # jobs still running, as indices into the batch
    rows = np.flatnonzero(ch.any(axis=1)) if zero_rule else np.arange(B)
    core = BatchCore(ch[rows], tables.frozen, tables.n_log, settings.scale)
    stable = np.zeros(len(rows), dtype=np.int64)
    oscillation = np.zeros(len(rows), dtype=np.int64)
    noprog = np.zeros(len(rows), dtype=np.int64)
    min_flips = np.zeros(len(rows), dtype=np.int64)
    previous = [None, None]

    for t in range(1, settings.iter_cap + 1):
        if len(rows) == 0:
            break
        u, x = core.step()
        bits = u[:, info]
        if t == 1:
            flips = np.full(len(rows), K, dtype=np.int64)
        else:
            flips = (bits != previous[-1]).sum(axis=1)
        if t >= 3:
            repeats = (bits == previous[-2]).all(axis=1)
        else:
            repeats = np.zeros(len(rows), dtype=bool)
        previous = [previous[-1], bits]

        g_pass = (polar_transform(u) == x).all(axis=1)
        combined = ((bits.astype(np.int32) @ matrix) & 1).astype(np.int64)
        difference = constant ^ (combined @ weights)
        passes = difference[:, None] == targets[None, :]
        if tables.job_type != JOB_DCI:
            passes &= bits.any(axis=1)[:, None]
        crc_pass = passes.any(axis=1)
        lowest = np.argmax(passes, axis=1)

        stable = np.where(flips == 0, stable + 1, 0)
        oscillation = np.where(repeats & (flips > 0), oscillation + 1, 0)
        if t == 1:
            noprog = np.zeros(len(rows), dtype=np.int64)
            min_flips = flips.copy()
        else:
            noprog = np.where(flips < min_flips, 0, noprog + 1)
            min_flips = np.minimum(min_flips, flips)

        crc_pass = crc_pass & qualified(g_pass, (t > 1) & (flips == 0))
        resolved = crc_pass if settings.term == TERM_CRC else (g_pass & crc_pass)
        converged = ~resolved & (
            ((settings.term == TERM_G) & g_pass)
            | ((settings.stable > 0) & (stable >= settings.stable)))
        oscillating = ~resolved & ~converged & (settings.osc > 0) & (oscillation >= settings.osc)
        stuck = ((t >= settings.iter_cap)
                 | ((settings.noprog > 0) & (noprog >= settings.noprog)))
        unconverged = ~resolved & ~converged & ~oscillating & stuck
        decided = np.select([resolved, converged, oscillating, unconverged],
                            [CLASS_RESOLVED, CLASS_CONVERGED, CLASS_OSCILLATION,
                             CLASS_UNCONVERGED], 0)
        ending = decided > 0
        if not ending.any():
            continue
        done = rows[ending]
        cls[done] = decided[ending]
        iters[done] = t
        lowest_pass[done] = lowest[ending]
        final_flips[done] = min_flips[ending]
        final_bits[done] = bits[ending]

        going = ~ending
        rows = rows[going]
        core.keep(going)
        stable, oscillation = stable[going], oscillation[going]
        noprog, min_flips = noprog[going], min_flips[going]
        previous = [p if p is None else p[going] for p in previous]

    found = cls == CLASS_RESOLVED
    payload = np.zeros((B, tables.A), dtype=np.uint8)
    payload_entries = np.flatnonzero(~tables.is_crc)
    payload[:, tables.index[payload_entries]] = final_bits[:, payload_entries]
    decided = np.zeros((B, PARITY_BITS), dtype=np.int64)
    parity_entries = np.flatnonzero(tables.is_crc)
    decided[:, tables.index[parity_entries]] = final_bits[:, parity_entries]

    rnti_idx = np.where(found, lowest_pass, 0)
    if tables.job_type == JOB_DCI:
        rnti = np.asarray(rntis, dtype=np.int64)[rnti_idx]
        expected = crc.dci_parity(payload, rnti)
    else:
        expected = crc.crc_bits(payload, crc.DCI_CRC)
    recheck = (expected.astype(np.int64) == decided).all(axis=1)
    internal = found & ~recheck
    cls = np.where(internal, CLASS_CONVERGED, cls)
    found &= recheck
    payload[~found] = 0
    return BpBatchResult(cls=cls, iters=iters, found=found,
                         rnti_idx=np.where(found, rnti_idx, 0), payload=payload,
                         internal_error=internal, min_flips=final_flips)


def bp_decode_batch(llr6, tables, rntis=(), settings=None, start_attempt=0, **overrides):
    """BP pass of many jobs of one code; llr6 has shape (jobs, N). No trace.

    The list mode runs every attempt on the jobs whose previous attempt missed
    and passed the gate. ``extra``, ``total_iters`` and ``attempts`` give the
    attempts that ran; the other fields describe each job's last attempt.
    """
    settings = replace(settings or BpSettings(), **overrides)
    _validate(settings)
    if not 0 <= start_attempt <= settings.bp_list:
        raise ValueError(f"start attempt {start_attempt} outside 0..{settings.bp_list}")
    targets = np.array(_targets(tables, list(rntis)), dtype=np.int64)
    llr6 = np.asarray(llr6, dtype=np.int64)
    B = llr6.shape[0]

    ch = bp_shift(attempt_input(llr6, tables, settings, start_attempt), settings.shift)
    result = _batch_pass(ch, tables, targets, rntis, settings, zero_rule=start_attempt == 0)
    result.extra = np.full(B, start_attempt, dtype=np.int64)
    result.total_iters = result.iters.copy()
    everyone = np.arange(B)
    result.attempts = [(start_attempt, everyone, result.cls.copy(), result.iters.copy(),
                        result.min_flips.copy())]

    going = everyone[gate_mask(settings, result.cls, result.min_flips)]
    for attempt in range(start_attempt + 1, settings.bp_list + 1):
        if len(going) == 0:
            break
        ch = bp_shift(attempt_input(llr6[going], tables, settings, attempt), settings.shift)
        step = _batch_pass(ch, tables, targets, rntis, settings, zero_rule=False)
        result.attempts.append((attempt, going, step.cls, step.iters, step.min_flips))
        result.extra[going] = attempt
        result.total_iters[going] += step.iters
        result.internal_error[going] |= step.internal_error
        for name in ("cls", "iters", "found", "rnti_idx", "payload", "min_flips"):
            getattr(result, name)[going] = getattr(step, name)
        going = going[gate_mask(settings, step.cls, step.min_flips)]
    return result
