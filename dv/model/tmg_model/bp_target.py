# ---------------------------------------------------------------------------
# bp_target.py : BP resolution share at SCL BLER 1e-3
# ---------------------------------------------------------------------------
"""BP target of DCI with K = 64 (A = 40) on QPSK over AWGN.

For each E the bit-exact list-8 SCL decoder is swept over Es/N0 to find where
its BLER crosses 1e-3. Fresh DCIs are then sent at that Es/N0, and the BP pass
with the chosen settings is run on every one of them. The run fails when BP
resolves fewer than 80 % of the transmitted DCIs, when their mean iteration
count is above 8, or when BP reports a payload that was not sent. Run
``python3 -m tmg_model.bp_target --help`` from dv/model.
"""

import argparse
import multiprocessing
import os
import sys
import time

import numpy as np

from . import bler, bp, chains, channel, codecon, construct, ratercv, scl_fixed

# ---------------------------------------------------------------------------
# Targets and settings
# ---------------------------------------------------------------------------
PAYLOAD = 40
RNTI = 0x4601
LIST_SIZE = 8
TARGET_BLER = 1e-3
TARGET_SHARE = 0.80
TARGET_ITERS = 8.0
CHUNK = 1000

# BP settings of the target: descriptor fields TERM, BP_ITER and BP_SCALE, and
# registers BP_SHIFT, BP_STABLE, BP_OSC and BP_NOPROG
SETTINGS = bp.BpSettings(term=bp.TERM_CRC, iter_cap=20, scale=14, shift=0, stable=2, osc=2,
                         noprog=5)

# Es/N0 grids in dB that bracket the SCL BLER 1e-3 point
GRIDS = {
    216: (-1.0, -0.75, -0.5, -0.25, 0.0, 0.25, 0.5, 0.75),
    864: (-7.0, -6.75, -6.5, -6.25, -6.0, -5.75, -5.5, -5.25),
}
SHORT_GRIDS = {
    216: (-0.5, 0.0, 0.5, 1.0),
    864: (-7.0, -6.5, -6.0, -5.5),
}

# Codewords per SCL grid point and at the BP point
RUNS = {
    "long": {"scl": 100_000, "bp": 20_000, "noise": 4_000, "grids": GRIDS},
    "short": {"scl": 8_000, "bp": 2_000, "noise": 1_000, "grids": SHORT_GRIDS},
}

SCL = 0
BP = 1
NOISE = 2

# Tests that qualify a word for the CRC test: the block's rule first, then the
# alternatives that --compare measures beside it
RULES = {
    "G or unchanged": lambda g_pass, unchanged: g_pass | unchanged,
    "G only": lambda g_pass, unchanged: g_pass,
    "unchanged only": lambda g_pass, unchanged: unchanged,
}
BLOCK_RULE = "G or unchanged"


# ---------------------------------------------------------------------------
# Work items
# ---------------------------------------------------------------------------
def dci_tables(E):
    K = PAYLOAD + 24
    N = construct.select_n(K, E, construct.N_MAX_DOWNLINK)
    return codecon.build_tables(codecon.JOB_DCI, N.bit_length() - 1, K, E)


def noise_slot(tables, E, es_n0_db, count, rng):
    """Demapper output with no DCI on the channel (a candidate nobody sent)."""
    variance = 10.0 ** (-es_n0_db / 10.0)
    received = rng.normal(0.0, np.sqrt(variance / 2.0), (count, E))
    llr = channel.quantize(2.0 * np.sqrt(2.0) * received / variance)
    slot, _ = ratercv.recover(llr.astype(np.int64), tables.K, tables.N)
    return slot


def run_chunk(item):
    """One chunk of codewords; returns (kind, E, key, counts)."""
    kind, E, key, es_n0_db, count, seed, settings, rule = item
    rng = np.random.default_rng(seed)
    tables = dci_tables(E)
    bp.qualified = RULES[rule]

    if kind == NOISE:
        slot = noise_slot(tables, E, es_n0_db, count, rng)
        empty = ratercv.is_empty(slot, tables.K, tables.E, tables.N)
        result = bp.bp_decode_batch(slot, tables, [RNTI], settings=settings)
        counts = {"passes": count, "iters": int(result.iters[~empty].sum()),
                  "false": int((result.found & ~empty).sum()),
                  "classes": np.bincount(result.cls, minlength=6)}
        return kind, E, key, counts

    payload = rng.integers(0, 2, (count, PAYLOAD)).astype(np.uint8)
    bits = chains.dci_encode(payload, RNTI, E)
    llr = channel.llr_bytes(bits, es_n0_db, rng)
    slot, empty = ratercv.recover(llr.astype(np.int64), tables.K, tables.N)

    # an empty slot completes as not found without a decode
    scl = scl_fixed.decode_scl_batch(slot, tables, LIST_SIZE, [RNTI])
    scl_ok = scl.found & ~empty & (scl.payload == payload).all(axis=1)
    counts = {"codewords": count, "scl_errors": int(count - scl_ok.sum())}
    if kind == BP:
        result = bp.bp_decode_batch(slot, tables, [RNTI], settings=settings)
        found = result.found & ~empty
        correct = found & (result.payload == payload).all(axis=1)
        counts.update(resolved=int(correct.sum()),
                      false=int((found & ~correct).sum()),
                      resolved_iters=int(result.iters[correct].sum()),
                      iters=int(result.iters[~empty].sum()),
                      classes=np.bincount(result.cls, minlength=6))
    return kind, E, key, counts


def chunks(kind, E, key, es_n0_db, total, seed, settings, rule=BLOCK_RULE):
    """Work items; every rule of one E sees the same codewords."""
    items = []
    for index, start in enumerate(range(0, total, CHUNK)):
        sequence = np.random.SeedSequence([seed, E, kind, key if kind == SCL else 0, index])
        items.append((kind, E, key, es_n0_db, min(CHUNK, total - start),
                      sequence.generate_state(1)[0], settings, rule))
    return items


def accumulate(results):
    totals = {}
    for kind, E, key, counts in results:
        slot = totals.setdefault((kind, E, key), {})
        for name, value in counts.items():
            slot[name] = slot.get(name, 0) + value
    return totals


# ---------------------------------------------------------------------------
# Measurement
# ---------------------------------------------------------------------------
def measure(run, settings, seed, pool, es_list, rules=(BLOCK_RULE,)):
    """SCL sweep, then BP and noise-only passes of every rule at each E's crossing."""
    grids = run["grids"]
    items = []
    for E in es_list:
        for key, snr in enumerate(grids[E]):
            items += chunks(SCL, E, key, snr, run["scl"], seed, settings)
    sweep = accumulate(pool.imap_unordered(run_chunk, items))

    report = {}
    items = []
    for E in es_list:
        snrs = list(grids[E])
        rates = [sweep[(SCL, E, key)]["scl_errors"] / run["scl"] for key in range(len(snrs))]
        point = bler.crossing(snrs, rates, TARGET_BLER, floor=0.5 / run["scl"])
        report[E] = {"snrs": snrs, "rates": rates, "point": point, "rules": {}}
        if point is not None:
            for key, rule in enumerate(rules):
                items += chunks(BP, E, key, point, run["bp"], seed, settings, rule)
                items += chunks(NOISE, E, key, point, run["noise"], seed, settings, rule)
    measured = accumulate(pool.imap_unordered(run_chunk, items))

    for E in es_list:
        if report[E]["point"] is not None:
            for key, rule in enumerate(rules):
                report[E]["rules"][rule] = {"bp": measured[(BP, E, key)],
                                            "noise": measured[(NOISE, E, key)]}
            report[E].update(report[E]["rules"][rules[0]])
    return report


def summarize(E, entry, run, rule=BLOCK_RULE):
    """Summary line and pass flag of one E."""
    head = f"E={E:<4d} K=64 L=8"
    if entry["point"] is None:
        return (f"{head} FAIL: SCL BLER does not cross {TARGET_BLER:g} between "
                f"{entry['snrs'][0]} and {entry['snrs'][-1]} dB"), False
    counts = entry["rules"][rule]["bp"]
    noise = entry["rules"][rule]["noise"]
    if rule != BLOCK_RULE:
        head = f"{head} rule {rule!r}"
    share = counts["resolved"] / counts["codewords"]
    resolved_mean = counts["resolved_iters"] / max(counts["resolved"], 1)
    pass_mean = counts["iters"] / counts["codewords"]
    noise_mean = noise["iters"] / noise["passes"]
    scl_bler = counts["scl_errors"] / counts["codewords"]
    ok = (share >= TARGET_SHARE and resolved_mean <= TARGET_ITERS and counts["resolved"] > 0
          and counts["false"] == 0 and noise["false"] == 0)
    line = (f"{head} Es/N0 {entry['point']:+.2f} dB (SCL {run['scl']} codewords per point, "
            f"BLER there {scl_bler:.1e} on {counts['codewords']}): BP resolved "
            f"{100 * share:.1f} % (target >= {100 * TARGET_SHARE:.0f} %), mean iterations "
            f"{resolved_mean:.2f} resolved (target <= {TARGET_ITERS:g}), {pass_mean:.2f} every "
            f"pass, {noise_mean:.2f} noise-only, false reports "
            f"{counts['false'] + noise['false']}: {'PASS' if ok else 'FAIL'}")
    return line, ok


def detail(E, entry):
    lines = [f"  E={E} SCL sweep: " + ", ".join(
        f"{snr:+.2f} dB {rate:.2e}" for snr, rate in zip(entry["snrs"], entry["rates"]))]
    if "bp" in entry:
        names = [bp.CLASS_NAMES[c] for c in range(6)]
        for label, counts in (("DCI", entry["bp"]), ("noise-only", entry["noise"])):
            classes = ", ".join(f"{name} {int(n)}" for name, n in zip(names, counts["classes"])
                                if n)
            lines.append(f"  E={E} BP classes on {label}: {classes}")
    return lines


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("--short", action="store_true",
                        help="fewer codewords and a coarse grid, for CI")
    parser.add_argument("--e", type=int, nargs="+", default=sorted(GRIDS), choices=sorted(GRIDS))
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--seed", type=int, default=2)
    parser.add_argument("--compare", action="store_true",
                        help="also measure the other qualifying rules of the CRC test")
    args = parser.parse_args(argv)

    run = RUNS["short" if args.short else "long"]
    start = time.time()
    settings = SETTINGS
    print(f"BP target, {'short' if args.short else 'long'} run: TERM {settings.term} "
          f"BP_ITER {settings.iter_cap} BP_SCALE {settings.scale} BP_SHIFT {settings.shift} "
          f"BP_STABLE {settings.stable} BP_OSC {settings.osc} BP_NOPROG {settings.noprog}")
    rules = tuple(RULES) if args.compare else (BLOCK_RULE,)
    print(f"A CRC pass counts for a word that passes {BLOCK_RULE!r} (the block's rule)")
    with multiprocessing.Pool(args.jobs) as pool:
        report = measure(run, settings, args.seed, pool, args.e, rules)

    passed = True
    for E in args.e:
        for line in detail(E, report[E]):
            print(line)
    for E in args.e:
        line, ok = summarize(E, report[E], run)
        print(line)
        passed &= ok
    for rule in rules[1:]:
        for E in args.e:
            line, _ = summarize(E, report[E], run, rule)
            print(f"  compared, not the block's rule: {line}")
    print(f"BP target {'met' if passed else 'missed'} ({time.time() - start:.0f} s)")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
