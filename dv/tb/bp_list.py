# ---------------------------------------------------------------------------
# bp_list.py : BP list mode reference and input search
# ---------------------------------------------------------------------------
"""The attempt loop of the BP list mode, written from the interface
specification apart from the model's own, on the model's single BP pass.

The tests use it to search for inputs and to check the model's prediction of
each job they built on purpose, so a disagreement between the two is seen
before the block is compared with either.
"""

from dataclasses import dataclass, field, replace

import numpy as np

from tmg_model import bp, codecon, ratercv
from tmg_model.construct import PUNCTURING, REPETITION, rate_matching_mode, subblock_indices
from tmg_model.ratematch import buffer_positions
from tmg_model.layout import TYPE_DCI
from tmg_model.tables import SUBBLOCK_PATTERN

from .defs import D

CHANNEL_MAX = 31
ATTEMPTS_MAX = 3
FLIPS_MAX = (1 << D.BP_FLIPS_W) - 1
AMP_MAX = (1 << D.BP_AMP_W) - 1
SEED_MASK = (1 << D.BP_SEED_W) - 1
WORD = 0xFFFF

MISS_CLASSES = (bp.CLASS_CONVERGED, bp.CLASS_OSCILLATION, bp.CLASS_UNCONVERGED)


@dataclass(frozen=True)
class ListSettings:
    """BP_AMP, BP_SEED and BP_GATE."""

    amp: int = D.BP_AMP_RESET
    seed: int = D.BP_SEED_RESET
    flips: int = D.BP_GATE_FLIPS_RESET
    conv: int = D.BP_GATE_CONV_RESET
    osc: int = D.BP_GATE_OSC_RESET

    @property
    def gate_word(self):
        return ((self.flips & FLIPS_MAX) << D.BP_GATE_FLIPS_LSB
                | (self.conv & 1) << D.BP_GATE_CONV_BIT | (self.osc & 1) << D.BP_GATE_OSC_BIT)


RESET = ListSettings()
OPEN_GATE = ListSettings(flips=FLIPS_MAX, conv=1, osc=1)


# ===========================================================================
# Generator and fixed positions
# ===========================================================================
def _rotl(value, shift):
    return ((value << shift) | (value >> (16 - shift))) & WORD


def perturbation(seed, attempt, N, amp):
    """d(S, a, i) for i = 0 to N - 1."""
    values = np.zeros(N, dtype=np.int64)
    for i in range(N):
        v = (((attempt & 3) << 9) | (i & 0x1FF)) ^ (seed & WORD)
        for shift, constant in ((D.BP_HASH_ROT1, D.BP_HASH_C1), (D.BP_HASH_ROT2, D.BP_HASH_C2),
                                (D.BP_HASH_ROT3, D.BP_HASH_C3)):
            v = ((v + _rotl(v, shift)) & WORD) ^ constant
        u1 = (v & 0xF) ^ ((v >> 8) & 0xF)
        u2 = ((v >> 4) & 0xF) ^ ((v >> 12) & 0xF)
        t = u1 + u2 - 15
        magnitude = (abs(t) * amp + 8) >> 4
        values[i] = -magnitude if t < 0 else magnitude
    return values


def fixed_positions(K, E, N):
    """Punctured and shortened codeword positions, from the sub-block pattern."""
    fixed = np.zeros(N, dtype=bool)
    if E >= N:
        return fixed
    block = N // 32
    index_of = {int(b): p for p, b in enumerate(SUBBLOCK_PATTERN)}
    puncturing = 16 * K <= 7 * E
    for i in range(N):
        j = index_of[i // block] * block + i % block
        fixed[i] = j < N - E if puncturing else j >= E
    return fixed


def perturbed(llr6, seed, attempt, amp, fixed):
    values = np.asarray(llr6, dtype=np.int64)
    moved = np.clip(values + perturbation(seed, attempt, values.size, amp),
                    -CHANNEL_MAX, CHANNEL_MAX)
    return np.where(fixed, values, moved)


# ===========================================================================
# Attempts
# ===========================================================================
def _pass(ch, tables, rntis, settings):
    """One BP pass on shifted channel values, without the all-zero rule."""
    targets = bp._targets(tables, list(rntis))
    info = [int(p) for p in tables.info_positions]
    core = bp.ScalarCore(ch, tables.frozen, tables.n_log, settings.scale)
    rules = bp.Termination(settings)
    history, trace = [], []
    t = 0
    while True:
        t += 1
        u, x = core.step()
        bits = [u[p] for p in info]
        flips = tables.K if t == 1 else sum(a != b for a, b in zip(bits, history[-1]))
        repeats = t >= 3 and bits == history[-2]
        history.append(bits)
        g_pass = bp._transform_list(u) == x
        crc_pass = bp.crc_test(bits, tables, targets)
        if tables.job_type != codecon.JOB_DCI and not any(bits):
            crc_pass = 0
        trace.append(bp.BpIteration(t, u, x, flips, g_pass, crc_pass))
        rules.update(t, flips, repeats)
        cls = rules.decide(t, g_pass, crc_pass != 0, flips)
        if cls is not None:
            break
    miss = np.zeros(tables.A, dtype=np.uint8)
    if cls != bp.CLASS_RESOLVED:
        return bp.BpResult(cls, t, False, 0, miss, trace=trace)
    rnti_idx = (crc_pass & -crc_pass).bit_length() - 1
    payload, decided = bp.extract_payload(bits, tables)
    rnti = rntis[rnti_idx] if tables.job_type == codecon.JOB_DCI else 0
    if not bp.final_check(payload, decided, tables, rnti):
        return bp.BpResult(bp.CLASS_CONVERGED, t, False, 0, miss, internal_error=True,
                           trace=trace)
    return bp.BpResult(bp.CLASS_RESOLVED, t, True, rnti_idx, payload, trace=trace)


def smallest_flips(result):
    return min(step.flips for step in result.trace) if result.trace else None


def gate_allows(result, gate):
    """True when the gate lets an attempt follow this missed one."""
    if result.cls == bp.CLASS_CONVERGED:
        return bool(gate.conv)
    if result.cls == bp.CLASS_OSCILLATION:
        return bool(gate.osc)
    if result.cls == bp.CLASS_UNCONVERGED:
        return smallest_flips(result) <= gate.flips
    return False


@dataclass
class ListOutcome:
    attempts: list = field(default_factory=list)
    # (class, allowed) of every miss that had an attempt left
    gate: list = field(default_factory=list)

    @property
    def last(self):
        return self.attempts[-1]

    @property
    def extra(self):
        return len(self.attempts) - 1

    @property
    def found(self):
        return self.last.found


def list_decode(llr6, tables, rntis, settings, bp_list, mode=RESET, first=0):
    """Attempts `first` to the last that runs, as the engine runs them."""
    fixed = fixed_positions(tables.K, tables.E, tables.N)
    outcome = ListOutcome()
    attempt = first
    while True:
        if attempt == 0:
            single = replace(settings, bp_list=0) if hasattr(settings, "bp_list") else settings
            result = bp.bp_decode(llr6, tables, rntis, settings=single)
        else:
            values = perturbed(llr6, mode.seed, attempt, mode.amp, fixed)
            result = _pass(bp.bp_shift(values, settings.shift), tables, rntis, settings)
        outcome.attempts.append(result)
        if result.found or result.cls not in MISS_CLASSES or attempt >= bp_list:
            return outcome
        allowed = gate_allows(result, mode)
        outcome.gate.append((result.cls, allowed))
        if not allowed:
            return outcome
        attempt += 1


# ===========================================================================
# Jobs
# ===========================================================================
def job_inputs(job):
    """(llr6, tables, rntis) of a job as rate recovery leaves them."""
    desc = job.desc
    llr6, _, _ = job.recovered()
    job_type = codecon.JOB_DCI if desc.type == TYPE_DCI else codecon.JOB_PBCH
    tables = codecon.build_tables(job_type, desc.log2n, desc.K, desc.E)
    rntis = desc.job_rntis() if desc.type == TYPE_DCI else ()
    return llr6, tables, rntis


def job_settings(job, registers):
    """BpSettings of a job from its descriptor and a BpSettings of registers."""
    desc = job.desc
    return replace(registers, term=desc.term, iter_cap=desc.bp_iter, scale=desc.bp_scale)


def job_outcome(job, registers, mode=RESET, bp_list=None, rntis=None):
    """The attempts of a job; `rntis` replaces the job's own list (a group's union)."""
    llr6, tables, own = job_inputs(job)
    rntis = own if rntis is None or job.desc.type != TYPE_DCI else rntis
    if bp_list is None:
        bp_list = job.desc.bp_list
    return list_decode(llr6, tables, rntis, job_settings(job, registers), bp_list, mode)


def bytes_for_slot(llr6, K, E, N):
    """LLR bytes of length E whose recovered slot is `llr6`; repetition and
    puncturing only, with every byte past the first pass 0."""
    mode = rate_matching_mode(K, E, N)
    if mode not in (REPETITION, PUNCTURING):
        raise ValueError("bytes_for_slot needs repetition or puncturing")
    positions = buffer_positions(K, E, N)
    codeword = subblock_indices(N)[positions[:min(E, N)]]
    data = np.zeros(E, dtype=np.int64)
    data[:min(E, N)] = np.asarray(llr6)[codeword]
    recovered, _ = ratercv.recover(data, K, N)
    if not np.array_equal(recovered, np.asarray(llr6)):
        raise AssertionError("bytes_for_slot: recovered slot differs from the one wanted")
    return data.astype(np.int8).tobytes()
