#!/usr/bin/env python3
# ---------------------------------------------------------------------------
# pnr_summary.py : table of the unit layouts
# ---------------------------------------------------------------------------
import pathlib
import sys

COLUMNS = [
    ("Unit", None),
    ("Build", "build"),
    ("Synthesis cells", "synthesis_cells"),
    ("Cells", "cells"),
    ("Area (um2)", "area"),
    ("Setup WC (ps)", "setup_slack_WC"),
    ("Hold WC (ps)", "hold_slack_WC"),
    ("Setup BC (ps)", "setup_slack_BC"),
    ("Hold BC (ps)", "hold_slack_BC"),
    ("DRC", "router_violations"),
    ("Unrouted", "unrouted_nets"),
    ("Equivalence", "equivalence"),
    ("Wall (min)", "wall"),
    ("Make target", "target"),
]
VERDICTS = {"0": "proved", "1": "different", "2": "undecided"}


def figures(folder):
    values = {}
    summary = folder / "summary.txt"
    if summary.exists():
        for line in summary.read_text().splitlines():
            name, _, value = line.partition(" ")
            values[name] = value.strip()
    return values


def synthesis_cells(root, unit):
    # The synthesis folder holds the layout folder, build/syn beside build/syn/pnr
    summary = root.parent / unit / f"{unit}.summary.txt"
    if summary.exists():
        for line in summary.read_text().splitlines():
            name, _, value = line.partition(" ")
            if name == "cells":
                return value.strip()
    return "n/a"


def row(root, unit):
    values = figures(root / unit)
    values["synthesis_cells"] = synthesis_cells(root, unit)
    cells = [unit]
    for _, key in COLUMNS[1:]:
        if key == "equivalence":
            code = values.get("equivalence_exit")
            text = VERDICTS.get(code, "not run" if code is None else f"error {code}")
            result = root / unit / "equiv" / "result.txt"
            if code == "0" and result.exists() and "golden_x=dont_care" in result.read_text():
                text += " (x any)"
        elif key == "wall":
            seconds = values.get("wall_s")
            text = f"{int(seconds) / 60:.1f}" if seconds else "n/a"
        elif key == "target":
            text = f"``make pnr PNR_TOP={unit}``"
        else:
            text = values.get(key, "n/a")
        cells.append(text)
    return cells


def format_line(texts, widths):
    return " ".join(text.ljust(width) for text, width in zip(texts, widths)).rstrip()


def table(rows):
    header = [title for title, _ in COLUMNS]
    widths = [max(len(line[index]) for line in [header] + rows) for index in range(len(header))]
    rule = " ".join("=" * width for width in widths)
    lines = [rule, format_line(header, widths), rule]
    lines += [format_line(line, widths) for line in rows]
    lines.append(rule)
    return "\n".join(lines)


def check_figures(root):
    # Figures of make pnr-top-check, or none where it has not run
    values = {}
    check = root / "top_check" / "check.txt"
    if check.exists():
        for line in check.read_text().splitlines():
            name, _, value = line.partition(" ")
            values[name] = value.strip()
    names = ["setup_slack_WC", "hold_slack_WC", "setup_slack_BC", "hold_slack_BC",
             "untimed_endpoints", "timing_exit"]
    return "Paths between units (``make pnr-top-check``): " + ", ".join(
        f"{name} {values.get(name, 'n/a')}" for name in names)


def main():
    root = pathlib.Path(sys.argv[1])
    print(table([row(root, unit) for unit in sys.argv[2:]]))
    print()
    print(check_figures(root))


if __name__ == "__main__":
    main()
