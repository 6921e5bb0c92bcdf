#!/usr/bin/env python3
# ---------------------------------------------------------------------------
# cover_points.py : merged functional cover points of top-level runs
# ---------------------------------------------------------------------------

import argparse
import json
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
COVER_FILE = "cover_points.json"
DEFAULT_EXCLUSIONS = ROOT / "dv" / "coverage" / "cover_exclusions.txt"
FORMAT_VERSION = 1


class CoverError(Exception):
    pass


# ===========================================================================
# Input
# ===========================================================================
def read_run(run_dir):
    """{point: {bin: hits}} of one run folder, in file order."""
    path = Path(run_dir) / COVER_FILE
    if not path.is_file():
        raise CoverError(f"{path}: missing")
    try:
        content = json.loads(path.read_text())
    except (OSError, UnicodeDecodeError, json.JSONDecodeError) as error:
        raise CoverError(f"{path}: unreadable ({error})") from None
    if not isinstance(content, dict) or content.get("format") != FORMAT_VERSION:
        raise CoverError(f"{path}: not a cover point file of format {FORMAT_VERSION}")
    points = content.get("points")
    if not isinstance(points, list) or not points:
        raise CoverError(f"{path}: no cover points")

    result = {}
    for point in points:
        name = point.get("name") if isinstance(point, dict) else None
        bins = point.get("bins") if isinstance(point, dict) else None
        if not isinstance(name, str) or not isinstance(bins, list) or not bins:
            raise CoverError(f"{path}: malformed point {point!r:.80}")
        if name in result:
            raise CoverError(f"{path}: point {name} listed twice")
        counts = {}
        for item in bins:
            label = item.get("bin") if isinstance(item, dict) else None
            hits = item.get("hits") if isinstance(item, dict) else None
            if not isinstance(label, str) or not isinstance(hits, int) or \
                    isinstance(hits, bool) or hits < 0:
                raise CoverError(f"{path}: malformed bin {item!r:.80} of {name}")
            if label in counts:
                raise CoverError(f"{path}: bin {label!r} of {name} listed twice")
            counts[label] = hits
        result[name] = counts
    return result


def read_exclusions(path):
    """[(line number, point, bin, reason)]; every row needs all three columns."""
    path = Path(path)
    if not path.is_file():
        raise CoverError(f"{path}: missing")
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        columns = [column.strip() for column in text.split("|")]
        if len(columns) != 3 or not all(columns):
            raise CoverError(f"{path}:{number}: expected 'point | bin | reason'")
        rows.append((number, *columns))
    return rows


# ===========================================================================
# Merge and report
# ===========================================================================
def merge(runs):
    """{point: {bin: [total hits, [runs that hit it]]}}, in first-seen order."""
    merged = {}
    for run_name, points in runs:
        for point, counts in points.items():
            bins = merged.setdefault(point, {})
            for label, hits in counts.items():
                total = bins.setdefault(label, [0, []])
                total[0] += hits
                if hits:
                    total[1].append(run_name)
    return merged


def point_order(name):
    parts = name.split(".")
    if len(parts) == 3 and parts[1][:1] == "c" and parts[1][1:].isdigit():
        return (0, int(parts[1][1:]), name)
    return (1, 0, name)


def build_report(merged, exclusions, run_names, exclusions_path):
    lines = []
    errors = []
    excluded = {}
    for number, point, label, reason in exclusions:
        if point not in merged or label not in merged[point]:
            errors.append(f"{exclusions_path}:{number}: exclusion names no bin: "
                          f"{point} | {label}")
            continue
        if (point, label) in excluded:
            errors.append(f"{exclusions_path}:{number}: bin excluded twice: {point} | {label}")
        excluded[(point, label)] = reason

    total = hit = 0
    unhit = []
    lines.append(f"Functional cover points, runs merged: {len(run_names)}")
    lines.append("")
    for point in sorted(merged, key=point_order):
        bins = merged[point]
        counted = [label for label in bins if (point, label) not in excluded]
        covered = [label for label in counted if bins[label][0]]
        total += len(counted)
        hit += len(covered)
        lines.append(f"{point}  {len(covered)} of {len(counted)} bins")
        for label, (hits, hit_by) in bins.items():
            reason = excluded.get((point, label))
            if reason is not None:
                state = f"excluded: {reason}"
                if hits:
                    errors.append(f"excluded bin hit {hits} times: {point} | {label}")
            elif hits:
                state = ", ".join(sorted(set(hit_by)))
            else:
                state = "NOT HIT"
                unhit.append(f"{point} | {label}")
            lines.append(f"    {label:58s} {hits:7d}  {state}")
        lines.append("")

    lines.append(f"Bins hit: {hit} of {total} ({len(excluded)} excluded)")
    if unhit:
        lines.append("Bins not hit:")
        lines += [f"    {item}" for item in unhit]
    if errors:
        lines.append("Errors:")
        lines += [f"    {item}" for item in errors]
    return lines, unhit, errors


def main(argv=None):
    parser = argparse.ArgumentParser(description="Merges the cover point files of top-level "
                                     "runs and fails on an unhit bin.")
    parser.add_argument("--report", required=True, help="report file to write")
    parser.add_argument("--exclusions", default=str(DEFAULT_EXCLUSIONS),
                        help="excluded bins, one 'point | bin | reason' a line")
    parser.add_argument("run_dirs", nargs="+", metavar="RUN_DIR")
    args = parser.parse_args(argv)

    problems = []
    runs = []
    for run_dir in args.run_dirs:
        try:
            runs.append((Path(run_dir).name, read_run(run_dir)))
        except CoverError as error:
            problems.append(str(error))
    try:
        exclusions = read_exclusions(args.exclusions)
    except CoverError as error:
        problems.append(str(error))
        exclusions = []

    merged = merge(runs)
    lines, unhit, errors = build_report(merged, exclusions, [name for name, _ in runs],
                                       args.exclusions)
    if problems:
        lines += ["Runs or files that could not be read:"] + [f"    {item}" for item in problems]
    Path(args.report).parent.mkdir(parents=True, exist_ok=True)
    Path(args.report).write_text("\n".join(lines) + "\n")

    for item in problems + errors:
        print(f"error: {item}", file=sys.stderr)
    summary = [line for line in lines if line.startswith("Bins hit")]
    print(summary[0] if summary else "no bins")
    for item in unhit:
        print(f"not hit: {item}")
    if problems or errors or unhit or not runs:
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
