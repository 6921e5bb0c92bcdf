# ---------------------------------------------------------------------------
# far.py : false reports on DCI candidates of noise alone
# ---------------------------------------------------------------------------
"""False-report measurement of DCI blind search on the bit-exact model.

Candidates that carry no DCI are sent through the BP pass and, on a miss,
through list-8 SCL, with four RNTIs each. Every candidate counts the distinct
information words whose CRC an engine tested, once per RNTI, and the run
fails when any candidate reports a DCI. Run ``python3 -m tmg_model.far
--help`` from dv/model.
"""

import argparse
import multiprocessing
import sys
import time
from dataclasses import dataclass, replace

import numpy as np

from . import bp, bp_target, crc, ratercv, scl_fixed
from .construct import polar_transform

# ---------------------------------------------------------------------------
# Settings
# ---------------------------------------------------------------------------
PAYLOAD = 40
RNTIS = (0x4601, 0x1C2B, 0x8D37, 0xFFFF)
LIST_SIZE = 8
CRC_BITS = 24
CHUNK = 1000

# Es/N0 in dB where list-8 SCL reaches BLER 1e-3 (the BP target's crossings)
POINTS = {216: -0.25, 864: -6.68}

# BP descriptor fields of the BP target, registers at their reset values
BP_CRC = bp.BpSettings(term=bp.TERM_CRC, iter_cap=20, scale=14)
BP_BOTH = replace(BP_CRC, term=bp.TERM_BOTH)
MODES = {"crc": BP_CRC, "both": BP_BOTH}

AWGN = "awgn"
UNIFORM = "uniform"
SOURCES = (AWGN, UNIFORM)

RUNS = {"long": 20_000, "short": 1_000}


# ---------------------------------------------------------------------------
# Candidates of noise alone
# ---------------------------------------------------------------------------
def noise_candidates(source, tables, count, rng):
    """Store slots of candidates that carry no codeword.

    AWGN is the demapper output for noise alone at the E's SCL BLER 1e-3
    point. UNIFORM draws every LLR byte uniformly from -128 to 127, so most
    of the slot sits at the 6-bit limit.
    """
    if source == AWGN:
        return bp_target.noise_slot(tables, tables.E, POINTS[tables.E], count, rng)
    if source == UNIFORM:
        llr = rng.integers(-128, 128, (count, tables.E))
        slot, _ = ratercv.recover(llr, tables.K, tables.N)
        return slot
    raise ValueError(f"unknown source {source}")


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


# ---------------------------------------------------------------------------
# SCL with the final check exposed
# ---------------------------------------------------------------------------
class _FinalCheckDecoder(scl_fixed._Decoder):
    """Batch SCL that keeps the complete paths met by the last CRC leaf.

    The leaf that holds the last information position is the one where every
    path meets its final parity bits. The paths live after its splits, their
    RNTI-alive masks and their complete words are kept from just before its
    check.
    """

    def __init__(self, llr6, tables, list_size, rntis):
        super().__init__(llr6, tables, list_size, rntis, keep_trace=False)
        self.last_position = int(tables.info_positions[-1])
        self.final_valid = np.zeros((self.B, self.L), dtype=bool)
        self.final_alive = np.zeros((self.B, self.L), dtype=np.int64)
        self.final_words = np.zeros((self.B, self.L, tables.K), dtype=np.uint8)
        self.final_bits = 0

    def _crc(self, leaf, u):
        if not leaf.start <= self.last_position < leaf.start + leaf.size:
            super()._crc(leaf, u)
            return
        valid = self.valid.copy()
        alive = self.alive.copy()
        super()._crc(leaf, u)
        entries = self.entry_of[leaf.start:leaf.start + leaf.size]
        entries = entries[entries >= 0]
        self.final_bits = int(self.tables.is_crc[entries].sum())
        self.final_valid = valid
        self.final_alive = alive
        self.final_words = self.info_bits.copy()


@dataclass
class SclFinal:
    result: scl_fixed.SclBatchResult
    words: np.ndarray       # distinct complete words at the final check
    tests: np.ndarray       # those words times their live RNTIs
    final_bits: int         # parity bits compared at the final check
    survivors: np.ndarray   # jobs where a tested word passes the full CRC


def scl_final(slot, tables, rntis, list_size=LIST_SIZE):
    decoder = _FinalCheckDecoder(slot, tables, list_size, list(rntis))
    result, _ = decoder.run()
    jobs = decoder.B
    words = np.zeros(jobs, dtype=np.int64)
    tests = np.zeros(jobs, dtype=np.int64)

    # duplicates would share one test, so masks of equal words are merged
    for job in np.flatnonzero(decoder.final_valid.any(axis=1)):
        masks = {}
        for path in np.flatnonzero(decoder.final_valid[job]):
            key = np.packbits(decoder.final_words[job, path]).tobytes()
            masks[key] = masks.get(key, 0) | int(decoder.final_alive[job, path])
        words[job] = len(masks)
        tests[job] = sum(int(popcount(mask)) for mask in masks.values())

    rnti_bits = (decoder.final_alive[..., None] >> np.arange(len(rntis))) & 1
    passing = crc_passes(decoder.final_words, tables, rntis) & (rnti_bits == 1)
    survivors = (passing & decoder.final_valid[..., None]).any(axis=(1, 2))
    return SclFinal(result=result, words=words, tests=tests,
                    final_bits=decoder.final_bits, survivors=survivors)


# ---------------------------------------------------------------------------
# One batch of candidates
# ---------------------------------------------------------------------------
@dataclass
class ModeCounts:
    bp_iters: np.ndarray
    bp_words: np.ndarray
    bp_tests: np.ndarray
    scl_words: np.ndarray
    scl_tests: np.ndarray
    bp_found: np.ndarray
    scl_found: np.ndarray
    false: np.ndarray
    recount_errors: int


def bp_words_per_iteration(slot, tables, shift, scale, depth):
    """Info words u_t and the G-matrix test of t = 1..depth, shapes (t, jobs, ...)."""
    if depth == 0:
        jobs = slot.shape[0]
        return (np.zeros((0, jobs, tables.K), dtype=np.uint8),
                np.zeros((0, jobs), dtype=bool))
    shifted = bp.bp_shift(slot, shift)
    u, x = bp.bp_core_batch(shifted, tables.frozen, tables.n_log, scale, depth)
    g_pass = (polar_transform(u) == x).all(axis=-1)
    return u[..., tables.info_positions], g_pass


def measure(slot, tables, modes=None, rntis=RNTIS, sent=None, list_size=LIST_SIZE):
    """Counts of every mode on the candidates of slot (jobs, N).

    A mode maps to its ``bp.BpSettings``, or to None for BP off. ``sent`` is
    None for candidates of noise alone, or (payload, rnti_index) arrays of the
    DCIs on the channel, and a report counts as false when it differs from them.
    """
    modes = MODES if modes is None else modes
    slot = np.asarray(slot, dtype=np.int64)
    jobs = slot.shape[0]
    scl = scl_final(slot, tables, rntis, list_size)
    scl_recount = int((scl.survivors != scl.result.found).sum())

    # the core runs once for every mode that shares its shift and scale
    results = {name: bp.bp_decode_batch(slot, tables, rntis, settings=settings)
               for name, settings in modes.items() if settings is not None}
    cores = {}
    for name, result in results.items():
        key = (modes[name].shift, modes[name].scale)
        cores[key] = max(cores.get(key, 0), int(result.iters.max(initial=0)))
    for (shift, scale), depth in cores.items():
        cores[(shift, scale)] = bp_words_per_iteration(slot, tables, shift, scale, depth)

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
            words, g_pass = cores[(settings.shift, settings.scale)]
            depth = words.shape[0]

            # a CRC pass ends the pass only where the mode's other test holds
            iteration = np.arange(1, depth + 1)[:, None]
            tested = iteration <= result.iters[None, :]
            if settings.term != bp.TERM_CRC:
                tested = tested & g_pass
            bp_words = distinct_words(words, tested)
            passing = (crc_passes(words, tables, rntis) & tested[..., None]).any(axis=(0, 2))
            bp_recount = int((passing != result.found).sum())
            bp_found, bp_iters = result.found, result.iters
            bp_payload, bp_rnti = result.payload, result.rnti_idx

        to_scl = ~bp_found
        scl_found = to_scl & scl.result.found
        payload = np.where(bp_found[:, None], bp_payload, scl.result.payload)
        rnti_index = np.where(bp_found, bp_rnti, scl.result.rnti_index)
        reported = bp_found | scl_found
        if sent is None:
            false = reported
        else:
            sent_payload, sent_rnti = sent
            right = (payload == sent_payload).all(axis=1) & (rnti_index == sent_rnti)
            false = reported & ~right

        counts[name] = ModeCounts(
            bp_iters=bp_iters, bp_words=bp_words, bp_tests=bp_words * len(rntis),
            scl_words=np.where(to_scl, scl.words, 0), scl_tests=np.where(to_scl, scl.tests, 0),
            bp_found=bp_found, scl_found=scl_found, false=false,
            recount_errors=bp_recount + scl_recount)
    return counts, scl.final_bits


# ---------------------------------------------------------------------------
# Work items and totals
# ---------------------------------------------------------------------------
def dci_tables(E):
    return bp_target.dci_tables(E)


def run_chunk(item):
    source, E, count, seed = item
    tables = dci_tables(E)
    rng = np.random.default_rng(seed)
    slot = noise_candidates(source, tables, count, rng)
    counts, final_bits = measure(slot, tables)
    sums = {}
    for name, mode in counts.items():
        sums[name] = {
            "candidates": count,
            "bp_iters": int(mode.bp_iters.sum()),
            "bp_words": int(mode.bp_words.sum()),
            "bp_tests": int(mode.bp_tests.sum()),
            "scl_runs": int((~mode.bp_found).sum()),
            "scl_words": int(mode.scl_words.sum()),
            "scl_tests": int(mode.scl_tests.sum()),
            "bp_false": int((mode.false & mode.bp_found).sum()),
            "scl_false": int((mode.false & mode.scl_found).sum()),
            "recount_errors": mode.recount_errors,
        }
    return source, E, final_bits, sums


def work_items(total, seed):
    items = []
    for source_index, source in enumerate(SOURCES):
        for E in sorted(POINTS):
            for index, start in enumerate(range(0, total, CHUNK)):
                sequence = np.random.SeedSequence([seed, E, source_index, index])
                items.append((source, E, min(CHUNK, total - start),
                              int(sequence.generate_state(1)[0])))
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
    """Means per candidate and the bounds that they give."""
    count = entry["candidates"]
    bp_tests = entry["bp_tests"] / count
    scl_tests = entry["scl_tests"] / count
    return {
        "bp_iters": entry["bp_iters"] / count,
        "bp_words": entry["bp_words"] / count,
        "bp_tests": bp_tests,
        "bp_bound": bp_tests * 2.0 ** -CRC_BITS,
        "scl_words": entry["scl_words"] / count,
        "scl_tests": scl_tests,
        "scl_bound": scl_tests * 2.0 ** -CRC_BITS,
        "scl_final": scl_tests * 2.0 ** -final_bits,
        "false": entry["bp_false"] + entry["scl_false"],
    }


def verdict(totals):
    """(passed, reasons): any false report or recount error fails the run."""
    reasons = []
    for (source, E, name), entry in sorted(totals.items()):
        false = entry["bp_false"] + entry["scl_false"]
        if entry["candidates"] == 0:
            reasons.append(f"{source} E={E} mode {name}: no candidate ran")
        if false:
            reasons.append(f"{source} E={E} mode {name}: {false} false reports "
                           f"({entry['bp_false']} BP, {entry['scl_false']} SCL)")
        if entry["recount_errors"]:
            reasons.append(f"{source} E={E} mode {name}: {entry['recount_errors']} candidates "
                           f"where the CRC recount of the tested words disagrees with the model")
    return not reasons, reasons


def report_lines(totals, final_bits):
    head = (f"{'source':<8}{'E':>5}{'Es/N0':>7}{'cand':>7}  {'TERM':<5}{'BP it':>6}"
            f"{'BP words':>9}{'BP tests':>9}{'BP bound':>10}{'SCL words':>10}{'SCL tests':>10}"
            f"{'SCL bound':>10}{'SCL final':>10}{'false':>6}")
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
                    f"{source:<8}{E:>5}{level:>7}{entry['candidates']:>7}  {name:<5}"
                    f"{f['bp_iters']:>6.2f}{f['bp_words']:>9.3f}{f['bp_tests']:>9.2f}"
                    f"{f['bp_bound']:>10.2e}{f['scl_words']:>10.3f}{f['scl_tests']:>10.3f}"
                    f"{f['scl_bound']:>10.2e}{f['scl_final']:>10.2e}{f['false']:>6d}")

    # observed reports against the sum of the per-candidate figures
    for name in MODES:
        entries = [(E, entry) for (source, E, mode), entry in sorted(totals.items())
                   if mode == name]
        count = sum(entry["candidates"] for _, entry in entries)
        bp_false = sum(entry["bp_false"] for _, entry in entries)
        scl_false = sum(entry["scl_false"] for _, entry in entries)
        bp_expected = sum(entry["bp_tests"] for _, entry in entries) * 2.0 ** -CRC_BITS
        scl_expected = sum(entry["scl_tests"] * 2.0 ** -final_bits[E] for E, entry in entries)
        lines.append(f"TERM {name}: {bp_false + scl_false} false reports in {count} candidates "
                     f"({bp_false} BP, {scl_false} SCL), expected {bp_expected:.2f} BP from the "
                     f"bound and {scl_expected:.2f} SCL from SCL final")
    return lines


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("--short", action="store_true", help="fewer candidates, for CI")
    parser.add_argument("--candidates", type=int, default=None,
                        help="candidates per source and E (default 20,000, short 1,000)")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--seed", type=int, default=3)
    args = parser.parse_args(argv)

    total = args.candidates or RUNS["short" if args.short else "long"]
    start = time.time()
    items = work_items(total, args.seed)
    if args.jobs > 1:
        with multiprocessing.Pool(args.jobs) as pool:
            totals, final_bits = accumulate(pool.imap_unordered(run_chunk, items))
    else:
        totals, final_bits = accumulate(map(run_chunk, items))

    print(f"False reports of DCI candidates of noise alone: K={PAYLOAD + CRC_BITS} L={LIST_SIZE}, "
          f"{len(RNTIS)} RNTIs, BP_ITER {BP_CRC.iter_cap} BP_SCALE {BP_CRC.scale}, BP_SHIFT "
          f"{BP_CRC.shift} BP_STABLE {BP_CRC.stable} BP_OSC {BP_CRC.osc} BP_NOPROG "
          f"{BP_CRC.noprog}, seed {args.seed}")
    print("Means per candidate. Words are distinct information words whose CRC an engine "
          "tested, and tests count each once per RNTI. BP and SCL bound are tests x 2^-24. "
          "SCL final is SCL tests x 2^-m, with m the parity bits of the last CRC leaf "
          f"(m = {', '.join(f'{final_bits[E]} at E={E}' for E in sorted(final_bits))}), "
          "because a path has already passed the earlier parity bits when it meets them.")
    for line in report_lines(totals, final_bits):
        print(line)
    passed, reasons = verdict(totals)
    for reason in reasons:
        print(f"FAIL: {reason}")
    print(f"False-report check {'passed' if passed else 'failed'} ({time.time() - start:.0f} s)")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
