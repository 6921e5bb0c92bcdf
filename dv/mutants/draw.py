#!/usr/bin/env python3
# ---------------------------------------------------------------------------
# draw.py : draws RTL lines and faults for the mutant table
# ---------------------------------------------------------------------------

import argparse
import csv
import functools
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "table.csv"
COLUMNS = ["id", "unit", "kind", "file", "line", "operator", "old", "new", "run", "status", "note"]

sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

# ---------------------------------------------------------------------------
# Line classes
# ---------------------------------------------------------------------------

SKIP_START = re.compile(
    r"^(module|endmodule|input|output|inout|wire|reg|integer|genvar|localparam|parameter|"
    r"function|endfunction|generate|endgenerate|always|for|begin|end|endcase|"
    r"`|\.|\)|\(|//|/\*|\*)"
)
HANDSHAKE = re.compile(r"\b\w*(valid|ready)\w*\b")
STATE = re.compile(r"\b\w*state\w*\b")
LABEL = re.compile(r"^[\w']+(\s*,\s*[\w']+)*\s*:(?!:)")
CONDITION_START = re.compile(r"^(end\s+)?(else\s+)?(if|case|casez|unique\s+case)\s*\(")


def balanced(text, start):
    """Index after the parenthesis group that opens at start, or -1."""
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index + 1
    return -1


def expression_span(text):
    """Start and end of the part of a line that holds an expression."""
    match = CONDITION_START.match(text)
    if match:
        open_index = text.index("(", match.start(3))
        close_index = balanced(text, open_index)
        if close_index < 0:
            return None
        return open_index + 1, close_index - 1
    label = LABEL.match(text)
    offset = label.end() if label else 0
    body = text[offset:].lstrip()
    offset = len(text) - len(body)
    if label and (not body or body.startswith("begin")):
        return None
    assign = re.match(r"^(assign\s+)?[\w\[\]:+\-*{}, .']+?\s(<=|=)\s", body)
    if assign:
        return offset + assign.end(), len(text)
    if label:
        return None
    return 0, len(text)


def code_lines(path):
    """Yields (line number, text without comment, inside always) for one file."""
    in_comment = False
    conditional = 0
    depth = None
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        text = raw
        if in_comment:
            if "*/" not in text:
                continue
            text = text[text.index("*/") + 2:]
            in_comment = False
        text = re.sub(r"/\*.*?\*/", "", text)
        if "/*" in text:
            text = text[: text.index("/*")]
            in_comment = True
        text = text.split("//")[0].strip()
        if not text:
            continue

        # Conditional text
        # Lines under `ifdef may never be built, so none is drawn.
        if re.match(r"^`(ifdef|ifndef)\b", text):
            conditional += 1
        elif re.match(r"^`endif\b", text):
            conditional -= 1
        if conditional > 0 or text.startswith("`"):
            continue

        # Always block tracking
        # A block without begin ends at its first semicolon.
        if re.match(r"^always\b", text):
            depth = 0
        if depth is not None:
            depth += len(re.findall(r"\bbegin\b", text))
            depth -= len(re.findall(r"\bend\b", text))
            inside = True
            if depth <= 0 and (text.endswith(";") or re.search(r"\bend\b", text)):
                depth = None
        else:
            inside = False
        yield number, text, inside


LITERAL = r"(\d+'[sS]?[dDhHbBoO][0-9a-fA-F_xXzZ?]+|\d+)"
TABLE_ROW = re.compile(
    rf"^({LITERAL}(\s*,\s*{LITERAL})*\s*:\s*\w+(\[[^\]]*\])?\s*<?=\s*)?"
    rf"[{{(]*{LITERAL}([\s,{{}}()]+{LITERAL})*[\s,{{}});]*$"
)


def classify(text, inside_always):
    if SKIP_START.match(text) and not re.match(r"^end\s+else\s+if\b", text):
        return None

    # Constant tables
    # Rows of a ROM case or a list of literals hold data that the ROM tests
    # compare entry by entry, and would outnumber the logic in the pools.
    if TABLE_ROW.match(text):
        return None
    if inside_always:
        if CONDITION_START.match(text) or STATE.search(text) or HANDSHAKE.search(text):
            return "control"
        if LABEL.match(text):
            return "control"
        return "datapath"
    if text.startswith("assign"):
        return "control" if HANDSHAKE.search(text) else "datapath"
    return None


# ---------------------------------------------------------------------------
# Fault operators
# ---------------------------------------------------------------------------


def in_span(text, span, pattern, replace):
    start, end = span
    region = text[start:end]
    match = re.search(pattern, region)
    if not match:
        return None
    new_region = region[: match.start()] + replace(match) + region[match.end():]
    return text[:start] + new_region + text[end:]


def invert_condition(text, span):
    if not CONDITION_START.match(text) or re.match(r"^(end\s+)?(else\s+)?(unique\s+)?case", text):
        return None
    start, end = span
    return text[:start] + "!(" + text[start:end] + ")" + text[end:]


def swap_equality(text, span):
    return in_span(
        text, span, r"(?<![=!<>])(==|!=)(?!=)", lambda m: "!=" if m.group(1) == "==" else "=="
    )


def swap_relational(text, span):
    if not CONDITION_START.match(text):
        return None
    swaps = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    return in_span(text, span, r"(?<![<>=!])(<=|>=|<|>)(?![<>])", lambda m: swaps[m.group(1)])


def swap_add_sub(text, span):
    return in_span(
        text, span, r"(?<=[\w)\]}])\s([+-])\s(?=[\w({])",
        lambda m: " - " if m.group(1) == "+" else " + ",
    )


def constant_off_by_one(text, span):
    def replace(match):
        width, base, digits = match.group(1), match.group(2).lower(), match.group(3)
        radix = {"d": 10, "h": 16, "b": 2, "o": 8}[base]
        value = int(digits.replace("_", ""), radix)
        new_value = value + 1 if value + 1 < (1 << int(width)) else value - 1
        formats = {"d": "{:d}", "h": "{:x}", "b": "{:b}", "o": "{:o}"}
        digits_out = formats[base].format(new_value).zfill(len(digits.replace("_", "")))
        return f"{width}'{match.group(2)}{digits_out}"

    result = in_span(text, span, r"\b(\d+)'([dDhHbBoO])([0-9a-fA-F_]+)\b", replace)
    if result:
        return result
    return in_span(
        text, span, r"(?<![\w'\[:])(\d+)(?![\w'\]:])", lambda m: str(int(m.group(1)) + 1)
    )


def swap_bit_index(text, span):
    return in_span(
        text, span, r"(?<=\w)\[(\d+)\]",
        lambda m: f"[{int(m.group(1)) - 1 if int(m.group(1)) > 0 else 1}]",
    )


def tie_handshake(text, span):
    return in_span(text, span, r"\b\w*(valid|ready)\w*\b(?!\s*\[)", lambda m: "1'b1")


def drop_term(text, span):
    # A name may carry an index or the arguments of a function call
    operand = r"[!~]?([\w']+(\[[^\]]*\]|\([^()]*\))?|\([^()]*\)|\{[^{}]*\})"
    return in_span(text, span, r"\s(&&|\|\||&|\|)\s" + operand, lambda m: "")


def drop_negation(text, span):
    return in_span(text, span, r"(?<![\w)\]])[!~](?=[\w(])", lambda m: "")


OPERATORS = [
    ("invert_condition", invert_condition),
    ("swap_equality", swap_equality),
    ("swap_relational", swap_relational),
    ("swap_add_sub", swap_add_sub),
    ("constant_off_by_one", constant_off_by_one),
    ("swap_bit_index", swap_bit_index),
    ("tie_handshake", tie_handshake),
    ("drop_term", drop_term),
    ("drop_negation", drop_negation),
]


def faults(text):
    span = expression_span(text)
    if span is None:
        return []
    found = []
    for name, operator in OPERATORS:
        new = operator(text, span)
        if new and new != text:
            found.append((name, new))
    return found


# ---------------------------------------------------------------------------
# Drawing
# ---------------------------------------------------------------------------


def shuffled(items, seed):
    """Shuffles with shuf, fed from a byte stream fixed by the seed."""
    stream = hashlib.shake_256(seed.encode()).digest(1 << 20)
    with tempfile.NamedTemporaryFile() as source:
        source.write(stream)
        source.flush()
        output = subprocess.run(
            ["shuf", f"--random-source={source.name}"],
            input="".join(f"{item}\n" for item in items),
            capture_output=True,
            text=True,
            check=True,
        ).stdout
    return output.splitlines()


def changed_lines(revision):
    """Lines of the working tree added or changed since a revision, by file."""
    diff = subprocess.run(
        ["git", "diff", "--unified=0", "--no-color", revision, "--", "rtl"],
        cwd=ROOT, capture_output=True, text=True, check=True,
    ).stdout
    changed = {}
    current = None
    for line in diff.splitlines():
        if line.startswith("+++ "):
            current = line[6:] if line.startswith("+++ b/") else None
        elif line.startswith("@@") and current:
            match = re.search(r"\+(\d+)(?:,(\d+))?", line)
            first, count = int(match.group(1)), int(match.group(2) or 1)
            changed.setdefault(current, set()).update(range(first, first + count))
    return changed


def candidates(units, taken, changed=None):
    pools = {"control": [], "datapath": []}
    details = {}
    for unit in units:
        for path in sorted((ROOT / "rtl" / unit).glob("*.v")):
            relative = path.relative_to(ROOT).as_posix()
            for number, text, inside in code_lines(path):
                kind = classify(text, inside)
                drawn = (relative, number) in taken or (relative, text) in taken
                if kind is None or drawn or not faults(text):
                    continue
                if changed is not None and number not in changed.get(relative, ()):
                    continue
                key = f"{relative}:{number}"
                pools[kind].append(key)
                details[key] = (unit, kind, relative, number, text)
    return pools, details


@functools.cache
def all_runs():
    try:
        return run_tests.load_runs(ROOT)
    except run_tests.RunError as error:
        sys.exit(f"error: {error}")


def catching_run(relative):
    runs = all_runs()
    target = (ROOT / relative).resolve()
    ranked = []
    for run in runs.values():
        try:
            listing = run_tests.flatten(
                ROOT, run["filelists"], run["incdirs"], run["defines"], run["sources"]
            )
        except run_tests.RunError:
            continue
        if str(target) in listing.splitlines():
            ranked.append(((run["group"] != "unit", "long" in run["tags"], run["name"]), run))
    ranked.sort(key=lambda item: item[0])
    usable = [run for _, run in ranked if not run["known_issue"]]
    return usable[0]["name"] if usable else ""


def main():
    parser = argparse.ArgumentParser(description="Adds drawn mutants to dv/mutants/table.csv.")
    parser.add_argument("--count", type=int, required=True, help="mutants to add")
    parser.add_argument("--units", nargs="*", help="units to draw from (default: every unit)")
    parser.add_argument("--seed", default="temagami-fec")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--dry-run", action="store_true", help="print the rows only")
    parser.add_argument("--since", help="draw only lines added or changed since this git revision")
    args = parser.parse_args()

    units = args.units or sorted(
        path.name
        for path in (ROOT / "rtl").iterdir()
        if path.is_dir() and path.name != "include" and list(path.glob("*.v"))
    )
    for unit in units:
        if not list((ROOT / "rtl" / unit).glob("*.v")):
            sys.exit(f"error: unit {unit} has no RTL file")

    rows = []
    if args.table.exists():
        with open(args.table, newline="") as handle:
            rows = list(csv.DictReader(handle))
    taken = {(row["file"], int(row["line"])) for row in rows}
    taken |= {(row["file"], row["old"]) for row in rows}
    first_id = 1 + max((int(row["id"].lstrip("m")) for row in rows), default=0)

    changed = changed_lines(args.since) if args.since else None
    pools, details = candidates(units, taken, changed)
    wanted = {"control": (args.count + 1) // 2, "datapath": args.count // 2}

    # Changed lines can all fall in one pool, so a draw since a revision takes
    # the shortfall of one pool from the other.
    if args.since:
        for kind, other in (("control", "datapath"), ("datapath", "control")):
            short = wanted[kind] - len(pools[kind])
            if short > 0:
                wanted[kind] -= short
                wanted[other] += short
                print(f"{short} {kind} rows drawn as {other}", file=sys.stderr)
    for kind, count in wanted.items():
        if len(pools[kind]) < count:
            sys.exit(f"error: {len(pools[kind])} {kind} lines left, {count} wanted")

    draw_seed = f"{args.seed}:{first_id}"
    if args.since:
        print(f"drawing from lines changed since {args.since}", file=sys.stderr)
    picked = []
    for kind, count in wanted.items():
        picked += shuffled(sorted(pools[kind]), f"{draw_seed}:{kind}")[:count]

    new_rows = []
    for offset, key in enumerate(picked):
        unit, kind, relative, number, text = details[key]
        identifier = f"m{first_id + offset:02d}"
        options = faults(text)
        chosen = shuffled([name for name, _ in options], f"{draw_seed}:{identifier}")[0]
        new_text = dict(options)[chosen]
        new_rows.append(
            {
                "id": identifier,
                "unit": unit,
                "kind": kind,
                "file": relative,
                "line": number,
                "operator": chosen,
                "old": text,
                "new": new_text,
                "run": catching_run(relative),
                "status": "planned",
                "note": "",
            }
        )

    for row in new_rows:
        if not row["run"]:
            print(f"warning: {row['id']} ({row['file']}) has no catching run yet", file=sys.stderr)

    writer = csv.DictWriter(sys.stdout, COLUMNS, lineterminator="\n")
    if args.dry_run:
        writer.writeheader()
        writer.writerows(new_rows)
        return 0
    with open(args.table, "w", newline="") as handle:
        table_writer = csv.DictWriter(handle, COLUMNS, lineterminator="\n")
        table_writer.writeheader()
        table_writer.writerows(rows + new_rows)
    print(f"{len(new_rows)} rows added to {args.table.relative_to(ROOT)} (seed {draw_seed})")
    return 0


if __name__ == "__main__":
    sys.exit(main())
