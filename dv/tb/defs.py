# ---------------------------------------------------------------------------
# defs.py : shared codes and field positions from tmg_defs.vh
# ---------------------------------------------------------------------------

import re
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
DEFS_FILE = ROOT / "rtl" / "include" / "tmg_defs.vh"

_LOCALPARAM = re.compile(
    r"localparam\s+(?:integer\s+|\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);")
_SIZED = re.compile(r"^(\d+)?'s?([bdhBDH])([0-9a-fA-F_xXzZ]+)$")


def _value(text, known):
    text = text.strip()
    match = _SIZED.match(text.replace(" ", ""))
    if match:
        base = {"b": 2, "d": 10, "h": 16}[match.group(2).lower()]
        return int(match.group(3).replace("_", ""), base)
    expression = re.sub(r"\b([A-Za-z_]\w*)\b", lambda m: str(known[m.group(1)]), text)
    return int(eval(expression, {"__builtins__": {}}))  # noqa: S307


def _shipped(source):
    """Keeps the shipped branch of each `ifdef, whose macro is never defined."""
    kept = []
    branch = []
    for line in source.splitlines():
        word = line.strip().split()[0] if line.strip() else ""
        if word == "`ifdef":
            branch.append(False)
        elif word == "`ifndef":
            branch.append(True)
        elif word == "`else":
            branch[-1] = not branch[-1]
        elif word == "`endif":
            branch.pop()
        elif all(branch):
            kept.append(line)
    return "\n".join(kept)


def parse(path=DEFS_FILE):
    values = {}
    source = _shipped(re.sub(r"//[^\n]*", "", Path(path).read_text()))
    for name, text in _LOCALPARAM.findall(source):
        values[name] = _value(text, values)
    return values


D = type("Defs", (), parse())
