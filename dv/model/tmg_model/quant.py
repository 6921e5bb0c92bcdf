# ---------------------------------------------------------------------------
# quant.py : adaptive LLR quantization on the bit-exact model
# ---------------------------------------------------------------------------
"""DCI BLER and BP share of rate recovery's two modes at several demapper scales.

Run ``python3 -m tmg_model.quant --help`` from dv/model.
"""

import argparse
import multiprocessing
import os
import sys
import time

import numpy as np

from . import (bler, bp, bp_target, chains, channel, codecon, construct, ratematch, ratercv,
               scl_fixed, scl_float)

# ---------------------------------------------------------------------------
# Settings and targets
# ---------------------------------------------------------------------------
PAYLOAD = 40
RNTIS = (0x4601, 0x1C2B, 0x8D37, 0xFFFF)
LIST_SIZE = 8
CHUNK = 500

SCALES = (2, 4, 8, 16)
TARGET_SCALES = (4, 8, 16)
LINKED_SCALES = (4, 16)
BP_SCALE = 16
TARGET_ES = (216, 864)
STUDY_TARGETS = (4, 6, 8, 10, 12, 16)

MAX_GAP = 0.25
TARGET_BLER = 1e-2

# Es/N0 grids in dB around BLER 1e-2; a linked pair has twice the energy
GRIDS = {
    (108, False): (2.25, 2.5, 2.75, 3.0, 3.25, 3.5, 3.75, 4.0),
    (216, False): (-1.75, -1.5, -1.25, -1.0, -0.75, -0.5, -0.25, 0.0),
    (864, False): (-8.25, -8.0, -7.75, -7.5, -7.25, -7.0, -6.75, -6.5),
    (864, True): (-11.25, -11.0, -10.75, -10.5, -10.25, -10.0, -9.75, -9.5),
}
SHORT_GRIDS = {
    (216, False): (-1.75, -1.25, -0.75, -0.25, 0.25),
    (864, False): (-8.25, -7.75, -7.25, -6.75, -6.25),
}
STUDY_GRIDS = {
    (216, False): (-1.5, -1.25, -1.0, -0.75, -0.5, -0.25),
    (864, False): (-8.0, -7.75, -7.5, -7.25, -7.0, -6.75),
}

# The study takes BP at the release's SCL BLER 1e-3 points instead of a sweep
STUDY_BP_POINTS = {216: -0.20, 864: -6.62}

# SCL sweeps of the BP target around those points
SWEEPS = {
    216: (-0.5, -0.25, 0.0, 0.25),
    864: (-7.0, -6.75, -6.5, -6.25),
}

# The short run has fewer codewords, so its limits carry slack
RUNS = {
    "long": {"codewords": 4000, "grids": GRIDS, "scl": 100_000, "bp": 20_000,
             "sweeps": SWEEPS, "gap_slack": 0.0, "share_slack": 0.0,
             "iters_slack": 0.0},
    "short": {"codewords": 2000, "grids": SHORT_GRIDS, "scl": 8_000, "bp": 2_000,
              "sweeps": bp_target.SHORT_GRIDS, "gap_slack": 0.15, "share_slack": 0.05,
              "iters_slack": 0.5},
    "study": {"codewords": 2000, "grids": STUDY_GRIDS, "scl": 0, "bp": 4_000,
              "sweeps": None, "gap_slack": 0.0, "share_slack": 0.0, "iters_slack": 0.0},
}

GAP = 0
SWEEP = 1
BP_POINT = 2

SHIFT_COUNT = ratercv.SHIFT_MAX - ratercv.SHIFT_MIN + 1


# ---------------------------------------------------------------------------
# Codewords and configurations
# ---------------------------------------------------------------------------
def code_tables(E):
    K = PAYLOAD + 24
    N = construct.select_n(K, E, construct.N_MAX_DOWNLINK)
    return codecon.build_tables(codecon.JOB_DCI, N.bit_length() - 1, K, E)


def configs(E, linked, study):
    """(scale, quant, target) of one grid; target 0 in mode 0."""
    scales = LINKED_SCALES if linked else SCALES
    chosen = [(scale, 0, 0) for scale in scales]
    chosen += [(scale, 1, ratercv.TARGET_RESET) for scale in scales]
    if study and not linked:
        chosen += [(scale, 1, target) for scale in SCALES for target in study
                   if target != ratercv.TARGET_RESET]
    return tuple(chosen)


def transmit(E, count, es_n0_db, rng, linked, rnti):
    """Payloads and exact LLRs in nats, a second buffer of the same words when linked."""
    payload = rng.integers(0, 2, (count, PAYLOAD)).astype(np.uint8)
    bits = chains.dci_encode(payload, rnti, E)
    llr = channel.qpsk_llr(bits, es_n0_db, rng)
    second = channel.qpsk_llr(bits, es_n0_db, rng) if linked else None
    return payload, llr, second


def recover(tables, llr, second, scale, quant, target):
    """Store slots, empty flags and shifts of one demapper scale and mode."""
    linked = None if second is None else channel.quantize(second, scale).astype(np.int64)
    primary = channel.quantize(llr, scale).astype(np.int64)
    return ratercv.recover(primary, tables.K, tables.N, linked_bytes=linked, quant=quant,
                           target=target or ratercv.TARGET_RESET, with_shift=True)


def correct(found, payload, rnti_index, sent, sent_index):
    return found & (payload == sent).all(axis=1) & (rnti_index == sent_index)


# ---------------------------------------------------------------------------
# Work items
# ---------------------------------------------------------------------------
def gap_chunk(E, linked, es_n0_db, count, rng, sent_index, chosen):
    tables = code_tables(E)
    code = chains.dci_code(PAYLOAD, E)
    payload, llr, second = transmit(E, count, es_n0_db, rng, linked, RNTIS[sent_index])

    combined = llr if second is None else llr + second
    reference = scl_float.scl_decode(ratematch.rate_recover(combined, tables.K, tables.N),
                                     code, LIST_SIZE, metric=scl_float.EXACT)
    selection = scl_float.select_dci(reference, list(RNTIS))
    float_ok = correct(selection.found, selection.block[:, :PAYLOAD], selection.rnti_index,
                       payload, sent_index)
    counts = {"codewords": count, "float": int(count - float_ok.sum())}

    for config in chosen:
        slot, empty, shift = recover(tables, llr, second, *config)
        result = scl_fixed.decode_scl_batch(slot, tables, LIST_SIZE, list(RNTIS))
        ok = ~empty & correct(result.found, result.payload, result.rnti_index, payload,
                              sent_index)
        counts[config] = {"errors": int(count - ok.sum()),
                          "shifts": np.bincount(shift - ratercv.SHIFT_MIN,
                                                minlength=SHIFT_COUNT)}
    return counts


def sweep_chunk(E, es_n0_db, count, rng, sent_index, target):
    tables = code_tables(E)
    payload, llr, _ = transmit(E, count, es_n0_db, rng, False, RNTIS[sent_index])
    slot, empty, _ = recover(tables, llr, None, BP_SCALE, 1, target)
    result = scl_fixed.decode_scl_batch(slot, tables, LIST_SIZE, list(RNTIS))
    ok = ~empty & correct(result.found, result.payload, result.rnti_index, payload, sent_index)
    return {"codewords": count, "errors": int(count - ok.sum())}


def bp_chunk(E, es_n0_db, count, rng, sent_index, targets):
    """BP on sent DCIs at the SCL BLER 1e-3 point, mode 0 and the adaptive targets."""
    tables = code_tables(E)
    payload, llr, _ = transmit(E, count, es_n0_db, rng, False, RNTIS[sent_index])
    counts = {"codewords": count}
    for target in (0,) + tuple(targets):
        slot, empty, shift = recover(tables, llr, None, BP_SCALE, int(target > 0), target)
        result = bp.bp_decode_batch(slot, tables, list(RNTIS), settings=bp_target.SETTINGS)
        found = result.found & ~empty
        ok = correct(found, result.payload, result.rnti_idx, payload, sent_index)
        scl = scl_fixed.decode_scl_batch(slot, tables, LIST_SIZE, list(RNTIS))
        scl_ok = ~empty & correct(scl.found, scl.payload, scl.rnti_index, payload, sent_index)
        counts[target] = {"resolved": int(ok.sum()), "iters": int(result.iters[ok].sum()),
                          "false": int((found & ~ok).sum()),
                          "scl_errors": int(count - scl_ok.sum()),
                          "shifts": np.bincount(shift - ratercv.SHIFT_MIN,
                                                minlength=SHIFT_COUNT)}
    return counts


def run_chunk(item):
    kind, E, linked, key, es_n0_db, count, seed, index, payload = item
    rng = np.random.default_rng(seed)
    sent_index = index % len(RNTIS)
    if kind == GAP:
        counts = gap_chunk(E, linked, es_n0_db, count, rng, sent_index, payload)
    elif kind == SWEEP:
        counts = sweep_chunk(E, es_n0_db, count, rng, sent_index, payload)
    else:
        counts = bp_chunk(E, es_n0_db, count, rng, sent_index, payload)
    return (kind, E, linked, key), counts


def chunks(kind, E, linked, key, es_n0_db, total, seed, payload):
    items = []
    for index, start in enumerate(range(0, total, CHUNK)):
        sequence = np.random.SeedSequence([seed, kind, E, int(linked), key, index])
        items.append((kind, E, linked, key, es_n0_db, min(CHUNK, total - start),
                      int(sequence.generate_state(1)[0]), index, payload))
    return items


def merge(into, counts):
    for name, value in counts.items():
        if isinstance(value, dict):
            merge(into.setdefault(name, {}), value)
        else:
            into[name] = into.get(name, 0) + value


def accumulate(results):
    totals = {}
    for key, counts in results:
        merge(totals.setdefault(key, {}), counts)
    return totals


# ---------------------------------------------------------------------------
# Measurement
# ---------------------------------------------------------------------------
def measure(run, seed, pool, es_list, study, with_bp, linked_pairs):
    grids = {key: grid for key, grid in run["grids"].items()
             if key[0] in es_list and (linked_pairs or not key[1])}
    items = []
    for (E, linked), grid in grids.items():
        chosen = configs(E, linked, study)
        for key, snr in enumerate(grid):
            items += chunks(GAP, E, linked, key, snr, run["codewords"], seed, chosen)
    bp_es = [E for E in TARGET_ES if E in es_list] if with_bp else []
    targets = sorted({ratercv.TARGET_RESET, *study})
    if run["sweeps"] is None:
        for E in bp_es:
            items += chunks(BP_POINT, E, False, 0, STUDY_BP_POINTS[E], run["bp"], seed,
                            tuple(targets))
    else:
        for E in bp_es:
            for key, snr in enumerate(run["sweeps"][E]):
                items += chunks(SWEEP, E, False, key, snr, run["scl"], seed,
                                ratercv.TARGET_RESET)
    totals = accumulate(pool.imap_unordered(run_chunk, items))

    report = {"gaps": {}, "bp": {}}
    for (E, linked), grid in grids.items():
        points = [totals[(GAP, E, linked, key)] for key in range(len(grid))]
        report["gaps"][(E, linked)] = {"snrs": list(grid), "points": points,
                                       "configs": configs(E, linked, study)}

    items = []
    for E in bp_es:
        if run["sweeps"] is None:
            report["bp"][E] = {"snrs": [], "rates": [], "point": STUDY_BP_POINTS[E],
                               "counts": totals[(BP_POINT, E, False, 0)]}
            continue
        snrs = list(run["sweeps"][E])
        rates = [totals[(SWEEP, E, False, key)]["errors"] / run["scl"]
                 for key in range(len(snrs))]
        point = bler.crossing(snrs, rates, bp_target.TARGET_BLER, floor=0.5 / run["scl"])
        report["bp"][E] = {"snrs": snrs, "rates": rates, "point": point}
        if point is not None:
            items += chunks(BP_POINT, E, False, 0, point, run["bp"], seed, tuple(targets))
    measured = accumulate(pool.imap_unordered(run_chunk, items))
    for E in bp_es:
        if report["bp"][E]["point"] is not None and "counts" not in report["bp"][E]:
            report["bp"][E]["counts"] = measured[(BP_POINT, E, False, 0)]
    return report


def gap_of(entry, config):
    snrs = entry["snrs"]
    floor = 0.5 / entry["points"][0]["codewords"]
    fixed = [point[config]["errors"] / point["codewords"] for point in entry["points"]]
    reference = [point["float"] / point["codewords"] for point in entry["points"]]
    fixed_at = bler.crossing(snrs, fixed, TARGET_BLER, floor)
    float_at = bler.crossing(snrs, reference, TARGET_BLER, floor)
    gap = None if fixed_at is None or float_at is None else fixed_at - float_at
    return gap, float_at


def shifts_near(entry, config, snr):
    """Shift counts at the grid point nearest snr (the float crossing)."""
    if snr is None:
        snr = entry["snrs"][len(entry["snrs"]) // 2]
    key = int(np.argmin([abs(value - snr) for value in entry["snrs"]]))
    return entry["snrs"][key], entry["points"][key][config]["shifts"]


def shift_text(shifts):
    total = max(int(np.sum(shifts)), 1)
    return " ".join(f"{100 * value / total:5.1f}" for value in shifts)


def end_share(shifts):
    return (shifts[0] + shifts[-1]) / max(int(np.sum(shifts)), 1)


# ---------------------------------------------------------------------------
# Report
# ---------------------------------------------------------------------------
def gap_lines(report, run):
    limit = MAX_GAP + run["gap_slack"]
    lines = [f"Gap to the float list-8 decoder at BLER 1e-2 in dB, QUANT_M "
             f"{ratercv.TARGET_RESET}; shares of s = -2 .. +4 in % at the grid point nearest "
             f"the float crossing, adaptive mode",
             f"{'E':>4} {'pair':>5} {'c':>3} {'float at':>9} {'mode 0':>7} {'adaptive':>9} "
             f"{'target':>7} {'result':>7}  {'at':>6}  s: " +
             " ".join(f"{shift:>5d}" for shift in range(ratercv.SHIFT_MIN,
                                                         ratercv.SHIFT_MAX + 1))]
    failures = []
    for (E, linked), entry in sorted(report["gaps"].items()):
        scales = LINKED_SCALES if linked else SCALES
        for scale in scales:
            plain, float_at = gap_of(entry, (scale, 0, 0))
            adaptive, _ = gap_of(entry, (scale, 1, ratercv.TARGET_RESET))
            targeted = not linked and E in TARGET_ES and scale in TARGET_SCALES
            verdict = "-"
            if targeted:
                verdict = "pass" if adaptive is not None and adaptive <= limit else "FAIL"
                if verdict == "FAIL":
                    measured = "not measured" if adaptive is None else f"{adaptive:+.2f} dB"
                    failures.append(f"E={E} c={scale}: adaptive gap {measured} against "
                                    f"{limit:.2f} dB")
            at, shifts = shifts_near(entry, (scale, 1, ratercv.TARGET_RESET), float_at)
            lines.append(f"{E:>4} {'yes' if linked else 'no':>5} {scale:>3} "
                         f"{fmt(float_at, '+9.2f'):>9} {fmt(plain, '+7.2f'):>7} "
                         f"{fmt(adaptive, '+9.2f'):>9} "
                         f"{(f'{limit:.2f}' if targeted else '-'):>7} {verdict:>7}  "
                         f"{at:+6.2f}  s: {shift_text(shifts)}")
    return lines, failures


def fmt(value, spec):
    return "none" if value is None else format(value, spec)


def curve_lines(report):
    lines = []
    for (E, linked), entry in sorted(report["gaps"].items()):
        configs_shown = [config for config in entry["configs"]
                         if config[2] in (0, ratercv.TARGET_RESET)]
        lines.append(f"BLER E={E}{' linked pair' if linked else ''}, "
                     f"{entry['points'][0]['codewords']} codewords a point: Es/N0, float, then "
                     + ", ".join(f"c={c} {'adaptive' if quant else 'mode 0'}"
                                 for c, quant, _ in configs_shown))
        for snr, point in zip(entry["snrs"], entry["points"]):
            rates = [point["float"]] + [point[config]["errors"] for config in configs_shown]
            lines.append(f"  {snr:+6.2f} " + " ".join(
                f"{rate / point['codewords']:7.4f}" for rate in rates))
    return lines


def study_lines(report, study):
    targets = sorted({ratercv.TARGET_RESET, *study})
    lines = ["QUANT_M study, adaptive mode: gap in dB at BLER 1e-2 / share of jobs with s at "
             "an end of -2..+4 in % at the grid point nearest the float crossing"]
    lines.append(f"{'E':>4} {'c':>3} " + " ".join(f"{f'M={target}':>14}" for target in targets))
    worst = {target: -np.inf for target in targets}
    for (E, linked), entry in sorted(report["gaps"].items()):
        if linked:
            continue
        for scale in SCALES:
            cells = []
            for target in targets:
                config = (scale, 1, target)
                gap, float_at = gap_of(entry, config)
                _, shifts = shifts_near(entry, config, float_at)
                cells.append(f"{fmt(gap, '+.2f'):>6} / {100 * end_share(shifts):5.1f}")
                if E in TARGET_ES and scale in TARGET_SCALES:
                    worst[target] = max(worst[target], np.inf if gap is None else gap)
            lines.append(f"{E:>4} {scale:>3} " + " ".join(f"{cell:>14}" for cell in cells))
    lines.append("worst gap at E = 216 and 864, c = 4, 8 and 16: " + ", ".join(
        f"M={target} {worst[target]:+.2f}" for target in targets))
    return lines


def bp_lines(report, run, study):
    share_limit = bp_target.TARGET_SHARE - run["share_slack"]
    iters_limit = bp_target.TARGET_ITERS + run["iters_slack"]
    targets = sorted({ratercv.TARGET_RESET, *study})
    if run["sweeps"] is None:
        head = (f"BP at c = {BP_SCALE} at the release's SCL BLER 1e-3 points, {run['bp']} DCIs, "
                f"judged against the BP target's limits for comparison only")
    else:
        head = (f"BP target at c = {BP_SCALE}, at the Es/N0 where the adaptive mode's list-8 "
                f"SCL reaches BLER 1e-3 (SCL {run['scl']} codewords a point, BP {run['bp']} "
                f"DCIs)")
    lines = [f"{head}: resolved share (target >= {100 * share_limit:.0f} %), mean iterations "
             f"of those resolved (target <= {iters_limit:g})"]
    failures = []
    for E, entry in sorted(report["bp"].items()):
        sweep = ", ".join(f"{snr:+.2f} dB {rate:.2e}" for snr, rate in
                          zip(entry["snrs"], entry["rates"]))
        if sweep:
            lines.append(f"  E={E} SCL sweep, adaptive c={BP_SCALE}: {sweep}")
        if entry["point"] is None:
            lines.append(f"  E={E}: SCL BLER does not cross 1e-3 in the sweep: FAIL")
            failures.append(f"E={E}: BP point not found")
            continue
        counts = entry["counts"]
        total = counts["codewords"]
        for target in [0] + targets:
            cell = counts[target]
            share = cell["resolved"] / total
            iters = cell["iters"] / max(cell["resolved"], 1)
            name = "mode 0" if target == 0 else f"adaptive M={target}"
            line = (f"  E={E} Es/N0 {entry['point']:+.2f} dB {name:>15}: resolved "
                    f"{100 * share:5.1f} %, iterations {iters:5.2f}, SCL BLER "
                    f"{cell['scl_errors'] / total:.1e}, false {cell['false']}, s: "
                    f"{shift_text(cell['shifts'])}")
            if target == ratercv.TARGET_RESET:
                ok = share >= share_limit and iters <= iters_limit and cell["false"] == 0
                line += f"  {'pass' if ok else 'FAIL'}"
                if not ok:
                    failures.append(f"E={E}: BP resolved {100 * share:.1f} %, iterations "
                                    f"{iters:.2f}, false {cell['false']}")
            lines.append(line)
    return lines, failures


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("--short", action="store_true",
                        help="fewer codewords, E = 216 and 864 only, limits with slack")
    parser.add_argument("--e", type=int, nargs="+", default=None, choices=(108, 216, 864))
    parser.add_argument("--study", type=int, nargs="*", default=None,
                        help="evaluate these QUANT_M values on the same codewords "
                             f"(default {' '.join(map(str, STUDY_TARGETS))}) near BLER 1e-2, "
                             "2,000 codewords a point, BP at the release's SCL BLER 1e-3 "
                             "points")
    parser.add_argument("--codewords", type=int, default=None,
                        help="codewords a point of the BLER grids")
    parser.add_argument("--no-bp", action="store_true", help="skip the BP target")
    parser.add_argument("--no-linked", action="store_true", help="skip the linked pairs")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--seed", type=int, default=5)
    args = parser.parse_args(argv)

    study = () if args.study is None else tuple(args.study or STUDY_TARGETS)
    name = "study" if study else "short" if args.short else "long"
    run = dict(RUNS[name])
    if args.codewords:
        run["codewords"] = args.codewords
    es_list = args.e or ([108, 216, 864] if name == "long" else list(TARGET_ES))
    start = time.time()
    print(f"Adaptive LLR quantization, {name} run: DCI K=64 "
          f"L={LIST_SIZE}, {len(RNTIS)} RNTIs, QPSK over AWGN, demapper byte round(c L) "
          f"saturated to +-127, QUANT_M {ratercv.TARGET_RESET}, seed {args.seed}")
    with multiprocessing.Pool(args.jobs) as pool:
        report = measure(run, args.seed, pool, es_list, study, not args.no_bp,
                         not args.no_linked and name == "long")

    failures = []
    for line in curve_lines(report):
        print(line)
    lines, missed = gap_lines(report, run)
    failures += missed
    if study:
        lines += study_lines(report, study)
    bp_text, missed = bp_lines(report, run, study)
    failures += missed
    for line in lines + bp_text:
        print(line)
    if study:
        print(f"Study run: {len(failures)} points outside the limits above, which only the "
              f"long run judges")
        failures = []
    for reason in failures:
        print(f"FAIL: {reason}")
    print(f"Quantization targets {'missed' if failures else 'met'} "
          f"({time.time() - start:.0f} s)")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
