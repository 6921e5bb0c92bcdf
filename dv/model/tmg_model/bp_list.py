# ---------------------------------------------------------------------------
# bp_list.py : BP list mode figures at SCL BLER 1e-2
# ---------------------------------------------------------------------------
"""BP list mode of DCI with K = 64 (A = 40) on QPSK over AWGN, four RNTIs.

For each code the bit-exact list-8 SCL decoder is swept over Es/N0 to find
where its BLER crosses 1e-2. DCIs are then sent at that point and decoded by
BP with BP_LIST = 3 and the list-mode registers at their reset values; the
first attempt of the same run is the single pass. Noise-only candidates are
decoded the same way at E = 108, 216 and 864. The run fails when the list
mode hands fewer than 30 % fewer DCIs to SCL than the single pass, when a
resolved DCI takes more than 8 BP iterations on average counting every
attempt, when a noise candidate takes more than 0.25 extra attempts on
average, or when BP reports a payload that was not sent. PBCH (K = 56,
E = 864) is reported at its own BLER 1e-2 point without a target.

``--study`` runs every extra attempt without the gate for a range of BP_AMP
values and evaluates every gate setting on the same candidates. Run
``python3 -m tmg_model.bp_list --help`` from dv/model.
"""

import argparse
import multiprocessing
import sys
import time
from dataclasses import replace

import numpy as np

from . import bler, bp, bp_target, chains, channel, codecon, ratercv, scl_fixed

# ---------------------------------------------------------------------------
# Targets and settings
# ---------------------------------------------------------------------------
PAYLOAD = 40
PBCH_PAYLOAD = 32
RNTIS = (0x4601, 0x1C2B, 0x8D37, 0xFFFF)
LIST_SIZE = 8
TARGET_BLER = 1e-2
TARGET_CUT = 0.30
TARGET_ITERS = 8.0
TARGET_NOISE_EXTRA = 0.25
CHUNK = 1000

# Descriptor fields of the BP target with BP_LIST = 3, registers at reset
SETTINGS = replace(bp_target.SETTINGS, bp_list=bp.LIST_MAX)

DCI = "dci"
PBCH = "pbch"
SENT_CODES = ((DCI, 216), (DCI, 864))
NOISE_ES = (108, 216, 864)
PBCH_CODE = (PBCH, 864)

# Es/N0 grids in dB that bracket the SCL BLER 1e-2 point of each code
GRIDS = {
    (DCI, 108): (2.0, 2.25, 2.5, 2.75, 3.0, 3.25, 3.5, 3.75),
    (DCI, 216): (-1.5, -1.25, -1.0, -0.75, -0.5, -0.25, 0.0),
    (DCI, 864): (-8.0, -7.75, -7.5, -7.25, -7.0, -6.75, -6.5),
    (PBCH, 864): (-9.0, -8.75, -8.5, -8.25, -8.0, -7.75, -7.5, -7.25),
}

# Codewords per SCL grid point, DCIs and PBCHs sent at the point, noise
# candidates per E. The short run's slack on each target is stated in its
# output: a target counts as met when it is met within three standard errors.
RUNS = {
    "long": {"scl": 20_000, "sent": 20_000, "noise": 20_000, "slack": 0.0},
    "short": {"scl": 2_000, "sent": 2_000, "noise": 2_000, "slack": 3.0},
}
STUDY = {"scl": 10_000, "sent": 5_000, "noise": 5_000}
STUDY_AMPS = (1, 2, 3, 4, 6, 8, 12)
STUDY_FLIPS = (0, 1, 2, 3, 4, 6, 8, 10, 12, 14, 16, 18, 20, 24, 28, 32, 40, 48, 64)

# Lower edges of the smallest-flip-count bins of unconverged endings
FLIP_BINS = (0, 1, 2, 3, 5, 9, 13, 17, 21, 25, 33, 49)

SCL = 0
SENT = 1
NOISE = 2
KIND_NAMES = {SENT: "sent", NOISE: "noise"}


# ---------------------------------------------------------------------------
# Candidates
# ---------------------------------------------------------------------------
def code_tables(code):
    kind, E = code
    if kind == PBCH:
        return codecon.build_tables(codecon.JOB_PBCH, 9, PBCH_PAYLOAD + 24, E)
    return bp_target.dci_tables(E)


def code_rntis(code):
    return RNTIS if code[0] == DCI else ()


def sent_candidates(code, tables, es_n0_db, count, rng):
    """Payload, RNTI index, store slot and empty flag of sent codewords."""
    if code[0] == PBCH:
        payload = rng.integers(0, 2, (count, PBCH_PAYLOAD)).astype(np.uint8)
        bits = chains.pbch_encode(payload)
        rnti_index = np.zeros(count, dtype=np.int64)
    else:
        payload = rng.integers(0, 2, (count, PAYLOAD)).astype(np.uint8)
        rnti_index = rng.integers(0, len(RNTIS), count)
        bits = np.zeros((count, tables.E), dtype=np.uint8)
        for index, rnti in enumerate(RNTIS):
            rows = rnti_index == index
            if rows.any():
                bits[rows] = chains.dci_encode(payload[rows], rnti, tables.E)
    llr = channel.llr_bytes(bits, es_n0_db, rng)
    slot, empty = ratercv.recover(llr.astype(np.int64), tables.K, tables.N)
    return payload, rnti_index, slot, empty


def noise_candidates(tables, es_n0_db, count, rng):
    """Demapper output at es_n0_db with nothing sent."""
    variance = 10.0 ** (-es_n0_db / 10.0)
    received = rng.normal(0.0, np.sqrt(variance / 2.0), (count, tables.E))
    llr = channel.quantize(2.0 * np.sqrt(2.0) * received / variance)
    return ratercv.recover(llr.astype(np.int64), tables.K, tables.N)


def flip_bin(min_flips):
    return np.searchsorted(np.asarray(FLIP_BINS), min_flips, side="right") - 1


def ending_counts(cls, min_flips, rows):
    """Counts of endings: converged, oscillation, then unconverged by flip bin."""
    cls, min_flips = cls[rows], min_flips[rows]
    counts = np.zeros(2 + len(FLIP_BINS), dtype=np.int64)
    counts[0] = (cls == bp.CLASS_CONVERGED).sum()
    counts[1] = (cls == bp.CLASS_OSCILLATION).sum()
    unconverged = cls == bp.CLASS_UNCONVERGED
    counts[2:] = np.bincount(flip_bin(min_flips[unconverged]), minlength=len(FLIP_BINS))
    return counts


def ending_index(cls, min_flips):
    """Column of ending_counts for each job, -1 for the other classes."""
    index = np.full(len(cls), -1, dtype=np.int64)
    index[cls == bp.CLASS_CONVERGED] = 0
    index[cls == bp.CLASS_OSCILLATION] = 1
    unconverged = cls == bp.CLASS_UNCONVERGED
    index[unconverged] = 2 + flip_bin(min_flips[unconverged])
    return index


# ---------------------------------------------------------------------------
# Work items
# ---------------------------------------------------------------------------
def run_chunk(item):
    """One chunk; returns (kind, code, key, counts)."""
    kind, code, key, es_n0_db, count, seed, settings, study = item
    rng = np.random.default_rng(seed)
    tables = code_tables(code)
    rntis = code_rntis(code)

    if kind == SCL:
        payload, rnti_index, slot, empty = sent_candidates(code, tables, es_n0_db, count, rng)
        scl = scl_fixed.decode_scl_batch(slot, tables, LIST_SIZE, rntis)
        ok = scl.found & ~empty & (scl.payload == payload).all(axis=1)
        if rntis:
            ok &= scl.rnti_index == rnti_index
        return kind, code, key, {"codewords": count, "errors": int(count - ok.sum())}

    if kind == SENT:
        payload, rnti_index, slot, empty = sent_candidates(code, tables, es_n0_db, count, rng)
    else:
        slot, empty = noise_candidates(tables, es_n0_db, count, rng)
        payload = rnti_index = None
    decoded = ~empty

    def correct(result):
        found = result.found & decoded
        if payload is None:
            return np.zeros(count, dtype=bool), found
        right = found & (result.payload == payload).all(axis=1)
        if rntis:
            right &= result.rnti_idx == rnti_index
        return right, found & ~right

    if study:
        return kind, code, key, study_arrays(slot, decoded, tables, rntis, settings, correct)

    result = bp.bp_decode_batch(slot, tables, rntis, settings=settings)
    _, _, first_cls, first_iters, first_flips = result.attempts[0]
    right, false = correct(result)
    missed = decoded & (first_cls != bp.CLASS_RESOLVED)
    ending = ending_index(first_cls, first_flips)
    counts = {
        "count": count,
        "empty": int(empty.sum()),
        "extra": int(result.extra[decoded].sum()),
        "extra_squares": int((result.extra[decoded] ** 2).sum()),
        "iters": int(result.total_iters[decoded].sum()),
        "first_iters": int(first_iters[decoded].sum()),
        "false": int(false.sum()),
        "classes": np.bincount(first_cls[decoded], minlength=6),
        "endings": ending_counts(first_cls, first_flips, missed),
        "extra_by_ending": np.bincount(ending[missed & (ending >= 0)],
                                       weights=result.extra[missed & (ending >= 0)],
                                       minlength=2 + len(FLIP_BINS)).astype(np.int64),
    }
    if payload is not None:
        # a job resolved by its first attempt ends there
        first_right = right & (result.extra == 0) & (first_cls == bp.CLASS_RESOLVED)
        rescued = right & (result.extra > 0)
        counts.update(
            single_resolved=int(first_right.sum()),
            list_resolved=int(right.sum()),
            single_to_scl=int(missed.sum()),
            list_to_scl=int((decoded & ~result.found).sum()),
            resolved_iters=int(result.total_iters[right].sum()),
            single_resolved_iters=int(first_iters[first_right].sum()),
            rescued_by_ending=np.bincount(ending[rescued & (ending >= 0)],
                                          minlength=2 + len(FLIP_BINS)).astype(np.int64))
    return kind, code, key, counts


def study_arrays(slot, decoded, tables, rntis, settings, correct):
    """Per job and BP_AMP: class, iterations, smallest flip count and outcome of
    every attempt, each attempt run on every job that attempt 0 left unresolved."""
    count = len(slot)
    first = bp.bp_decode_batch(slot, tables, rntis, settings=replace(settings, bp_list=0))
    right, false = correct(first)
    missed = np.flatnonzero(decoded & ~first.found)
    attempts = bp.LIST_MAX + 1
    shape = (len(STUDY_AMPS), count, attempts)
    arrays = {"cls": np.zeros(shape, dtype=np.int8), "iters": np.zeros(shape, dtype=np.int16),
              "flips": np.zeros(shape, dtype=np.int16), "right": np.zeros(shape, dtype=bool),
              "false": np.zeros(shape, dtype=bool)}
    for name, value in (("cls", first.cls), ("iters", first.iters), ("flips", first.min_flips),
                        ("right", right), ("false", false)):
        arrays[name][:, :, 0] = value[None, :]
    closed = dict(gate_flips=0, gate_conv=0, gate_osc=0)
    for amp_index, amp in enumerate(STUDY_AMPS):
        for attempt in range(1, attempts):
            single = replace(settings, bp_list=attempt, amp=amp, **closed)
            step = bp.bp_decode_batch(slot[missed], tables, rntis, settings=single,
                                      start_attempt=attempt)
            full = bp.BpBatchResult(cls=np.zeros(count, dtype=np.int64), iters=None,
                                    found=np.zeros(count, dtype=bool),
                                    rnti_idx=np.zeros(count, dtype=np.int64),
                                    payload=np.zeros((count, tables.A), dtype=np.uint8),
                                    internal_error=None)
            full.found[missed] = step.found
            full.rnti_idx[missed] = step.rnti_idx
            full.payload[missed] = step.payload
            step_right, step_false = correct(full)
            arrays["cls"][amp_index, missed, attempt] = step.cls
            arrays["iters"][amp_index, missed, attempt] = step.iters
            arrays["flips"][amp_index, missed, attempt] = np.minimum(step.min_flips, 32767)
            arrays["right"][amp_index, :, attempt] = step_right
            arrays["false"][amp_index, :, attempt] = step_false
    arrays["decoded"] = decoded
    return arrays


def chunks(kind, code, key, es_n0_db, total, seed, settings, study=False):
    items = []
    for index, start in enumerate(range(0, total, CHUNK)):
        sequence = np.random.SeedSequence([seed, code[1], int(code[0] == PBCH), kind,
                                           key if kind == SCL else 0, index])
        items.append((kind, code, key, es_n0_db, min(CHUNK, total - start),
                      int(sequence.generate_state(1)[0]), settings, study))
    return items


def accumulate(results):
    totals = {}
    for kind, code, key, counts in results:
        slot = totals.setdefault((kind, code, key), {})
        for name, value in counts.items():
            slot[name] = slot[name] + value if name in slot else value
    return totals


def collect(results):
    """Study arrays joined over chunks."""
    joined = {}
    for kind, code, key, arrays in results:
        joined.setdefault((kind, code), []).append(arrays)
    out = {}
    for where, parts in joined.items():
        out[where] = {name: np.concatenate([part[name] for part in parts],
                                           axis=0 if name == "decoded" else 1)
                      for name in parts[0]}
    return out


# ---------------------------------------------------------------------------
# SCL points
# ---------------------------------------------------------------------------
def scl_points(codes, codewords, seed, pool):
    items = []
    for code in codes:
        for key, snr in enumerate(GRIDS[code]):
            items += chunks(SCL, code, key, snr, codewords, seed, SETTINGS)
    sweep = accumulate(pool.imap_unordered(run_chunk, items))
    points = {}
    for code in codes:
        snrs = list(GRIDS[code])
        rates = [sweep[(SCL, code, key)]["errors"] / codewords for key in range(len(snrs))]
        points[code] = {"snrs": snrs, "rates": rates,
                        "point": bler.crossing(snrs, rates, TARGET_BLER, floor=0.5 / codewords)}
    return points


def code_name(code):
    kind, E = code
    return f"DCI E={E}" if kind == DCI else f"PBCH E={E}"


def sweep_lines(points, codewords):
    lines = []
    for code, entry in points.items():
        rates = ", ".join(f"{snr:+.2f} dB {rate:.2e}"
                          for snr, rate in zip(entry["snrs"], entry["rates"]))
        where = "none" if entry["point"] is None else f"{entry['point']:+.2f} dB"
        lines.append(f"  {code_name(code)} SCL BLER ({codewords} codewords a point): {rates}; "
                     f"1e-2 at {where}")
    return lines


# ---------------------------------------------------------------------------
# Measurement and report
# ---------------------------------------------------------------------------
def within(value, target, error, slack, upper):
    """A target is met when value lies on its side, or within slack standard errors."""
    if upper:
        return value <= target + slack * error
    return value >= target - slack * error


def cut_error(rescued, handed):
    """Standard error of the reduction rescued/handed, the rescues counted as Poisson."""
    if handed == 0:
        return float("inf")
    return np.sqrt(max(rescued, 1)) / handed


def mean_error(total, squares, n):
    if n == 0:
        return float("inf")
    mean = total / n
    return np.sqrt(max(squares / n - mean * mean, 0.0) / n)


def ending_header():
    flips = [f"u{low}" if high - low == 1 else f"u{low}-{high - 1}"
             for low, high in zip(FLIP_BINS, FLIP_BINS[1:])] + [f"u{FLIP_BINS[-1]}+"]
    return ["conv", "osc"] + flips


def report(points, totals, run, settings):
    """Lines and pass flag of the list-mode figures."""
    lines = []
    passed = True
    cut_only = True
    slack = run["slack"]
    if slack:
        lines.append(f"Short run: each target counts as met within {slack:g} standard errors "
                     f"of its figure, because {run['sent']} DCIs and {run['noise']} noise "
                     "candidates a point are too few to judge it exactly")
    for code in SENT_CODES + (PBCH_CODE,):
        point = points[code]["point"]
        if point is None:
            lines.append(f"{code_name(code)}: FAIL, SCL BLER does not cross {TARGET_BLER:g} "
                         f"in {points[code]['snrs'][0]} to {points[code]['snrs'][-1]} dB")
            if code != PBCH_CODE:
                passed = cut_only = False
            continue
        counts = totals[(SENT, code, 0)]
        decoded = counts["count"] - counts["empty"]
        single = counts["single_to_scl"] / decoded
        listed = counts["list_to_scl"] / decoded
        cut = 1.0 - counts["list_to_scl"] / max(counts["single_to_scl"], 1)
        error = cut_error(counts["single_to_scl"] - counts["list_to_scl"],
                          counts["single_to_scl"])
        iters = counts["resolved_iters"] / max(counts["list_resolved"], 1)
        single_iters = counts["single_resolved_iters"] / max(counts["single_resolved"], 1)
        line = (f"{code_name(code)} Es/N0 {point:+.2f} dB, {counts['count']} sent: handed to "
                f"SCL {100 * single:.2f} % single pass, {100 * listed:.2f} % list mode, "
                f"{100 * cut:.1f} % fewer")
        if code == PBCH_CODE:
            lines.append(f"{line} (no target); mean BP iterations of a resolved PBCH "
                         f"{iters:.2f} every attempt counted ({single_iters:.2f} single pass), "
                         f"{counts['extra'] / decoded:.3f} extra attempts a PBCH; "
                         f"false reports {counts['false']}")
            continue
        cut_ok = within(cut, TARGET_CUT, error, slack, upper=False)
        # iterations are at most 4 x 20, so a mean error below 1 is ample slack
        iters_ok = within(iters, TARGET_ITERS, 1.0 / np.sqrt(max(counts["list_resolved"], 1)),
                          slack, upper=True)
        false_ok = counts["false"] == 0
        lines.append(f"{line} (target >= {100 * TARGET_CUT:.0f} %): "
                     f"{'PASS' if cut_ok else 'FAIL'}")
        lines.append(f"{code_name(code)} mean BP iterations of a resolved DCI, every attempt "
                     f"counted: {iters:.2f} (target <= {TARGET_ITERS:g}; single pass "
                     f"{single_iters:.2f}): {'PASS' if iters_ok else 'FAIL'}")
        lines.append(f"{code_name(code)} false reports by BP: {counts['false']} (target 0): "
                     f"{'PASS' if false_ok else 'FAIL'}")
        passed &= cut_ok and iters_ok and false_ok
        cut_only &= false_ok
    for E in NOISE_ES:
        code = (DCI, E)
        point = points[code]["point"]
        if point is None:
            lines.append(f"noise E={E}: FAIL, no SCL BLER 1e-2 point")
            passed = cut_only = False
            continue
        counts = totals[(NOISE, code, 0)]
        decoded = counts["count"] - counts["empty"]
        extra = counts["extra"] / max(decoded, 1)
        error = mean_error(counts["extra"], counts["extra_squares"], decoded)
        ok = within(extra, TARGET_NOISE_EXTRA, error, slack, upper=True) and decoded > 0
        false_ok = counts["false"] == 0
        lines.append(f"noise E={E} Es/N0 {point:+.2f} dB, {counts['count']} candidates "
                     f"({counts['empty']} empty): mean extra attempts {extra:.3f} (target <= "
                     f"{TARGET_NOISE_EXTRA:g}), mean BP iterations {counts['iters'] / decoded:.2f} "
                     f"({counts['first_iters'] / decoded:.2f} single pass), false reports "
                     f"{counts['false']}: {'PASS' if ok and false_ok else 'FAIL'}")
        passed &= ok and false_ok
        cut_only &= ok and false_ok
    return lines, passed, cut_only


def statistics_lines(points, totals):
    """Ending statistics of the first attempt, and what the list mode made of them."""
    names = ending_header()
    lines = ["Endings of the first attempt that missed, % of decoded candidates (conv "
             "converged, osc oscillation, uA-B unconverged with smallest flip count A to B), "
             "and for sent DCIs the % of each ending that a later attempt resolved:",
             f"  {'':<22}" + "".join(f"{name:>8}" for name in names)]
    for code in ((DCI, 108),) + SENT_CODES + (PBCH_CODE,):
        for kind in (SENT, NOISE):
            counts = totals.get((kind, code, 0))
            if counts is None:
                continue
            decoded = max(counts["count"] - counts["empty"], 1)
            label = f"{code_name(code)} {KIND_NAMES[kind]}"
            lines.append(f"  {label:<22}" + "".join(f"{100 * value / decoded:>8.2f}"
                                                    for value in counts["endings"]))
            if kind == SENT:
                rescued = counts["rescued_by_ending"]
                shares = [f"{100 * r / e:>8.1f}" if e else f"{'-':>8}"
                          for r, e in zip(rescued, counts["endings"])]
                lines.append(f"  {'  resolved later':<22}" + "".join(shares))
            else:
                extra = counts["extra_by_ending"]
                shares = [f"{e / n:>8.2f}" if n else f"{'-':>8}"
                          for e, n in zip(extra, counts["endings"])]
                lines.append(f"  {'  extra attempts':<22}" + "".join(shares))
    return lines


def measure(run, settings, seed, pool):
    codes = tuple(sorted(set(SENT_CODES + ((DCI, 108), PBCH_CODE))))
    points = scl_points(codes, run["scl"], seed, pool)
    items = []
    for code in codes:
        point = points[code]["point"]
        if point is None:
            continue
        items += chunks(SENT, code, 0, point, run["sent"], seed, settings)
        if code[0] == DCI and code[1] in NOISE_ES:
            items += chunks(NOISE, code, 0, point, run["noise"], seed, settings)
    totals = accumulate(pool.imap_unordered(run_chunk, items))
    return points, totals


# ---------------------------------------------------------------------------
# Gate study
# ---------------------------------------------------------------------------
def evaluate(arrays, flips, conv, osc):
    """Extra attempts, total iterations and outcome of every job under one gate."""
    cls, iters, min_flips = arrays["cls"], arrays["iters"], arrays["flips"]
    right, false = arrays["right"], arrays["false"]
    jobs = cls.shape[0]
    attempt = np.zeros(jobs, dtype=np.int64)
    total = iters[:, 0].astype(np.int64)
    going = (cls[:, 0] != bp.CLASS_RESOLVED) & arrays["decoded"]
    for step in range(1, cls.shape[1]):
        before = step - 1
        gate = (((cls[:, before] == bp.CLASS_CONVERGED) & bool(conv))
                | ((cls[:, before] == bp.CLASS_OSCILLATION) & bool(osc))
                | ((cls[:, before] == bp.CLASS_UNCONVERGED) & (min_flips[:, before] <= flips)))
        going &= gate
        attempt[going] = step
        total[going] += iters[going, step]
        going &= cls[:, step] != bp.CLASS_RESOLVED
    rows = np.arange(jobs)
    return attempt, total, right[rows, attempt], false[rows, attempt]


def study(seed, pool, settings):
    lines = [f"Gate study: every extra attempt run on every first-attempt miss, BP_AMP in "
             f"{STUDY_AMPS}, BP_SEED {settings.seed:#06x}, {STUDY['sent']} DCIs and "
             f"{STUDY['noise']} noise candidates a point"]
    codes = tuple(sorted({(DCI, E) for E in NOISE_ES}))
    points = scl_points(codes, STUDY["scl"], seed, pool)
    lines += sweep_lines(points, STUDY["scl"])
    items = []
    for code in codes:
        if points[code]["point"] is None:
            lines.append(f"{code_name(code)}: no SCL BLER 1e-2 point, study not run")
            return lines
        items += chunks(SENT, code, 0, points[code]["point"], STUDY["sent"], seed, settings,
                        study=True)
        items += chunks(NOISE, code, 0, points[code]["point"], STUDY["noise"], seed, settings,
                        study=True)
    data = collect(pool.imap_unordered(run_chunk, items))

    lines.append("Share of first-attempt misses that an ungated attempt 1, 2 or 3 resolves, by "
                 "first ending, and the same share of noise candidates that a later attempt "
                 "reports (false):")
    names = ending_header()
    for amp_index, amp in enumerate(STUDY_AMPS):
        for code in codes:
            sent = {name: value[amp_index] if name != "decoded" else value
                    for name, value in data[(SENT, code)].items()}
            missed = sent["decoded"] & (sent["cls"][:, 0] != bp.CLASS_RESOLVED)
            index = ending_index(sent["cls"][:, 0].astype(np.int64),
                                 sent["flips"][:, 0].astype(np.int64))
            later = sent["right"][:, 1:].any(axis=1)
            cells = []
            for column, name in enumerate(names):
                rows = missed & (index == column)
                cells.append(f"{name} {later[rows].sum()}/{rows.sum()}")
            lines.append(f"  AMP {amp:>2} {code_name(code)}: " + ", ".join(cells))
            if amp_index == 0:
                for kind in (SENT, NOISE):
                    arrays = data[(kind, code)]
                    decoded = arrays["decoded"]
                    first_missed = decoded & (arrays["cls"][0, :, 0] != bp.CLASS_RESOLVED)
                    counts = ending_counts(arrays["cls"][0, :, 0].astype(np.int64),
                                           arrays["flips"][0, :, 0].astype(np.int64),
                                           first_missed)
                    iters = arrays["iters"][0, first_missed, 0].mean()
                    lines.append(f"    first endings of {KIND_NAMES[kind]}, % of "
                                 f"{decoded.sum()}: "
                                 + ", ".join(f"{name} {100 * value / decoded.sum():.2f}"
                                             for name, value in zip(names, counts))
                                 + f"; mean iterations of a miss {iters:.2f}")

    header = (f"  {'AMP':>3} {'FLIPS':>5} {'CONV':>4} {'OSC':>3}"
              + "".join(f"{'cut ' + str(E):>10}{'it ' + str(E):>8}" for _, E in SENT_CODES)
              + "".join(f"{'noise ' + str(E):>10}" for E in NOISE_ES) + f"{'false':>6}")
    lines.append("Gate settings that meet every target (cut: fewer DCIs to SCL than the "
                 "single pass; it: mean BP iterations of a resolved DCI, every attempt; "
                 "noise: mean extra attempts of a noise candidate):")
    lines.append(header)
    rows = []
    for amp_index, amp in enumerate(STUDY_AMPS):
        for flips in STUDY_FLIPS:
            for conv in (0, 1):
                for osc in (0, 1):
                    figures = {}
                    false_total = 0
                    for code in codes:
                        for kind in (SENT, NOISE):
                            arrays = {name: value[amp_index] if name != "decoded" else value
                                      for name, value in data[(kind, code)].items()}
                            attempt, total, right, false = evaluate(arrays, flips, conv, osc)
                            decoded = arrays["decoded"]
                            false_total += int(false.sum())
                            if kind == NOISE:
                                figures[("noise", code[1])] = attempt[decoded].mean()
                            else:
                                first_right = arrays["right"][:, 0]
                                single = (decoded & ~first_right).sum()
                                listed = (decoded & ~(right | false)).sum()
                                figures[("cut", code[1])] = 1 - listed / max(single, 1)
                                figures[("it", code[1])] = total[right].mean()
                    meets = (all(figures[("cut", E)] >= TARGET_CUT for _, E in SENT_CODES)
                             and all(figures[("it", E)] <= TARGET_ITERS for _, E in SENT_CODES)
                             and all(figures[("noise", E)] <= TARGET_NOISE_EXTRA
                                     for E in NOISE_ES))
                    rows.append((meets, amp, flips, conv, osc, figures, false_total))
    for meets, amp, flips, conv, osc, figures, false_total in rows:
        if not meets:
            continue
        lines.append(f"  {amp:>3} {flips:>5} {conv:>4} {osc:>3}"
                     + "".join(f"{100 * figures[('cut', E)]:>9.1f}%{figures[('it', E)]:>8.2f}"
                               for _, E in SENT_CODES)
                     + "".join(f"{figures[('noise', E)]:>10.3f}" for E in NOISE_ES)
                     + f"{false_total:>6}")
    if not any(row[0] for row in rows):
        lines.append("  none")
    lines.append("Every gate setting with CONV 1 and OSC 1, and FLIPS 0 with CONV and OSC "
                 "off in turn:")
    lines.append(header)
    for meets, amp, flips, conv, osc, figures, false_total in rows:
        if not ((conv and osc) or (flips == 0 and conv + osc == 1)):
            continue
        lines.append(f"  {amp:>3} {flips:>5} {conv:>4} {osc:>3}"
                     + "".join(f"{100 * figures[('cut', E)]:>9.1f}%{figures[('it', E)]:>8.2f}"
                               for _, E in SENT_CODES)
                     + "".join(f"{figures[('noise', E)]:>10.3f}" for E in NOISE_ES)
                     + f"{false_total:>6}")
    lines.append("Best cut at each AMP with every noise figure within its target:")
    for amp in STUDY_AMPS:
        best = None
        for meets, row_amp, flips, conv, osc, figures, false_total in rows:
            if row_amp != amp:
                continue
            if any(figures[("noise", E)] > TARGET_NOISE_EXTRA for E in NOISE_ES):
                continue
            worst = min(figures[("cut", E)] for _, E in SENT_CODES)
            if best is None or worst > best[0]:
                best = (worst, flips, conv, osc, figures)
        if best is None:
            lines.append(f"  AMP {amp}: none")
            continue
        worst, flips, conv, osc, figures = best
        lines.append(f"  AMP {amp}: FLIPS {flips} CONV {conv} OSC {osc}: "
                     + ", ".join(f"cut {100 * figures[('cut', E)]:.1f} % it "
                                 f"{figures[('it', E)]:.2f} at E={E}" for _, E in SENT_CODES)
                     + "; noise " + ", ".join(f"{figures[('noise', E)]:.3f}" for E in NOISE_ES))
    return lines


# ---------------------------------------------------------------------------
# Main
# ---------------------------------------------------------------------------
def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("--short", action="store_true", help="fewer codewords, for CI")
    parser.add_argument("--study", action="store_true",
                        help="run every attempt ungated and evaluate the gate settings")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--seed", type=int, default=4)
    parser.add_argument("--bp-seed", type=lambda text: int(text, 0), default=None,
                        help="BP_SEED of the study instead of its reset value")
    parser.add_argument("--amps", type=int, nargs="+", default=None,
                        help="BP_AMP values of the study")
    args = parser.parse_args(argv)

    start = time.time()
    settings = SETTINGS
    if args.bp_seed is not None:
        settings = replace(settings, seed=args.bp_seed)
    if args.amps:
        global STUDY_AMPS
        STUDY_AMPS = tuple(args.amps)
    with multiprocessing.Pool(args.jobs) as pool:
        if args.study:
            for line in study(args.seed, pool, settings):
                print(line, flush=True)
            print(f"Gate study done ({time.time() - start:.0f} s)")
            return 0
        run = RUNS["short" if args.short else "long"]
        print(f"BP list mode, {'short' if args.short else 'long'} run: TERM {settings.term} "
              f"BP_ITER {settings.iter_cap} BP_SCALE {settings.scale} BP_SHIFT {settings.shift} "
              f"BP_STABLE {settings.stable} BP_OSC {settings.osc} BP_NOPROG {settings.noprog}, "
              f"BP_LIST {settings.bp_list}, BP_AMP {settings.amp} BP_SEED {settings.seed:#06x} "
              f"BP_GATE FLIPS {settings.gate_flips} CONV {settings.gate_conv} OSC "
              f"{settings.gate_osc}; K=64 L={LIST_SIZE}, {len(RNTIS)} RNTIs, seed {args.seed}")
        points, totals = measure(run, settings, args.seed, pool)
    for line in sweep_lines(points, run["scl"]):
        print(line)
    for line in statistics_lines(points, totals):
        print(line)
    lines, passed, cut_only = report(points, totals, run, settings)
    for line in lines:
        print(line)
    if not passed and cut_only:
        # the known misses of the specification's figures, told apart from any other failure
        print("BP list mode target missed: only the SCL share or the iterations, "
              "every other target met")
    print(f"BP list mode targets {'met' if passed else 'missed'} ({time.time() - start:.0f} s)")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
