# ---------------------------------------------------------------------------
# firmware.py : firmware model driving rings, records and interrupts
# ---------------------------------------------------------------------------

from dataclasses import dataclass, field

from cocotb.triggers import RisingEdge
from pyuvm import uvm_component

from tmg_model import block as model_block
from tmg_model.layout import (DESC_BYTES, REC_BYTES, RING_HP, RING_NP, ST_ABORTED, ST_NOT_FOUND,
                              ST_OK, TYPE_DCI, TYPE_UCI, Record)

from .defs import D, ROOT
from .scoreboard import Expected

RING_REG = {RING_HP: D.REG_HP_BASE_LO, RING_NP: D.REG_NP_BASE_LO}
OFF_BASE_HI = 0x4
OFF_SIZE = 0x8
OFF_PI = 0xC
OFF_CI = 0x10
ENABLE_BIT = {RING_HP: 1 << D.CTRL_HP_EN_BIT, RING_NP: 1 << D.CTRL_NP_EN_BIT}
ABORT_BIT = {RING_HP: 1 << D.CTRL_HP_ABORT_BIT, RING_NP: 1 << D.CTRL_NP_ABORT_BIT}
DRAINED_BIT = {RING_HP: 1 << D.STAT_HP_DRAINED_BIT, RING_NP: 1 << D.STAT_NP_DRAINED_BIT}
ABORTING_BIT = {RING_HP: 1 << D.STAT_HP_ABORTING_BIT, RING_NP: 1 << D.STAT_NP_ABORTING_BIT}
IRQ_DRAINED_BIT = {RING_HP: 1 << D.IRQ_HP_DRAINED_BIT, RING_NP: 1 << D.IRQ_NP_DRAINED_BIT}
IRQ_RECORD = 1 << D.IRQ_RECORD_BIT
PAGE = 4096


def built_units():
    """Model units that the top-level file list holds."""
    sources = (ROOT / "rtl" / "tmg.f").read_text()
    units = ["watchdog"]
    if "rtl/bp/" in sources:
        units.append("bp")
    if "rtl/uci/" in sources:
        units.append("uci")
    return tuple(units)


# ===========================================================================
# Memory layout
# ===========================================================================
@dataclass
class Layout:
    hp_base: int = 0x12_3400_0000
    np_base: int = 0x12_3401_0000
    cq_base: int = 0x12_3402_0000
    buffer_regions: tuple = (0x00_4000_0000, 0xF0_0000_0000)
    region_bytes: int = 0x1000_0000


class Allocator:
    """Bump allocator for LLR and payload buffers at any byte alignment.

    Every fifth buffer is placed to straddle a 4 KB boundary, so the DMA has
    to split its bursts there.
    """

    def __init__(self, layout, rng):
        self.rng = rng
        self.next = list(layout.buffer_regions)
        self.limit = [base + layout.region_bytes for base in layout.buffer_regions]
        self.count = 0

    def take(self, length, align=1):
        region = self.count % len(self.next)
        self.count += 1
        address = self.next[region] + self.rng.randrange(0, 48)
        if self.count % 5 == 0 and length > 16:
            page_end = (address // PAGE + 1) * PAGE
            address = page_end - self.rng.randrange(1, min(length, 256))
        if align > 1:
            address = -(-address // align) * align
        self.next[region] = address + length + 16
        if self.next[region] > self.limit[region]:
            raise AssertionError("buffer region exhausted")
        return address


@dataclass
class RingState:
    base: int
    size: int = 0
    pi: int = 0
    ci_seen: int = 0
    published: int = 0
    staged: list = field(default_factory=list)
    slot_errors: dict = field(default_factory=dict)


# ===========================================================================
# Firmware
# ===========================================================================
class Firmware(uvm_component):

    def build_phase(self):
        super().build_phase()
        self.env = None

    def attach(self, env):
        self.env = env
        self.dut = env.dut
        self.apb = env.apb
        self.memory = env.memory
        self.monitor = env.monitor
        self.scoreboard = env.scoreboard
        self.coverage = env.coverage
        self.rng = env.rng
        self.layout = Layout()
        self.allocator = Allocator(self.layout, self.rng)
        self.model = model_block.BlockModel(units=built_units())
        self.mode = "both"
        self.poll_interval = 1
        self.consume_enabled = True
        self.consume_batch = 1
        self.rings = {RING_HP: RingState(self.layout.hp_base), RING_NP: RingState(self.layout.np_base)}
        self.cq_size = 0
        self.consumed = 0
        self.cq_ci_written = 0
        self.irq_enable = 0
        self.last_clear_cycle = 0
        self.irq_services = 0
        self.irq_status_seen = 0
        self.received = []
        self.error_entries = {}
        self.ctrl = 0
        self.cq_full_seen = False
        self.scoreboard.record_listeners.append(self._on_record)

    # -------------------------------------------------------------------------
    # Registers
    # -------------------------------------------------------------------------
    async def write_reg(self, address, value, strb=0xF, error=None, mirror=True):
        predicted = self.model.apb_write(address, value, strb) if mirror else 0
        expected = predicted if error is None else error
        await self.apb.write(address, value, strb=strb, error=expected)
        return expected

    async def read_reg(self, address, error=None):
        if error is None:
            error = self.model.apb_read(address)[1]
        return await self.apb.read(address, error=error)

    async def write_ctrl(self, value, mirror=True):
        await self.write_reg(D.REG_CTRL, value, mirror=mirror)
        self.ctrl = value & (ENABLE_BIT[RING_HP] | ENABLE_BIT[RING_NP])

    async def set_bp(self, shift=None, stable=None, osc=None, noprog=None, wdog=None,
                     amp=None, seed=None, gate=None):
        """Writes the BP registers that are given, with no job in flight.

        The engines sample these registers when they accept a job, and the
        model reads them when the descriptors are published, so a change
        waits until every predicted record has been written. `gate` is the
        whole BP_GATE word.
        """
        if self.scoreboard.pending():
            raise AssertionError("BP registers changed with jobs in flight")
        for address, value in ((D.REG_BP_SHIFT, shift), (D.REG_BP_STABLE, stable),
                               (D.REG_BP_OSC, osc), (D.REG_BP_NOPROG, noprog),
                               (D.REG_WDOG_BP, wdog), (D.REG_BP_AMP, amp),
                               (D.REG_BP_SEED, seed), (D.REG_BP_GATE, gate)):
            if value is not None:
                await self.write_reg(address, value)
                readback = await self.read_reg(address)
                if readback != value:
                    raise AssertionError(f"register {address:#05x} reads {readback:#x} after "
                                         f"writing {value:#x}")

    async def set_quant_m(self, value):
        """Writes QUANT_M with no decode job in flight, then reads it back.

        Which jobs a write in flight reaches is free, so the model could not
        predict their records.
        """
        if self.scoreboard.pending() or any(state.staged for state in self.rings.values()):
            raise AssertionError("QUANT_M written with jobs in flight")
        await self.write_reg(D.REG_QUANT_M, value)
        readback = await self.read_reg(D.REG_QUANT_M)
        if readback != self.model.quant_target():
            raise AssertionError(f"QUANT_M reads {readback:#x} after writing {value:#x}")

    async def set_bp_list(self, mode):
        """BP_AMP, BP_SEED and BP_GATE from a bp_list.ListSettings."""
        await self.set_bp(amp=mode.amp, seed=mode.seed, gate=mode.gate_word)

    # -------------------------------------------------------------------------
    # Set-up
    # -------------------------------------------------------------------------
    async def setup(self, hp_size=16, np_size=8, cq_size=32, irq_enable=IRQ_RECORD, enable=True):
        """Programs the rings while disabled, clears the completion ring, enables."""
        self.memory.write(self.layout.cq_base, bytes(REC_BYTES * cq_size))
        for ring, size in ((RING_HP, hp_size), (RING_NP, np_size)):
            state = self.rings[ring]
            base = RING_REG[ring]
            await self.write_reg(base, state.base & 0xFFFFFFFF)
            await self.write_reg(base + OFF_BASE_HI, state.base >> 32)
            await self.write_reg(base + OFF_SIZE, size)
            state.size = size
            state.pi = 0
            state.ci_seen = 0
            self.scoreboard.allow_read(state.base, DESC_BYTES * size)
        await self.write_reg(D.REG_CQ_BASE_LO, self.layout.cq_base & 0xFFFFFFFF)
        await self.write_reg(D.REG_CQ_BASE_HI, self.layout.cq_base >> 32)
        await self.write_reg(D.REG_CQ_SIZE, cq_size)
        self.cq_size = cq_size
        self.consumed = 0
        self.cq_ci_written = 0
        self.scoreboard.configure_cq(self.layout.cq_base, cq_size)
        self.scoreboard.set_consumed(0)
        await self.write_reg(D.REG_IRQ_ENABLE, irq_enable)
        self.irq_enable = irq_enable
        if enable:
            await self.write_ctrl(ENABLE_BIT[RING_HP] | ENABLE_BIT[RING_NP])

    async def resize_ring(self, ring, size):
        """Re-programs a disabled or drained ring, which also zeroes its PI and CI."""
        state = self.rings[ring]
        await self.write_reg(RING_REG[ring] + OFF_SIZE, size)
        state.size = size
        state.pi = 0
        state.ci_seen = 0
        self.scoreboard.allow_read(state.base, DESC_BYTES * size)

    # -------------------------------------------------------------------------
    # Descriptors
    # -------------------------------------------------------------------------
    def free_slots(self, ring):
        state = self.rings[ring]
        return state.size - 1 - (state.pi - state.ci_seen) % state.size

    async def wait_space(self, ring, count):
        state = self.rings[ring]
        if count > state.size - 1:
            raise AssertionError(f"{count} descriptors do not fit a ring of {state.size}")
        # a slot whose descriptor read answers an error is reused only after its record
        while any((state.pi + offset) % state.size in state.slot_errors for offset in range(count)):
            await self.cycles(8)
        while True:
            if self.free_slots(ring) >= count:
                return
            if state.staged:
                await self.publish(ring)
            state.ci_seen = await self.read_reg(RING_REG[ring] + OFF_CI)
            if self.free_slots(ring) >= count:
                return
            await self.cycles(8)

    def stage(self, ring, job):
        """Writes a job's buffers and descriptor at PI without publishing it."""
        state = self.rings[ring]
        desc = job.desc
        if job.llr is not None:
            if job.llr_offset is None:
                desc.in_addr = self.allocator.take(len(job.llr))
            else:
                desc.in_addr = job.llr_offset
            self.put(desc.in_addr, job.llr)
        if job.linked is not None:
            desc.link_addr = self.allocator.take(len(job.linked))
            self.put(desc.link_addr, job.linked)
        if desc.type == TYPE_UCI and job.notes.get("out_aligned") is not None:
            out_bytes = -(-desc.E // 8)
            desc.out_addr = self.allocator.take(out_bytes + 16, align=16)
            if not job.notes["out_aligned"]:
                desc.out_addr += 4

        slot = state.pi
        address = state.base + DESC_BYTES * slot
        self.put(address, desc.pack())
        if job.error is not None:
            self._add_error(ring, job, slot)
        state.staged.append(job)
        state.pi = (state.pi + 1) % state.size
        job.notes["slot"] = slot

    def put(self, address, data):
        data = bytes(data)
        self.memory.write(address, data)
        self.model.memory.write(address, data, record=False)

    def _add_error(self, ring, job, slot):
        target, response, beat = job.error
        desc = job.desc
        if target == "descriptor":
            start, length = self.rings[ring].base + DESC_BYTES * slot, DESC_BYTES
        else:
            address = desc.in_addr if target == "llr" else desc.link_addr
            first = address - address % 16
            beats = (address + desc.E + 15) // 16 - address // 16
            index = beat if beat >= 0 else beats + beat
            start, length = first + 16 * index, 16
        entry = self.memory.errors.add(start, length, response, reads=True, writes=False)
        self.model.memory.add_error(start, length, response)
        self.error_entries[id(job)] = (entry, (start, start + length, response), ring, slot)
        if target == "descriptor":
            self.rings[ring].slot_errors[slot] = job

    def _remove_error(self, job):
        item = self.error_entries.pop(id(job), None)
        if item is None:
            return
        entry, model_entry, ring, slot = item
        self.memory.errors.remove(entry)
        self.model.memory.errors.remove(model_entry)
        self.rings[ring].slot_errors.pop(slot, None)

    async def publish(self, ring):
        """Advances PI over the staged descriptors and predicts their records."""
        state = self.rings[ring]
        jobs, state.staged = state.staged, []
        if not jobs:
            return
        cycle = self.monitor.cycle
        await self.write_reg(RING_REG[ring] + OFF_PI, state.pi)
        state.published += len(jobs)
        for job in jobs:
            job.notes["quant_m"] = self.model.quant_target()
        result = self.model.run()
        for model_ring in (RING_HP, RING_NP):
            records = result.records[model_ring]
            if model_ring != ring:
                if records:
                    raise AssertionError("model fetched from a ring that was not published")
                continue
            if len(records) != len(jobs):
                raise AssertionError(f"model fetched {len(records)} descriptors, {len(jobs)} "
                                     "published")
            outcomes = result.outcomes.get(ring, {})
            leaders = result.leaders[ring]
            for position, (job, record) in enumerate(zip(jobs, records)):
                self._check_prediction(job, record)
                self._allow_buffers(job, record)
                head = leaders[position]
                entry = Expected(ring=ring, seq=record.seq, record=record, job=job,
                                 outcome=outcomes.get(position),
                                 leader_seq=None if head is None else records[head].seq,
                                 published=cycle)
                job.notes["seq"] = record.seq
                job.notes["predicted"] = record
                self.scoreboard.expect(entry)
            self.coverage.published(ring, jobs, records, leaders, self.model)

    def _allow_buffers(self, job, record):
        """Buffers of an accepted job may be read; a rejected one's never."""
        rejected = D.ST_ERR_TYPE <= record.status <= D.ST_ERR_DESC_DECERR
        if rejected or job.llr is None:
            return
        length = -(-job.desc.K // 8) if job.desc.type == TYPE_UCI else job.desc.E
        self.scoreboard.allow_read(job.desc.in_addr, length)
        if job.desc.link and job.linked is not None:
            self.scoreboard.allow_read(job.desc.link_addr, job.desc.E)

    @staticmethod
    def _check_prediction(job, record):
        """Noise-free frames must decode to what was sent, in the model first,
        and a candidate of noise alone never reports a payload."""
        if job.notes.get("noise") and record.found:
            raise AssertionError(f"model reports a payload for {job.label}, which carries noise "
                                 "only")
        if not job.expects_payload:
            return
        payload = tuple(int(b) for b in job.payload)
        if record.status != D.ST_OK or not record.found or tuple(record.payload) != payload:
            raise AssertionError(f"model does not decode the noise-free frame of {job.label}: "
                                 f"status {record.status:#x} found {record.found}")
        if job.desc.type == TYPE_DCI and record.rnti != job.rnti:
            raise AssertionError(f"model reports RNTI {record.rnti:#x} for {job.label}, sent "
                                 f"with {job.rnti:#x}")

    async def submit(self, ring, jobs, publish=True):
        """Stages jobs one by one, publishing whenever the ring runs out of room."""
        for job in jobs:
            await self.wait_space(ring, 1)
            self.stage(ring, job)
        if publish:
            await self.publish(ring)

    async def submit_group(self, ring, jobs):
        """Makes a group of descriptors (an occasion) visible with one PI write."""
        await self.publish(ring)
        await self.wait_space(ring, len(jobs))
        for job in jobs:
            self.stage(ring, job)
        await self.publish(ring)

    # -------------------------------------------------------------------------
    # Records
    # -------------------------------------------------------------------------
    def _on_record(self, entry, record):
        if entry.job is not None:
            self._remove_error(entry.job)
            job = entry.job
            if job.notes.get("noise") and record.found:
                raise AssertionError(f"record of {job.label}, noise only, reports a payload")
            if job.expects_payload and record.status == D.ST_OK:
                payload = tuple(int(b) for b in job.payload)
                if tuple(record.payload[:len(payload)]) != payload:
                    raise AssertionError(f"payload of {job.label} differs from the one sent")
        self.coverage.completed(self.scoreboard.completed, self.cq_size)

    def slot_address(self, number):
        return self.layout.cq_base + REC_BYTES * (number % self.cq_size)

    def poll_records(self):
        """Reads new records by phase bit; returns how many were taken."""
        taken = 0
        while True:
            number = self.consumed
            address = self.slot_address(number)
            phase = 1 - (number // self.cq_size) % 2
            first = self.memory.read(address, 1)[0]
            if first & 1 != phase:
                self.scoreboard.note_poll_window(number)
                return taken
            image = self.memory.read(address, REC_BYTES)
            self.scoreboard.check_polled(number, image)
            self.received.append(Record.unpack(image))
            self.consumed += 1
            taken += 1

    async def advance_cq_ci(self):
        if self.consumed == self.cq_ci_written:
            return
        await self.write_reg(D.REG_CQ_CI, self.consumed % self.cq_size)
        self.cq_ci_written = self.consumed
        self.scoreboard.set_consumed(self.consumed)

    async def service_irq(self):
        status = await self.read_reg(D.REG_IRQ_STATUS)
        cycle = self.monitor.cycle
        self.irq_services += 1
        self.irq_status_seen |= status
        if status & IRQ_RECORD and self.irq_enable == IRQ_RECORD:
            if not self.scoreboard.irq_allowed(cycle, self.last_clear_cycle):
                raise AssertionError(f"cycle {cycle}: IRQ_STATUS.RECORD set with no record "
                                     f"completed since the clear at cycle {self.last_clear_cycle}")
        if status:
            await self.write_reg(D.REG_IRQ_STATUS, status)
            self.last_clear_cycle = self.monitor.cycle
        return status

    async def consumer(self):
        """Background task: takes records as firmware would and frees their slots."""
        clock_edge = RisingEdge(self.dut.clk)
        while True:
            if not self.cq_size or self.mode == "off":
                await clock_edge
                continue
            if self.mode in ("irq", "both") and self.monitor.irq:
                await self.service_irq()
                self.poll_records()
            elif self.mode in ("poll", "both"):
                self.poll_records()
            batch = min(self.consume_batch, self.cq_size - 1)
            if self.consume_enabled and self.consumed - self.cq_ci_written >= batch:
                await self.advance_cq_ci()
            elif self.consume_enabled and self.consumed > self.cq_ci_written and \
                    self.scoreboard.pending() == 0:
                await self.advance_cq_ci()
            for _ in range(self.poll_interval):
                await clock_edge

    async def wait_records(self, limit_cycles=None):
        """Waits until every predicted record has been written and consumed."""
        clock_edge = RisingEdge(self.dut.clk)
        start = self.monitor.cycle
        while self.scoreboard.pending() or self.consumed < self.scoreboard.completed \
                or self.cq_ci_written < self.consumed:
            await clock_edge
            if limit_cycles is not None and self.monitor.cycle - start > limit_cycles:
                raise AssertionError(f"{self.scoreboard.pending()} records missing after "
                                     f"{limit_cycles} cycles")

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    # -------------------------------------------------------------------------
    # Abort
    # -------------------------------------------------------------------------
    def add_read_fault(self, address, length, response, skip=0, count=1):
        """A counted read error in the memory and in the shadow model."""
        entry = self.memory.errors.add_counted(address, length, response, skip, count)
        self.model.add_read_fault(address, length, response, skip, count)
        return entry

    def allow_abort(self, ring):
        """Every record still expected on the ring may now read ABORTED.

        Whether a job had its result before the abort depends on timing, so
        each job may complete with its predicted record or ABORTED. A group
        member follows its leader's actual record: a leader with a decode
        outcome gives the predicted copy and never ABORTED, an aborted leader
        gives ABORTED only, and a leader that ended with an error leaves the
        member's own decode or ABORTED.
        """
        for entry in self.scoreboard.expected[ring]:
            aborted = Record(ring=ring, seq=entry.seq, status=ST_ABORTED,
                             tag=entry.record.tag)
            if entry.leader_seq is None:
                entry.alternatives.append(aborted)
                continue
            entry.resolve = self._member_outcomes(entry, aborted)

    @staticmethod
    def _member_outcomes(entry, aborted):
        def resolve(scoreboard):
            predicted = [entry.record] + list(entry.alternatives)
            leader = scoreboard.matched_record(entry.ring, entry.leader_seq)
            if leader is None:
                raise AssertionError(f"record of seq {entry.seq} before its leader "
                                     f"{entry.leader_seq}")
            if leader.status == ST_ABORTED:
                return [aborted]
            if leader.status in (ST_OK, ST_NOT_FOUND):
                return predicted
            return predicted + [aborted]
        return resolve

    async def abort(self, ring, limit_cycles=20000):
        """Aborts a ring and waits for its drain."""
        ring_empty = self.scoreboard.pending(ring) == 0
        self.coverage.sample_abort(self.monitor.reads_outstanding > 0, ring_empty)
        self.allow_abort(ring)
        other = ENABLE_BIT[RING_NP if ring == RING_HP else RING_HP] & self.ctrl
        await self.write_ctrl(ABORT_BIT[ring] | other, mirror=False)
        return await self.abort_wait(ring, limit_cycles)

    async def abort_wait(self, ring, limit_cycles=20000):
        """Waits for the drain; returns STATUS and the descriptors left unfetched.

        Every fetched descriptor must have its record when DRAINED is read.
        """
        state = self.rings[ring]
        start = self.monitor.cycle
        status = await self.read_reg(D.REG_STATUS)
        while not status & DRAINED_BIT[ring]:
            if self.monitor.cycle - start > limit_cycles:
                raise AssertionError(f"ring {ring} not drained {limit_cycles} cycles after abort")
            await self.cycles(16)
            status = await self.read_reg(D.REG_STATUS)
        if status & ABORTING_BIT[ring]:
            raise AssertionError(f"STATUS {status:#x}: aborting and drained together")
        ctrl = await self.read_reg(D.REG_CTRL)
        if ctrl & ENABLE_BIT[ring]:
            raise AssertionError(f"CTRL {ctrl:#x}: enable bit set after the drain")
        self.ctrl &= ~ENABLE_BIT[ring]
        ci = await self.read_reg(RING_REG[ring] + OFF_CI)
        state.ci_seen = ci
        return status, (state.pi - ci) % state.size

    def resync_after_abort(self, ring, unfetched):
        """Drops the records of descriptors the block never fetched."""
        dropped = self.scoreboard.abandon(ring)
        if len(dropped) != unfetched:
            raise AssertionError(f"{len(dropped)} records missing on ring {ring} after the drain, "
                                 f"{unfetched} descriptors were left unfetched")
        model_ring = self.model.rings[ring]
        if dropped:
            model_ring.seq = dropped[0].seq
        model_ring.ci = self.rings[ring].ci_seen
        model_ring.enabled = False
        model_ring.aborting = False
        model_ring.drained = True
        for entry in dropped:
            self._remove_error(entry.job)
        return dropped
