# ---------------------------------------------------------------------------
# front_spec.py : register map, record layouts and field checks
# ---------------------------------------------------------------------------
"""Values typed from the interface specification, sections 3, 4 and 6."""

import math
import re
from pathlib import Path

# ---------------------------------------------------------------------------
# Register map
# ---------------------------------------------------------------------------
ID_VALUE = 0x544D4701

# name: (address, access, reset value, writable mask)
REGISTERS = {
    "ID": (0x000, "RO", ID_VALUE, 0),
    "CTRL": (0x004, "RW", 0, 0x00000003),
    "STATUS": (0x008, "RO", 0, 0),
    "IRQ_STATUS": (0x00C, "W1C", 0, 0x000000FF),
    "IRQ_ENABLE": (0x010, "RW", 0, 0x000000FF),
    "SCL_EN": (0x014, "RW", 0x3, 0x00000003),
    "HP_BASE_LO": (0x020, "RW", 0, 0xFFFFFFC0),
    "HP_BASE_HI": (0x024, "RW", 0, 0x000000FF),
    "HP_SIZE": (0x028, "RW", 0, 0x000007FF),
    "HP_PI": (0x02C, "RW", 0, 0x000003FF),
    "HP_CI": (0x030, "RO", 0, 0),
    "NP_BASE_LO": (0x040, "RW", 0, 0xFFFFFFC0),
    "NP_BASE_HI": (0x044, "RW", 0, 0x000000FF),
    "NP_SIZE": (0x048, "RW", 0, 0x000007FF),
    "NP_PI": (0x04C, "RW", 0, 0x000003FF),
    "NP_CI": (0x050, "RO", 0, 0),
    "CQ_BASE_LO": (0x060, "RW", 0, 0xFFFFFFE0),
    "CQ_BASE_HI": (0x064, "RW", 0, 0x000000FF),
    "CQ_SIZE": (0x068, "RW", 0, 0x000007FF),
    "CQ_PI": (0x06C, "RO", 0, 0),
    "CQ_CI": (0x070, "RW", 0, 0x000003FF),
    "BP_SHIFT": (0x080, "RW", 0, 0x00000003),
    "BP_STABLE": (0x084, "RW", 2, 0x0000003F),
    "BP_OSC": (0x088, "RW", 2, 0x0000003F),
    "BP_NOPROG": (0x08C, "RW", 5, 0x0000003F),
    "WDOG_BP": (0x090, "RW", 0x02000, 0x000FFFFF),
    "WDOG_SCL": (0x094, "RW", 0x02000, 0x000FFFFF),
    "WDOG_UCI": (0x098, "RW", 0x10000, 0x000FFFFF),
    "ECC_CORR": (0x0A0, "WC", 0, 0),
    "ECC_UNCORR": (0x0A4, "WC", 0, 0),
    "ECC_FIRST": (0x0A8, "RO", 0, 0),
    "ECC_INJECT": (0x0AC, "RW", 0, 0x00FFFF37),
    "INTERNAL_ERR": (0x0B0, "WC", 0, 0),
    "WDOG_EXP": (0x0B4, "WC", 0, 0),
    "BP_AMP": (0x0C0, "RW", 0x2, 0x0000001F),
    "BP_SEED": (0x0C4, "RW", 0xACE1, 0x0000FFFF),
    "BP_GATE": (0x0C8, "RW", 0x30004, 0x000303FF),
}


def register_map_reset(name):
    """Reset value of a register as the register map of the specification
    gives it, for a reset that the model study may still move."""
    spec = Path(__file__).resolve().parents[3] / "doc" / "interface.rst"
    for line in spec.read_text().splitlines():
        match = re.match(r"0x[0-9A-F]{3}\s+``(\w+)``\s+\w+\s+(0x[0-9A-F]+|\d+)\s", line)
        if match and match.group(1) == name:
            return int(match.group(2), 0)
    raise ValueError(f"{name} is not in the register map")


REGISTERS["QUANT_M"] = (0x0D0, "RW", register_map_reset("QUANT_M"), 0x0000001F)

# BP_GATE fields (section 3.9)
BP_GATE_FLIPS = 0x3FF
BP_GATE_CONV = 1 << 16
BP_GATE_OSC = 1 << 17

# WC registers and the clear pulse that a write to them sends to the error
# unit; ECC_FIRST sends its pulse on a write with bit 31 set
CLEAR_PULSES = {
    "ECC_CORR": "clear_corr_pulse",
    "ECC_UNCORR": "clear_uncorr_pulse",
    "INTERNAL_ERR": "clear_internal_pulse",
    "WDOG_EXP": "clear_wdog_pulse",
    "ECC_FIRST": "clear_first_pulse",
}
ECC_FIRST_VALID = 1 << 31
ECC_INJECT_ARM = 1 << 0


def addr(name):
    return REGISTERS[name][0]


RING_REGS = {
    "HP": ("HP_BASE_LO", "HP_BASE_HI", "HP_SIZE", "HP_PI", "HP_CI"),
    "NP": ("NP_BASE_LO", "NP_BASE_HI", "NP_SIZE", "NP_PI", "NP_CI"),
    "CQ": ("CQ_BASE_LO", "CQ_BASE_HI", "CQ_SIZE", "CQ_PI", "CQ_CI"),
}

CTRL_HP_EN = 1 << 0
CTRL_NP_EN = 1 << 1
CTRL_HP_ABORT = 1 << 8
CTRL_NP_ABORT = 1 << 9

STATUS_HP_BUSY = 1 << 0
STATUS_NP_BUSY = 1 << 1
STATUS_HP_DRAINED = 1 << 2
STATUS_NP_DRAINED = 1 << 3
STATUS_HALTED = 1 << 4
STATUS_FATAL = 1 << 5
STATUS_CQ_FULL = 1 << 6
STATUS_HP_ABORTING = 1 << 7
STATUS_NP_ABORTING = 1 << 8

IRQ_RECORD = 1 << 0
IRQ_HP_DRAINED = 1 << 1
IRQ_NP_DRAINED = 1 << 2
IRQ_FATAL = 1 << 3

HP = 0
NP = 1

# ---------------------------------------------------------------------------
# Status codes
# ---------------------------------------------------------------------------
OK = 0x00
NOT_FOUND = 0x01
ERR_TYPE = 0x10
ERR_N = 0x11
ERR_K = 0x12
ERR_E = 0x13
ERR_K_N = 0x14
ERR_K_E = 0x15
ERR_UCI_CB = 0x16
ERR_OCC = 0x17
ERR_RNTI = 0x18
ERR_TERM = 0x19
ERR_BP = 0x1A
ERR_LINK = 0x1B
ERR_ALIGN = 0x1C
ERR_OCC_VISIBLE = 0x1D
ERR_DESC_SLVERR = 0x20
ERR_DESC_DECERR = 0x21
ERR_RD_SLVERR = 0x22
UNSUPPORTED = 0x3F
ABORTED = 0x40

CHECK_CODES = list(range(ERR_TYPE, ERR_OCC_VISIBLE + 1))

DCI = 1
PBCH = 2
UCI = 3


# ---------------------------------------------------------------------------
# Descriptors
# ---------------------------------------------------------------------------
class Descriptor:
    """Fields of a 64-byte descriptor (section 4.1)."""

    FIELDS = dict(
        type=DCI, occ_start=0, link=0, bp_en=0, quant=0, term=1, list=3, log2n=7, tag=0, k=64, e=216,
        bp_iter=8, bp_scale=12, bp_list=0, rnti_cnt=1, occ_cnt=0, cce=0, agg=1, rnti=(0, 0, 0, 0),
        in_addr=0, link_addr=0, out_addr=0,
    )

    def __init__(self, **fields):
        for name, value in self.FIELDS.items():
            setattr(self, name, fields.pop(name, value))
        if fields:
            raise ValueError(f"unknown descriptor fields {sorted(fields)}")

    def words(self):
        words = [0] * 16
        words[0] = ((self.type & 0xF) | (self.occ_start & 1) << 4 | (self.link & 1) << 5
                    | (self.bp_en & 1) << 6 | (self.quant & 1) << 7 | (self.term & 3) << 8 | (self.list & 3) << 10
                    | (self.log2n & 0xF) << 12 | (self.tag & 0xFFFF) << 16)
        words[1] = (self.k & 0x7FF) | (self.e & 0x3FFF) << 16
        words[2] = ((self.bp_iter & 0x3F) | (self.bp_list & 3) << 6 | (self.bp_scale & 0x1F) << 8
                    | (self.rnti_cnt & 7) << 16 | (self.occ_cnt & 0x3F) << 24)
        words[3] = (self.cce & 0xFF) | (self.agg & 0x1F) << 8
        words[4] = self.rnti[0] | self.rnti[1] << 16
        words[5] = self.rnti[2] | self.rnti[3] << 16
        for word, value in ((6, self.in_addr), (8, self.link_addr), (10, self.out_addr)):
            words[word] = value & 0xFFFFFFFF
            words[word + 1] = (value >> 32) & 0xFF
        return words

    def to_bytes(self):
        return b"".join(word.to_bytes(4, "little") for word in self.words())


def expected_check(desc, ring, visible, has_uci=False):
    """Status of the field checks of section 4.3, or None for a job."""
    kind = desc.type
    decode = kind in (DCI, PBCH)
    uci = kind == UCI
    dci = kind == DCI
    n = 1 << desc.log2n
    if kind not in (DCI, PBCH, UCI) or (ring == HP and kind != DCI) or (ring == NP and kind == DCI):
        return ERR_TYPE
    if (decode and not 5 <= desc.log2n <= 9) or (uci and not 5 <= desc.log2n <= 10):
        return ERR_N
    if (dci and not 36 <= desc.k <= 164) or (kind == PBCH and desc.k != 56) or (
            uci and not 12 <= desc.k <= 1706):
        return ERR_K
    if desc.e == 0 or (decode and desc.e > 8192):
        return ERR_E
    if decode and desc.k > n:
        return ERR_K_N
    if decode and desc.k > desc.e:
        return ERR_K_E
    if uci:
        a = desc.k
        blocks = 2 if (a >= 1013 or (a >= 360 and desc.e >= 1088)) else 1
        crc = 6 if 12 <= a <= 19 else 11
        parity = 3 if 12 <= a <= 19 else 0
        k_r = math.ceil(a / blocks) + crc
        e_r = math.floor(desc.e / blocks)
        if not (k_r + parity <= n and k_r + parity <= e_r and e_r <= 8192):
            return ERR_UCI_CB
    occ = ring == HP and dci and desc.occ_start
    if occ and not 1 <= desc.occ_cnt <= 48:
        return ERR_OCC
    if dci and not 1 <= desc.rnti_cnt <= 4:
        return ERR_RNTI
    if decode and desc.term == 3:
        return ERR_TERM
    if decode and desc.bp_en and (desc.bp_iter == 0 or not 1 <= desc.bp_scale <= 16
                                  or (desc.bp_list > 0 and desc.list < 2)):
        return ERR_BP
    if desc.link and kind in (PBCH, UCI):
        return ERR_LINK
    if uci and desc.out_addr % 16:
        return ERR_ALIGN
    if occ and desc.occ_cnt > visible:
        return ERR_OCC_VISIBLE
    if uci and not has_uci:
        return UNSUPPORTED
    return None


# ---------------------------------------------------------------------------
# Records
# ---------------------------------------------------------------------------
def parse_record(data):
    """Fields of a 32-byte record (section 6.1)."""
    value = int.from_bytes(data, "little")
    word = [(value >> (32 * index)) & 0xFFFFFFFF for index in range(8)]
    return dict(
        phase=word[0] & 1,
        ring=(word[0] >> 1) & 1,
        found=(word[0] >> 2) & 1,
        follower=(word[0] >> 3) & 1,
        status=(word[0] >> 8) & 0xFF,
        tag=word[0] >> 16,
        seq=word[1] & 0xFFFF,
        rnti=word[1] >> 16,
        rnti_idx=word[2] & 3,
        engine=(word[2] >> 2) & 3,
        bp_iters=(word[2] >> 4) & 0x3F,
        bp_class=(word[2] >> 10) & 7,
        retried=(word[2] >> 13) & 1,
        metric=(word[2] >> 14) & 0x3FF,
        bp_extra=(word[2] >> 24) & 3,
        q_shift=(word[2] >> 26) & 0xF,
        reserved=(word[0] >> 4) & 0xF | ((word[2] >> 30) << 4) | (((word[3] >> 10) & 0x3F) << 6),
        leader=word[3] & 0x3FF,
        payload=value >> 112,
    )


# ---------------------------------------------------------------------------
# Internal buses
# ---------------------------------------------------------------------------
def bus_fields(defs_path):
    """Field positions J_* and Q_* of the shared include file."""
    fields = {}
    pattern = re.compile(r"localparam\s+integer\s+([JQ]_\w+_LSB|JOB_W|RESULT_W)\s*=\s*(\d+)\s*;")
    for line in Path(defs_path).read_text().splitlines():
        match = pattern.search(line)
        if match:
            fields[match.group(1)] = int(match.group(2))
    return fields


# ---------------------------------------------------------------------------
# Blind-search occasions (section 5.3)
# ---------------------------------------------------------------------------
ROLE_NONE = "none"
ROLE_LEADER = "leader"
ROLE_FOLLOWER = "follower"

KEY_FIELDS = ("in_addr", "cce", "agg", "log2n", "k", "e", "list", "bp_en", "bp_iter", "bp_scale",
              "term", "bp_list", "quant")

# A scan cannot know how many descriptors were visible at a later fetch
SCAN_VISIBLE = 64


def distinct(values):
    result = []
    for value in values:
        if value not in result:
            result.append(value)
    return result


def own_rntis(desc):
    return list(desc.rnti[:desc.rnti_cnt])


def plan_occasions(posted, fetch_errors=(), scan_errors=(), no_start=()):
    """Role of every high-priority descriptor, by sequence number.

    posted holds (descriptor, ring index, visible count) in ring order.
    fetch_errors and scan_errors are the sequence numbers whose fetch or scan
    read fails. No occasion starts at a sequence number in no_start (a scan
    ended by an abort). A leader's entry holds its group, whose union is final once the
    whole occasion has been planned."""
    plan = {}
    seq = 0
    while seq < len(posted):
        desc, _, visible = posted[seq]
        starts = (seq not in fetch_errors and desc.type == DCI and desc.occ_start
                  and expected_check(desc, HP, visible) is None and seq not in no_start)
        if not starts:
            plan[seq] = dict(role=ROLE_NONE)
            seq += 1
            continue
        groups = []
        for member in range(seq, min(seq + desc.occ_cnt, len(posted))):
            candidate = posted[member][0]
            eligible = (member not in scan_errors and not candidate.link
                        and expected_check(candidate, HP, SCAN_VISIBLE) is None)
            if not eligible:
                plan[member] = dict(role=ROLE_NONE)
                continue
            key = tuple(getattr(candidate, name) for name in KEY_FIELDS)
            own = distinct(own_rntis(candidate))
            group = next((g for g in groups if g["key"] == key and g["open"]), None)
            if group is not None:
                union = distinct(group["union"] + own)
                if len(union) <= 4:
                    group["union"] = union
                    plan[member] = dict(role=ROLE_FOLLOWER, leader=group["leader"])
                    continue
                group["open"] = False
            group = dict(key=key, union=own, open=True, leader=member)
            groups.append(group)
            plan[member] = dict(role=ROLE_LEADER, leader=member, group=group)
        seq += desc.occ_cnt
    return plan


def filter_outcome(result, own):
    """A record reports a match only for an RNTI of its own list, at the
    lowest index where it appears."""
    record = {name.lower(): value for name, value in result.items()}
    record["follower"] = 0
    record["leader"] = 0
    if record["status"] == OK and record["found"]:
        if record["rnti"] in own:
            record["rnti_idx"] = own.index(record["rnti"])
        else:
            record.update(status=NOT_FOUND, found=0, rnti=0, rnti_idx=0, payload=0)
    return record


def has_decode_outcome(result):
    return result is not None and result["STATUS"] in (OK, NOT_FOUND)
