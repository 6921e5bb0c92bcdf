# ---------------------------------------------------------------------------
# far.py : false reports on DCI candidates of noise alone
# ---------------------------------------------------------------------------
"""False-report measurement of DCI blind search on the bit-exact model.

Candidates that carry no DCI are sent through the BP pass and, on a miss,
through list-8 SCL, with four RNTIs each. The run counts the reports seen
and forms an upper estimate of the false-report rate of each engine from the
CRC tests that the same decoders made. The same candidates also go through
the BP list mode (BP_LIST = 3, registers at reset) followed by SCL with
L = 4 and L = 8. With ``--quant`` rate recovery runs in the adaptive mode
on bytes of the demapper scale ``--scale``.

A design that meets its allowance still reports now and then, so the
reports seen of each engine and mode pass when they are within the 99 %
Poisson bound of the count that the allowance gives for the run's
candidates. The run fails on more reports than that and on an estimate above
its target. Run ``python3 -m tmg_model.far --help`` from dv/model.
"""

import argparse
import math
import multiprocessing
import sys
import time
from dataclasses import dataclass, replace

import numpy as np

from . import bp, bp_target, channel, crc, ratercv, scl_fixed
from .construct import polar_transform

# ---------------------------------------------------------------------------
# Settings and targets
# ---------------------------------------------------------------------------
PAYLOAD = 40
RNTIS = (0x4601, 0x1C2B, 0x8D37, 0xFFFF)
LIST_SIZE = 8
CRC_BITS = 24
CHUNK = 500

# Es/N0 in dB where list-8 SCL with dead marks reaches BLER 1e-3 with K = 64:
# the BP target's crossings at E = 216 and 864, and at E = 108 a sweep of
# 30,000 codewords a point with the BP target's code
POINTS = {108: 3.80, 216: -0.20, 864: -6.62}

# BP descriptor fields of the BP target, registers at their reset values
BP_CRC = bp.BpSettings(term=bp.TERM_CRC, iter_cap=20, scale=14)
BP_BOTH = replace(BP_CRC, term=bp.TERM_BOTH)
MODES = {"crc": BP_CRC, "both": BP_BOTH}

AWGN = "awgn"
UNIFORM = "uniform"
SOURCES = (AWGN, UNIFORM)

# The list mode with the same fields, BP_LIST = 3, and the SCL list sizes
# that take it
LIST_MODES = {name: replace(settings, bp_list=bp.LIST_MAX) for name, settings in MODES.items()}
LIST_SIZES = (4, 8)

RUNS = {"long": 20_000, "short": 500}

# Targets a candidate, in units of 2^-24: L R 2^-24 for SCL, 2^-22 for BP
SCL_TARGET = LIST_SIZE * len(RNTIS)
BP_TARGET = 4
UNIT = 2.0 ** -CRC_BITS
CONFIDENCE = 0.99


# ---------------------------------------------------------------------------
# Candidates of noise alone
# ---------------------------------------------------------------------------
def noise_candidates(source, tables, count, rng, scale=channel.LLR_SCALE, quant=0):
    """Store slots and empty flags of candidates that carry no codeword.

    AWGN is the demapper output for noise alone at the E's SCL BLER 1e-3
    point, at demapper scale ``scale``. UNIFORM draws every LLR byte
    uniformly from -128 to 127, so most of the slot sits at the 6-bit limit.
    ``quant`` is the descriptor's QUANT, with QUANT_M at reset.
    """
    if source == AWGN:
        variance = 10.0 ** (-POINTS[tables.E] / 10.0)
        received = rng.normal(0.0, np.sqrt(variance / 2.0), (count, tables.E))
        llr = channel.quantize(2.0 * np.sqrt(2.0) * received / variance, scale)
    elif source == UNIFORM:
        llr = rng.integers(-128, 128, (count, tables.E))
    else:
        raise ValueError(f"unknown source {source}")
    return ratercv.recover(llr.astype(np.int64), tables.K, tables.N, quant=quant)


# ---------------------------------------------------------------------------
# Counting helpers
# ---------------------------------------------------------------------------
def distinct_words(words, tested):
    """Distinct rows words[t, job] over the t where tested[t, job], per job.

    ``words`` has shape (iterations, jobs, K) and ``tested`` (iterations, jobs).
    """
    packed = np.packbits(np.asarray(words, dtype=np.uint8), axis=-1)
    tested = np.asarray(tested, dtype=bool)
    counts = np.zeros(packed.shape[1], dtype=np.int64)
    for job in np.flatnonzero(tested.any(axis=0)):
        rows = packed[tested[:, job], job]
        counts[job] = len({row.tobytes() for row in rows})
    return counts


def info_blocks(words, tables):
    """Info words in decoding order to blocks a_0..a_(A-1), p_0..p_23."""
    words = np.asarray(words, dtype=np.uint8)
    blocks = np.zeros(words.shape[:-1] + (tables.K,), dtype=np.uint8)
    order = np.where(tables.is_crc, tables.A + tables.index, tables.index)
    blocks[..., order] = words
    return blocks


def crc_passes(words, tables, rntis):
    """Full DCI CRC check of every info word with every RNTI, shape (..., RNTIs)."""
    blocks = info_blocks(words, tables)
    return np.stack([crc.dci_check(blocks, rnti) for rnti in rntis], axis=-1)


def popcount(values):
    values = np.asarray(values, dtype=np.int64)
    return sum((values >> bit) & 1 for bit in range(8))


def leaf_bits(tables):
    """CRC bits checked at each leaf, and those still to come from it on, by leaf start."""
    leaves = scl_fixed.plan_leaves(tables.frozen)
    entry_of = np.full(tables.N, -1, dtype=np.int64)
    entry_of[tables.info_positions] = np.arange(tables.K)
    bits = {}
    for leaf in leaves:
        entries = entry_of[leaf.start:leaf.start + leaf.size]
        bits[leaf.start] = int(tables.is_crc[entries[entries >= 0]].sum())
    remaining = {}
    total = 0
    for leaf in reversed(leaves):
        total += bits[leaf.start]
        remaining[leaf.start] = total
    return bits, remaining


# ---------------------------------------------------------------------------
# SCL with its CRC tests counted
# ---------------------------------------------------------------------------
class _CountingDecoder(scl_fixed._Decoder):
    """Batch SCL that charges every (path, RNTI) pair when it enters the list.

    For each RNTI r, the paths of the list are counted before and after
    every sort, dead ones included, because the sort takes them by metric
    alone. A rise is the number of pairs that the sort brought in; each of
    them still has to pass the CRC bits of the current and later leaves, and
    is charged 2^-b for those b bits. The job's first path brings in one pair
    per RNTI, charged for all 24 bits. Kills and sorts that drop pairs are
    not charged. The charges are kept as integers in units of 2^-24.
    """

    def __init__(self, llr6, tables, list_size, rntis):
        super().__init__(llr6, tables, list_size, rntis, keep_trace=False)
        if not self.scrambled:
            raise ValueError("the count is for DCI candidates")
        self.bits, self.remaining = leaf_bits(tables)
        self.total_bits = self.remaining[0]
        self.charge = np.full(self.B, len(self.rntis) << (CRC_BITS - self.total_bits),
                              dtype=np.int64)
        self.late_charge = np.zeros(self.B, dtype=np.int64)
        self.leaf = None
        self.last_position = int(tables.info_positions[-1])
        self.final_valid = np.zeros((self.B, self.L), dtype=bool)
        self.final_alive = np.zeros((self.B, self.L), dtype=np.int64)
        self.final_words = np.zeros((self.B, self.L, tables.K), dtype=np.uint8)
        self.final_bits = 0

    def _pairs(self):
        return np.repeat(self.valid.sum(axis=1)[:, None], len(self.rntis), axis=1)

    def _leaf(self, depth, leaf):
        self.leaf = leaf
        return super()._leaf(depth, leaf)

    def _select(self, values, depth, leaf_state, leaf, step):
        before = self._pairs()
        running = self._living().any(axis=1)
        choice = super()._select(values, depth, leaf_state, leaf, step)
        entered = np.where(running, np.maximum(self._pairs() - before, 0).sum(axis=1), 0)
        bits = self.remaining[self.leaf.start]
        self.charge += entered << (CRC_BITS - bits)
        if bits < self.total_bits:
            self.late_charge += entered << (CRC_BITS - bits)
        return choice

    def _crc(self, leaf, u):
        last = leaf.start <= self.last_position < leaf.start + leaf.size
        if last:
            self.final_valid = self.valid.copy()
            self.final_alive = self.alive.copy()
        super()._crc(leaf, u)
        if last:
            self.final_bits = self.bits[leaf.start]
            self.final_words = self.info_bits.copy()


@dataclass
class SclCounts:
    result: scl_fixed.SclBatchResult
    charge: np.ndarray        # estimate in units of 2^-24
    late_charge: np.ndarray   # part of it for pairs that entered after a CRC check
    words: np.ndarray         # distinct complete words at the final check
    tests: np.ndarray         # those words times their live RNTIs
    final_bits: int           # parity bits compared at the final check
    survivors: np.ndarray     # jobs where a tested word passes the full CRC


def scl_counts(slot, tables, rntis, list_size=LIST_SIZE):
    decoder = _CountingDecoder(slot, tables, list_size, list(rntis))
    result, _ = decoder.run()
    jobs = decoder.B
    words = np.zeros(jobs, dtype=np.int64)
    tests = np.zeros(jobs, dtype=np.int64)

    # equal words share one test, so their masks are merged; dead paths hold none
    tested = decoder.final_valid & (decoder.final_alive != 0)
    for job in np.flatnonzero(tested.any(axis=1)):
        masks = {}
        for path in np.flatnonzero(tested[job]):
            key = np.packbits(decoder.final_words[job, path]).tobytes()
            masks[key] = masks.get(key, 0) | int(decoder.final_alive[job, path])
        words[job] = len(masks)
        tests[job] = sum(int(popcount(mask)) for mask in masks.values())

    rnti_bits = (decoder.final_alive[..., None] >> np.arange(len(rntis))) & 1
    passing = crc_passes(decoder.final_words, tables, rntis) & (rnti_bits == 1)
    survivors = (passing & decoder.final_valid[..., None]).any(axis=(1, 2))
    return SclCounts(result=result, charge=decoder.charge, late_charge=decoder.late_charge,
                     words=words, tests=tests, final_bits=decoder.final_bits,
                     survivors=survivors)


# ---------------------------------------------------------------------------
# BP words whose CRC was tested
# ---------------------------------------------------------------------------
def bp_words_per_iteration(slot, tables, shift, scale, depth):
    """Info words u_t, G-matrix test and unchanged flag of t = 1..depth, shapes (t, jobs, ...)."""
    jobs = slot.shape[0]
    if depth == 0:
        return (np.zeros((0, jobs, tables.K), dtype=np.uint8),
                np.zeros((0, jobs), dtype=bool), np.zeros((0, jobs), dtype=bool))
    shifted = bp.bp_shift(slot, shift)
    u, x = bp.bp_core_batch(shifted, tables.frozen, tables.n_log, scale, depth)
    g_pass = (polar_transform(u) == x).all(axis=-1)
    words = u[..., tables.info_positions]
    unchanged = np.zeros_like(g_pass)
    unchanged[1:] = (words[1:] == words[:-1]).all(axis=-1)
    return words, g_pass, unchanged


def bp_tested(settings, iters, g_pass, unchanged):
    """Iterations whose word had its CRC tested, shape (t, jobs)."""
    depth = g_pass.shape[0]
    ran = np.arange(1, depth + 1)[:, None] <= iters[None, :]
    tested = ran & bp.qualified(g_pass, unchanged)
    if settings.term != bp.TERM_CRC:
        tested &= g_pass
    return tested


def bp_list_words(slot, tables, settings, attempts, rntis=RNTIS):
    """Distinct words whose CRC BP tested over the attempts that ran, per job,
    and the jobs where one of them passes the full CRC.

    ``attempts`` lists (attempt, rows, iterations) with rows into slot.
    """
    jobs = slot.shape[0]
    seen = [set() for _ in range(jobs)]
    passing = np.zeros(jobs, dtype=bool)
    for attempt, rows, iters in attempts:
        depth = int(iters.max(initial=0))
        if len(rows) == 0 or depth == 0:
            continue
        loaded = bp.attempt_input(slot[rows], tables, settings, attempt)
        words, g_pass, unchanged = bp_words_per_iteration(loaded, tables, settings.shift,
                                                          settings.scale, depth)
        tested = bp_tested(settings, iters, g_pass, unchanged)
        passing[rows] |= (crc_passes(words, tables, rntis) & tested[..., None]).any(axis=(0, 2))
        packed = np.packbits(words, axis=-1)
        for column, job in enumerate(rows):
            for t in np.flatnonzero(tested[:, column]):
                seen[job].add(packed[t, column].tobytes())
    return np.array([len(words) for words in seen], dtype=np.int64), passing


def measure_lists(slot, empty, tables, counts, rntis=RNTIS, list_sizes=LIST_SIZES):
    """Sums of the BP list mode of every TERM on noise-only candidates, per list size.

    ``counts`` are the single-pass counts of measure(). The list mode's first
    attempt is the single pass of the same TERM, so only the candidates that
    its gate lets through are decoded again, from attempt 1. The list mode
    hands SCL a subset of the candidates that the single pass handed to
    list-8 SCL, whose reports are taken from there; other list sizes decode
    the union of the subsets once.
    """
    outcomes = {}
    union = None
    for name, settings in LIST_MODES.items():
        decoded, first = counts[name].bp_result
        found = first.found.copy()
        iters = first.iters.copy()
        extra = np.zeros(len(decoded), dtype=np.int64)
        words = counts[name].bp_words[decoded].copy()
        passing = first.found.copy()
        rows = np.flatnonzero(bp.gate_mask(settings, first.cls, first.min_flips))
        if len(rows):
            again = slot[decoded][rows]
            later = bp.bp_decode_batch(again, tables, rntis, settings=settings,
                                       start_attempt=1)
            found[rows] = later.found
            iters[rows] += later.total_iters
            extra[rows] = later.extra
            attempts = [(0, np.arange(len(rows)), first.iters[rows])]
            attempts += [(attempt, subset, used) for attempt, subset, _, used, _ in
                         later.attempts]
            words[rows], passing[rows] = bp_list_words(again, tables, settings, attempts, rntis)
        outcomes[name] = (found, iters, extra, words, passing)
        union = ~found if union is None else union | ~found

    found_at = {}
    for list_size in list_sizes:
        if list_size == LIST_SIZE:
            continue
        scl_found = np.zeros(len(decoded), dtype=bool)
        rows = np.flatnonzero(union)
        if len(rows):
            scl_found[rows] = scl_fixed.decode_scl_batch(slot[decoded][rows], tables, list_size,
                                                         list(rntis)).found
        found_at[list_size] = scl_found

    sums = {}
    for name, (found, iters, extra, words, passing) in outcomes.items():
        decoded = counts[name].bp_result[0]
        for list_size in list_sizes:
            if list_size == LIST_SIZE:
                scl_found = counts[name].scl_found[decoded] & ~found
            else:
                scl_found = found_at[list_size] & ~found
            sums[list_name(name, list_size)] = {
                "candidates": slot.shape[0],
                "empty": int(empty.sum()),
                "bp_iters": int(iters.sum()),
                "bp_extra": int(extra.sum()),
                "bp_words": int(words.sum()),
                "bp_false": int(found.sum()),
                "scl_false": int(scl_found.sum()),
                "recount_errors": int((passing != found).sum()),
            }
    return sums


def list_name(name, list_size):
    return f"{name} list L={list_size}"


# ---------------------------------------------------------------------------
# One batch of candidates
# ---------------------------------------------------------------------------
@dataclass
class ModeCounts:
    empty: np.ndarray
    bp_iters: np.ndarray
    bp_words: np.ndarray
    scl_run: np.ndarray
    scl_charge: np.ndarray
    scl_late: np.ndarray
    scl_words: np.ndarray
    scl_tests: np.ndarray
    bp_found: np.ndarray
    scl_found: np.ndarray
    false: np.ndarray
    recount_errors: int
    # decoded candidates and their BP result, for the list mode
    bp_result: object = None


def measure(slot, empty, tables, modes=None, rntis=RNTIS, sent=None, list_size=LIST_SIZE):
    """Counts of every mode on the candidates of slot (jobs, N).

    A mode maps to its ``bp.BpSettings``, or to None for BP off. ``sent`` is
    None for candidates of noise alone, or (payload, rnti_index) arrays of the
    DCIs on the channel, and a report counts as false when it differs from them.
    Empty slots complete without a decode, as in the block.
    """
    modes = MODES if modes is None else modes
    slot = np.asarray(slot, dtype=np.int64)
    empty = np.asarray(empty, dtype=bool)
    jobs = slot.shape[0]
    decoded = np.flatnonzero(~empty)

    def spread(values, fill=0):
        full = np.full((jobs,) + values.shape[1:], fill, dtype=values.dtype)
        full[decoded] = values
        return full

    scl = scl_counts(slot[decoded], tables, rntis, list_size)
    scl_recount = int((scl.survivors != scl.result.found).sum())
    scl_found = spread(scl.result.found)
    scl_payload = spread(scl.result.payload)
    scl_rnti = spread(scl.result.rnti_index)

    # the core runs once for every mode that shares its shift and scale
    results = {name: bp.bp_decode_batch(slot[decoded], tables, rntis, settings=settings)
               for name, settings in modes.items() if settings is not None}
    cores = {}
    for name, result in results.items():
        key = (modes[name].shift, modes[name].scale)
        cores[key] = max(cores.get(key, 0), int(result.iters.max(initial=0)))
    for (shift, scale), depth in cores.items():
        cores[(shift, scale)] = bp_words_per_iteration(slot[decoded], tables, shift, scale,
                                                       depth)

    counts = {}
    for name, settings in modes.items():
        if settings is None:
            bp_found = np.zeros(jobs, dtype=bool)
            bp_iters = np.zeros(jobs, dtype=np.int64)
            bp_words = np.zeros(jobs, dtype=np.int64)
            bp_payload = np.zeros((jobs, tables.A), dtype=np.uint8)
            bp_rnti = np.zeros(jobs, dtype=np.int64)
            bp_recount = 0
        else:
            result = results[name]
            words, g_pass, unchanged = cores[(settings.shift, settings.scale)]
            tested = bp_tested(settings, result.iters, g_pass, unchanged)
            passing = (crc_passes(words, tables, rntis) & tested[..., None]).any(axis=(0, 2))
            bp_recount = int((passing != result.found).sum())
            bp_words = spread(distinct_words(words, tested))
            bp_found, bp_iters = spread(result.found), spread(result.iters)
            bp_payload, bp_rnti = spread(result.payload), spread(result.rnti_idx)

        to_scl = ~empty & ~bp_found
        found = to_scl & scl_found
        payload = np.where(bp_found[:, None], bp_payload, scl_payload)
        rnti_index = np.where(bp_found, bp_rnti, scl_rnti)
        reported = bp_found | found
        if sent is None:
            false = reported
        else:
            sent_payload, sent_rnti = sent
            right = (payload == sent_payload).all(axis=1) & (rnti_index == sent_rnti)
            false = reported & ~right

        counts[name] = ModeCounts(
            empty=empty, bp_iters=bp_iters, bp_words=bp_words, scl_run=to_scl,
            scl_charge=np.where(to_scl, spread(scl.charge), 0),
            scl_late=np.where(to_scl, spread(scl.late_charge), 0),
            scl_words=np.where(to_scl, spread(scl.words), 0),
            scl_tests=np.where(to_scl, spread(scl.tests), 0),
            bp_found=bp_found, scl_found=found, false=false,
            recount_errors=bp_recount + scl_recount)
    for name, result in results.items():
        counts[name].bp_result = (decoded, result)
    return counts, scl.final_bits


# ---------------------------------------------------------------------------
# Work items and totals
# ---------------------------------------------------------------------------
def dci_tables(E):
    return bp_target.dci_tables(E)


def run_chunk(item):
    source, E, count, seed, scale, quant = item
    tables = dci_tables(E)
    rng = np.random.default_rng(seed)
    slot, empty = noise_candidates(source, tables, count, rng, scale, quant)
    counts, final_bits = measure(slot, empty, tables)
    sums = {}
    for name, mode in counts.items():
        sums[name] = {
            "candidates": count,
            "empty": int(mode.empty.sum()),
            "bp_iters": int(mode.bp_iters.sum()),
            "bp_words": int(mode.bp_words.sum()),
            "scl_runs": int(mode.scl_run.sum()),
            "scl_charge": int(mode.scl_charge.sum()),
            "scl_late": int(mode.scl_late.sum()),
            "scl_words": int(mode.scl_words.sum()),
            "scl_tests": int(mode.scl_tests.sum()),
            "scl_tests_squared": int((mode.scl_tests ** 2).sum()),
            "bp_false": int((mode.false & mode.bp_found).sum()),
            "scl_false": int((mode.false & mode.scl_found).sum()),
            "recount_errors": mode.recount_errors,
        }
    sums.update(measure_lists(slot, empty, tables, counts))
    return source, E, final_bits, sums


def work_items(total, seed, es_list=None, scale=channel.LLR_SCALE, quant=0):
    items = []
    for source_index, source in enumerate(SOURCES):
        for E in sorted(POINTS if es_list is None else es_list):
            for index, start in enumerate(range(0, total, CHUNK)):
                sequence = np.random.SeedSequence([seed, E, source_index, index])
                items.append((source, E, min(CHUNK, total - start),
                              int(sequence.generate_state(1)[0]), scale, quant))
    return items


def accumulate(results):
    totals = {}
    final_bits = {}
    for source, E, bits, sums in results:
        final_bits[E] = bits
        for name, values in sums.items():
            slot = totals.setdefault((source, E, name), {})
            for key, value in values.items():
                slot[key] = slot.get(key, 0) + value
    return totals, final_bits


# ---------------------------------------------------------------------------
# Report
# ---------------------------------------------------------------------------
def figures(entry, final_bits):
    """Means and estimates a candidate."""
    count = entry["candidates"]
    rntis = len(RNTIS)
    return {
        "bp_iters": entry["bp_iters"] / count,
        "bp_words": entry["bp_words"] / count,
        "bp_estimate": entry["bp_words"] * rntis * UNIT / count,
        "scl_estimate": entry["scl_charge"] * UNIT / count,
        "scl_late": entry["scl_late"] * UNIT / count,
        "scl_tests": entry["scl_tests"] / count,
        "scl_final": entry["scl_tests"] * 2.0 ** -final_bits / count,
        "false": entry["bp_false"] + entry["scl_false"],
    }


def final_check_low(entry, final_bits, sigmas=3.0):
    """Lower bound of the final-check figure, mean minus three standard errors."""
    count = entry["candidates"]
    mean = entry["scl_tests"] / count
    variance = max(entry["scl_tests_squared"] / count - mean * mean, 0.0)
    return (mean - sigmas * np.sqrt(variance / count)) * 2.0 ** -final_bits


def verdict(totals, final_bits):
    """(passed, reasons): more reports of an engine and mode than the Poisson
    bound of its allowance, an estimate above its target or a recount error
    fails the run. Targets are compared as integers in units of 2^-24. The
    final-check figure also fails the run when it lies above the SCL target by
    more than three standard errors, because the estimate assumes that every
    CRC bit passes with probability one half."""
    reasons = []
    for (source, E, name), entry in sorted(totals.items()):
        if name not in MODES:
            reasons += list_verdict(source, E, name, entry)
            continue
        count = entry["candidates"]
        where = f"{source} E={E} TERM {name}"
        if count == 0:
            reasons.append(f"{where}: no candidate ran")
            continue
        if entry["scl_charge"] > SCL_TARGET * count:
            reasons.append(f"{where}: SCL estimate {entry['scl_charge'] * UNIT / count:.3e} "
                           f"above L R 2^-24 = {SCL_TARGET * UNIT:.3e}")
        if final_check_low(entry, final_bits[E]) > SCL_TARGET * UNIT:
            reasons.append(f"{where}: SCL final-check figure "
                           f"{entry['scl_tests'] * 2.0 ** -final_bits[E] / count:.3e} lies "
                           f"above L R 2^-24 by more than three standard errors")
        if entry["bp_words"] * len(RNTIS) > BP_TARGET * count:
            reasons.append(f"{where}: BP estimate "
                           f"{entry['bp_words'] * len(RNTIS) * UNIT / count:.3e} above "
                           f"2^-22 = {BP_TARGET * UNIT:.3e}")
        if entry["recount_errors"]:
            reasons.append(f"{where}: {entry['recount_errors']} candidates where the CRC "
                           f"recount of the tested words disagrees with the model")
    for name, engine, count, seen, expected, bound in judgements(totals):
        if seen > bound:
            reasons.append(f"TERM {name} {engine}: {seen} false reports in {count} candidates, "
                           f"above {bound}, the {100 * CONFIDENCE:g} % Poisson bound of "
                           f"{expected:.3f} expected")
    return not reasons, reasons


def poisson_bound(expected, confidence=CONFIDENCE):
    """Smallest k with P(X <= k) >= confidence for X Poisson with mean expected."""
    term = math.exp(-expected)
    total = term
    bound = 0
    while total < confidence:
        bound += 1
        term *= expected / bound
        total += term
    return bound


def allowances(name):
    """False reports allowed a candidate, by engine, in one mode."""
    if name in MODES:
        return {"SCL": SCL_TARGET * UNIT, "BP": BP_TARGET * UNIT}
    list_size = int(name.rsplit("=", 1)[1])
    return {"SCL": list_size * len(RNTIS) * UNIT, "BP": list_size * len(RNTIS) * 2.0 ** -27}


def judgements(totals):
    """(mode, engine, candidates, reports seen, expected count, bound) over the run."""
    present = {name for _, _, name in totals}
    names = [name for name in MODES if name in present] + sorted(present - set(MODES))
    rows = []
    for name in names:
        entries = [entry for (_, _, mode), entry in totals.items() if mode == name]
        count = sum(entry["candidates"] for entry in entries)
        for engine, allowance in allowances(name).items():
            seen = sum(entry[f"{engine.lower()}_false"] for entry in entries)
            expected = allowance * count
            rows.append((name, engine, count, seen, expected, poisson_bound(expected)))
    return rows


def judgement_lines(totals):
    lines = [f"Reports seen against the {100 * CONFIDENCE:g} % Poisson bound of the count that "
             f"the allowance gives for the run's candidates:",
             f"{'TERM':<16}{'engine':>7}{'allowance':>11}{'cand':>8}{'seen':>6}"
             f"{'expected':>10}{'bound':>7}"]
    for name, engine, count, seen, expected, bound in judgements(totals):
        allowance = allowances(name)[engine]
        lines.append(f"{name:<16}{engine:>7}{allowance:>11.2e}{count:>8d}{seen:>6d}"
                     f"{expected:>10.4f}{bound:>7d}{'' if seen <= bound else '  FAIL'}")
    return lines


def list_verdict(source, E, name, entry):
    """Reasons to fail one list-mode point: BP above L R 2^-27, a recount error."""
    reasons = []
    count = entry["candidates"]
    list_size = int(name.rsplit("=", 1)[1])
    where = f"{source} E={E} TERM {name}"
    if count == 0:
        return [f"{where}: no candidate ran"]
    # words R 2^-24 <= L R 2^-27, compared as integers
    if entry["bp_words"] * 8 > list_size * count:
        reasons.append(f"{where}: BP estimate {entry['bp_words'] * len(RNTIS) * UNIT / count:.3e}"
                       f" above L R 2^-27 = {list_size * len(RNTIS) * 2.0 ** -27:.3e}")
    if entry["recount_errors"]:
        reasons.append(f"{where}: {entry['recount_errors']} candidates where the CRC recount "
                       "of the tested words disagrees with the model")
    return reasons


def list_report_lines(totals):
    head = (f"{'source':<8}{'E':>5}{'Es/N0':>7}{'cand':>7}{'empty':>6}  {'TERM':<5}{'L':>3}"
            f"{'BP it':>7}{'extra':>7}{'BP words':>9}{'BP est':>10}{'target':>10}"
            f"{'BP rep':>7}{'SCL rep':>8}")
    lines = [head]
    for source in SOURCES:
        for E in sorted(POINTS):
            for name in LIST_MODES:
                for list_size in LIST_SIZES:
                    entry = totals.get((source, E, list_name(name, list_size)))
                    if entry is None:
                        continue
                    count = entry["candidates"]
                    decoded = max(count - entry["empty"], 1)
                    level = f"{POINTS[E]:+.2f}" if source == AWGN else "-"
                    lines.append(
                        f"{source:<8}{E:>5}{level:>7}{count:>7}{entry['empty']:>6}  "
                        f"{name:<5}{list_size:>3}{entry['bp_iters'] / decoded:>7.2f}"
                        f"{entry['bp_extra'] / decoded:>7.3f}{entry['bp_words'] / count:>9.4f}"
                        f"{entry['bp_words'] * len(RNTIS) * UNIT / count:>10.2e}"
                        f"{list_size * len(RNTIS) * 2.0 ** -27:>10.2e}"
                        f"{entry['bp_false']:>7d}{entry['scl_false']:>8d}")
    return lines


def report_lines(totals, final_bits):
    head = (f"{'source':<8}{'E':>5}{'Es/N0':>7}{'cand':>7}{'empty':>6}  {'TERM':<5}"
            f"{'BP it':>6}{'BP words':>9}{'BP est':>10}{'SCL est':>10}{'after CRC':>10}"
            f"{'SCL tests':>10}{'SCL final':>10}{'false':>6}")
    lines = [head]
    for source in SOURCES:
        for E in sorted(POINTS):
            for name in MODES:
                entry = totals.get((source, E, name))
                if entry is None:
                    continue
                f = figures(entry, final_bits[E])
                level = f"{POINTS[E]:+.2f}" if source == AWGN else "-"
                lines.append(
                    f"{source:<8}{E:>5}{level:>7}{entry['candidates']:>7}{entry['empty']:>6}  "
                    f"{name:<5}{f['bp_iters']:>6.2f}{f['bp_words']:>9.4f}"
                    f"{f['bp_estimate']:>10.2e}{f['scl_estimate']:>10.3e}{f['scl_late']:>10.2e}"
                    f"{f['scl_tests']:>10.4f}{f['scl_final']:>10.2e}{f['false']:>6d}")
    return lines


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("--short", action="store_true", help="fewer candidates, for CI")
    parser.add_argument("--candidates", type=int, default=None,
                        help="candidates per source and E (default 20,000, short 500)")
    parser.add_argument("--e", type=int, nargs="+", default=sorted(POINTS),
                        choices=sorted(POINTS))
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--seed", type=int, default=3)
    parser.add_argument("--quant", action="store_true",
                        help="adaptive mode (QUANT 1, QUANT_M at reset)")
    parser.add_argument("--scale", type=float, default=channel.LLR_SCALE,
                        help="demapper bytes a nat of the AWGN candidates")
    args = parser.parse_args(argv)

    total = args.candidates or RUNS["short" if args.short else "long"]
    start = time.time()
    items = work_items(total, args.seed, args.e, args.scale, int(args.quant))
    if args.jobs > 1:
        with multiprocessing.Pool(args.jobs) as pool:
            totals, final_bits = accumulate(pool.imap_unordered(run_chunk, items))
    else:
        totals, final_bits = accumulate(map(run_chunk, items))

    print(f"False reports of DCI candidates of noise alone: K={PAYLOAD + CRC_BITS} "
          f"L={LIST_SIZE}, {len(RNTIS)} RNTIs, BP_ITER {BP_CRC.iter_cap} BP_SCALE "
          f"{BP_CRC.scale}, BP_SHIFT {BP_CRC.shift} BP_STABLE {BP_CRC.stable} BP_OSC "
          f"{BP_CRC.osc} BP_NOPROG {BP_CRC.noprog}, seed {args.seed}; demapper scale "
          f"{args.scale:g}, QUANT {int(args.quant)}"
          + (f" (QUANT_M {ratercv.TARGET_RESET})" if args.quant else ""))
    print(f"Figures a candidate. BP est is the distinct words whose CRC BP tested times "
          f"R 2^-24 (target {BP_TARGET * UNIT:.3e}). SCL est charges every (path, RNTI) "
          f"pair 2^-b when it enters the list, b the CRC bits still ahead of it (target "
          f"L R 2^-24 = {SCL_TARGET * UNIT:.3e}); after CRC is the part for pairs that "
          f"entered after a CRC check. SCL tests are the (word, RNTI) pairs at the final "
          f"check, and SCL final is tests x 2^-m, m its parity bits "
          f"({', '.join(f'{final_bits[E]} at E={E}' for E in sorted(final_bits))}).")
    for line in report_lines(totals, final_bits):
        print(line)
    first = LIST_MODES[next(iter(LIST_MODES))]
    print(f"BP list mode, BP_LIST {first.bp_list}, BP_AMP {first.amp} BP_SEED {first.seed:#06x} "
          f"BP_GATE FLIPS {first.gate_flips} CONV {first.gate_conv} OSC {first.gate_osc}, on the "
          f"same candidates, then SCL with L = {' and '.join(str(L) for L in LIST_SIZES)}. BP it "
          f"counts every attempt, extra is the mean extra attempts of a decoded candidate, BP "
          f"est is the distinct words whose CRC BP tested over every attempt times R 2^-24 "
          f"(target L R 2^-27):")
    for line in list_report_lines(totals):
        print(line)
    for line in judgement_lines(totals):
        print(line)
    passed, reasons = verdict(totals, final_bits)
    for reason in reasons:
        print(f"FAIL: {reason}")
    print(f"False-report check {'passed' if passed else 'failed'} ({time.time() - start:.0f} s)")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
