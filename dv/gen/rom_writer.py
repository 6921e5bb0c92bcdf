# ---------------------------------------------------------------------------
# rom_writer.py : Verilog text of generated constant tables
# ---------------------------------------------------------------------------

import argparse
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
RULE = "// " + "-" * 75


def banner(file_name, description):
    return f"{RULE}\n// {file_name} : {description}\n{RULE}\n"


def literal(width, value):
    return f"{width}'d{value}"


def case_rows(target, select_width, rows, item_width, per_line=8):
    """Case items assigning a concatenation of items, highest lane first.

    The formatter would put every item on a line of its own, so the table is
    fenced off from it and kept in aligned columns.
    """
    cells = [[literal(item_width, value) for value in reversed(items)] for items in rows]
    width = max(len(cell) for row in cells for cell in row)
    label_width = len(literal(select_width, len(rows) - 1)) + 1
    lines = ["      // verilog_format: off"]
    for index, values in enumerate(cells):
        label = f"{literal(select_width, index)}:".ljust(label_width)
        padded = [f"{cell}," .ljust(width + 2) for cell in values[:-1]]
        padded.append(values[-1])
        if len(values) <= per_line:
            lines.append(f"      {label} {target} = {{{''.join(padded).rstrip()}}};")
            continue
        lines.append(f"      {label} {target} = {{")
        for start in range(0, len(padded), per_line):
            lines.append(f"        {''.join(padded[start:start + per_line]).rstrip()}")
        lines.append("      };")
    lines.append("      // verilog_format: on")
    return lines


def emit(path, text, check):
    """Writes the file, or with check compares it and fails on a difference."""
    if check:
        if not path.is_file() or path.read_text() != text:
            print(f"{path.relative_to(ROOT)} differs from its generator", file=sys.stderr)
            return 1
        return 0
    path.write_text(text)
    return 0


def arguments(description):
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument("--check", action="store_true",
                        help="compare with the committed file instead of writing it")
    parser.add_argument("--out", type=Path, default=ROOT / "rtl" / "codecon",
                        help="output folder")
    return parser.parse_args()
