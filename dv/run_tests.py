#!/usr/bin/env python3
# ---------------------------------------------------------------------------
# run_tests.py : cocotb test runs described by dv/runs
# ---------------------------------------------------------------------------

import argparse
import ast
import concurrent.futures
import hashlib
import heapq
import itertools
import json
import os
import queue
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import yaml

ROOT = Path(__file__).resolve().parent.parent

REQUIRED_KEYS = {"name", "toplevel", "test_module", "python_path", "seed", "group"}
OPTIONAL_KEYS = {
    "sources",
    "filelists",
    "incdirs",
    "defines",
    "parameters",
    "tags",
    "known_issue",
    "known_miss",
    "timeout",
    "plusargs",
    "env",
    "random_init",
    "tests",
}
GROUPS = ("unit", "top")
DEFAULT_TIMEOUT = 900
DEFAULT_BUILD_TIMEOUT = 3600


class RunError(Exception):
    pass


# ---------------------------------------------------------------------------
# File lists
# ---------------------------------------------------------------------------


def strip_comment(line):
    for mark in ("//", "#"):
        position = line.find(mark)
        if position >= 0:
            line = line[:position]
    return line


def flatten(root, lists, incdirs=(), defines=(), sources=()):
    """Resolves file lists into one list of absolute paths, each file once."""
    out_incdirs = []
    out_defines = list(defines)
    out_files = []

    def add_incdir(path):
        if path not in out_incdirs:
            out_incdirs.append(path)

    def add_file(path):
        if not path.is_file():
            raise RunError(f"missing source {path}")
        if path not in out_files:
            out_files.append(path)

    def read_list(list_path, base, stack):
        if not list_path.is_file():
            raise RunError(f"missing file list {list_path}")
        if list_path in stack:
            raise RunError(f"file list {list_path} includes itself")
        tokens = []
        for line in list_path.read_text().splitlines():
            tokens += strip_comment(line).split()
        index = 0
        while index < len(tokens):
            token = tokens[index]
            index += 1
            if token.startswith("+incdir+"):
                for part in token[len("+incdir+"):].split("+"):
                    if part:
                        add_incdir((base / part).resolve())
            elif token.startswith("+define+"):
                out_defines.extend(part for part in token[len("+define+"):].split("+") if part)
            elif token in ("-f", "-F"):
                if index >= len(tokens):
                    raise RunError(f"{list_path}: {token} without a file")
                nested = (base / tokens[index]).resolve()
                index += 1
                nested_base = base if token == "-f" else nested.parent
                read_list(nested, nested_base, stack + [list_path])
            elif token.startswith("-I"):
                add_incdir((base / token[2:]).resolve())
            elif token.startswith(("-", "+")):
                raise RunError(f"{list_path}: option {token} is not taken in a file list")
            else:
                add_file((base / token).resolve())

    for incdir in incdirs:
        add_incdir((root / incdir).resolve())
    for list_name in lists:
        read_list((root / list_name).resolve(), root, [])
    for source in sources:
        add_file((root / source).resolve())

    lines = [f"+incdir+{path}" for path in out_incdirs]
    lines += [f"+define+{define}" for define in out_defines]
    lines += [str(path) for path in out_files]
    return "\n".join(lines) + "\n"


# ---------------------------------------------------------------------------
# Run descriptions
# ---------------------------------------------------------------------------


def as_list(value, key, name):
    if value is None:
        return []
    if isinstance(value, str):
        return [value]
    if not isinstance(value, list):
        raise RunError(f"{name}: {key} must be a list")
    return [str(item) for item in value]


def define_list(value, name):
    if value is None:
        return []
    if isinstance(value, dict):
        return [key if item is None else f"{key}={item}" for key, item in value.items()]
    return as_list(value, "defines", name)


def load_run(path):
    try:
        data = yaml.safe_load(path.read_text())
    except yaml.YAMLError as error:
        raise RunError(f"{path.name}: {error}") from error
    if not isinstance(data, dict):
        raise RunError(f"{path.name}: not a mapping")
    missing = REQUIRED_KEYS - data.keys()
    unknown = data.keys() - REQUIRED_KEYS - OPTIONAL_KEYS
    if missing:
        raise RunError(f"{path.name}: missing keys {sorted(missing)}")
    if unknown:
        raise RunError(f"{path.name}: unknown keys {sorted(unknown)}")
    name = str(data["name"])
    if name != path.stem:
        raise RunError(f"{path.name}: name {name} differs from the file name")
    if data["group"] not in GROUPS:
        raise RunError(f"{name}: group must be one of {GROUPS}")
    if not data.get("sources") and not data.get("filelists"):
        raise RunError(f"{name}: needs sources or filelists")
    seed = data["seed"]
    if not isinstance(seed, int) or isinstance(seed, bool) or seed < 1:
        raise RunError(f"{name}: seed must be a positive integer")
    parameters = data.get("parameters") or {}
    if not isinstance(parameters, dict):
        raise RunError(f"{name}: parameters must be a mapping")
    environment = data.get("env") or {}
    if not isinstance(environment, dict):
        raise RunError(f"{name}: env must be a mapping")
    known_issue = data.get("known_issue")
    if known_issue is not None and not str(known_issue).strip():
        raise RunError(f"{name}: known_issue needs a reason")
    known_miss = data.get("known_miss")
    if (known_issue is None) != (known_miss is None):
        raise RunError(f"{name}: known_issue and known_miss go together")
    if known_miss is not None:
        try:
            re.compile(str(known_miss))
        except re.error as error:
            raise RunError(f"{name}: known_miss is no regular expression: {error}") from None
    return {
        "name": name,
        "toplevel": str(data["toplevel"]),
        "sources": as_list(data.get("sources"), "sources", name),
        "filelists": as_list(data.get("filelists"), "filelists", name),
        "incdirs": as_list(data.get("incdirs"), "incdirs", name),
        "defines": define_list(data.get("defines"), name),
        "parameters": {str(key): str(value) for key, value in parameters.items()},
        "test_modules": as_list(data["test_module"], "test_module", name),
        "python_path": as_list(data["python_path"], "python_path", name),
        "seed": seed,
        "group": data["group"],
        "tags": as_list(data.get("tags"), "tags", name),
        "known_issue": None if known_issue is None else str(known_issue).strip(),
        "known_miss": None if known_miss is None else str(known_miss),
        "timeout": int(data.get("timeout", DEFAULT_TIMEOUT)),
        "plusargs": as_list(data.get("plusargs"), "plusargs", name),
        "env": {str(key): str(value) for key, value in environment.items()},
        "random_init": bool(data.get("random_init", False)),
        "tests": data.get("tests"),
    }


def load_runs(root):
    runs = {}
    for path in sorted((root / "dv" / "runs").glob("*.yaml")):
        run = load_run(path)
        runs[run["name"]] = run
    return runs


# ---------------------------------------------------------------------------
# Expected test count
# ---------------------------------------------------------------------------


def decorator_name(node):
    target = node.func if isinstance(node, ast.Call) else node
    if isinstance(target, ast.Attribute) and isinstance(target.value, ast.Name):
        return f"{target.value.id}.{target.attr}"
    if isinstance(target, ast.Name):
        return target.id
    return ""


def parametrize_count(call, path):
    count = 1
    arguments = [keyword.value for keyword in call.keywords]
    arguments += [argument for argument in call.args]
    for argument in arguments:
        try:
            value = ast.literal_eval(argument)
        except ValueError:
            raise RunError(f"{path}: parametrize values are not literal, set tests: in the run") from None
        if isinstance(value, tuple) and len(value) == 2 and isinstance(value[1], (list, tuple)):
            value = value[1]
        count *= len(value)
    return count


def count_tests(module_path):
    tree = ast.parse(module_path.read_text(), str(module_path))
    count = 0
    for node in tree.body:
        if not isinstance(node, (ast.AsyncFunctionDef, ast.FunctionDef)):
            continue
        names = [decorator_name(item) for item in node.decorator_list]
        if not any(name in ("cocotb.test", "test") for name in names):
            continue
        multiplier = 1
        for item, name in zip(node.decorator_list, names):
            if name in ("cocotb.parametrize", "parametrize") and isinstance(item, ast.Call):
                multiplier *= parametrize_count(item, module_path)
        count += multiplier
    return count


def expected_tests(run, root):
    if run["tests"] is not None:
        return int(run["tests"])
    total = 0
    for module in run["test_modules"]:
        relative = Path(*module.split(".")).with_suffix(".py")
        candidates = [root / directory / relative for directory in run["python_path"]]
        found = [path for path in candidates if path.is_file()]
        if not found:
            raise RunError(f"{run['name']}: test module {module} not found in python_path")
        total += count_tests(found[0])
    return total


# ---------------------------------------------------------------------------
# One run
# ---------------------------------------------------------------------------


def failure_line(element):
    """The exception type and message that cocotb writes into a failure
    element, as in the last line of a traceback."""
    kind = element.get("type")
    message = element.get("message", "")
    return f"{kind}: {message}" if kind else message


def read_results(path):
    """Passed, failed and skipped test names, and (name, line) for each failed
    test. A test that cocotb ends in error has no line."""
    tree = ElementTree.parse(path)
    passed, failed, skipped, failures = [], [], [], []
    for case in tree.iter("testcase"):
        name = case.get("name", "?")
        failure = case.find("failure")
        error = case.find("error")
        if failure is not None or error is not None:
            failed.append(name)
            failures.append((name, None if error is not None else failure_line(failure)))
        elif case.find("skipped") is not None:
            skipped.append(name)
        else:
            passed.append(name)
    return passed, failed, skipped, failures


def named_miss_only(run, result, expected, return_code, failures):
    """A known-issue run is known only when the simulation ended normally with
    every test reported and none skipped, and each failed test failed with the
    known miss."""
    if run["known_miss"] is None or result["status"] != "failed" or return_code != 0:
        return False
    if result["skipped"] or result["passed"] + len(failures) != expected:
        return False
    pattern = re.compile(run["known_miss"])
    return all(line is not None and pattern.fullmatch(line) for _, line in failures)


def new_result(run, run_dir):
    return {
        "name": run["name"],
        "known_issue": run["known_issue"],
        "status": "error",
        "detail": "",
        "passed": 0,
        "failed": 0,
        "skipped": 0,
        "failed_tests": [],
        "failures": [],
        "known": False,
        "seconds": 0.0,
        "log": str(run_dir / "run.log"),
    }


def prepare(run, root):
    """Returns the expected test count and the flat file list of a run."""
    expected = expected_tests(run, root)
    if expected < 1:
        raise RunError("test module holds no test")
    filelist = flatten(root, run["filelists"], run["incdirs"], run["defines"], run["sources"])
    return expected, filelist


def hook_environment(run, root, filelist, build_jobs):
    environment = dict(os.environ)
    environment.update(run["env"])
    python_path = [str((root / directory).resolve()) for directory in run["python_path"]]
    if environment.get("PYTHONPATH"):
        python_path.append(environment["PYTHONPATH"])
    environment.update(
        {
            "PYTHONPATH": os.pathsep.join(python_path),
            "PYTHONDONTWRITEBYTECODE": "1",
            "RUN_FILELIST": str(filelist),
            "RUN_TOPLEVEL": run["toplevel"],
            "RUN_TEST_MODULES": ",".join(run["test_modules"]),
            "RUN_SEED": str(run["seed"]),
            "RUN_PARAMETERS": "\n".join(f"{k}={v}" for k, v in run["parameters"].items()),
            "RUN_PLUSARGS": "\n".join(run["plusargs"]),
            "RUN_RANDOM_INIT": "1" if run["random_init"] else "0",
            "RUN_PYTHON": sys.executable,
            "RUN_BUILD_JOBS": str(build_jobs),
        }
    )
    return environment


def start_hook(command, folder, environment, log_path, timeout):
    """Runs a hook in its own process group. Returns its exit code, or None
    when the wall-clock limit ended it."""
    with open(log_path, "w") as log:
        process = subprocess.Popen(
            command,
            cwd=folder,
            env=environment,
            stdin=subprocess.DEVNULL,
            stdout=log,
            stderr=subprocess.STDOUT,
            start_new_session=True,
        )
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def execute(run, root, out_dir, hook, build_jobs, prepared=None, model=None):
    run_dir = out_dir / run["name"]
    result = new_result(run, run_dir)
    start = time.monotonic()
    try:
        expected, filelist_text = prepared or prepare(run, root)
        if run_dir.exists():
            shutil.rmtree(run_dir)
        run_dir.mkdir(parents=True)
        filelist = run_dir / "sources.f"
        filelist.write_text(filelist_text)
    except (RunError, OSError, SyntaxError) as error:
        result["detail"] = str(error)
        result["failed"] = 1
        return result

    environment = hook_environment(run, root, filelist, build_jobs)
    environment["RUN_DIR"] = str(run_dir)
    command = list(hook)
    if model is not None:
        environment["RUN_MODEL_DIR"] = str(model["dir"])
        command.append("run")
    return_code = start_hook(command, run_dir, environment, run_dir / "run.log", run["timeout"])
    result["seconds"] = time.monotonic() - start

    results_file = run_dir / "results.xml"
    if return_code is None:
        result["status"] = "timeout"
        result["detail"] = f"wall-clock limit of {run['timeout']} s"
        result["failed"] = expected
        return result
    if not results_file.is_file():
        result["status"] = "no-results"
        result["detail"] = f"no results file, exit code {return_code}"
        result["failed"] = expected
        return result
    try:
        passed, failed, skipped, failures = read_results(results_file)
    except ElementTree.ParseError as error:
        result["status"] = "no-results"
        result["detail"] = f"unreadable results file: {error}"
        result["failed"] = expected
        return result

    found = len(passed) + len(failed) + len(skipped)
    result["passed"] = len(passed)
    result["skipped"] = len(skipped)
    result["failed_tests"] = failed
    result["failures"] = [[name, line] for name, line in failures]
    result["failed"] = len(failed) + max(expected - found, 0)
    if failed:
        result["status"] = "failed"
        result["detail"] = f"{len(failed)} of {expected} tests failed"
    elif found != expected:
        result["status"] = "count"
        result["detail"] = f"{found} tests reported, {expected} in the module"
    elif return_code != 0:
        result["status"] = "crash"
        result["detail"] = f"exit code {return_code} with every test passed"
    else:
        result["status"] = "passed"
    if result["status"] != "passed":
        result["failed"] = max(result["failed"], 1)
    result["known"] = named_miss_only(run, result, expected, return_code, failures)
    return result


# ---------------------------------------------------------------------------
# Shared models
# ---------------------------------------------------------------------------
# Runs with the same top, flat file list and parameters share one model on the
# coverage hook. Seeds, test modules, plusargs, random start state and
# environment are all read when the model starts, so they may differ.


def model_name(run, filelist_text):
    text = "\n".join(
        [run["toplevel"], filelist_text] + [f"{k}={v}" for k, v in sorted(run["parameters"].items())]
    )
    return f"{run['toplevel']}_{hashlib.sha1(text.encode()).hexdigest()[:10]}"


def source_size(model):
    total = 0
    for line in model["filelist"].splitlines():
        if not line.startswith("+"):
            total += Path(line).stat().st_size
    return total


def build_model(model, root, hook, build_jobs, timeout):
    """Builds one shared model. Returns None, or the reason it failed."""
    folder = model["dir"]
    start = time.monotonic()
    try:
        if folder.exists():
            shutil.rmtree(folder)
        folder.mkdir(parents=True)
        filelist = folder / "sources.f"
        filelist.write_text(model["filelist"])
    except OSError as error:
        return str(error)
    environment = hook_environment(model["runs"][0], root, filelist, build_jobs)
    environment["RUN_MODEL_DIR"] = str(folder)
    environment["RUN_RUNTIME_DIR"] = str(folder.parent / "runtime")
    return_code = start_hook(hook + ["build"], folder, environment, folder / "build.log", timeout)
    model["seconds"] = time.monotonic() - start
    if return_code is None:
        return f"model build stopped at its wall-clock limit of {timeout} s (log {folder / 'build.log'})"
    if return_code != 0:
        return f"model build failed with exit code {return_code} (log {folder / 'build.log'})"
    return None


def failed_build(run, run_dir, prepared, reason):
    result = new_result(run, run_dir)
    result["status"] = "build"
    result["detail"] = reason
    result["failed"] = prepared[0]
    return result


def schedule(chosen, root, out_dir, hook, jobs, shared, model_root, build_timeout):
    """Runs every chosen run and puts each result into the returned queue.

    Without shared models each run is one call of the hook. With them each
    model is built once and its runs start when it is ready. Longer runs
    (by their wall-clock limit) start first.
    """
    results = queue.Queue()
    cpus = os.cpu_count() or 1
    pool = concurrent.futures.ThreadPoolExecutor(max_workers=jobs)
    ordered = sorted(chosen, key=lambda run: (-run["timeout"], run["name"]))

    def guarded(function, run, *arguments, **keywords):
        try:
            results.put(function(run, *arguments, **keywords))
        except Exception as error:  # a runner fault must still fail the run
            result = new_result(run, out_dir / run["name"])
            result["detail"] = f"runner fault: {error!r}"
            result["failed"] = 1
            results.put(result)

    if not shared:
        for run in ordered:
            pool.submit(guarded, execute, run, root, out_dir, hook, max(1, cpus // jobs))
        return pool, results

    models = {}
    for run in ordered:
        try:
            prepared = prepare(run, root)
        except (RunError, OSError, SyntaxError) as error:
            result = new_result(run, out_dir / run["name"])
            result["detail"] = str(error)
            result["failed"] = 1
            results.put(result)
            continue
        name = model_name(run, prepared[1])
        model = models.setdefault(
            name, {"dir": model_root / name, "filelist": prepared[1], "runs": [], "prepared": {}}
        )
        model["runs"].append(run)
        model["prepared"][run["name"]] = prepared

    def when_built(model, future):
        try:
            reason = future.result()
        except Exception as error:  # a runner fault fails every run of the model
            reason = f"runner fault in the model build: {error!r}"
        state = "FAILED" if reason else "built"
        print(f"model {model['dir'].name} {state} in {model.get('seconds', 0.0):.1f} s "
              f"for {len(model['runs'])} runs", flush=True)
        for run in model["runs"]:
            prepared = model["prepared"][run["name"]]
            if reason:
                results.put(failed_build(run, out_dir / run["name"], prepared, reason))
            else:
                with ready_lock:
                    heapq.heappush(ready, (model["rank"], -run["timeout"], next(order), run, prepared, model))
                pool.submit(run_next)

    # Runs wait in a heap and each free job takes the first: runs of the
    # largest model ahead of all others, then the longer runs. The top's model
    # is the last to be built and its runs are the longest, so they must not
    # wait behind every unit run.
    ready = []
    ready_lock = threading.Lock()
    order = itertools.count()

    def run_next():
        with ready_lock:
            _, _, _, run, prepared, model = heapq.heappop(ready)
        guarded(execute, run, root, out_dir, hook, 1, prepared=prepared, model=model)

    # The largest model starts first and compiles with a job for every core,
    # also when ci gives the runner fewer jobs, because the top's model
    # compiles for many CPU minutes and its runs wait for it. The others
    # compile with one job each beside it.
    by_size = sorted(models.values(), key=lambda model: (-source_size(model), str(model["dir"])))
    for index, model in enumerate(by_size):
        model["rank"] = index
        build_jobs = max(jobs, cpus) if index == 0 else 1
        future = pool.submit(build_model, model, root, hook, build_jobs, build_timeout)
        future.add_done_callback(lambda done, model=model: when_built(model, done))
    return pool, results


# ---------------------------------------------------------------------------
# Selection and report
# ---------------------------------------------------------------------------


def select(runs, args):
    chosen = []
    for name in args.names:
        if name not in runs:
            raise RunError(f"no run named {name}")
    for run in runs.values():
        if args.names and run["name"] not in args.names:
            continue
        if args.group and run["group"] != args.group:
            continue
        if args.tag and not set(args.tag) & set(run["tags"]):
            continue
        if args.exclude_tag and set(args.exclude_tag) & set(run["tags"]):
            continue
        chosen.append(run)
    return chosen


def shorten(text, limit=240):
    text = " ".join(text.split())
    return text if len(text) <= limit else text[: limit - 3] + "..."


def report(result):
    if result["status"] == "passed":
        label = "PASS"
    elif result["known"]:
        label = "KNOWN"
    else:
        label = "FAIL"
    counts = f"{result['passed']} passed, {result['failed']} failed"
    if result["skipped"]:
        counts += f", {result['skipped']} skipped"
    line = f"{label:<6}{result['name']:<38}{counts:<28}{result['seconds']:7.1f} s"
    if label != "PASS":
        line += f"\n      {result['status']}: {result['detail']}"
        for test, text in result["failures"]:
            line += f"\n      failed test {test}: {shorten(text or 'error, no failure message')}"
        if result["known_issue"]:
            line += f"\n      known issue: {result['known_issue']}"
            if not result["known"]:
                line += "\n      not the named miss alone, so the run fails"
        line += f"\n      log {result['log']}"
    elif result["known_issue"]:
        line += "\n      passes although marked as a known issue"
    print(line, flush=True)


def write_result(result, out_dir):
    """Leaves the result in the run folder as soon as the run ends, so that
    mutants and other steps can start on it before the whole set is done."""
    folder = out_dir / result["name"]
    folder.mkdir(parents=True, exist_ok=True)
    partial = folder / "result.json.part"
    partial.write_text(json.dumps(result, indent=2) + "\n")
    partial.replace(folder / "result.json")


def main():
    parser = argparse.ArgumentParser(description="Runs cocotb test runs of dv/runs.")
    parser.add_argument("names", nargs="*", help="run names (default: every run)")
    parser.add_argument("--group", choices=GROUPS)
    parser.add_argument("--tag", action="append", default=[], help="runs with this tag")
    parser.add_argument("--exclude-tag", action="append", default=[], help="runs without this tag")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--coverage", action="store_true", help="use the coverage hook")
    parser.add_argument(
        "--models", type=Path, help="shared coverage models (default: the folder models beside --out)"
    )
    parser.add_argument(
        "--build-timeout", type=int, default=DEFAULT_BUILD_TIMEOUT, help="wall-clock limit of a model build"
    )
    parser.add_argument("--root", type=Path, default=ROOT)
    parser.add_argument("--out", type=Path, help="run folder (default ROOT/build/runs)")
    parser.add_argument("--summary", type=Path, help="write the results as JSON")
    parser.add_argument("--list", action="store_true", help="print the selected runs")
    parser.add_argument(
        "--filelist", type=Path, metavar="OUT", help="only write the file lists and sources named into OUT"
    )
    parser.add_argument("--incdir", action="append", default=[], help="with --filelist")
    args = parser.parse_args()
    root = args.root.resolve()

    try:
        if args.filelist:
            args.filelist.parent.mkdir(parents=True, exist_ok=True)
            lists = [name for name in args.names if name.endswith(".f")]
            sources = [name for name in args.names if not name.endswith(".f")]
            args.filelist.write_text(flatten(root, lists, args.incdir, (), sources))
            return 0
        runs = load_runs(root)
        chosen = select(runs, args)
    except RunError as error:
        print(f"error: {error}", file=sys.stderr)
        return 2
    if args.list:
        for run in chosen:
            print(f"{run['name']:<38}{run['group']:<6}{' '.join(run['tags'])}")
        return 0
    if not chosen:
        print("error: no run selected", file=sys.stderr)
        return 2

    hook_variable = "COV_RUN" if args.coverage else "SIM_RUN"
    hook = os.environ.get(hook_variable)
    if not hook:
        print(f"error: {hook_variable} is not set; run through make", file=sys.stderr)
        return 2
    hook = shlex.split(hook)
    out_dir = (args.out or root / "build" / "runs").resolve()
    model_root = (args.models or out_dir.parent / "models").resolve()
    jobs = max(1, min(args.jobs, len(chosen)))

    pool, pending = schedule(
        chosen, root, out_dir, hook, jobs, args.coverage, model_root, args.build_timeout
    )
    results = []
    try:
        for _ in chosen:
            result = pending.get()
            report(result)
            write_result(result, out_dir)
            results.append(result)
    finally:
        pool.shutdown(wait=True, cancel_futures=True)
    results.sort(key=lambda item: item["name"])

    if args.summary:
        args.summary.parent.mkdir(parents=True, exist_ok=True)
        args.summary.write_text(json.dumps(results, indent=2) + "\n")

    known = [item for item in results if item["known"]]
    passed = sum(item["passed"] for item in results)
    failed = sum(item["failed"] for item in results if item not in known)
    skipped = sum(item["skipped"] for item in results)
    if known:
        known_failed = sum(item["failed"] for item in known)
        names = ", ".join(item["name"] for item in known)
        print(f"known issues, not counted below: {names} ({known_failed} failed)")
    closing = f"{passed} passed, {failed} failed"
    if skipped:
        closing += f", {skipped} skipped"
    print(closing)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
