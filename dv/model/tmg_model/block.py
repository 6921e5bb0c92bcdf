# ---------------------------------------------------------------------------
# block.py : transaction-level model of the block
# ---------------------------------------------------------------------------
"""Transaction-level model of Temagami-FEC.

Register accesses and a memory image go in. ``run`` fetches every visible
descriptor of the enabled rings, checks, groups and executes the jobs, and
returns the completion records of each ring in ring order together with the
memory writes. Records of the two rings are written into the completion ring
high-priority ring first, which is one of the orders that the specification
allows; a testbench matches records by ring and sequence number.

A decode job with BP_EN runs the BP pass first when the build has the BP
engine (unit "bp"), with the BP registers as written, read at the job's
start; BP_LIST above 0 adds the attempts of the list mode. QUANT selects the
adaptive rate recovery of a DCI or PBCH job, with QUANT_M read at the job's
start, and the record reports its shift in Q_SHIFT. Timing is not modelled:
a BP watchdog expiry is predicted only for a limit of 0, and abort outcomes
are left to the testbench. An SCL result is given ENGINE 2 (SCL0). Which SCL
engine decodes a job is free, so a testbench also takes 3 (SCL1) for it.
"""

from dataclasses import dataclass, field

import numpy as np

from . import bp, checks, codecon, ratercv, scl_fixed, uci
from .layout import (BP_NOT_RUN, BP_RESOLVED, BP_WATCHDOG, DESC_BYTES, ENGINE_BP, ENGINE_NONE,
                     ENGINE_SCL, ENGINE_SCL1, REC_BYTES, RING_HP,
                     RING_NP, ST_ERR_DESC_DECERR, ST_ERR_DESC_SLVERR, ST_ERR_RD_DECERR,
                     ST_ERR_RD_SLVERR, ST_ERR_WR_DECERR, ST_ERR_WR_SLVERR, ST_NOT_FOUND,
                     ST_OK, ST_UNSUPPORTED, TYPE_DCI, TYPE_UCI, Descriptor,
                     Record)
from .memory import RESP_DECERR, RESP_OKAY, RESP_SLVERR, Memory

ID_VALUE = 0x544D4701

# ---------------------------------------------------------------------------
# Register addresses
# ---------------------------------------------------------------------------
REG_ID = 0x000
REG_CTRL = 0x004
REG_STATUS = 0x008
REG_IRQ_STATUS = 0x00C
REG_IRQ_ENABLE = 0x010
REG_SCL_EN = 0x014
RING_REGS = {RING_HP: 0x020, RING_NP: 0x040}
REG_CQ = 0x060
OFF_BASE_LO = 0x0
OFF_BASE_HI = 0x4
OFF_SIZE = 0x8
OFF_PI = 0xC
OFF_CI = 0x10
REG_BP_SHIFT = 0x080
REG_BP_STABLE = 0x084
REG_BP_OSC = 0x088
REG_BP_NOPROG = 0x08C
REG_WDOG_BP = 0x090
REG_WDOG_SCL = 0x094
REG_WDOG_UCI = 0x098
REG_ECC_CORR = 0x0A0
REG_ECC_UNCORR = 0x0A4
REG_ECC_FIRST = 0x0A8
REG_ECC_INJECT = 0x0AC
REG_INTERNAL_ERR = 0x0B0
REG_WDOG_EXP = 0x0B4
REG_BP_AMP = 0x0C0
REG_BP_SEED = 0x0C4
REG_BP_GATE = 0x0C8
REG_QUANT_M = 0x0D0

QUANT_M_MASK = 0x1F
QUANT_M_RESET = ratercv.TARGET_RESET

BP_GATE_FLIPS_MASK = 0x3FF
BP_GATE_CONV_BIT = 16
BP_GATE_OSC_BIT = 17
BP_GATE_RESET = (bp.RESET_GATE_FLIPS | bp.RESET_GATE_CONV << BP_GATE_CONV_BIT
                 | bp.RESET_GATE_OSC << BP_GATE_OSC_BIT)

CTRL_HP_EN = 1 << 0
CTRL_NP_EN = 1 << 1
CTRL_HP_ABORT = 1 << 8
CTRL_NP_ABORT = 1 << 9

STAT_HP_BUSY = 1 << 0
STAT_NP_BUSY = 1 << 1
STAT_HP_DRAINED = 1 << 2
STAT_NP_DRAINED = 1 << 3
STAT_HALTED = 1 << 4
STAT_FATAL = 1 << 5
STAT_CQ_FULL = 1 << 6
STAT_HP_ABORTING = 1 << 7
STAT_NP_ABORTING = 1 << 8

IRQ_RECORD = 1 << 0
IRQ_HP_DRAINED = 1 << 1
IRQ_NP_DRAINED = 1 << 2
IRQ_FATAL = 1 << 3
IRQ_ECC_UNCORR = 1 << 4
IRQ_ECC_CORR = 1 << 5
IRQ_WATCHDOG = 1 << 6
IRQ_INTERNAL = 1 << 7
IRQ_MASK = 0xFF

SCL_EN_SCL0 = 1 << 0
SCL_EN_SCL1 = 1 << 1
SCL_EN_RESET = SCL_EN_SCL0 | SCL_EN_SCL1

# unit-owned registers: (reset, writable mask, unit)
UNIT_REGS = {
    REG_BP_SHIFT:   (0,       0x3,     "bp"),
    REG_BP_STABLE:  (2,       0x3F,    "bp"),
    REG_BP_OSC:     (2,       0x3F,    "bp"),
    REG_BP_NOPROG:  (5,       0x3F,    "bp"),
    REG_WDOG_BP:    (0x02000, 0xFFFFF, "bp"),
    REG_WDOG_SCL:   (0x02000, 0xFFFFF, "watchdog"),
    REG_WDOG_UCI:   (0x10000, 0xFFFFF, "uci"),
    REG_ECC_INJECT: (0,       0x00FFFF37, "error"),
    REG_BP_AMP:     (bp.RESET_AMP,  0x1F,    "bp"),
    REG_BP_SEED:    (bp.RESET_SEED, 0xFFFF,  "bp"),
    REG_BP_GATE:    (BP_GATE_RESET, 0x303FF, "bp"),
    REG_QUANT_M:    (QUANT_M_RESET, QUANT_M_MASK, "ratercv"),
}
READ_ONLY_COUNTERS = (REG_ECC_CORR, REG_ECC_UNCORR, REG_ECC_FIRST)

SIZE_MIN = 2
# the scan reads the key fields and RNTIs of a descriptor, words 0 to 7
SCAN_BYTES = 32
SIZE_MAX = 1024
COUNTER_MAX = 0xFFFFFFFF


def _strobe_mask(strb):
    mask = 0
    for byte in range(4):
        if (strb >> byte) & 1:
            mask |= 0xFF << (8 * byte)
    return mask


@dataclass
class Ring:
    base: int = 0
    size: int = 0
    pi: int = 0
    ci: int = 0
    seq: int = 0
    enabled: bool = False
    drained: bool = False
    aborting: bool = False


@dataclass
class JobOutcome:
    """What an engine returns for one decode group."""

    status: int
    found: bool = False
    rnti: int = 0
    metric: int = 0
    engine: int = ENGINE_NONE
    payload: tuple = ()
    bp_class: int = BP_NOT_RUN
    bp_iters: int = 0
    bp_extra: int = 0
    retried: int = 0
    q_shift: int = 0
    scl: object = None
    bp: object = None

    @property
    def decided(self):
        """A decode outcome that followers may copy."""
        return self.status in (ST_OK, ST_NOT_FOUND)


@dataclass
class RunResult:
    records: dict = field(default_factory=lambda: {RING_HP: [], RING_NP: []})
    descriptors: dict = field(default_factory=lambda: {RING_HP: [], RING_NP: []})
    writes: list = field(default_factory=list)
    outcomes: dict = field(default_factory=dict)
    # per record: position of its group leader in this run, or None
    leaders: dict = field(default_factory=lambda: {RING_HP: [], RING_NP: []})


class BlockModel:

    def __init__(self, memory=None, units=("watchdog",)):
        self.memory = memory if memory is not None else Memory()
        self.units = set(units)
        self.reset()

    # -------------------------------------------------------------------------
    # Reset and registers
    # -------------------------------------------------------------------------
    def reset(self):
        self.rings = {RING_HP: Ring(), RING_NP: Ring()}
        self.cq = Ring()
        self.phase = 1
        self.irq_status = 0
        self.irq_enable = 0
        self.scl_enable = SCL_EN_RESET
        self.halted = False
        self.fatal = False
        self.internal_errors = 0
        self.wdog_expiries = 0
        self.unit_values = {addr: reset for addr, (reset, _, _) in UNIT_REGS.items()}
        self.pending = []
        self.read_faults = []

    def add_read_fault(self, address, length, response, skip=0, count=1):
        """Reads touching [address, address + length) answer `response`, after
        `skip` reads that pass, for `count` reads."""
        entry = [address, address + length, response, skip, count]
        self.read_faults.append(entry)
        return entry

    def status(self):
        value = 0
        for ring, busy, drained, aborting in ((RING_HP, STAT_HP_BUSY, STAT_HP_DRAINED,
                                               STAT_HP_ABORTING),
                                              (RING_NP, STAT_NP_BUSY, STAT_NP_DRAINED,
                                               STAT_NP_ABORTING)):
            state = self.rings[ring]
            if any(record.ring == ring for record in self.pending):
                value |= busy
            if state.drained:
                value |= drained
            if state.aborting:
                value |= aborting
        if self.halted:
            value |= STAT_HALTED
        if self.fatal:
            value |= STAT_FATAL
        if self.pending and self._cq_full():
            value |= STAT_CQ_FULL
        return value

    @property
    def irq(self):
        return int(bool(self.irq_status & self.irq_enable))

    def _ring_at(self, address):
        for ring, base in RING_REGS.items():
            if base <= address <= base + OFF_CI:
                return ring, address - base
        if REG_CQ <= address <= REG_CQ + OFF_CI:
            return "cq", address - REG_CQ
        return None, None

    def _ring_idle(self, ring):
        state = self.rings[ring]
        return not (state.enabled or state.aborting)

    def apb_read(self, address):
        """(data, pslverr) of an APB read."""
        if address % 4 or address > 0xFFF:
            return 0, 1
        if address == REG_ID:
            return ID_VALUE, 0
        if address == REG_CTRL:
            return (int(self.rings[RING_HP].enabled) | int(self.rings[RING_NP].enabled) << 1), 0
        if address == REG_STATUS:
            return self.status(), 0
        if address == REG_IRQ_STATUS:
            return self.irq_status, 0
        if address == REG_IRQ_ENABLE:
            return self.irq_enable, 0
        if address == REG_SCL_EN:
            return self.scl_enable, 0
        if address in UNIT_REGS:
            return self.unit_values[address], 0
        if address in READ_ONLY_COUNTERS:
            return 0, 0
        if address == REG_INTERNAL_ERR:
            return self.internal_errors, 0
        if address == REG_WDOG_EXP:
            return self.wdog_expiries, 0
        ring, offset = self._ring_at(address)
        if ring is None:
            return 0, 1
        state = self.cq if ring == "cq" else self.rings[ring]
        low_bits = 0x1F if ring == "cq" else 0x3F
        values = {OFF_BASE_LO: state.base & 0xFFFFFFFF & ~low_bits,
                  OFF_BASE_HI: (state.base >> 32) & 0xFF, OFF_SIZE: state.size,
                  OFF_PI: state.pi, OFF_CI: state.ci}
        return values[offset], 0

    def apb_write(self, address, data, strb=0xF):
        """pslverr of an APB write."""
        if address % 4 or address > 0xFFF:
            return 1
        mask = _strobe_mask(strb)
        if address == REG_WDOG_EXP:
            if mask:
                self.wdog_expiries = 0
            return 0
        if address == REG_INTERNAL_ERR:
            if mask:
                self.internal_errors = 0
            return 0
        if address in (REG_ID, REG_STATUS) or address in READ_ONLY_COUNTERS:
            return 0
        if address == REG_CTRL:
            self._write_ctrl(data & mask, enables_written=bool(strb & 0x1))
            return 0
        if address == REG_IRQ_STATUS:
            self.irq_status &= ~(data & mask & IRQ_MASK)
            return 0
        if address == REG_IRQ_ENABLE:
            self.irq_enable = (self.irq_enable & ~mask | data & mask) & IRQ_MASK
            return 0
        if address == REG_SCL_EN:
            # A write that would clear both enables leaves SCL0 enabled
            if strb & 0x1:
                self.scl_enable = (data & SCL_EN_RESET) or SCL_EN_SCL0
            return 0
        if address in UNIT_REGS:
            # Registers of a unit keep written values whether or not the
            # build contains the unit (interface specification section 9)
            _, writable, _ = UNIT_REGS[address]
            old = self.unit_values[address]
            self.unit_values[address] = (old & ~mask | data & mask) & writable
            return 0
        ring, offset = self._ring_at(address)
        if ring is None:
            return 1
        return self._write_ring(ring, offset, data, mask)

    def _write_ctrl(self, value, enables_written=True):
        for ring, enable, abort in ((RING_HP, CTRL_HP_EN, CTRL_HP_ABORT),
                                    (RING_NP, CTRL_NP_EN, CTRL_NP_ABORT)):
            state = self.rings[ring]
            if value & abort:
                state.enabled = False
                state.aborting = True
                self._finish_abort(ring)
                continue
            if state.aborting or not enables_written:
                continue
            wanted = bool(value & enable)
            if wanted and not state.enabled:
                state.drained = False
            state.enabled = wanted

    def _finish_abort(self, ring):
        # Every accepted job of this model has already completed, so the drain ends at once.
        state = self.rings[ring]
        state.aborting = False
        state.drained = True
        self.irq_status |= IRQ_HP_DRAINED if ring == RING_HP else IRQ_NP_DRAINED

    def _write_ring(self, ring, offset, data, mask):
        state = self.cq if ring == "cq" else self.rings[ring]
        read_only = OFF_PI if ring == "cq" else OFF_CI
        index = OFF_CI if ring == "cq" else OFF_PI
        if offset == read_only:
            return 0

        def merged(old):
            return (old & ~mask) | (data & mask)

        # PI, or CQ_CI of the completion ring
        if offset == index:
            if not mask:
                return 0
            current = state.ci if ring == "cq" else state.pi
            new = merged(current)
            if new >= state.size:
                return 1
            if ring == "cq":
                state.ci = new
                self._flush()
            else:
                state.pi = new
            return 0

        # Ring set-up
        if ring == "cq":
            idle = all(self._ring_idle(r) for r in self.rings) and not self.pending
        else:
            idle = self._ring_idle(ring)
        if not idle:
            return 1
        if not mask:
            return 0
        low_bits = 0x1F if ring == "cq" else 0x3F
        if offset == OFF_BASE_LO:
            low = merged(state.base & 0xFFFFFFFF) & ~low_bits & 0xFFFFFFFF
            state.base = (state.base & ~0xFFFFFFFF) | low
        elif offset == OFF_BASE_HI:
            high = merged((state.base >> 32) & 0xFF) & 0xFF
            state.base = (state.base & 0xFFFFFFFF) | high << 32
        elif offset == OFF_SIZE:
            size = merged(state.size)
            if not SIZE_MIN <= size <= SIZE_MAX:
                return 1
            state.size = size
        state.pi = 0
        state.ci = 0
        if ring == "cq":
            self.phase = 1
        return 0

    # -------------------------------------------------------------------------
    # Completion ring
    # -------------------------------------------------------------------------
    def _cq_full(self):
        return self.cq.size == 0 or (self.cq.pi + 1) % self.cq.size == self.cq.ci

    def _flush(self, result=None):
        while self.pending and not self.halted and not self._cq_full():
            record = self.pending.pop(0)
            address = self.cq.base + REC_BYTES * self.cq.pi
            if self.memory.response(address, REC_BYTES) != RESP_OKAY:
                self.halted = True
                self.fatal = True
                self.irq_status |= IRQ_FATAL
                self.pending.insert(0, record)
                return
            record.phase = self.phase
            self.memory.write(address, record.pack(self.phase))
            if result is not None:
                result.writes.append((address, record.pack(self.phase)))
            self.cq.pi = (self.cq.pi + 1) % self.cq.size
            if self.cq.pi == 0:
                self.phase ^= 1
            self.irq_status |= IRQ_RECORD

    # -------------------------------------------------------------------------
    # Jobs
    # -------------------------------------------------------------------------
    def _read(self, address, length):
        response = self.memory.response(address, length)
        for entry in self.read_faults:
            start, stop, fault, skip, count = entry
            if not (start < address + length and address < stop) or count <= 0:
                continue
            if skip:
                entry[3] -= 1
                continue
            entry[4] -= 1
            if response == RESP_OKAY:
                response = fault
        return self.memory.read(address, length), response

    def quant_target(self):
        """M of the adaptive mode, as rate recovery samples it at a job's start."""
        return self.unit_values[REG_QUANT_M] & QUANT_M_MASK

    def bp_settings(self, desc):
        values = self.unit_values
        gate = values[REG_BP_GATE]
        return bp.BpSettings(term=desc.term, iter_cap=desc.bp_iter, scale=desc.bp_scale,
                             shift=values[REG_BP_SHIFT], stable=values[REG_BP_STABLE],
                             osc=values[REG_BP_OSC], noprog=values[REG_BP_NOPROG],
                             bp_list=desc.bp_list, amp=values[REG_BP_AMP],
                             seed=values[REG_BP_SEED], gate_flips=gate & BP_GATE_FLIPS_MASK,
                             gate_conv=(gate >> BP_GATE_CONV_BIT) & 1,
                             gate_osc=(gate >> BP_GATE_OSC_BIT) & 1)

    def _count_internal(self):
        self.internal_errors = min(self.internal_errors + 1, COUNTER_MAX)
        self.irq_status |= IRQ_INTERNAL

    def bp_pass(self, desc, llr6, tables, rntis, start_attempt=0):
        """(class, iterations, BpResult or None) of the BP pass of one job.

        ``start_attempt`` is the attempt that a retry resumes at after an
        uncorrectable row on that attempt's reload. The outcome is the one
        of an undisturbed pass, because every attempt depends only on the
        slot, the seed and its number; only the trace lacks the earlier
        attempts. The BpResult gives BP_EXTRA as ``extra``.
        """
        if self.unit_values[REG_WDOG_BP] < bp_first_iteration_cycles(desc.log2n):
            # The limit ends the pass before iteration 1 can finish: the load
            # takes N/16 cycles and an iteration at least one cycle per stage
            # pass. A limit above that depends on timing that the model leaves out.
            self.wdog_expiries = min(self.wdog_expiries + 1, COUNTER_MAX)
            self.irq_status |= IRQ_WATCHDOG
            return BP_WATCHDOG, 0, None
        targets = rntis if desc.type == TYPE_DCI else ()
        result = bp.bp_decode(llr6, tables, targets, settings=self.bp_settings(desc),
                              start_attempt=start_attempt)
        if result.internal_error:
            self._count_internal()
        return result.cls, result.iters, result

    @staticmethod
    def _read_status(response):
        return {RESP_SLVERR: ST_ERR_RD_SLVERR, RESP_DECERR: ST_ERR_RD_DECERR}.get(response)

    def decode(self, desc, rntis, bp_start_attempt=0):
        """Outcome of one decode job (a group leader's, with the union of RNTIs).

        ``bp_start_attempt`` gives the BP attempt that a retry resumes at; the
        outcome does not depend on it (see bp_pass).
        """
        data, response = self._read(desc.in_addr, desc.E)
        linked = None
        if response == RESP_OKAY and desc.link:
            linked, response = self._read(desc.link_addr, desc.E)
        if response != RESP_OKAY:
            return JobOutcome(status=self._read_status(response))

        primary = np.frombuffer(data, dtype=np.int8).astype(np.int64)
        if linked is not None:
            linked = np.frombuffer(linked, dtype=np.int8).astype(np.int64)
        llr6, empty, q_shift = ratercv.recover(primary, desc.K, desc.N, linked, quant=desc.quant,
                                               target=self.quant_target(), with_shift=True)
        if empty:
            return JobOutcome(status=ST_NOT_FOUND, q_shift=q_shift)

        job_type = codecon.JOB_DCI if desc.type == TYPE_DCI else codecon.JOB_PBCH
        tables = codecon.build_tables(job_type, desc.log2n, desc.K, desc.E)

        # BP pass
        bp_class, bp_iters, bp_extra, bp_result = BP_NOT_RUN, 0, 0, None
        if desc.bp_en and "bp" in self.units:
            bp_class, bp_iters, bp_result = self.bp_pass(desc, llr6, tables, rntis,
                                                         bp_start_attempt)
            bp_extra = bp_result.extra if bp_result is not None else 0
            if bp_class == BP_RESOLVED:
                rnti = rntis[bp_result.rnti_idx] if desc.type == TYPE_DCI else 0
                return JobOutcome(status=ST_OK, found=True, rnti=rnti, engine=ENGINE_BP,
                                  payload=tuple(int(b) for b in bp_result.payload),
                                  bp_class=bp_class, bp_iters=bp_iters, bp_extra=bp_extra,
                                  q_shift=q_shift, bp=bp_result)

        # SCL, with the unshifted LLRs
        result = scl_fixed.decode_scl(llr6, tables, desc.list_size, rntis, trace=False)
        if result.internal_error:
            self._count_internal()
        if not result.found:
            return JobOutcome(status=ST_NOT_FOUND, engine=ENGINE_SCL, bp_class=bp_class,
                              bp_iters=bp_iters, bp_extra=bp_extra, q_shift=q_shift, scl=result,
                              bp=bp_result)
        rnti = rntis[result.rnti_index] if desc.type == TYPE_DCI else 0
        return JobOutcome(status=ST_OK, found=True, rnti=rnti, metric=result.metric,
                          engine=ENGINE_SCL, payload=tuple(int(b) for b in result.payload),
                          bp_class=bp_class, bp_iters=bp_iters, bp_extra=bp_extra,
                          q_shift=q_shift, scl=result, bp=bp_result)

    def encode(self, desc, result):
        """Status of one UCI job; its output image goes to memory when the write succeeds."""
        if "uci" not in self.units:
            return ST_UNSUPPORTED
        job = uci.plan(desc.K, desc.E, desc.log2n)
        data, response = self._read(desc.in_addr, job.in_bytes)
        if response != RESP_OKAY:
            return self._read_status(response)
        image = uci.encode_bytes(desc.K, desc.E, desc.log2n, data).image
        response = self.memory.response(desc.out_addr, len(image))
        if response != RESP_OKAY:
            return {RESP_SLVERR: ST_ERR_WR_SLVERR, RESP_DECERR: ST_ERR_WR_DECERR}[response]
        self.memory.write(desc.out_addr, image)
        result.writes.append((desc.out_addr, image))
        return ST_OK

    @staticmethod
    def member_record(base, desc, outcome):
        """A member's view of its group's outcome."""
        record = Record(**{**base.__dict__})
        record.status = outcome.status
        record.engine = outcome.engine
        record.bp_class = outcome.bp_class
        record.bp_iters = outcome.bp_iters
        record.bp_extra = outcome.bp_extra
        record.retried = outcome.retried
        record.q_shift = outcome.q_shift if outcome.decided else 0
        own = desc.job_rntis() if desc.type == TYPE_DCI else []
        matched = outcome.found and (desc.type != TYPE_DCI or outcome.rnti in own)
        if outcome.found and not matched:
            record.status = ST_NOT_FOUND
        # METRIC is copied with the outcome; only RNTI, RNTI_IDX and PAYLOAD
        # are cleared for a member whose list lacks the matched RNTI
        if outcome.found:
            record.metric = outcome.metric
        if matched:
            record.found = 1
            record.rnti = outcome.rnti
            record.rnti_idx = own.index(outcome.rnti) if desc.type == TYPE_DCI else 0
            record.payload = outcome.payload
        return record

    # -------------------------------------------------------------------------
    # Rings
    # -------------------------------------------------------------------------
    def _fetch_all(self, ring):
        """Descriptors from CI to PI, with their ring index and fetch status.

        An occasion-start descriptor that passes its checks is followed by
        the scan, one read of the key fields and RNTIs (words 0 to 7) of each
        of its OCC_CNT descriptors. The order of scan reads and member fetches
        is not seen in any record, so the model reads the scan first. Returns
        the fetched list and the scan response of every scanned position.
        """
        state = self.rings[ring]
        fetched = []
        scanned = {}
        if not state.enabled or state.aborting or self.halted or state.size == 0:
            return fetched, scanned
        scan_end = 0
        while state.ci != state.pi:
            index = state.ci
            address = state.base + DESC_BYTES * index
            data, response = self._read(address, DESC_BYTES)
            visible = (state.pi - index) % state.size
            seq = state.seq
            state.seq = (state.seq + 1) & 0xFFFF
            state.ci = (state.ci + 1) % state.size
            desc = Descriptor.unpack(data)
            position = len(fetched)
            fetched.append((index, seq, response, desc, visible))
            starts = (ring == RING_HP and position >= scan_end and response == RESP_OKAY
                      and desc.type == TYPE_DCI and desc.occ_start
                      and checks.field_check(desc, ring, visible) == ST_OK)
            if starts:
                for offset in range(desc.occ_cnt):
                    member = state.base + DESC_BYTES * ((index + offset) % state.size)
                    scanned[position + offset] = self._read(member, SCAN_BYTES)[1]
                scan_end = position + desc.occ_cnt
        return fetched, scanned

    def _plan_groups(self, ring, fetched, statuses, scanned):
        """Leader position of every fetched descriptor, and the RNTI union per leader."""
        leader = list(range(len(fetched)))
        unions = {}
        if ring != RING_HP:
            return leader, unions
        position = 0
        while position < len(fetched):
            desc = fetched[position][3]
            if position not in scanned or not desc.occ_start:
                position += 1
                continue
            members = range(position, min(position + desc.occ_cnt, len(fetched)))
            latest = {}
            for member in members:
                member_desc = fetched[member][3]
                # The scan cannot know a member's visible count at its own
                # fetch, so a member with OCC_START is grouped as if it passed
                scan_check = checks.field_check(member_desc, ring, None)
                if (scanned.get(member) != RESP_OKAY or scan_check != ST_OK
                        or member_desc.link or member_desc.type != TYPE_DCI):
                    continue
                key = group_key(member_desc)
                own = unique(member_desc.job_rntis())
                head = latest.get(key)
                if head is not None:
                    union = unique(unions[head] + own)
                    if len(union) <= 4:
                        unions[head] = union
                        leader[member] = head
                        continue
                latest[key] = member
                unions[member] = own
            position = members.stop
        return leader, unions

    def run(self):
        """Fetch and complete every visible descriptor of the enabled rings."""
        result = RunResult()
        for ring in (RING_HP, RING_NP):
            fetched, scanned = self._fetch_all(ring)
            statuses = [checks.field_check(desc, ring, visible) if response == RESP_OKAY
                        else None for _, _, response, desc, visible in fetched]
            leader, unions = self._plan_groups(ring, fetched, statuses, scanned)
            outcomes = {}

            for position, (index, seq, response, desc, _) in enumerate(fetched):
                base = Record(ring=ring, seq=seq, tag=desc.tag)
                head = leader[position]
                if response != RESP_OKAY:
                    base.tag = 0
                    base.status = (ST_ERR_DESC_SLVERR if response == RESP_SLVERR
                                   else ST_ERR_DESC_DECERR)
                    record = base
                elif statuses[position] != ST_OK:
                    base.status = statuses[position]
                    record = base
                elif desc.type == TYPE_UCI:
                    base.status = self.encode(desc, result)
                    record = base
                elif head != position and head in outcomes and outcomes[head].decided:
                    record = self.member_record(base, desc, outcomes[head])
                    record.follower = 1
                    record.leader = fetched[head][0]
                else:
                    # a leader, an ungrouped job, or a follower whose leader has no outcome
                    rntis = []
                    if desc.type == TYPE_DCI:
                        rntis = unions.get(position) or desc.job_rntis()
                        if head != position:
                            rntis = desc.job_rntis()
                    outcomes[position] = self.decode(desc, rntis)
                    record = self.member_record(base, desc, outcomes[position])
                if head == position and response != RESP_OKAY:
                    outcomes[position] = JobOutcome(status=base.status)
                result.records[ring].append(record)
                result.descriptors[ring].append(desc)
                result.leaders[ring].append(head if head != position else None)
                self.pending.append(record)
            result.outcomes[ring] = outcomes
        self._flush(result)
        return result


def bp_first_iteration_cycles(log2n):
    """Fewest cycles from BP acceptance to the end of iteration 1."""
    N = 1 << log2n
    passes = -(-N // 256)
    return N // 16 + 2 * log2n * passes


def unique(values):
    out = []
    for value in values:
        if value not in out:
            out.append(value)
    return out


def group_key(desc):
    return (desc.in_addr, desc.cce, desc.agg, desc.log2n, desc.K, desc.E, desc.list_log2,
            desc.bp_en, desc.bp_iter, desc.bp_scale, desc.term, desc.bp_list, desc.quant)



def scl_engines(scl_enable):
    """ENGINE codes of the SCL engines that SCL_EN enables."""
    return tuple(engine for bit, engine in ((SCL_EN_SCL0, ENGINE_SCL), (SCL_EN_SCL1, ENGINE_SCL1))
                 if scl_enable & bit)
