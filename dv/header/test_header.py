# ---------------------------------------------------------------------------
# test_header.py : register header against the specification and definitions
# ---------------------------------------------------------------------------

import re
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[2]
DEFS = ROOT / "rtl" / "include" / "tmg_defs.vh"
HEADER = ROOT / "sw" / "tmg_regs.h"
SPEC = ROOT / "doc" / "interface.rst"

# Header macros with no counterpart in the shared definitions. Each is a
# firmware convenience whose value the specification gives in prose.
HEADER_ONLY = {
    "TMG_REGS_H": "include guard",
    "TMG_BP_SHIFT_MASK": "BP_SHIFT bits 1:0 (register map)",
    "TMG_BP_SHIFT_MAX": "largest BP_SHIFT in use (section 3.6)",
    "TMG_BP_THRESHOLD_MASK": "BP threshold bits 5:0 (register map)",
    "TMG_WDOG_MASK": "watchdog limit bits 19:0 (register map)",
    "TMG_CTRL_EN_MASK": "both ring enable bits",
    "TMG_SCL_EN_MASK": "both SCL engine enable bits",
    "TMG_IRQ_ALL": "every interrupt cause",
    "TMG_RING_SIZE_MASK": "SIZE register width",
    "TMG_RING_INDEX_MASK": "PI and CI width",
    "TMG_DESC_BASE_ALIGN": "descriptor ring base alignment",
    "TMG_RECORD_BASE_ALIGN": "completion ring base alignment",
    "TMG_BASE_LO_DESC_MASK": "BASE_LO bits 31:6",
    "TMG_BASE_LO_CQ_MASK": "CQ_BASE_LO bits 31:5",
    "TMG_BASE_HI_MASK": "BASE_HI bits 7:0",
    "TMG_ECC_FIRST_SLOT": "store WHERE sub-field",
    "TMG_ECC_FIRST_ROW": "store WHERE sub-field",
    "TMG_ECC_FIRST_ENTRY": "cache WHERE sub-field",
    "TMG_D_RNTI_WORD": "RNTI word of index i",
    "TMG_D_RNTI_SHIFT": "RNTI position of index i",
    "TMG_D_RNTI_MASK": "RNTI width",
    "TMG_D_WORD_CTRL": "descriptor word 0",
    "TMG_D_WORD_K_E": "descriptor word 1",
    "TMG_D_ADDR_HI_MASK": "address bits 39:32",
    "TMG_D_OUT_ADDR_ALIGN": "UCI output alignment",
    "TMG_BP_ITER_MIN": "descriptor BP_ITER range",
    "TMG_BP_ITER_MAX": "descriptor BP_ITER range",
    "TMG_BP_SCALE_MIN": "descriptor BP_SCALE range",
    "TMG_BP_SCALE_MAX": "descriptor BP_SCALE range",
    "TMG_R_PAYLOAD_BYTE": "payload byte offset, record bit 112 / 8",
    "TMG_R_WORD_FLAGS": "record word 0",
    "TMG_R_WORD_SEQ": "record word 1",
    "TMG_R_WORD_BP": "record word 2",
    "TMG_R_WORD_LEADER": "record word 3",
    "TMG_R_LEADER_SHIFT": "LEADER is word 3 bits 9:0 (record table)",
    "TMG_R_LEADER_MASK": "LEADER is word 3 bits 9:0 (record table)",
    "TMG_R_Q_SHIFT_VALUE": "Q_SHIFT field as a signed shift (test_quant)",
}

# Definition names and header names that differ in more than the prefix
RENAMED = {
    "LOG2N_MAX_DEC": "TMG_LOG2N_MAX_DECODE",
    "LOG2N_MAX_ENC": "TMG_LOG2N_MAX_UCI",
    "REC_BYTES": "TMG_RECORD_BYTES",
    "R_PAYLOAD_LSB": "TMG_R_PAYLOAD_BIT",
    "PAYLOAD_W": "TMG_R_PAYLOAD_BITS",
}
LIMITS = [
    "LOG2N_MIN", "LOG2N_MAX_DEC", "LOG2N_MAX_ENC", "DCI_K_MIN", "DCI_K_MAX",
    "PBCH_K", "UCI_A_MIN", "UCI_A_MAX", "E_MAX", "OCC_MAX", "RNTI_MAX", "A_MAX",
    "RING_SIZE_MIN", "RING_SIZE_MAX", "DESC_BYTES", "REC_BYTES", "R_PAYLOAD_LSB",
    "PAYLOAD_W", "BP_LIST_MAX", "BP_LIST_L_MIN",
]

# Header codes that name a definition under a second name
ALIASES = {"TMG_ENGINE_SCL0": "ENG_SCL"}

# Record fields whose width has a name of its own in the definitions
RECORD_WIDTHS = {
    "TAG": "TAG_W", "SEQ": "SEQ_W", "RNTI": "RNTI_W", "BP_ITERS": "BP_ITER_W",
    "BP_CLASS": "BP_CLASS_W", "METRIC": "PM_W",
}


# ===========================================================================
# Parsers
# ===========================================================================
def _verilog_number(match):
    width, signed, base, digits = match.groups()
    value = int(digits.replace("_", ""), {"h": 16, "d": 10, "b": 2, "o": 8}[base.lower()])
    return str(value)


def parse_defs(text):
    """Shipped values of the localparams (the else branch of every ifdef)."""
    lines = []
    skipping = []
    for line in text.splitlines():
        stripped = line.strip()
        if stripped.startswith("`ifdef") or stripped.startswith("`ifndef"):
            skipping.append(stripped.startswith("`ifdef"))
            continue
        if stripped.startswith("`else"):
            skipping[-1] = not skipping[-1]
            continue
        if stripped.startswith("`endif"):
            skipping.pop()
            continue
        if any(skipping):
            continue
        lines.append(line.split("//")[0])
    values = {}
    pattern = re.compile(r"localparam\s+(?:integer\s+|\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);")
    literal = re.compile(r"(\d+)?'(s?)([hdbo])([0-9a-fA-F_xz]+)")
    for line in lines:
        for name, expr in pattern.findall(line):
            expr = literal.sub(_verilog_number, expr)
            if "`" in expr:
                raise ValueError(f"unparsed definition {name} = {expr}")
            expr = re.sub(r"\b(?=[A-Z])(\w+)", lambda m: repr(values[m.group(1)]), expr)
            values[name] = eval(expr, {"__builtins__": {}})  # noqa: S307
    return values


def parse_header(text):
    """Object-like macros as numbers, function-like ones as (shift, mask)."""
    plain = {}
    fields = {}
    for line in text.splitlines():
        match = re.match(r"#define\s+(\w+)(\([^)]*\))?\s*(.*)$", line)
        if not match:
            continue
        name, argument, body = match.groups()
        body = body.split("/*")[0].strip()
        if argument:
            shift_mask = re.fullmatch(r"\(\(\(\w\) >> (\d+)\) & (0x[0-9A-F]+)u\)", body)
            mask_only = re.fullmatch(r"\(\(\w\) & (0x[0-9A-F]+)u\)", body)
            mask_shift = re.fullmatch(r"\(\(\(\w\) & (0x[0-9A-F]+)u\) << (\d+)\)", body)
            if shift_mask:
                fields[name] = (int(shift_mask.group(1)), int(shift_mask.group(2), 16))
            elif mask_only:
                fields[name] = (0, int(mask_only.group(1), 16))
            elif mask_shift:
                fields[name] = (int(mask_shift.group(2)), int(mask_shift.group(1), 16))
            else:
                fields[name] = None
            continue
        if body == "":
            plain[name] = None
            continue
        bit = re.fullmatch(r"\(1u << (\d+)\)", body)
        number = re.fullmatch(r"(0x[0-9A-Fa-f]+|\d+)u?", body)
        if bit:
            plain[name] = 1 << int(bit.group(1))
        elif number:
            plain[name] = int(number.group(1), 0)
        else:
            plain[name] = None
    return plain, fields


def parse_register_table(text):
    """Address, access and reset of every row of the register map."""
    rows = {}
    section = text.split("3.1 Register map", 1)[1].split("\n3.2 ", 1)[0]
    for line in section.splitlines():
        match = re.match(r"(0x[0-9A-F]{3})\s+``(\w+)``\s+(\w+)\s+(0x[0-9A-F]+|\d+)\s", line)
        if match:
            address, name, access, reset = match.groups()
            rows[name] = (int(address, 16), access, int(reset, 0))
    return rows


def parse_bit_table(text, heading, stop):
    """Field name to (lsb, width) of the first bit table after a heading."""
    section = text.split(heading, 1)[1].split(stop, 1)[0]
    fields = {}
    for line in section.splitlines():
        match = re.match(r"(\d+)(?::(\d+))?\s+``(\w+)``\s", line)
        if match:
            high, low, name = match.groups()
            low = int(low) if low is not None else int(high)
            fields.setdefault(name, (low, int(high) - low + 1))
    return fields


@pytest.fixture(scope="module")
def defs():
    return parse_defs(DEFS.read_text())


@pytest.fixture(scope="module")
def header():
    return parse_header(HEADER.read_text())


@pytest.fixture(scope="module")
def spec():
    return SPEC.read_text()


# ===========================================================================
# Checks
# ===========================================================================
def test_every_header_macro_parsed(header):
    plain, fields = header
    unparsed = [n for n, v in plain.items() if v is None and n not in HEADER_ONLY]
    unparsed += [n for n, v in fields.items() if v is None and n not in HEADER_ONLY]
    assert not unparsed, f"header macros of unknown form: {unparsed}"


def test_register_map(defs, header, spec):
    plain, _ = header
    table = parse_register_table(spec)
    assert table, "register table not found in the specification"
    in_defs = {n[4:]: v for n, v in defs.items() if n.startswith("REG_")}
    in_header = {n[8:]: v for n, v in plain.items() if n.startswith("TMG_REG_")}
    in_spec = {n: row[0] for n, row in table.items()}
    assert in_defs == in_spec, "definitions and specification differ"
    assert in_header == in_spec, "header and specification differ"


def test_reset_values(defs, header, spec):
    plain, _ = header
    table = parse_register_table(spec)
    assert plain["TMG_ID_VALUE"] == defs["ID_VALUE"] == table["ID"][2]
    resets = {n[4:-6]: v for n, v in plain.items()
              if n.startswith("TMG_") and n.endswith("_RESET")}
    for name, value in resets.items():
        assert name in table, f"TMG_{name}_RESET names no register"
        assert value == table[name][2], f"{name} reset"
    for name, (_, access, reset) in table.items():
        if reset and name != "ID" and access == "RW":
            assert name in resets, f"TMG_{name}_RESET missing (reset {reset:#x})"


@pytest.mark.parametrize("register, prefix, header_prefix, stop", [
    ("CTRL", "CTRL_", "TMG_CTRL_", "3.3 STATUS"),
    ("STATUS", "STAT_", "TMG_STATUS_", "3.4 IRQ_STATUS"),
    ("IRQ_STATUS", "IRQ_", "TMG_IRQ_", "3.5 Rings"),
])
def test_register_bits(defs, header, spec, register, prefix, header_prefix, stop):
    plain, _ = header
    heading = {"CTRL": "3.2 CTRL", "STATUS": "3.3 STATUS",
               "IRQ_STATUS": "3.4 IRQ_STATUS"}[register]
    table = parse_bit_table(spec, heading, stop)
    assert table, f"{register} bit table not found"
    in_defs = {n[len(prefix):-4]: v for n, v in defs.items()
               if n.startswith(prefix) and n.endswith("_BIT")}
    in_header = {n[len(header_prefix):]: v for n, v in plain.items()
                 if n.startswith(header_prefix) and n not in HEADER_ONLY}
    assert in_defs == {n: lsb for n, (lsb, _) in table.items()}
    assert in_header == {n: 1 << lsb for n, (lsb, _) in table.items()}


def test_scl_enable_bits(defs, header, spec):
    plain, _ = header
    if "SCL_EN" not in parse_register_table(spec):
        assert not [n for n in defs if n.startswith("SCL_EN")]
        assert not [n for n in plain if n.startswith("TMG_SCL_EN")]
        return
    table = parse_bit_table(spec, "3.8 SCL engines", "4. Descriptors")
    in_defs = {n[7:-4]: v for n, v in defs.items()
               if n.startswith("SCL_EN_") and n.endswith("_BIT")}
    assert {n[:-3]: lsb for n, (lsb, _) in table.items()} == in_defs
    in_header = {n[11:]: v for n, v in plain.items() if n.startswith("TMG_SCL_EN_")
                 and n != "TMG_SCL_EN_RESET" and n not in HEADER_ONLY}
    assert in_header == {n[:-3]: 1 << lsb for n, (lsb, _) in table.items()}


def test_error_unit_fields(defs, header, spec):
    plain, fields = header
    first = parse_bit_table(spec, "3.7 Error unit", "Every row that a loader")
    inject = parse_bit_table(spec, "``ECC_INJECT`` flips", "The store's code word")
    assert first and inject, "error unit tables not found"
    for name, (lsb, width) in first.items():
        if width == 1:
            assert defs[f"EF_{name}_BIT"] == lsb
            assert plain[f"TMG_ECC_FIRST_{name}"] == 1 << lsb
        else:
            assert defs[f"EF_{name}_LSB"] == lsb
            assert fields[f"TMG_ECC_FIRST_{name[:4] if name == 'SYNDROME' else name}"] == \
                (lsb, (1 << width) - 1)
    for name, (lsb, width) in inject.items():
        if width == 1:
            assert defs[f"EI_{name}_BIT"] == lsb
            assert plain[f"TMG_ECC_INJECT_{name}"] == 1 << lsb
        else:
            assert defs[f"EI_{name}_LSB"] == lsb
            assert fields[f"TMG_ECC_INJECT_{name}"] == (lsb, (1 << width) - 1)
    names = {n for n in defs if n.startswith(("EF_", "EI_"))}
    named = {f"EF_{n}_{'BIT' if w == 1 else 'LSB'}" for n, (_, w) in first.items()}
    named |= {f"EI_{n}_{'BIT' if w == 1 else 'LSB'}" for n, (_, w) in inject.items()}
    widths = {n for n in names if n.endswith("_W")}
    assert names - widths == named, "definitions hold error unit fields the table lacks"
    assert plain["TMG_ECC_MEM_STORE"] == defs["ECC_MEM_STORE"]
    assert plain["TMG_ECC_MEM_CACHE"] == defs["ECC_MEM_CACHE"]


def parse_list_mode_table(text):
    """Register, field, (lsb, width) and reset of the list-mode register table."""
    section = text.split("3.9 BP list mode", 1)[1].split("\n3.10 ", 1)[0]
    rows = []
    for line in section.splitlines():
        match = re.match(r"``(\w+)``\s+(\d+)(?::(\d+))?\s+``(\w+)``\s+(0x[0-9A-F]+|\d+)\s", line)
        if match:
            register, high, low, field, reset = match.groups()
            low = int(low) if low is not None else int(high)
            rows.append((register, field, (low, int(high) - low + 1), int(reset, 0)))
    return section, rows


def test_list_mode_registers(defs, header, spec):
    plain, fields = header
    section, rows = parse_list_mode_table(spec)
    assert {register for register, _, _, _ in rows} == {"BP_AMP", "BP_SEED", "BP_GATE"}, rows
    composed = {}
    for register, field, (lsb, width), reset in rows:
        composed[register] = composed.get(register, 0) | reset << lsb
        if register != "BP_GATE":
            assert lsb == 0 and width == defs[f"{register}_W"], register
            assert plain[f"TMG_{register}_MASK"] == (1 << width) - 1, register
            assert defs[f"{register}_RESET"] == reset, register
            continue
        if width == 1:
            assert defs[f"BP_GATE_{field}_BIT"] == lsb, field
            assert plain[f"TMG_BP_GATE_{field}"] == 1 << lsb, field
        else:
            assert defs[f"BP_GATE_{field}_LSB"] == lsb, field
            assert width == defs[f"BP_{field}_W"], field
            assert fields[f"TMG_BP_GATE_{field}"] == (lsb, (1 << width) - 1), field
        assert defs[f"BP_GATE_{field}_RESET"] == reset, field
    table = parse_register_table(spec)
    for register, value in composed.items():
        assert table[register][2] == value, f"{register} reset in the register map"
        assert plain[f"TMG_{register}_RESET"] == value, register
    named = {f"TMG_BP_GATE_{field}" for register, field, _, _ in rows if register == "BP_GATE"}
    named |= {"TMG_BP_AMP_MASK", "TMG_BP_SEED_MASK", "TMG_BP_AMP_RESET", "TMG_BP_SEED_RESET",
              "TMG_BP_GATE_RESET"}
    in_header = {n for n in list(plain) + list(fields)
                 if n.startswith(("TMG_BP_AMP", "TMG_BP_SEED", "TMG_BP_GATE"))}
    assert in_header == named, f"list-mode macros without a table row: {in_header - named}"

    # The generator's rounds in the specification against the shared constants
    rounds = re.findall(r"v(\d)\s+= \(v(\d) \+ rotl16\(v\d, (\d+)\)\) XOR (0x[0-9A-F]{4})", section)
    assert [int(n) for n, _, _, _ in rounds] == [1, 2, 3], f"generator rounds {rounds}"
    for number, previous, rotation, constant in rounds:
        assert int(previous) == int(number) - 1
        assert defs[f"BP_HASH_ROT{number}"] == int(rotation), f"round {number} rotation"
        assert defs[f"BP_HASH_C{number}"] == int(constant, 16), f"round {number} constant"


def test_quant(defs, header, spec):
    plain, _ = header
    section = spec.split("3.10 Adaptive LLR quantization", 1)[1].split("\n4. Descriptors", 1)[0]
    rows = re.findall(r"^``QUANT_M``\s+(\d+):(\d+)\s+``(\w+)``\s+(0x[0-9A-F]+|\d+)\s", section, re.M)
    assert len(rows) == 1, f"QUANT_M table rows {rows}"
    high, low, field, reset = rows[0]
    width = int(high) - int(low) + 1
    assert (field, int(low)) == ("M", 0)
    assert defs["QUANT_M_W"] == width
    assert plain["TMG_QUANT_M_MASK"] == (1 << width) - 1
    assert defs["QUANT_M_RESET"] == int(reset, 0) == parse_register_table(spec)["QUANT_M"][2]
    assert plain["TMG_QUANT_M_RESET"] == defs["QUANT_M_RESET"]

    # Descriptor bit
    descriptor = spec.split("\n4.1 ", 1)[1].split("\n4.2 ", 1)[0]
    bits = re.findall(r"^(\d+)\s+(\d+)\s+``QUANT``\s", descriptor, re.M)
    assert bits == [("0", str(defs["D_QUANT_BIT"]))], f"QUANT rows {bits}"
    assert plain["TMG_D_QUANT"] == 1 << defs["D_QUANT_BIT"]

    # Range of the shift, and the firmware's signed reading of the field
    low_shift, high_shift = re.search(r"two's complement (-\d+) to \+(\d+)",
                                      spec.split("6.1 Layout", 1)[1]).groups()
    assert (defs["Q_SHIFT_MIN"], defs["Q_SHIFT_MAX"]) == (int(low_shift), int(high_shift))
    assert defs["Q_SHIFT_MIN"] >= -(1 << (defs["Q_SHIFT_W"] - 1))
    assert defs["Q_SHIFT_MAX"] < 1 << (defs["Q_SHIFT_W"] - 1)
    body = re.search(r"#define TMG_R_Q_SHIFT_VALUE\(f\)\s+(.*?)\s*/\*", HEADER.read_text()).group(1)
    python = body.replace("(int)", "").replace("u", "")
    for field_value in range(1 << defs["Q_SHIFT_W"]):
        sign = 1 << (defs["Q_SHIFT_W"] - 1)
        signed = field_value - 2 * sign if field_value & sign else field_value
        assert eval(python, {"__builtins__": {}}, {"f": field_value}) == signed  # noqa: S307


def test_descriptor_fields(defs, header):
    plain, _ = header
    for name, value in defs.items():
        if not name.startswith("D_"):
            continue
        field = name[2:]
        if name.endswith("_BIT"):
            assert plain[f"TMG_D_{field[:-4]}"] == 1 << value, name
        elif name.endswith("_LSB"):
            field = field[:-4]
            assert plain[f"TMG_D_{field}_SHIFT"] == value, name
            assert plain[f"TMG_D_{field}_MASK"] == (1 << defs[f"D_{field}_W"]) - 1, name
        elif name.startswith("D_WORD_"):
            header_name = "TMG_D_WORD_K_E" if name == "D_WORD_K" else f"TMG_{name}"
            assert plain[header_name] == value, name
    checked = {f"TMG_D_{n[2:-4]}" for n in defs if n.startswith("D_") and n.endswith("_BIT")}
    checked |= {f"TMG_D_{n[2:-4]}_{s}" for n in defs if n.startswith("D_") and n.endswith("_LSB")
                for s in ("SHIFT", "MASK")}
    checked |= {f"TMG_{n}" for n in defs if n.startswith("D_WORD_")}
    extra = {n for n in plain if n.startswith("TMG_D_")} - checked - set(HEADER_ONLY)
    assert not extra, f"descriptor macros without a definition: {extra}"


def test_record_fields(defs, header, spec):
    plain, _ = header
    table = {}
    section = spec.split("6.1 Layout", 1)[1].split("\n6.2 ", 1)[0]
    for line in section.splitlines():
        match = re.match(r"(\d)\s+(\d+)(?::(\d+))?\s+``(\w+)``\s", line)
        if match:
            word, high, low, name = match.groups()
            low = int(low) if low is not None else int(high)
            table[name] = (int(word), low, int(high) - low + 1)
    assert table, "record table not found"
    for name, (word, lsb, width) in table.items():
        if name == "LEADER":
            assert defs["R_LEADER_LSB"] == 32 * word + lsb
            continue
        if width == 1:
            assert defs[f"R_{name}_BIT"] == lsb, name
            assert plain[f"TMG_R_{name}"] == 1 << lsb, name
            continue
        assert defs[f"R_{name}_LSB"] == lsb, name
        assert plain[f"TMG_R_{name}_SHIFT"] == lsb, name
        width_name = RECORD_WIDTHS.get(name, f"R_{name}_W")
        assert defs[width_name] == width, name
        assert plain[f"TMG_R_{name}_MASK"] == (1 << width) - 1, name


@pytest.mark.parametrize("prefix, header_prefix", [
    ("JOB_", "TMG_JOB_"), ("TERM_", "TMG_TERM_"), ("ENG_", "TMG_ENGINE_"),
    ("BPC_", "TMG_BPC_"), ("ST_", "TMG_ST_"),
])
def test_codes(defs, header, prefix, header_prefix):
    plain, _ = header
    in_defs = {n[len(prefix):]: v for n, v in defs.items()
               if n.startswith(prefix) and not n.endswith(("_W", "_LSB", "_BIT"))}
    in_header = {n[len(header_prefix):]: v for n, v in plain.items()
                 if n.startswith(header_prefix) and n not in HEADER_ONLY and n not in ALIASES}
    assert in_defs == in_header
    for alias, name in ALIASES.items():
        if alias.startswith(header_prefix):
            assert plain[alias] == defs[name], alias


def test_status_codes_in_spec(defs, spec):
    section = spec.split("6.2 Status codes", 1)[1].split("7. Ordering", 1)[0]
    in_spec = {m.group(2): int(m.group(1), 16)
               for m in re.finditer(r"^(0x[0-9A-F]{2})\s+``(\w+)``", section, re.M)}
    checks = spec.split("4.3 Field checks", 1)[1].split("\n4.4 ", 1)[0]
    for match in re.finditer(r"^\d+\s+``(\w+)`` (0x[0-9A-F]{2})\s", checks, re.M):
        assert in_spec.get(match.group(1), int(match.group(2), 16)) == int(match.group(2), 16)
        in_spec[match.group(1)] = int(match.group(2), 16)
    assert in_spec
    assert in_spec == {n[3:]: v for n, v in defs.items() if n.startswith("ST_")}


@pytest.mark.parametrize("name", LIMITS)
def test_limits(defs, header, name):
    plain, _ = header
    assert plain[RENAMED.get(name, f"TMG_{name}")] == defs[name]


def test_every_header_macro_checked(header, defs):
    plain, fields = header
    known_prefixes = ("TMG_REG_", "TMG_CTRL_", "TMG_STATUS_", "TMG_IRQ_", "TMG_SCL_EN_",
                      "TMG_ECC_", "TMG_D_", "TMG_R_", "TMG_JOB_", "TMG_TERM_",
                      "TMG_ENGINE_", "TMG_BPC_", "TMG_ST_", "TMG_BP_AMP_", "TMG_BP_SEED_",
                      "TMG_BP_GATE_", "TMG_QUANT_M_")
    limits = {RENAMED.get(n, f"TMG_{n}") for n in LIMITS}
    resets = {n for n in plain if n.endswith("_RESET")}
    loose = [n for n in list(plain) + list(fields)
             if n not in HEADER_ONLY and n not in limits and n not in resets
             and n != "TMG_ID_VALUE" and not n.startswith(known_prefixes)]
    assert not loose, f"header macros that no check covers: {loose}"
