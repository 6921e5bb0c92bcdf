# ---------------------------------------------------------------------------
# layout.py : descriptor and completion record formats
# ---------------------------------------------------------------------------
"""64-byte descriptors and 32-byte completion records, packed and unpacked as
little-endian 32-bit words.
"""

import struct
from dataclasses import dataclass, field, fields

DESC_BYTES = 64
REC_BYTES = 32

TYPE_DCI = 1
TYPE_PBCH = 2
TYPE_UCI = 3

TERM_G = 0
TERM_CRC = 1
TERM_BOTH = 2
TERM_RESERVED = 3

RING_HP = 0
RING_NP = 1

ENGINE_NONE = 0
ENGINE_BP = 1
ENGINE_SCL = 2
ENGINE_SCL1 = 3
# either SCL engine may decode a job, so an SCL result carries one of these
SCL_ENGINES = (ENGINE_SCL, ENGINE_SCL1)

BP_NOT_RUN = 0
BP_RESOLVED = 1
BP_CONVERGED = 2
BP_OSCILLATION = 3
BP_UNCONVERGED = 4
BP_WATCHDOG = 5

# ---------------------------------------------------------------------------
# Status codes
# ---------------------------------------------------------------------------
ST_OK = 0x00
ST_NOT_FOUND = 0x01
ST_ERR_TYPE = 0x10
ST_ERR_N = 0x11
ST_ERR_K = 0x12
ST_ERR_E = 0x13
ST_ERR_K_N = 0x14
ST_ERR_K_E = 0x15
ST_ERR_UCI_CB = 0x16
ST_ERR_OCC = 0x17
ST_ERR_RNTI = 0x18
ST_ERR_TERM = 0x19
ST_ERR_BP = 0x1A
ST_ERR_LINK = 0x1B
ST_ERR_ALIGN = 0x1C
ST_ERR_OCC_VISIBLE = 0x1D
ST_ERR_DESC_SLVERR = 0x20
ST_ERR_DESC_DECERR = 0x21
ST_ERR_RD_SLVERR = 0x22
ST_ERR_RD_DECERR = 0x23
ST_ERR_WR_SLVERR = 0x24
ST_ERR_WR_DECERR = 0x25
ST_ERR_ECC = 0x30
ST_ERR_WATCHDOG = 0x31
ST_UNSUPPORTED = 0x3F
ST_ABORTED = 0x40

RECORD_PAYLOAD_LSB = 112
RECORD_PAYLOAD_BITS = 144
Q_SHIFT_BITS = 4
Q_SHIFT_MASK = (1 << Q_SHIFT_BITS) - 1


def _bits(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


def _signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def _address(low, high):
    return low | ((high & 0xFF) << 32)


# ---------------------------------------------------------------------------
# Descriptor
# ---------------------------------------------------------------------------
@dataclass
class Descriptor:
    type: int = TYPE_DCI
    occ_start: int = 0
    link: int = 0
    bp_en: int = 0
    quant: int = 0
    term: int = TERM_CRC
    list_log2: int = 3
    log2n: int = 9
    tag: int = 0
    K: int = 0
    E: int = 0
    bp_iter: int = 1
    bp_scale: int = 16
    bp_list: int = 0
    rnti_cnt: int = 0
    occ_cnt: int = 0
    cce: int = 0
    agg: int = 0
    rntis: list = field(default_factory=lambda: [0, 0, 0, 0])
    in_addr: int = 0
    link_addr: int = 0
    out_addr: int = 0

    @property
    def list_size(self):
        return 1 << self.list_log2

    @property
    def N(self):
        return 1 << self.log2n

    @property
    def is_decode(self):
        return self.type in (TYPE_DCI, TYPE_PBCH)

    def job_rntis(self):
        return [self.rntis[i] for i in range(min(self.rnti_cnt, 4))]

    def pack(self):
        words = [0] * 16
        words[0] = ((self.type & 0xF) | (self.occ_start & 1) << 4 | (self.link & 1) << 5
                    | (self.bp_en & 1) << 6 | (self.quant & 1) << 7 | (self.term & 3) << 8
                    | (self.list_log2 & 3) << 10 | (self.log2n & 0xF) << 12
                    | (self.tag & 0xFFFF) << 16)
        words[1] = (self.K & 0x7FF) | (self.E & 0x3FFF) << 16
        words[2] = ((self.bp_iter & 0x3F) | (self.bp_list & 3) << 6
                    | (self.bp_scale & 0x1F) << 8
                    | (self.rnti_cnt & 7) << 16 | (self.occ_cnt & 0x3F) << 24)
        words[3] = (self.cce & 0xFF) | (self.agg & 0x1F) << 8
        rntis = list(self.rntis) + [0] * (4 - len(self.rntis))
        words[4] = (rntis[0] & 0xFFFF) | (rntis[1] & 0xFFFF) << 16
        words[5] = (rntis[2] & 0xFFFF) | (rntis[3] & 0xFFFF) << 16
        for index, address in ((6, self.in_addr), (8, self.link_addr), (10, self.out_addr)):
            words[index] = address & 0xFFFFFFFF
            words[index + 1] = (address >> 32) & 0xFF
        return struct.pack("<16I", *words)

    @classmethod
    def unpack(cls, data):
        words = struct.unpack("<16I", bytes(data[:DESC_BYTES]))
        return cls(
            type=_bits(words[0], 0, 4), occ_start=_bits(words[0], 4, 1),
            link=_bits(words[0], 5, 1), bp_en=_bits(words[0], 6, 1),
            quant=_bits(words[0], 7, 1), term=_bits(words[0], 8, 2),
            list_log2=_bits(words[0], 10, 2),
            log2n=_bits(words[0], 12, 4), tag=_bits(words[0], 16, 16),
            K=_bits(words[1], 0, 11), E=_bits(words[1], 16, 14),
            bp_iter=_bits(words[2], 0, 6), bp_list=_bits(words[2], 6, 2),
            bp_scale=_bits(words[2], 8, 5),
            rnti_cnt=_bits(words[2], 16, 3), occ_cnt=_bits(words[2], 24, 6),
            cce=_bits(words[3], 0, 8), agg=_bits(words[3], 8, 5),
            rntis=[_bits(words[4], 0, 16), _bits(words[4], 16, 16),
                   _bits(words[5], 0, 16), _bits(words[5], 16, 16)],
            in_addr=_address(words[6], words[7]),
            link_addr=_address(words[8], words[9]),
            out_addr=_address(words[10], words[11]))


# ---------------------------------------------------------------------------
# Completion record
# ---------------------------------------------------------------------------
@dataclass
class Record:
    ring: int = RING_HP
    seq: int = 0
    status: int = ST_OK
    tag: int = 0
    found: int = 0
    follower: int = 0
    rnti: int = 0
    rnti_idx: int = 0
    engine: int = ENGINE_NONE
    bp_iters: int = 0
    bp_class: int = BP_NOT_RUN
    retried: int = 0
    metric: int = 0
    bp_extra: int = 0
    q_shift: int = 0
    leader: int = 0
    payload: tuple = ()
    phase: int = 0

    def pack(self, phase=None):
        phase = self.phase if phase is None else phase
        value = ((phase & 1) | (self.ring & 1) << 1 | (self.found & 1) << 2
                 | (self.follower & 1) << 3 | (self.status & 0xFF) << 8
                 | (self.tag & 0xFFFF) << 16)
        value |= ((self.seq & 0xFFFF) | (self.rnti & 0xFFFF) << 16) << 32
        value |= ((self.rnti_idx & 3) | (self.engine & 3) << 2 | (self.bp_iters & 0x3F) << 4
                  | (self.bp_class & 7) << 10 | (self.retried & 1) << 13
                  | (self.metric & 0x3FF) << 14 | (self.bp_extra & 3) << 24
                  | (self.q_shift & Q_SHIFT_MASK) << 26) << 64
        value |= (self.leader & 0x3FF) << 96
        for i, bit in enumerate(self.payload):
            value |= (int(bit) & 1) << (RECORD_PAYLOAD_LSB + i)
        return value.to_bytes(REC_BYTES, "little")

    @classmethod
    def unpack(cls, data, payload_bits=RECORD_PAYLOAD_BITS):
        value = int.from_bytes(bytes(data[:REC_BYTES]), "little")
        return cls(
            phase=_bits(value, 0, 1), ring=_bits(value, 1, 1), found=_bits(value, 2, 1),
            follower=_bits(value, 3, 1), status=_bits(value, 8, 8), tag=_bits(value, 16, 16),
            seq=_bits(value, 32, 16), rnti=_bits(value, 48, 16),
            rnti_idx=_bits(value, 64, 2), engine=_bits(value, 66, 2),
            bp_iters=_bits(value, 68, 6), bp_class=_bits(value, 74, 3),
            retried=_bits(value, 77, 1), metric=_bits(value, 78, 10),
            bp_extra=_bits(value, 88, 2),
            q_shift=_signed(_bits(value, 90, Q_SHIFT_BITS), Q_SHIFT_BITS),
            leader=_bits(value, 96, 10),
            payload=tuple(_bits(value, RECORD_PAYLOAD_LSB + i, 1) for i in range(payload_bits)))

    def same_fields(self, other):
        """Field-by-field comparison ignoring the phase; payload padded to 144 bits."""
        differences = []
        for item in fields(self):
            if item.name == "phase":
                continue
            mine, theirs = getattr(self, item.name), getattr(other, item.name)
            if item.name == "payload":
                mine = tuple(mine) + (0,) * (RECORD_PAYLOAD_BITS - len(mine))
                theirs = tuple(theirs) + (0,) * (RECORD_PAYLOAD_BITS - len(theirs))
            if mine != theirs:
                differences.append((item.name, mine, theirs))
        return differences
