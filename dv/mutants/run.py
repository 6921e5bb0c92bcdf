#!/usr/bin/env python3
# ---------------------------------------------------------------------------
# run.py : runs the table's mutants on repository copies
# ---------------------------------------------------------------------------

import argparse
import concurrent.futures
import csv
import json
import os
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "table.csv"
OUT = ROOT / "build" / "mutants"
KEPT_STATUS = ("waived", "equivalent")
CYCLE_WATCHDOG = "watchdog: test still running after"

sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402


def read_table(path):
    with open(path, newline="") as handle:
        reader = csv.DictReader(handle)
        return reader.fieldnames, list(reader)


def read_units(path):
    units = []
    for line in path.read_text().splitlines():
        line = line.split("#")[0].strip()
        if line:
            units.append(line)
    return units


def copy_tree(destination):
    """Copies the working tree, without build products and git data."""
    if destination.exists():
        shutil.rmtree(destination)
    ignore = shutil.ignore_patterns(".git", "build", "__pycache__", "sim_build")
    shutil.copytree(ROOT, destination, ignore=ignore, symlinks=True)


def apply(row, copy):
    """Replaces the drawn line in the copy. Returns an error text or None."""
    path = copy / row["file"]
    if not path.is_file():
        return f"{row['file']} is gone"
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines):
        return f"line {number} is gone"
    text = lines[number - 1]
    code = text.split("//")[0].strip()
    if code != row["old"]:
        return f"line {number} now reads {code!r}"
    indent = text[: len(text) - len(text.lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return None


def judge(row, runs, jobs):
    identifier = row["id"]
    run = runs.get(row["run"])
    if run is None:
        return "error", f"no run named {row['run']!r}"
    if run["known_issue"]:
        return "error", f"run {run['name']} is a known issue"

    copy = OUT / identifier
    copy_tree(copy)
    problem = apply(row, copy)
    if problem:
        return "error", problem

    summary = copy / "build" / "summary.json"
    command = [
        sys.executable,
        str(copy / "dv" / "run_tests.py"),
        "--root",
        str(copy),
        "--summary",
        str(summary),
        "-j",
        str(jobs),
        run["name"],
    ]
    (copy / "build").mkdir()
    with open(copy / "build" / "mutant.log", "w") as log:
        subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL)
    results = json.loads(summary.read_text()) if summary.is_file() else []
    if len(results) != 1:
        return "error", f"the test runner gave no result ({copy / 'build' / 'mutant.log'})"
    result = results[0]
    log_path = os.path.relpath(result["log"], ROOT)
    if result["status"] == "failed":
        return "killed", ", ".join(result["failed_tests"])
    if result["status"] == "passed":
        return "survived", f"{result['passed']} tests passed"
    # A test's cycle watchdog that fired before the run met its wall-clock
    # limit is a kill, although the tests after it kept the run going.
    log_file = Path(result["log"])
    if result["status"] == "timeout" and log_file.is_file() and \
            CYCLE_WATCHDOG in log_file.read_text(errors="replace"):
        return "killed", f"cycle watchdog of a test, then {result['detail']}"
    return "error", f"{result['status']}: {result['detail']} ({log_path})"


def main():
    parser = argparse.ArgumentParser(description="Runs mutants of dv/mutants/table.csv.")
    parser.add_argument("ids", nargs="*", help="mutant ids (default: every row)")
    parser.add_argument("--units-file", type=Path, help="only the units listed in this file")
    parser.add_argument("--record", action="store_true", help="write each status back to the table")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--table", type=Path, default=TABLE)
    args = parser.parse_args()

    if not args.table.is_file():
        sys.exit(f"error: {args.table} is missing")
    columns, rows = read_table(args.table)

    selected = rows
    if args.units_file:
        if not args.units_file.is_file():
            sys.exit(f"error: {args.units_file} is missing")
        units = read_units(args.units_file)
        if not units:
            print(f"no unit listed in {args.units_file}, so no mutant runs")
            return 0
        for unit in units:
            if not any(row["unit"] == unit for row in rows):
                sys.exit(f"error: unit {unit} has no row in the table")
        selected = [row for row in rows if row["unit"] in units]
    if args.ids:
        unknown = set(args.ids) - {row["id"] for row in rows}
        if unknown:
            sys.exit(f"error: no mutant {' '.join(sorted(unknown))}")
        selected = [row for row in selected if row["id"] in args.ids]
    if not selected:
        sys.exit("error: the table holds no mutant to run")

    try:
        runs = run_tests.load_runs(ROOT)
    except run_tests.RunError as error:
        sys.exit(f"error: {error}")
    if not os.environ.get("SIM_RUN"):
        sys.exit("error: SIM_RUN is not set; run through make")

    # Mutants of the longer runs start first, so that the pool ends together.
    def length(row):
        run = runs.get(row["run"])
        return -(run["timeout"] if run else 0)

    OUT.mkdir(parents=True, exist_ok=True)
    jobs = max(1, min(args.jobs, len(selected)))
    outcomes = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        ordered = sorted(selected, key=lambda row: (length(row), row["id"]))
        futures = {pool.submit(judge, row, runs, 1): row for row in ordered}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            status, detail = future.result()
            outcomes[row["id"]] = status
            place = f"{row['file']}:{row['line']}"
            if status == "survived" and row["status"] in KEPT_STATUS:
                detail += f" ({row['status']}: {row['note']})"
            print(
                f"{status.upper():<9}{row['id']:<5}{row['unit']:<10}{place:<40}"
                f"{row['operator']:<20}{row['run']}\n         {detail}",
                flush=True,
            )

    if args.record:
        for row in rows:
            status = outcomes.get(row["id"])
            if status and not (status == "survived" and row["status"] in KEPT_STATUS):
                row["status"] = status
        with open(args.table, "w", newline="") as handle:
            writer = csv.DictWriter(handle, columns, lineterminator="\n")
            writer.writeheader()
            writer.writerows(rows)

    counts = {name: list(outcomes.values()).count(name) for name in ("killed", "survived", "error")}
    excused = [
        row["id"]
        for row in selected
        if outcomes[row["id"]] == "survived" and row["status"] in KEPT_STATUS
    ]
    print(
        f"mutants: {counts['killed']} killed, {counts['survived']} survived "
        f"({len(excused)} waived or equivalent), {counts['error']} errors"
    )
    return 0 if counts["survived"] == len(excused) and counts["error"] == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
