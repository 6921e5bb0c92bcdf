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
import time
import xml.etree.ElementTree as ElementTree
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "table.csv"
OUT = ROOT / "build" / "mutants"
KEPT_STATUS = ("waived", "equivalent")
CYCLE_WATCHDOG = "watchdog: test still running after"
STOPPED = "Regression stopped after"
POLL_SECONDS = 5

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


def first_failure(results_file):
    """The first test that failed by its own check. The tests after it fail
    only because the regression or the simulation was stopped."""
    try:
        tree = ElementTree.parse(results_file)
    except (OSError, ElementTree.ParseError):
        return None
    for case in tree.iter("testcase"):
        problem = case.find("failure")
        if problem is None:
            problem = case.find("error")
        if problem is not None and STOPPED not in (problem.get("message") or ""):
            return case.get("name", "?")
    return None


# ---------------------------------------------------------------------------
# One mutant on one run
# ---------------------------------------------------------------------------
# The regression of a mutant stops at its first failed test, because one
# failure decides the kill. A survivor runs every test of the run.


def judge(row, run, copy):
    if run is None:
        return "error", f"no run named {row['run']!r}"
    if run["known_issue"]:
        return "error", f"run {run['name']} is a known issue"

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
        "1",
        run["name"],
    ]
    environment = dict(os.environ, COCOTB_MAX_FAILURES="1")
    (copy / "build").mkdir()
    with open(copy / "build" / "mutant.log", "w") as log:
        subprocess.run(
            command, stdout=log, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL, env=environment
        )
    results = json.loads(summary.read_text()) if summary.is_file() else []
    if len(results) != 1:
        return "error", f"the test runner gave no result ({copy / 'build' / 'mutant.log'})"
    result = results[0]
    log_file = Path(result["log"])
    log_path = os.path.relpath(log_file, ROOT)
    if result["status"] == "failed":
        first = first_failure(log_file.parent / "results.xml") or result["failed_tests"][0]
        return "killed", f"{first}, then the regression stopped"
    if result["status"] == "passed":
        return "survived", f"{result['passed']} tests passed"
    # A test's cycle watchdog that fired before the run met its wall-clock
    # limit is a kill, although the tests after it kept the run going.
    if result["status"] == "timeout" and log_file.is_file() and \
            CYCLE_WATCHDOG in log_file.read_text(errors="replace"):
        return "killed", f"cycle watchdog of a test, then {result['detail']}"
    return "error", f"{result['status']}: {result['detail']} ({log_path})"


# ---------------------------------------------------------------------------
# Shortest killing run
# ---------------------------------------------------------------------------
# Candidates are the runs that compile the mutant's file, are no known issue
# and are not tagged long: unit runs ahead of top-level runs, each group by
# its measured time (or its wall-clock limit). The first run that kills the
# mutant becomes its run.


def candidates(row, runs, lengths):
    chosen = []
    target = (ROOT / row["file"]).resolve()
    for run in runs.values():
        if run["known_issue"] or "long" in run["tags"]:
            continue
        try:
            _, filelist = run_tests.prepare(run, ROOT)
        except (run_tests.RunError, OSError, SyntaxError):
            continue
        if str(target) in filelist.splitlines():
            chosen.append(run)
    return sorted(chosen, key=lambda run: (run["group"] != "unit", lengths(run["name"]), run["name"]))


def pick(row, runs, lengths, copy):
    tried = []
    for run in candidates(row, runs, lengths):
        status, detail = judge(row, run, copy)
        if status == "killed":
            row["run"] = run["name"]
            return status, detail
        tried.append(f"{run['name']} {status}")
        if status == "error" and "now reads" in detail:
            return status, detail
    if not tried:
        return "error", "no run compiles the file"
    return "survived" if all(item.endswith("survived") for item in tried) else "error", \
        "; ".join(tried)


# ---------------------------------------------------------------------------
# Waiting for make test
# ---------------------------------------------------------------------------
# With --test-runs, a mutant starts only once its run has passed in the
# make test that writes there, newer than the --since file. When that make
# test has ended (--test-end) without a result of the run, the row fails.


class TestGate:
    def __init__(self, runs_dir, end_file, since_file):
        self.runs_dir = runs_dir
        self.end_file = end_file
        self.since = since_file.stat().st_mtime if since_file else 0.0

    def result(self, name):
        path = self.runs_dir / name / "result.json"
        try:
            if path.stat().st_mtime >= self.since:
                return json.loads(path.read_text())
        except (OSError, ValueError):
            pass
        return None

    def state(self, name):
        """passed, pending, or the reason the row cannot run."""
        if self.runs_dir is None:
            return "passed"
        result = self.result(name)
        if result is None:
            if self.end_file and self.end_file.is_file():
                return f"run {name} has no result in make test"
            return "pending"
        if result["status"] != "passed":
            return f"run {name} did not pass in make test ({result['status']})"
        return "passed"

    def seconds(self, name):
        result = self.result(name) if self.runs_dir else None
        return result["seconds"] if result else None


# ---------------------------------------------------------------------------
# Main
# ---------------------------------------------------------------------------


def read_lengths(path, runs):
    measured = {}
    if path:
        if not path.is_file():
            sys.exit(f"error: {path} is missing")
        measured = {item["name"]: item["seconds"] for item in json.loads(path.read_text())}

    def length(name):
        if name in measured:
            return measured[name]
        run = runs.get(name)
        return run["timeout"] if run else 0

    return length


def main():
    parser = argparse.ArgumentParser(description="Runs mutants of dv/mutants/table.csv.")
    parser.add_argument("ids", nargs="*", help="mutant ids (default: every row)")
    parser.add_argument("--units-file", type=Path, help="only the units listed in this file")
    parser.add_argument("--record", action="store_true", help="write each status back to the table")
    parser.add_argument(
        "--shortest", action="store_true", help="try the candidate runs, shortest first, and keep the first that kills"
    )
    parser.add_argument("--times", type=Path, help="summary of a make test, for the run lengths")
    parser.add_argument("--test-runs", type=Path, help="wait for each run to pass in this run folder")
    parser.add_argument("--test-end", type=Path, help="file written when that make test has ended")
    parser.add_argument("--since", type=Path, help="results older than this file do not count")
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
    if args.since and not args.since.is_file():
        sys.exit(f"error: {args.since} is missing")
    gate = TestGate(args.test_runs, args.test_end, args.since)
    lengths = read_lengths(args.times, runs)

    # Mutants of the longer runs start first, so that the pool ends together.
    # Under make test a run's own time there is the length.
    def length(row):
        seconds = gate.seconds(row["run"])
        return -(seconds if seconds is not None else lengths(row["run"]))

    OUT.mkdir(parents=True, exist_ok=True)
    jobs = max(1, min(args.jobs, len(selected)))
    outcomes = {}

    def show(row, status, detail):
        outcomes[row["id"]] = status
        place = f"{row['file']}:{row['line']}"
        if status == "survived" and row["status"] in KEPT_STATUS:
            detail += f" ({row['status']}: {row['note']})"
        print(
            f"{status.upper():<9}{row['id']:<5}{row['unit']:<10}{place:<40}"
            f"{row['operator']:<20}{row['run']}\n         {detail}",
            flush=True,
        )

    pending = list(selected)
    running = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        while pending or running:
            ready = []
            for row in pending:
                state = "passed" if args.shortest else gate.state(row["run"])
                if state == "passed":
                    ready.append(row)
                elif state != "pending":
                    show(row, "error", state)
            pending = [row for row in pending if row["id"] not in outcomes and row not in ready]
            ready.sort(key=lambda row: (length(row), row["id"]))
            while ready and len(running) < jobs:
                row = ready.pop(0)
                copy = OUT / row["id"]
                if args.shortest:
                    future = pool.submit(pick, row, runs, lengths, copy)
                else:
                    future = pool.submit(judge, row, runs.get(row["run"]), copy)
                running[future] = row
            pending += ready

            if running:
                done, _ = concurrent.futures.wait(
                    running, timeout=POLL_SECONDS if pending else None,
                    return_when=concurrent.futures.FIRST_COMPLETED,
                )
            else:
                done = set()
                if pending:
                    time.sleep(POLL_SECONDS)
            for future in done:
                row = running.pop(future)
                status, detail = future.result()
                show(row, status, detail)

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
