# ---------------------------------------------------------------------------
# far_weak.py : false reports of PBCH and DCI on weak inputs
# ---------------------------------------------------------------------------
"""False reports of PBCH and single-RNTI DCI slots that carry no codeword,
with the BP single pass and the BP list mode, on noise and on weak inputs.

Every candidate goes through BP (TERM CRC or BOTH, BP_ITER 20, BP_SCALE 14,
thresholds at reset) and, on a miss, through SCL with L = 4 and L = 8.
The sweep covers BP_SHIFT 0 to 2, BP_LIST 0 and 3, BP_AMP 0 to 31, several
seeds and gates. It counts the reports of each engine, the attempts 0 that
the all-zero input rule ends, and the later attempts that run on an
all-zero shifted input, which the rule leaves alone. Any report fails the
run. With ``--quant`` rate recovery runs in the adaptive mode, and the AWGN
sources are written at the demapper scale ``--scale``.

Run it from dv/model as ``python3 -m tmg_model.far_weak --short --jobs 2``
(100 candidates a source and 20 BP settings a shift, about 9 minutes on two
cores). Without ``--short`` it takes 500 candidates and 78 settings, some
hours; ``--codes`` and ``--candidates`` cut it down. The summary at the end
gives, for each code, the points, candidates, reports, attempts 0 ended by
the all-zero rule and later attempts on an all-zero shifted input.
"""

import argparse
import multiprocessing
import sys
import time
from dataclasses import dataclass, replace

import numpy as np

from . import bp, bp_target, channel, codecon, construct, ratercv, scl_fixed
from .codecon import JOB_DCI, JOB_PBCH, PARITY_BITS, SCRAMBLED_FROM
from .far import bp_tested, bp_words_per_iteration, crc_passes

# ---------------------------------------------------------------------------
# Codes, sources and settings
# ---------------------------------------------------------------------------
PBCH_K = 56
PBCH_E = 864
DCI_K = 64
LIST_SIZES = (4, 8)
CHUNK = 100

# code name: (job type, K, E); N by the standard's rule with n_max = 9
CODES = {
    "pbch": (JOB_PBCH, PBCH_K, PBCH_E),
    "dci108": (JOB_DCI, DCI_K, 108),
    "dci216": (JOB_DCI, DCI_K, 216),
    "dci864": (JOB_DCI, DCI_K, 864),
}

# Es/N0 in dB of the AWGN noise sources, from the operating points down to
# levels where most LLR bytes round to 0, 1 or 2
AWGN_DB = {
    "pbch": (-7.87, -12.0, -16.0, -18.0, -20.0, -22.0, -24.0, -26.0),
    "dci108": (3.80, -4.0, -10.0, -14.0, -18.0),
    "dci216": (-0.20, -6.0, -12.0, -16.0, -20.0),
    "dci864": (-6.62, -12.0, -16.0, -18.0, -20.0, -22.0, -24.0),
}

# weak slots: (name, nonzero count above K, values drawn from, count of +/-2 among them)
WEAK = (
    ("weak dense", None, (-2, -1, 1, 2), None),
    ("weak K+0", 0, (-2, -1, 1, 2), None),
    ("weak K+8", 8, (-2, -1, 1, 2), None),
    ("weak 2K", "2K", (-2, -1, 1, 2), None),
    ("weak K+8, one 2", 8, (-1, 1), 1),
    ("weak K+8, four 2", 8, (-1, 1), 4),
    ("weak 2K, four 2", "2K", (-1, 1), 4),
)

BASE = replace(bp_target.SETTINGS, term=bp.TERM_CRC)
SHIFTS = (0, 1, 2)
SEEDS = (0xACE1, 0x0000, 0x5EED, 0xFFFF, 0x1234)
# gate name: (FLIPS, CONV, OSC)
GATES = {
    "reset": (bp.RESET_GATE_FLIPS, bp.RESET_GATE_CONV, bp.RESET_GATE_OSC),
    "closed": (0, 0, 0),
    "flips16": (16, 1, 1),
    "open": (bp.FLIPS_MAX, 1, 1),
}
AMPS = tuple(range(0, bp.AMP_MAX + 1))
OPEN_AMPS = (0, 1, 2, 4, 8, 16, 31)
GRID_AMPS = (2, 31)

RUNS = {"long": 500, "short": 100}


@dataclass(frozen=True)
class ListPoint:
    """One BP setting: single pass when bp_list is 0."""

    term: int = bp.TERM_CRC
    bp_list: int = 0
    amp: int = bp.RESET_AMP
    seed: int = bp.RESET_SEED
    gate: str = "reset"

    def settings(self, shift):
        flips, conv, osc = GATES[self.gate]
        return replace(BASE, term=self.term, shift=shift, bp_list=self.bp_list, amp=self.amp,
                       seed=self.seed, gate_flips=flips, gate_conv=conv, gate_osc=osc)

    @property
    def name(self):
        term = "CRC" if self.term == bp.TERM_CRC else "BOTH"
        if not self.bp_list:
            return f"TERM {term} single"
        return (f"TERM {term} list {self.bp_list} amp {self.amp:2d} seed {self.seed:#06x} "
                f"gate {self.gate}")


def list_points(full):
    """Settings of the sweep: every BP_AMP with the reset gate, some with the
    open gate, and a grid of seeds and gates. The short run keeps a few."""
    points = [ListPoint(), ListPoint(term=bp.TERM_BOTH),
              ListPoint(bp_list=bp.LIST_MAX), ListPoint(term=bp.TERM_BOTH, bp_list=bp.LIST_MAX)]
    for amp in (AMPS if full else (1, 2, 31)):
        points.append(ListPoint(bp_list=bp.LIST_MAX, amp=amp))
    for amp in (OPEN_AMPS if full else (2,)):
        points.append(ListPoint(bp_list=bp.LIST_MAX, amp=amp, gate="open"))
    for seed in (SEEDS if full else SEEDS[:2]):
        for gate in GATES:
            for amp in GRID_AMPS:
                points.append(ListPoint(bp_list=bp.LIST_MAX, amp=amp, seed=seed, gate=gate))
    unique = []
    for point in points:
        if point not in unique:
            unique.append(point)
    return unique


def code_tables(code):
    job_type, K, E = CODES[code]
    N = construct.select_n(K, E, construct.N_MAX_DOWNLINK)
    return codecon.build_tables(job_type, N.bit_length() - 1, K, E)


def source_names(code):
    return ([f"awgn {db:+.2f} dB" for db in AWGN_DB[code]] + ["uniform bytes"]
            + [name for name, *_ in WEAK])


# ---------------------------------------------------------------------------
# Candidates
# ---------------------------------------------------------------------------
def weak_bytes(tables, count, rng, extra, values, twos):
    """LLR bytes whose slot holds small values at received positions only.

    The first min(E, N) bytes land on distinct received positions and the
    rest (repetition) are 0, so every recovered LLR is a drawn value, 0, or
    +31 at a shortened position.
    ``extra`` None fills every such byte; otherwise K + extra of them are
    nonzero. ``twos`` of the nonzero values are +/-2 and the others come
    from ``values``.
    """
    width = min(tables.E, tables.N)
    data = np.zeros((count, tables.E), dtype=np.int64)
    if extra is None:
        data[:, :width] = rng.choice(np.asarray(values), (count, width))
        return data
    nonzero = min(tables.K * 2 if extra == "2K" else tables.K + extra, width)
    for row in range(count):
        where = rng.choice(width, nonzero, replace=False)
        picked = rng.choice(np.asarray(values), nonzero)
        if twos:
            picked[:twos] = 2 * rng.choice((-1, 1), twos)
        data[row, where] = picked
    return data


def candidate_bytes(code, source, count, rng, scale=channel.LLR_SCALE):
    """LLR bytes (count, E) of one noise source, AWGN at demapper scale ``scale``."""
    tables = code_tables(code)
    if source.startswith("awgn"):
        db = float(source.split()[1])
        variance = 10.0 ** (-db / 10.0)
        received = rng.normal(0.0, np.sqrt(variance / 2.0), (count, tables.E))
        llr = 2.0 * np.sqrt(2.0) * received / variance
        return channel.quantize(llr, scale).astype(np.int64)
    if source == "uniform bytes":
        return rng.integers(-128, 128, (count, tables.E))
    for name, extra, values, twos in WEAK:
        if name == source:
            return weak_bytes(tables, count, rng, extra, values, twos)
    raise ValueError(f"unknown source {source}")


def draw_rnti(rng):
    return int(rng.integers(1, 0xFFF0))


# ---------------------------------------------------------------------------
# Attempt loop on arrays
# ---------------------------------------------------------------------------
def attempt_loop(slot, tables, rntis, settings, first):
    """Attempts 1 to BP_LIST after the shared attempt 0 ``first``.

    Returns found, the attempt that resolved (-1 none), the extra attempts,
    the class and iterations of the last attempt, a flag of the jobs where a
    later attempt ran on an all-zero shifted input, and the payloads.
    """
    jobs = slot.shape[0]
    targets = np.array(bp._targets(tables, list(rntis)), dtype=np.int64)
    found = first.found.copy()
    payload = first.payload.copy()
    at = np.where(found, 0, -1)
    extra = np.zeros(jobs, dtype=np.int64)
    cls, iters = first.cls.copy(), first.iters.copy()
    zero_later = np.zeros(jobs, dtype=bool)
    going = np.flatnonzero(bp.gate_mask(settings, first.cls, first.min_flips))
    for attempt in range(1, settings.bp_list + 1):
        if len(going) == 0:
            break
        shifted = bp.bp_shift(bp.attempt_input(slot[going], tables, settings, attempt),
                              settings.shift)
        zero_later[going[~shifted.any(axis=1)]] = True
        step = bp._batch_pass(shifted, tables, targets, rntis, settings, zero_rule=False)
        extra[going] = attempt
        cls[going], iters[going] = step.cls, step.iters
        found[going] = step.found
        payload[going] = step.payload
        at[going[step.found]] = attempt
        going = going[bp.gate_mask(settings, step.cls, step.min_flips)]
    return found, at, extra, cls, iters, zero_later, payload


def potential_zero(slot, tables, shift, amps, seeds):
    """Jobs whose attempt-0 input is not all zero and whose attempt-a input is,
    counted over every amplitude, seed and attempt, gate and misses aside."""
    nonzero0 = bp.bp_shift(slot, shift).any(axis=1)
    fixed = bp.fixed_positions(tables.N, tables.E, tables.K)
    counts = {}
    for seed in seeds:
        for amp in amps:
            for attempt in range(1, bp.LIST_MAX + 1):
                moved = bp.perturb(slot, seed, attempt, amp, fixed)
                zero = ~bp.bp_shift(moved, shift).any(axis=1)
                counts[(seed, amp, attempt)] = int((zero & nonzero0).sum())
    return counts


def worst_rnti(slot, tables, settings, first):
    """For single-RNTI DCI: the RNTI that the most attempt-0 passes would
    report, and how many. A tested word passes RNTI r exactly when its parity
    difference has bits 0 to 7 clear and r in bits 8 to 23."""
    depth = int(first.iters.max(initial=0))
    if depth == 0:
        return 0, 0
    words, g_pass, unchanged = bp_words_per_iteration(slot, tables, settings.shift,
                                                      settings.scale, depth)
    tested = bp_tested(settings, first.iters, g_pass, unchanged)
    matrix = bp._column_matrix(tables)
    combined = ((words.astype(np.int32) @ matrix) & 1).astype(np.int64)
    weights = np.int64(1) << np.arange(PARITY_BITS, dtype=np.int64)
    difference = np.int64(tables.constant) ^ (combined @ weights)
    low = (1 << SCRAMBLED_FROM) - 1
    hits = {}
    for t, job in zip(*np.nonzero(tested & ((difference & low) == 0))):
        value = int(difference[t, job])
        rnti = sum(((value >> bit) & 1) << (23 - bit) for bit in range(SCRAMBLED_FROM, 24))
        hits.setdefault(rnti, set()).add(int(job))
    if not hits:
        return 0, 0
    rnti = max(hits, key=lambda key: len(hits[key]))
    return rnti, len(hits[rnti])


# ---------------------------------------------------------------------------
# One work item
# ---------------------------------------------------------------------------
def run_chunk(item):
    code, source, count, seed, full, scale, quant = item
    rng = np.random.default_rng(seed)
    tables = code_tables(code)
    data = candidate_bytes(code, source, count, rng, scale)
    rntis = (draw_rnti(rng),) if tables.job_type == JOB_DCI else ()
    slot, empty = ratercv.recover(data, tables.K, tables.N, quant=quant)
    decoded = slot[~empty]
    jobs = decoded.shape[0]
    sums = {}

    scl_found = {}
    for list_size in LIST_SIZES:
        if jobs:
            scl_found[list_size] = scl_fixed.decode_scl_batch(decoded, tables, list_size,
                                                              list(rntis)).found
        else:
            scl_found[list_size] = np.zeros(0, dtype=bool)

    points = list_points(full)
    potentials = {}
    worst = {}
    recheck = 0
    for shift in SHIFTS:
        potentials[shift] = potential_zero(decoded, tables, shift,
                                           AMPS if full else (1, 2, 31),
                                           SEEDS if full else SEEDS[:2])
        firsts = {}
        for term in (bp.TERM_CRC, bp.TERM_BOTH):
            settings = replace(BASE, term=term, shift=shift)
            targets = np.array(bp._targets(tables, list(rntis)), dtype=np.int64)
            firsts[term] = bp._batch_pass(bp.bp_shift(decoded, shift), tables, targets,
                                          rntis, settings, zero_rule=True)
            if tables.job_type == JOB_DCI and jobs:
                worst[(shift, term)] = worst_rnti(decoded, tables, settings, firsts[term])
        for point in points:
            settings = point.settings(shift)
            first = firsts[point.term]
            found, at, extra, cls, iters, zero_later, payload = attempt_loop(
                decoded, tables, rntis, settings, first)
            if point == ListPoint(bp_list=bp.LIST_MAX) and jobs:
                reference = bp.bp_decode_batch(decoded, tables, rntis, settings=settings)
                recheck += int(((reference.found != found) | (reference.extra != extra)
                                | (reference.cls != cls) | (reference.iters != iters)).sum())
            entry = {
                "candidates": count,
                "empty": int(empty.sum()),
                "zero_first": int((first.cls == bp.CLASS_NOT_RUN).sum()),
                "extra": int(extra.sum()),
                "zero_later": int(zero_later.sum()),
                "zero_later_found": int((zero_later & found & (at > 0)).sum()),
                "bp_found": int(found.sum()),
                "bp_found_later": int((found & (at > 0)).sum()),
                "bp_found_zero_payload": int((found & ~payload.any(axis=1)).sum()),
            }
            for list_size in LIST_SIZES:
                entry[f"scl{list_size}_found"] = int((scl_found[list_size] & ~found).sum())
            sums[(shift, point)] = entry
        sums[(shift, "bp off")] = {
            "candidates": count, "empty": int(empty.sum()),
            **{f"scl{list_size}_found": int(scl_found[list_size].sum())
               for list_size in LIST_SIZES}}
    return code, source, sums, potentials, worst, recheck, jobs, rntis


def work_items(codes, total, seed, full, scale=channel.LLR_SCALE, quant=0):
    items = []
    for code_index, code in enumerate(codes):
        for source_index, source in enumerate(source_names(code)):
            for index, start in enumerate(range(0, total, CHUNK)):
                sequence = np.random.SeedSequence([seed, code_index, source_index, index])
                items.append((code, source, min(CHUNK, total - start),
                              int(sequence.generate_state(1)[0]), full, scale, quant))
    return items


def accumulate(results):
    totals, potentials, worst = {}, {}, {}
    rechecks = 0
    for code, source, sums, chunk_potentials, chunk_worst, recheck, jobs, rntis in results:
        rechecks += recheck
        for key, values in sums.items():
            entry = totals.setdefault((code, source) + key, {})
            for name, value in values.items():
                entry[name] = entry.get(name, 0) + value
        for shift, counts in chunk_potentials.items():
            entry = potentials.setdefault((code, source, shift), {"jobs": 0})
            entry["jobs"] += jobs
            for key, value in counts.items():
                entry[key] = entry.get(key, 0) + value
        for key, (rnti, hits) in chunk_worst.items():
            entry = worst.setdefault((code, source) + key, {"jobs": 0, "hits": 0, "best": []})
            entry["jobs"] += jobs
            entry["hits"] += hits
            if hits:
                entry["best"].append((hits, rnti))
    return totals, potentials, worst, rechecks


# ---------------------------------------------------------------------------
# Report
# ---------------------------------------------------------------------------
def rate(count, total):
    return f"{count}/{total}" + (f" ({count / total:.2e})" if count and total else "")


def report(totals, potentials, worst, rechecks, codes):
    lines = []
    failures = []
    for code in codes:
        tables = code_tables(code)
        lines.append("")
        lines.append(f"=== {code}: N {tables.N}, K {tables.K}, E {tables.E}, "
                     f"{'one RNTI a chunk' if tables.job_type == JOB_DCI else 'CRC24C, no RNTI'}")
        for source in source_names(code):
            for shift in SHIFTS:
                off = totals.get((code, source, shift, "bp off"))
                if off is None:
                    continue
                head = (f"{source:20s} shift {shift}: {off['candidates']} candidates, "
                        f"{off['empty']} empty; BP off SCL L4 {off['scl4_found']}, "
                        f"L8 {off['scl8_found']}")
                lines.append(head)
                if off["scl4_found"] or off["scl8_found"]:
                    failures.append(f"{code} {source} shift {shift} BP off: SCL reports")
                points = [key[3] for key in totals if key[:3] == (code, source, shift)
                          and key[3] != "bp off"]
                reported = []
                for point in points:
                    entry = totals[(code, source, shift, point)]
                    show = (point in (ListPoint(), ListPoint(term=bp.TERM_BOTH),
                                      ListPoint(bp_list=bp.LIST_MAX),
                                      ListPoint(term=bp.TERM_BOTH, bp_list=bp.LIST_MAX))
                            or entry["bp_found"] or entry["zero_later"]
                            or entry["scl4_found"] or entry["scl8_found"])
                    if entry["bp_found"] or entry["scl4_found"] or entry["scl8_found"]:
                        reported.append(point)
                    if not show:
                        continue
                    decoded = entry["candidates"] - entry["empty"]
                    lines.append(
                        f"    {point.name:55s} BP {rate(entry['bp_found'], decoded)}"
                        f" (later {entry['bp_found_later']}, all-zero payload "
                        f"{entry['bp_found_zero_payload']}), SCL L4 {entry['scl4_found']} "
                        f"L8 {entry['scl8_found']}, zero rule {entry['zero_first']}, "
                        f"later zero input {entry['zero_later']} "
                        f"(reported {entry['zero_later_found']}), extra "
                        f"{entry['extra'] / max(decoded, 1):.3f}")
                if reported:
                    failures.append(f"{code} {source} shift {shift}: reports at "
                                    f"{len(reported)} of {len(points)} settings")
                lines.append(f"    settings with a report: {len(reported)} of {len(points)}")
                potential = potentials.get((code, source, shift))
                if potential:
                    jobs = potential.pop("jobs")
                    hit = {key: value for key, value in potential.items() if value}
                    most = max(hit.items(), key=lambda kv: kv[1]) if hit else None
                    lines.append(f"    attempt input all zero after a nonzero attempt 0 "
                                 f"(gate aside): {len(hit)} of {len(potential)} "
                                 f"(seed, amp, attempt) with any"
                                 + (f", most {most[1]}/{jobs} at seed {most[0][0]:#06x} amp "
                                    f"{most[0][1]} attempt {most[0][2]}" if most else ""))
                    potential["jobs"] = jobs
                for term in (bp.TERM_CRC, bp.TERM_BOTH):
                    entry = worst.get((code, source, shift, term))
                    if entry and entry["hits"]:
                        hits, rnti = max(entry["best"])
                        lines.append(f"    TERM {'CRC' if term == bp.TERM_CRC else 'BOTH'}: "
                                     f"attempt-0 words that some single RNTI passes: "
                                     f"{entry['hits']} over {entry['jobs']} candidates, most in "
                                     f"a chunk {hits} for RNTI {rnti:#06x}")
    lines.extend(summary_lines(totals, potentials, codes))
    lines.append("")
    lines.append(f"list loop against bp.bp_decode_batch at BP_LIST 3, reset registers: "
                 f"{rechecks} disagreements")
    if rechecks:
        failures.append(f"{rechecks} disagreements of the attempt loop with the model")
    return lines, failures


def summary_lines(totals, potentials, codes):
    """Totals of each code over its sources, shifts and settings."""
    lines = ["", "=== summary"]
    lines.append(f"{'code':8s} {'points':>7s} {'candidates':>10s} {'BP reports':>10s} "
                 f"{'SCL reports':>11s} {'zero rule':>9s} {'zero later':>10s} "
                 f"{'reported':>8s} {'zero input':>10s}")
    for code in codes:
        points = bp_reports = scl_reports = zero_first = zero_later = later_found = 0
        candidates = set()
        for key, entry in totals.items():
            if key[0] != code:
                continue
            candidates.add(entry["candidates"])
            scl_reports += entry["scl4_found"] + entry["scl8_found"]
            if key[3] == "bp off":
                continue
            points += 1
            bp_reports += entry["bp_found"]
            zero_first += entry["zero_first"]
            zero_later += entry["zero_later"]
            later_found += entry["zero_later_found"]
        zero_input = sum(value for key, counts in potentials.items() if key[0] == code
                         for name, value in counts.items() if name != "jobs")
        lines.append(f"{code:8s} {points:7d} {'/'.join(map(str, sorted(candidates))):>10s} "
                     f"{bp_reports:10d} {scl_reports:11d} {zero_first:9d} {zero_later:10d} "
                     f"{later_found:8d} {zero_input:10d}")

    # first report of the single pass, by source and shift
    lines.append("")
    lines.append("single pass (TERM CRC / TERM BOTH) reports by source and BP_SHIFT 0, 1, 2:")
    for code in codes:
        for source in source_names(code):
            cells = []
            for shift in SHIFTS:
                crc_entry = totals.get((code, source, shift, ListPoint()))
                both_entry = totals.get((code, source, shift, ListPoint(term=bp.TERM_BOTH)))
                if crc_entry is None or both_entry is None:
                    continue
                cells.append(f"{crc_entry['bp_found']}/{both_entry['bp_found']}")
            if any(cell != "0/0" for cell in cells):
                lines.append(f"    {code:8s} {source:20s} " + "  ".join(f"{cell:>9s}" for cell in cells))
    return lines


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("--short", action="store_true",
                        help="fewer candidates and settings")
    parser.add_argument("--candidates", type=int, default=None,
                        help="candidates a source (default 500, 100 with --short)")
    parser.add_argument("--codes", nargs="+", default=list(CODES), choices=list(CODES))
    parser.add_argument("--jobs", type=int, default=1, choices=(1, 2),
                        help="worker processes, at most 2")
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--quant", action="store_true",
                        help="adaptive mode (QUANT 1, QUANT_M at reset)")
    parser.add_argument("--scale", type=float, default=channel.LLR_SCALE,
                        help="demapper bytes a nat of the AWGN sources")
    args = parser.parse_args(argv)

    total = args.candidates or RUNS["short" if args.short else "long"]
    full = not args.short
    items = work_items(args.codes, total, args.seed, full, args.scale, int(args.quant))
    begin = time.time()
    if args.jobs > 1:
        with multiprocessing.Pool(args.jobs) as pool:
            results = pool.map(run_chunk, items, chunksize=1)
    else:
        results = [run_chunk(item) for item in items]
    totals, potentials, worst, rechecks = accumulate(results)
    lines, failures = report(totals, potentials, worst, rechecks, args.codes)
    print(f"far_weak: {total} candidates a source, {len(list_points(full))} BP settings a "
          f"shift, BP_SHIFT {SHIFTS}, seed {args.seed}, AWGN at demapper scale {args.scale:g}, "
          f"QUANT {int(args.quant)}"
          + (f" (QUANT_M {ratercv.TARGET_RESET})" if args.quant else "")
          + f", {time.time() - begin:.0f} s")
    print("\n".join(lines))
    if failures:
        print("")
        print("FAIL")
        for reason in failures:
            print(f"  {reason}")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
