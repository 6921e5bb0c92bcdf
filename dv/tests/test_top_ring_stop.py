# ---------------------------------------------------------------------------
# test_top_ring_stop.py : no descriptor or scan read after a ring stops
# ---------------------------------------------------------------------------
import collections
import os
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from cocotbext.axi.constants import AxiResp

from occasion import as_occasion, member, share_buffer
from tb.defs import D
from tb.env import TopTest, run
from tb.firmware import (ABORT_BIT, ABORTING_BIT, DRAINED_BIT, ENABLE_BIT, IRQ_DRAINED_BIT,
                         OFF_CI, OFF_PI, OFF_SIZE, RING_REG)
from test_top_uci import UciOutputs
from tmg_model import checks
from tmg_model.layout import DESC_BYTES, REC_BYTES, RING_HP, RING_NP, Descriptor, Record

SLVERR = int(AxiResp.SLVERR)
RING_NAMES = {RING_HP: "HP", RING_NP: "NP"}
OTHER = {RING_HP: RING_NP, RING_NP: RING_HP}
BAD_TYPE = 0xF
DESC_BEATS = 4
BEAT_BYTES = 16
OFF_BASE_HI = 0x4
CQ_REGS = (D.REG_CQ_BASE_LO, D.REG_CQ_BASE_HI, D.REG_CQ_SIZE)
HALTED = 1 << D.STAT_HALTED_BIT
FATAL = 1 << D.STAT_FATAL_BIT
BUSY_BIT = {RING_HP: 1 << D.STAT_HP_BUSY_BIT, RING_NP: 1 << D.STAT_NP_BUSY_BIT}
IRQ_FATAL = 1 << D.IRQ_FATAL_BIT
IRQ_RECORD = 1 << D.IRQ_RECORD_BIT
STROBE_ENABLES = 0x1
STROBE_ABORTS = 0x2

# The specification gives no delay from a record's error response to HALTED.
# Fetches are taken as stopped 4 cycles after that response, the bound that
# it gives for IRQ_STATUS.RECORD after a phase write response.
HALT_SLACK = 4
# cycles that a halted block is watched for a drain that must not come
NEVER_DRAIN_CYCLES = 3000
# the long run sweeps every gap and more rounds of each case
FULL_SWEEP = os.environ.get("TB_RING_STOP_SWEEP") == "full"


def _bit(signal):
    value = signal.value
    return int(value) if value.is_resolvable else None


def _strobe_mask(strobes):
    return sum(0xFF << (8 * byte) for byte in range(4) if strobes >> byte & 1)


# ===========================================================================
# Port check
# ===========================================================================
@dataclass
class RingRead:
    ring: int
    slot: int
    offset: int
    beats: int
    offered: int
    accepted: int = -1
    done: int = -1
    data: bytearray = field(default_factory=bytearray)
    responses: list = field(default_factory=list)

    @property
    def descriptor(self):
        return self.beats == DESC_BEATS and self.offset == 0


@dataclass
class RingView:
    """A descriptor ring as its register writes and reads show it at the port."""

    base: int = 0
    size: int = 0
    pi: int = 0
    ci: int = 0
    running: bool = False
    aborting: bool = False
    # (cause, edge) of every stop since the ring last ran
    stops: list = field(default_factory=list)

    def slot_of(self, address):
        offset = address - self.base
        if self.size and 0 <= offset < DESC_BYTES * self.size:
            return offset // DESC_BYTES, offset % DESC_BYTES
        return None

    def posted(self, slot):
        return (slot - self.ci) % self.size < (self.pi - self.ci) % self.size


class StopCheck:
    """Fails the test when a read of a ring's slots is first offered on AR
    after the ring has stopped: an abort, an enable bit cleared or a set-up
    that took effect at an earlier edge, a STATUS read that returned HALTED
    at an earlier edge, or a completion write error answered more than
    HALT_SLACK edges before. A slot outside CI to PI, as the last CI read
    and PI write show them, fails as well.

    The pins are sampled at every rising edge, the read channel before the
    APB, so a read offered in the cycle of an access phase counts as offered
    before that write took effect. Edges are numbered like the port
    monitor's cycles.
    """

    def __init__(self, env):
        self.dut = env.dut
        self.cycle = env.monitor.cycle
        self.reads = []
        self.data_listeners = []
        self.label = ""
        self._reset()
        self.task = cocotb.start_soon(self._run())

    def _reset(self):
        self.rings = {RING_HP: RingView(), RING_NP: RingView()}
        self.cq_base = 0
        self.cq_size = 0
        self.offer = None
        self.in_flight = collections.deque()
        self.write_addresses = collections.deque()
        self.halted_edge = None
        self.error_edge = None
        for view in self.rings.values():
            view.stops.append(("reset", self.cycle))

    # -------------------------------------------------------------------------
    # Queries
    # -------------------------------------------------------------------------
    def mark(self):
        return len(self.reads)

    def ring_reads(self, ring, mark=0, descriptors=True):
        return [read for read in self.reads[mark:]
                if read.ring == ring and (read.descriptor or not descriptors)]

    def last_stop(self, ring):
        return self.rings[ring].stops[-1]

    def offer_edge(self, ring, slot, mark):
        for read in self.ring_reads(ring, mark):
            if read.slot == slot:
                return read.offered
        return None

    def quiet(self):
        return self.offer is None and not self.in_flight

    # -------------------------------------------------------------------------
    # Sampling
    # -------------------------------------------------------------------------
    async def _run(self):
        clock_edge = RisingEdge(self.dut.clk)
        while True:
            await clock_edge
            self.cycle += 1
            if _bit(self.dut.rst_n) != 1:
                self._reset()
                continue
            self._sample_address()
            self._sample_data()
            self._sample_writes()
            self._sample_apb()

    def fail(self, text):
        raise AssertionError(f"edge {self.cycle}: {text} [{self.label}]")

    def _sample_address(self):
        dut = self.dut
        valid = _bit(dut.m_axi_arvalid)
        if not valid:
            if self.offer is not None:
                self.fail(f"ARVALID dropped before ARREADY, read at {self.offer[0]:#x}")
            return
        address = int(dut.m_axi_araddr.value)
        beats = int(dut.m_axi_arlen.value) + 1
        if self.offer is None:
            self.offer = (address, beats, self._offered(address, beats))
        elif self.offer[:2] != (address, beats):
            self.fail(f"AR changed from {self.offer[0]:#x} to {address:#x} while waiting")
        if _bit(dut.m_axi_arready):
            read = self.offer[2]
            if read is not None:
                read.accepted = self.cycle
            self.in_flight.append([read, beats, 0])
            self.offer = None

    def _offered(self, address, beats):
        for ring, view in self.rings.items():
            found = view.slot_of(address)
            if found is None:
                continue
            slot, offset = found
            read = RingRead(ring, slot, offset, beats, self.cycle)
            self.reads.append(read)
            self._check_offer(read, view)
            return read
        return None

    def _check_offer(self, read, view):
        name = RING_NAMES[read.ring]
        what = f"{name} read of slot {read.slot} ({read.beats} beats at offset {read.offset})"
        if not view.running:
            stops = ", ".join(f"{self.cycle - edge} cycles after the {cause} at edge {edge}"
                              for cause, edge in view.stops)
            self.fail(f"{what} offered {stops}")
        if self.halted_edge is not None:
            self.fail(f"{what} offered {self.cycle - self.halted_edge} cycles after a STATUS read "
                      f"returned HALTED at edge {self.halted_edge}")
        if self.error_edge is not None and self.cycle > self.error_edge + HALT_SLACK:
            self.fail(f"{what} offered {self.cycle - self.error_edge} cycles after the record "
                      f"write error response at edge {self.error_edge}")
        if not view.posted(read.slot):
            self.fail(f"{what} offered with CI {view.ci} and PI {view.pi}")

    def _sample_data(self):
        dut = self.dut
        if not (_bit(dut.m_axi_rvalid) and _bit(dut.m_axi_rready)):
            return
        if not self.in_flight:
            self.fail("read beat with no read in flight")
        entry = self.in_flight[0]
        read, beats, _ = entry
        entry[2] += 1
        if read is not None:
            read.data += int(dut.m_axi_rdata.value).to_bytes(BEAT_BYTES, "little")
            read.responses.append(int(dut.m_axi_rresp.value))
        if entry[2] < beats:
            return
        self.in_flight.popleft()
        if read is not None:
            read.done = self.cycle
            for listener in self.data_listeners:
                listener(read)

    def _sample_writes(self):
        dut = self.dut
        if _bit(dut.m_axi_awvalid) and _bit(dut.m_axi_awready):
            self.write_addresses.append(int(dut.m_axi_awaddr.value))
        if _bit(dut.m_axi_bvalid) and _bit(dut.m_axi_bready):
            address = self.write_addresses.popleft() if self.write_addresses else None
            record = address is not None and self.cq_size and \
                0 <= address - self.cq_base < REC_BYTES * self.cq_size
            if record and int(dut.m_axi_bresp.value) and self.error_edge is None:
                self.error_edge = self.cycle

    def _sample_apb(self):
        dut = self.dut
        if not (_bit(dut.s_apb_psel) and _bit(dut.s_apb_penable) and _bit(dut.s_apb_pready)):
            return
        if _bit(dut.s_apb_pslverr):
            return
        address = int(dut.s_apb_paddr.value)
        if _bit(dut.s_apb_pwrite):
            self._apb_write(address, int(dut.s_apb_pwdata.value), int(dut.s_apb_pstrb.value))
        else:
            self._apb_read(address, int(dut.s_apb_prdata.value))

    def _stop(self, ring, cause):
        view = self.rings[ring]
        if view.running or cause != "disable":
            view.stops.append((cause, self.cycle))
        view.running = False

    def _apb_write(self, address, data, strobes):
        mask = _strobe_mask(strobes)
        if address == D.REG_CTRL:
            for ring, view in self.rings.items():
                if strobes & STROBE_ABORTS and data & ABORT_BIT[ring]:
                    self._stop(ring, "abort")
                    view.aborting = True
                elif strobes & STROBE_ENABLES and not view.aborting:
                    if not data & ENABLE_BIT[ring]:
                        self._stop(ring, "disable")
                    elif not view.running:
                        view.running = True
                        view.stops = []
            return
        if address in CQ_REGS and mask:
            if address == D.REG_CQ_BASE_LO:
                self.cq_base = (self.cq_base & ~0xFFFFFFFF) | \
                    ((self.cq_base & 0xFFFFFFFF) & ~mask | data & mask) & ~0x1F
            elif address == D.REG_CQ_BASE_HI:
                high = ((self.cq_base >> 32) & ~mask | data & mask) & 0xFF
                self.cq_base = (self.cq_base & 0xFFFFFFFF) | high << 32
            else:
                self.cq_size = (self.cq_size & ~mask | data & mask) & 0x7FF
            return
        for ring, first in RING_REG.items():
            offset = address - first
            if offset not in (0, OFF_BASE_HI, OFF_SIZE, OFF_PI) or not mask:
                continue
            view = self.rings[ring]
            if offset == OFF_PI:
                view.pi = (view.pi & ~mask | data & mask) & 0x3FF
                return
            if offset == 0:
                low = ((view.base & 0xFFFFFFFF) & ~mask | data & mask) & ~0x3F & 0xFFFFFFFF
                view.base = (view.base & ~0xFFFFFFFF) | low
            elif offset == OFF_BASE_HI:
                high = ((view.base >> 32) & ~mask | data & mask) & 0xFF
                view.base = (view.base & 0xFFFFFFFF) | high << 32
            else:
                view.size = (view.size & ~mask | data & mask) & 0x7FF
            view.pi = 0
            view.ci = 0
            self._stop(ring, "set-up")
            return

    def _apb_read(self, address, value):
        if address == D.REG_STATUS:
            if value & HALTED and self.halted_edge is None:
                self.halted_edge = self.cycle
            for ring, view in self.rings.items():
                if value & DRAINED_BIT[ring] and not value & ABORTING_BIT[ring]:
                    view.aborting = False
            return
        for ring, first in RING_REG.items():
            if address == first + OFF_CI:
                self.rings[ring].ci = value & 0x3FF


# ===========================================================================
# APB at the pins
# ===========================================================================
class PinMaster:
    """APB accesses driven at the pins, for writes whose cycle matters.

    The inputs change on the falling edge. Each access is a setup and an
    access phase, and `setup_edge` places the setup phase in the cycle that
    ends at that edge. Every write is mirrored into the firmware's model, and
    PSLVERR must be the model's.
    """

    def __init__(self, env, check):
        self.env = env
        self.dut = env.dut
        self.apb = env.apb
        self.model = env.firmware.model
        self.check = check
        self.last_edge = None
        # inputs were last driven at the falling edge of this time step
        self.at_falling = False

    async def __aenter__(self):
        await self.apb.lock.acquire()
        if not self.apb.host.idle:
            self.apb.lock.release()
            raise AssertionError("APB host busy when the pins were taken")
        # the host drops PSEL one edge after its last transfer returns
        await RisingEdge(self.dut.clk)
        await RisingEdge(self.dut.clk)
        return self

    async def __aexit__(self, kind, value, traceback):
        # a cancelled test must not wait for another edge
        if kind is None and not self.at_falling:
            await FallingEdge(self.dut.clk)
        self._drive(psel=0, penable=0, pwrite=0, paddr=0, pwdata=0, pstrb=0, pprot=0)
        self.at_falling = False
        self.apb.lock.release()
        return False

    def _drive(self, **values):
        for name, value in values.items():
            getattr(self.dut, f"s_apb_{name}").value = value

    @property
    def next_setup(self):
        """Edge that ends the setup phase of an access started now."""
        return self.check.cycle + (1 if self.at_falling else 2)

    async def idle(self):
        """One cycle with PSEL low; returns at the falling edge."""
        await FallingEdge(self.dut.clk)
        self._drive(psel=0, penable=0)
        self.at_falling = True

    async def _access(self, address, write, data, strobes, setup_edge):
        clock = self.dut.clk
        if not self.at_falling:
            await FallingEdge(clock)
        self.at_falling = False
        if setup_edge is not None:
            if self.check.cycle > setup_edge - 1:
                raise AssertionError(f"APB setup phase wanted at edge {setup_edge}, edge "
                                     f"{self.check.cycle} has passed")
            while self.check.cycle < setup_edge - 1:
                self._drive(psel=0, penable=0)
                await FallingEdge(clock)
        self._drive(psel=1, penable=0, pwrite=int(write), paddr=address, pwdata=data,
                    pstrb=strobes, pprot=0)
        await FallingEdge(clock)
        self._drive(penable=1)
        await ReadOnly()
        self.last_edge = self.check.cycle + 1
        ready = _bit(self.dut.s_apb_pready)
        error = _bit(self.dut.s_apb_pslverr)
        value = _bit(self.dut.s_apb_prdata)
        if ready != 1:
            raise AssertionError(f"PREADY {ready} in the access phase at edge {self.last_edge}")
        return error, value

    async def write(self, address, value, strb=0xF, error=None, mirror=True, setup_edge=None):
        """Same arguments as Firmware.write_reg, and a setup edge."""
        predicted = self.model.apb_write(address, value, strb) if mirror else 0
        expected = predicted if error is None else error
        seen, _ = await self._access(address, True, value & 0xFFFFFFFF, strb, setup_edge)
        if seen != expected:
            raise AssertionError(f"APB write {address:#05x} = {value:#010x} at edge "
                                 f"{self.last_edge}: PSLVERR {seen}, expected {expected}")
        self.apb.history.append((self.last_edge, "write", address, value, strb, expected))
        return expected

    async def read(self, address, setup_edge=None):
        expected = self.model.apb_read(address)[1]
        seen, value = await self._access(address, False, 0, 0, setup_edge)
        if seen != expected or value is None:
            raise AssertionError(f"APB read {address:#05x} at edge {self.last_edge}: PSLVERR "
                                 f"{seen}, expected {expected}, PRDATA {value}")
        self.apb.history.append((self.last_edge, "read", address, value, 0, expected))
        return value

    async def publish(self, ring):
        """The firmware's publish, with its PI write made at the pins."""
        fw = self.env.firmware
        fw.write_reg = self.write
        try:
            await fw.publish(ring)
        finally:
            del fw.write_reg
        return self.last_edge


# ===========================================================================
# Base
# ===========================================================================
class RingStopTest(TopTest):
    """Rings that stop right after a PI write, with the stop check live."""

    max_cycles = 200_000
    read_latency = (8, 8)
    write_latency = (0, 2)
    hp_size = 64
    np_size = 16

    async def begin(self, irq_enable=0):
        # Records are polled by their phase bit. An IRQ_STATUS read held back by
        # the pins can return in the cycle of a later phase response, which the
        # firmware's RECORD check would take as no record since the clear.
        self.check = StopCheck(self.env)
        self.pins = PinMaster(self.env, self.check)
        self.figures = collections.defaultdict(list)
        await self.fw.setup(hp_size=self.hp_size, np_size=self.np_size, cq_size=64,
                            irq_enable=irq_enable)

    def ar_pauses(self, rate):
        self.env.memory.pauses["ar"].rate = rate

    def rejected(self, label):
        desc = Descriptor(type=BAD_TYPE, K=64, E=216, log2n=8)
        return self.jobs.raw(desc, label=label)

    def stage(self, ring, count, label):
        jobs = [self.rejected(f"{label} #{n}") for n in range(count)]
        for job in jobs:
            self.fw.stage(ring, job)
        return jobs

    async def renew(self, ring):
        """Disables the ring, sets it up again with its own base, checks that
        PI and CI read 0 and enables it."""
        fw = self.fw
        state = fw.rings[ring]
        first = RING_REG[ring]
        await fw.write_ctrl(fw.ctrl & ~ENABLE_BIT[ring])
        await fw.write_reg(first, state.base & 0xFFFFFFFF)
        state.pi = 0
        state.ci_seen = 0
        for offset in (OFF_PI, OFF_CI):
            value = await fw.read_reg(first + offset)
            if value:
                raise AssertionError(f"ring {RING_NAMES[ring]}: register {first + offset:#05x} "
                                     f"reads {value} after the set-up")
        await fw.write_ctrl(fw.ctrl | ENABLE_BIT[ring])

    def check_fetches(self, ring, reads, jobs, what):
        """The descriptor reads are the first of `jobs`, in ring order, once
        each, and every one has its data."""
        slots = [read.slot for read in reads]
        wanted = [job.notes["slot"] for job in jobs[:len(reads)]]
        if slots != wanted or len(reads) > len(jobs):
            raise AssertionError(f"{what}: descriptor reads of slots {slots}, expected the first "
                                 f"{len(reads)} of {[job.notes['slot'] for job in jobs]}")
        for read in reads:
            if read.done < 0:
                raise AssertionError(f"{what}: read of slot {read.slot} offered at edge "
                                     f"{read.offered} never completed")

    def all_done(self, mark, what):
        """Every read of a ring offered since `mark` has had all its data."""
        waiting = [read for read in self.check.reads[mark:] if read.done < 0]
        if waiting or not self.check.quiet():
            slots = [(RING_NAMES[read.ring], read.slot, read.offered) for read in waiting]
            raise AssertionError(f"{what}: reads still open (ring, slot, offered at edge): "
                                 f"{slots}")

    def stop_figures(self, key, reads, edge):
        """Reads offered up to the stop edge whose data came after it."""
        late = [read.done - edge for read in reads if read.offered <= edge < read.done]
        self.figures[key].append((len(late), max(late, default=0)))
        return late

    def report(self):
        for key, values in self.figures.items():
            rounds = len(values)
            in_flight = max(count for count, _ in values)
            longest = max(tail for _, tail in values)
            self.logger.info(f"STOP {key}: {rounds} rounds, at most {in_flight} reads in flight at "
                             f"the stop, the last data {longest} cycles after it")

    async def read_status(self):
        return await self.fw.read_reg(D.REG_STATUS)

    async def run_again(self):
        """Rings set up after the reset take descriptors again."""
        fw = self.fw
        await fw.setup(hp_size=self.hp_size, np_size=self.np_size, cq_size=64)
        for ring in (RING_HP, RING_NP):
            self.stage(ring, 2, "after the reset")
            await fw.publish(ring)
        await self.env.finish()

    async def halt_and_reset(self):
        """Ends a halted block: nothing more is expected, and reset clears it."""
        fw, env = self.fw, self.env
        fw.mode = "off"
        env.scoreboard.clear_expectations()
        await env.reset()
        env.scoreboard.halted = False
        env.scoreboard.write_error_expected = False
        env.scoreboard.reset_state()
        fw.model.reset()
        for state in fw.rings.values():
            state.staged.clear()
        fw.irq_status_seen = 0
        await env.cycles(4)
        status = await fw.apb.read(D.REG_STATUS)
        if status:
            raise AssertionError(f"STATUS {status:#x} after reset")
        fw.mode = "both"


# ===========================================================================
# Abort right after a PI write
# ===========================================================================
class AbortAfterPost(RingStopTest):
    """Eight descriptors of TYPE 0xF, which fail check 1 so that nothing else
    is read, are made visible by one PI write, and the ring's abort is
    written 0 to 5 cycles after that write's access phase with ARREADY high,
    then 0 to 60 cycles after it with ARREADY low 80 % of the time. Every
    descriptor read offered up to the abort's edge gets its ERR_TYPE record,
    the others none, and CI stops right after the last one read."""

    ring = RING_HP
    posted = 8

    async def scenario(self):
        await self.begin()
        ring = self.ring
        name = RING_NAMES[ring]
        for gap in range(6):
            await self.round(ring, gap, f"ARREADY high, abort {gap} cycles after PI", name)
        self.ar_pauses(0.8)
        for gap in range(0, 61, 1 if FULL_SWEEP else 4):
            await self.round(ring, gap, f"ARREADY low 80 %, abort {gap} cycles after PI",
                             f"{name} ARREADY low")
        self.ar_pauses(0.0)
        self.report()
        await self.renew(ring)
        self.stage(ring, 3, "after the aborts")
        await self.fw.publish(ring)
        await self.env.finish()

    async def round(self, ring, gap, what, key):
        fw, check, env = self.fw, self.check, self.env
        await self.renew(ring)
        what = f"{RING_NAMES[ring]} {what}"
        check.label = what
        jobs = self.stage(ring, self.posted, what)
        mark = check.mark()
        env.coverage.sample_abort(env.monitor.reads_outstanding > 0, False)
        async with self.pins as pins:
            pi_edge = await pins.publish(ring)
            await pins.write(D.REG_CTRL, ABORT_BIT[ring], strb=STROBE_ABORTS, mirror=False,
                             error=0, setup_edge=pi_edge + gap + 1)
        cause, edge = check.last_stop(ring)
        if cause != "abort" or edge != pi_edge + gap + 2:
            raise AssertionError(f"{what}: stop seen as {cause} at edge {edge}, the abort ends "
                                 f"its access phase at edge {pi_edge + gap + 2}")

        _, unfetched = await fw.abort_wait(ring)
        fw.resync_after_abort(ring, unfetched)
        self.all_done(mark, what)
        reads = check.ring_reads(ring, mark)
        self.check_fetches(ring, reads, jobs, what)
        if len(reads) != self.posted - unfetched:
            raise AssertionError(f"{what}: {len(reads)} descriptor reads, CI moved over "
                                 f"{self.posted - unfetched}")
        late = self.stop_figures(key, reads, edge)
        self.logger.info(f"{what}: {len(reads)} read, {len(late)} in flight at the abort "
                         f"(edge {edge}), records {len(reads)}")


class AbortAfterPostNormal(AbortAfterPost):
    ring = RING_NP


# ===========================================================================
# Disable and set-up right after a PI write
# ===========================================================================
class DisableAndSetup(RingStopTest):
    """Six descriptors of TYPE 0xF made visible, the ring's enable bit
    cleared 0 to 11 cycles after the PI write, the ring set up again at its
    own base (PI and CI read 0) and enabled, and four new descriptors
    written at slots 0 to 3 and made visible, with a read latency of 10 to
    40 cycles, 24 rounds. A read offered up to the disable completes and its
    record is the one of the descriptor that it returned, which is a new one
    when the slot was rewritten before its data; every other descriptor
    gets one record."""

    ring = RING_HP
    read_latency = (10, 40)
    rounds = 96 if FULL_SWEEP else 24

    async def scenario(self):
        await self.begin()
        ring = self.ring
        self.hook = None
        self.check.data_listeners.append(self.on_data)
        self.explained = 0
        for number in range(self.rounds):
            await self.round(ring, number % 12, number)
        self.report()
        self.logger.info(f"{RING_NAMES[ring]}: {self.explained} new descriptors returned by a read "
                         "offered before the disable")
        await self.env.finish()

    def on_data(self, read):
        """Sets the expected record of a read to the descriptor it returned."""
        if self.hook is None or read.ring != self.hook[0] or not read.descriptor:
            return
        ring, mark, first_seq, stale = self.hook
        reads = self.check.ring_reads(ring, mark)
        seq = (first_seq + reads.index(read)) & 0xFFFF
        entry = next((item for item in self.env.scoreboard.expected[ring] if item.seq == seq),
                     None)
        if entry is None:
            raise AssertionError(f"data of slot {read.slot} at edge {read.done}: no record "
                                 f"expected for seq {seq}")
        desc = Descriptor.unpack(bytes(read.data))
        status = checks.field_check(desc, ring, None)
        returned = Record(ring=ring, seq=seq, tag=desc.tag, status=status)
        if not entry.record.same_fields(returned):
            return
        if read.offered > stale:
            raise AssertionError(f"read of slot {read.slot} offered at edge {read.offered} "
                                 f"returned tag {desc.tag:#06x}, the model expects "
                                 f"{entry.record.tag:#06x}")
        entry.record = returned
        self.explained += 1

    async def round(self, ring, gap, number):
        fw, check = self.fw, self.check
        what = f"{RING_NAMES[ring]} round {number}, disable {gap} cycles after PI"
        check.label = what
        await self.renew(ring)
        old = self.stage(ring, 6, what + " old")
        mark = check.mark()
        first_seq = fw.model.rings[ring].seq
        self.hook = (ring, mark, first_seq, 1 << 62)
        async with self.pins as pins:
            pi_edge = await pins.publish(ring)
            await pins.write(D.REG_CTRL, fw.ctrl & ~ENABLE_BIT[ring], strb=STROBE_ENABLES,
                             setup_edge=pi_edge + gap + 1)
        fw.ctrl &= ~ENABLE_BIT[ring]
        cause, edge = check.last_stop(ring)
        if cause != "disable" or edge != pi_edge + gap + 2:
            raise AssertionError(f"{what}: stop seen as {cause} at edge {edge}")
        self.hook = (ring, mark, first_seq, edge)

        # descriptors not read by the disable get no record
        fetched = len(check.ring_reads(ring, mark))
        expected = self.env.scoreboard.expected[ring]
        while expected and ((expected[-1].seq - first_seq) & 0xFFFF) >= fetched:
            expected.pop()
        fw.model.rings[ring].seq = (first_seq + fetched) & 0xFFFF

        # set-up at once, then new descriptors at slots 0 to 3
        state = fw.rings[ring]
        first = RING_REG[ring]
        await fw.write_reg(first, state.base & 0xFFFFFFFF)
        state.pi = 0
        state.ci_seen = 0
        for offset in (OFF_PI, OFF_CI):
            value = await fw.read_reg(first + offset)
            if value:
                raise AssertionError(f"{what}: register {first + offset:#05x} reads {value} "
                                     "after the set-up")
        await fw.write_ctrl(fw.ctrl | ENABLE_BIT[ring])
        new = self.stage(ring, 4, what + " new")
        await fw.publish(ring)
        await fw.wait_records(40_000)
        await self.env.cycles(100)

        self.all_done(mark, what)
        reads = check.ring_reads(ring, mark)
        self.check_fetches(ring, reads[:fetched], old, what + ", before the disable")
        self.check_fetches(ring, reads[fetched:], new, what + ", after the set-up")
        if len(reads) != fetched + len(new):
            raise AssertionError(f"{what}: {len(reads) - fetched} reads after the set-up for "
                                 f"{len(new)} new descriptors")
        self.stop_figures(RING_NAMES[ring], reads[:fetched], edge)
        self.hook = None


class DisableAndSetupNormal(DisableAndSetup):
    ring = RING_NP


# ===========================================================================
# Abort during an occasion scan
# ===========================================================================
class AbortDuringScan(RingStopTest):
    """A fresh high-priority ring, an occasion of 16 to 48 candidates from
    slot 0 with a read latency of 10 to 60 cycles, and CTRL.HP_ABORT written
    0 to 60 cycles after the start descriptor's read is offered, while
    firmware polls HP_CI. No scan read comes after the abort, and no read of
    a slot that CI has passed. The abort rarely meets the scan itself that
    early, so more rounds write it 0 to 24 cycles after the first scan read
    is offered."""

    read_latency = (10, 60)
    poll_after = 120

    async def scenario(self):
        await self.begin()
        rng = self.env.rng
        for gap in range(0, 61, 1 if FULL_SWEEP else 5):
            await self.round(gap, rng.randint(16, 48), False)
        for gap in range(0, 25, 1 if FULL_SWEEP else 3):
            await self.round(gap, rng.randint(16, 48), True)
        self.report()
        await self.renew(RING_HP)
        self.stage(RING_HP, 2, "after the scans")
        await self.fw.publish(RING_HP)
        await self.env.finish()

    def first_scan(self, mark):
        for read in self.check.ring_reads(RING_HP, mark, descriptors=False):
            if not read.descriptor:
                return read.offered
        return None

    async def round(self, gap, size, after_scan):
        fw, check, jobs = self.fw, self.check, self.jobs
        what = (f"occasion of {size}, abort {gap} cycles after the "
                f"{'first scan read' if after_scan else 'start read'}")
        check.label = what
        await self.renew(RING_HP)
        base = jobs.dci(64, 216, rntis=[0x1111], es_n0_db=1.0, label=f"{what}: start")
        share_buffer(fw, [base])
        occasion = as_occasion([base] + [member(jobs, base, [0x100 + n]) for n in range(size - 1)])
        for job in occasion:
            fw.stage(RING_HP, job)
        mark = check.mark()
        values = []
        async with self.pins as pins:
            await pins.publish(RING_HP)
            fw.allow_abort(RING_HP)
            start = None
            published = check.cycle
            while start is None:
                await pins.idle()
                start = self.first_scan(mark) if after_scan else check.offer_edge(RING_HP, 0, mark)
                if check.cycle - published > 2000:
                    raise AssertionError(f"{what}: no read to place the abort after")
            abort_setup = start + gap + 1
            while pins.next_setup + 1 < abort_setup:
                values.append(await pins.read(D.REG_HP_CI))
            await pins.write(D.REG_CTRL, ABORT_BIT[RING_HP], strb=STROBE_ABORTS, mirror=False,
                             error=0, setup_edge=abort_setup)
            abort_edge = pins.last_edge
            before = list(values)
            for _ in range(self.poll_after // 2):
                values.append(await pins.read(D.REG_HP_CI))
        cause, edge = check.last_stop(RING_HP)
        if cause != "abort" or edge != abort_edge:
            raise AssertionError(f"{what}: stop seen as {cause} at edge {edge}")

        _, unfetched = await fw.abort_wait(RING_HP)
        fw.resync_after_abort(RING_HP, unfetched)
        await fw.wait_records(40_000)
        self.all_done(mark, what)
        reads = check.ring_reads(RING_HP, mark)
        self.check_fetches(RING_HP, reads, occasion, what)
        if len(reads) != size - unfetched:
            raise AssertionError(f"{what}: {len(reads)} descriptor reads, CI moved over "
                                 f"{size - unfetched}")
        scans = check.ring_reads(RING_HP, mark, descriptors=False)
        scans = [read for read in scans if not read.descriptor]
        self.stop_figures("HP scan" if after_scan else "HP start", scans + reads, edge)
        if len(scans) >= size:
            self.logger.info(f"{what}: the scan had read the whole occasion before the abort")
        elif any(before):
            raise AssertionError(f"{what}: HP_CI read {before} before the abort, while the start "
                                 f"at slot 0 waited for a scan that had read {len(scans)} of "
                                 f"{size}")
        self.logger.info(f"{what}: read offered at edge {start}, abort at edge {edge}, "
                         f"{len(reads)} fetched, {len(scans)} scan reads, HP_CI read "
                         f"{len(before)} times before the abort, {max(values, default=0)} at "
                         "most")


# ===========================================================================
# Completion write error
# ===========================================================================
class WriteErrorHalts(RingStopTest):
    """Fourteen high-priority and seven normal descriptors of TYPE 0xF made
    visible at once, the first record's body write answered with SLVERR,
    ARREADY low 80 % of the time. No descriptor read is offered after a
    STATUS read has returned HALTED (nor HALT_SLACK cycles after the error
    response), FATAL and HALTED are set, and no record is written."""

    rounds = 12 if FULL_SWEEP else 4

    async def scenario(self):
        fatal = IRQ_FATAL | IRQ_RECORD
        await self.begin(irq_enable=fatal)
        for number in range(self.rounds):
            if number:
                await self.fw.setup(hp_size=self.hp_size, np_size=self.np_size, cq_size=64,
                                    irq_enable=fatal)
            await self.round(number)
        distances = self.figures["halt"]
        self.logger.info("HALT rounds (error response to HALTED read, last read offered after "
                         f"the error response, after HALTED): {distances}")
        await self.run_again()

    async def round(self, number):
        fw, env, check = self.fw, self.env, self.check
        what = f"write error round {number}"
        check.label = what
        first = fw.layout.cq_base
        entry = env.memory.errors.add(first, REC_BYTES, SLVERR, reads=False, writes=True)
        env.scoreboard.write_error_expected = True
        self.ar_pauses(0.8)
        mark = check.mark()
        order = (RING_HP, RING_NP) if number % 2 == 0 else (RING_NP, RING_HP)
        for ring in order:
            self.stage(ring, 14 if ring == RING_HP else 7, what)
        for ring in order:
            await fw.publish(ring)

        start = env.monitor.cycle
        status = 0
        while not status & HALTED:
            if env.monitor.cycle - start > 20_000:
                raise AssertionError(f"{what}: STATUS.HALTED never read")
            status = await self.read_status()
        await env.cycles(NEVER_DRAIN_CYCLES)
        self.all_done(mark, what)
        status = await self.read_status()
        if status & (HALTED | FATAL) != HALTED | FATAL:
            raise AssertionError(f"{what}: STATUS {status:#x} after a record write error")
        seen = fw.irq_status_seen | await fw.read_reg(D.REG_IRQ_STATUS)
        if not seen & IRQ_FATAL:
            raise AssertionError(f"{what}: IRQ_STATUS.FATAL never set")
        if env.scoreboard.completed:
            raise AssertionError(f"{what}: {env.scoreboard.completed} records written")
        if check.error_edge is None or check.halted_edge is None:
            raise AssertionError(f"{what}: error response edge {check.error_edge}, HALTED read "
                                 f"edge {check.halted_edge}")
        reads = [read for read in check.reads[mark:] if read.descriptor]
        last = max(read.offered for read in reads)
        self.figures["halt"].append((check.halted_edge - check.error_edge,
                                     last - check.error_edge, last - check.halted_edge))
        self.logger.info(f"{what}: {len(reads)} descriptor reads, error response at edge "
                         f"{check.error_edge}, HALTED read at edge {check.halted_edge}, last "
                         f"read offered at edge {last}")
        self.ar_pauses(0.0)
        await self.halt_and_reset()
        env.memory.errors.remove(entry)


# ===========================================================================
# Abort after a completion write error
# ===========================================================================
class AbortAfterFatal(RingStopTest):
    """A record write answered with SLVERR sets FATAL and HALTED, then the
    idle ring is aborted: it stays aborting, and neither STATUS nor
    IRQ_STATUS shows it drained. The other ring, whose record failed, is
    then given descriptors that are never read and aborted too, with the
    same outcome. The error comes from a UCI job on the normal ring."""

    failing = RING_NP
    watched = IRQ_FATAL | IRQ_RECORD | IRQ_DRAINED_BIT[RING_HP] | IRQ_DRAINED_BIT[RING_NP]

    async def scenario(self):
        fw, env = self.fw, self.env
        fw.model.units.add("uci")
        self.outputs = UciOutputs(env)
        await self.begin(irq_enable=self.watched)
        entry = env.memory.errors.add(fw.layout.cq_base, REC_BYTES, SLVERR, reads=False,
                                      writes=True)
        env.scoreboard.write_error_expected = True
        await self.fail_record()

        start = env.monitor.cycle
        status = 0
        while not status & HALTED:
            if env.monitor.cycle - start > 20_000:
                raise AssertionError("STATUS.HALTED never read")
            status = await self.read_status()
        fw.mode = "off"
        await env.cycles(16)
        causes = await fw.read_reg(D.REG_IRQ_STATUS)
        seen = causes | fw.irq_status_seen
        if seen & (IRQ_FATAL | IRQ_RECORD) != IRQ_FATAL:
            raise AssertionError(f"IRQ_STATUS {seen:#x} after the record write error")
        await fw.write_reg(D.REG_IRQ_STATUS, causes)
        self.aborted = []

        idle = OTHER[self.failing]
        await self.abort_never_drains(idle, f"idle {RING_NAMES[idle]} ring")
        self.stage(self.failing, 3, "queued after the error")
        await fw.publish(self.failing)
        await self.abort_never_drains(self.failing,
                                      f"{RING_NAMES[self.failing]} ring with work queued")
        self.all_done(0, "after the aborts")
        await self.halt_and_reset()
        env.memory.errors.remove(entry)
        await self.run_again()

    async def fail_record(self):
        job = self.jobs.uci(40, 200, 8)
        await self.fw.wait_space(RING_NP, 1)
        self.fw.stage(RING_NP, job)
        self.outputs.expect(job)
        await self.fw.publish(RING_NP)

    async def abort_never_drains(self, ring, what):
        fw, env = self.fw, self.env
        self.check.label = what
        rises = env.monitor.irq_rises
        await fw.write_reg(D.REG_CTRL, ABORT_BIT[ring], strb=STROBE_ABORTS, mirror=False, error=0)
        self.aborted.append(ring)
        start = env.monitor.cycle
        wanted = HALTED | FATAL | BUSY_BIT[self.failing]
        drained = 0
        for aborted in self.aborted:
            wanted |= ABORTING_BIT[aborted]
            drained |= DRAINED_BIT[aborted]
        while env.monitor.cycle - start < NEVER_DRAIN_CYCLES:
            status = await self.read_status()
            causes = await fw.read_reg(D.REG_IRQ_STATUS)
            if status & wanted != wanted or status & drained:
                raise AssertionError(f"{what}: STATUS {status:#x} "
                                     f"{env.monitor.cycle - start} cycles after the abort, "
                                     f"{wanted:#x} set and {drained:#x} clear expected")
            if causes:
                raise AssertionError(f"{what}: IRQ_STATUS {causes:#x} "
                                     f"{env.monitor.cycle - start} cycles after the abort, no "
                                     "cause expected")
            await env.cycles(40)
        if env.monitor.irq_rises != rises:
            raise AssertionError(f"{what}: irq rose {env.monitor.irq_rises - rises} times after "
                                 "the abort")
        self.logger.info(f"{what}: aborting and not drained {NEVER_DRAIN_CYCLES} cycles after "
                         "the abort")


class AbortAfterFatalHigh(AbortAfterFatal):
    """The same with the failing record from a rejected descriptor on the
    high-priority ring, so that the idle ring aborted first is the normal
    ring."""

    failing = RING_HP

    async def fail_record(self):
        self.stage(RING_HP, 1, "failing record")
        await self.fw.publish(RING_HP)


@cocotb.test()
async def abort_after_post_hp(dut):
    await run(AbortAfterPost)


@cocotb.test()
async def abort_after_post_np(dut):
    await run(AbortAfterPostNormal)


@cocotb.test()
async def disable_and_setup_hp(dut):
    await run(DisableAndSetup)


@cocotb.test()
async def disable_and_setup_np(dut):
    await run(DisableAndSetupNormal)


@cocotb.test()
async def abort_during_scan(dut):
    await run(AbortDuringScan)


@cocotb.test()
async def write_error_halts(dut):
    await run(WriteErrorHalts)


@cocotb.test()
async def abort_after_fatal_np(dut):
    await run(AbortAfterFatal)


@cocotb.test()
async def abort_after_fatal_hp(dut):
    await run(AbortAfterFatalHigh)
