# ---------------------------------------------------------------------------
# axi_memory.py : AXI4 slave memory with latency, pauses and errors
# ---------------------------------------------------------------------------

import collections
import random

import cocotb
from cocotb.triggers import Event, RisingEdge
from cocotbext.axi import AxiBus
from cocotbext.axi.sparse_memory import SparseMemory
from cocotbext.axi.axi_slave import AxiSlaveRead, AxiSlaveWrite
from cocotbext.axi.constants import AxiResp

BEAT_BYTES = 16
ADDRESS_SPACE = 1 << 40


# ===========================================================================
# Error ranges
# ===========================================================================
class ErrorMap:
    """Address ranges that answer an error response, per direction.

    A counted read range lets `skip` read bursts that touch it pass, then
    answers the next `count` bursts that touch it with its error.
    """

    def __init__(self):
        self.ranges = []
        self.counted = []

    def add_counted(self, start, length, response, skip=0, count=1):
        entry = [start, start + length, int(response), skip, count]
        self.counted.append(entry)
        return entry

    def remove_counted(self, entry):
        self.counted.remove(entry)

    def begin_read(self, address, beats):
        """Counted ranges that fail this read burst; updates their counts."""
        stop = address + BEAT_BYTES * beats
        active = []
        for entry in self.counted:
            start, end, response, skip, count = entry
            if count <= 0 or not (start < stop and address < end):
                continue
            if skip:
                entry[3] -= 1
                continue
            entry[4] -= 1
            active.append(entry)
        return active

    def add(self, start, length, response, reads=True, writes=True):
        entry = (start, start + length, int(response), reads, writes)
        self.ranges.append(entry)
        return entry

    def remove(self, entry):
        self.ranges.remove(entry)

    def clear(self):
        self.ranges.clear()
        self.counted.clear()

    def lookup(self, address, length, write, active=()):
        for start, stop, response, reads, writes in self.ranges:
            if (writes if write else reads) and start < address + length and address < stop:
                return response
        for start, stop, response, _, _ in active:
            if start < address + length and address < stop:
                return response
        return int(AxiResp.OKAY)


# ===========================================================================
# Pause control
# ===========================================================================
class PauseControl:
    """Pause generator of one channel: random with a rate, or forced.

    A forced pause can be opened for a number of cycles, which lets a test
    pass exactly one beat.
    """

    def __init__(self, rng, rate=0.0):
        self.rng = rng
        self.rate = rate
        self.forced = None
        self.open_cycles = 0

    def __iter__(self):
        return self

    def __next__(self):
        if self.forced is not None:
            if self.open_cycles:
                self.open_cycles -= 1
                return False
            return self.forced
        return self.rate > 0 and self.rng.random() < self.rate

    def force(self, paused):
        self.forced = paused
        self.open_cycles = 0

    def release(self):
        self.forced = None
        self.open_cycles = 0

    def open_for(self, cycles):
        self.open_cycles = cycles


# ===========================================================================
# Read side
# ===========================================================================
class MemoryRead(AxiSlaveRead):

    def __init__(self, bus, clock, target, owner):
        self.owner = owner
        self._pending = collections.deque()
        self._pending_event = Event()
        self._respond_cr = None
        super().__init__(bus, clock, None, target)
        self.ar_channel.queue_occupancy_limit = 16
        self.log.setLevel("WARNING")
        self.ar_channel.log.setLevel("WARNING")
        self.r_channel.log.setLevel("WARNING")

    def _handle_reset(self, state):
        if getattr(self, "_respond_cr", None) is not None and state:
            self._respond_cr.cancel()
            self._respond_cr = None
        if state:
            self._pending.clear()
        super()._handle_reset(state)
        if not state and self._respond_cr is None:
            self._respond_cr = cocotb.start_soon(self._respond())

    async def _process_read(self):
        # accept ARs at once, stamped with their due cycle
        while True:
            ar = await self.ar_channel.recv()
            due = self.owner.cycle + self.owner.draw_read_latency()
            if self._pending:
                due = max(due, self._pending[-1][1])
            self._pending.append((ar, due))
            self._pending_event.set()

    async def _respond(self):
        clock_edge = RisingEdge(self.clock)
        while True:
            while not self._pending:
                self._pending_event.clear()
                await self._pending_event.wait()
            ar, due = self._pending[0]
            while self.owner.cycle < due:
                await clock_edge
            self._pending.popleft()

            address = int(ar.araddr) - int(ar.araddr) % BEAT_BYTES
            beats = int(ar.arlen) + 1
            active = self.owner.errors.begin_read(address, beats)
            for beat in range(beats):
                r = self.r_channel._transaction_obj()
                r.rid = int(ar.arid)
                r.rlast = int(beat == beats - 1)
                response = self.owner.errors.lookup(address, BEAT_BYTES, write=False,
                                                    active=active)
                r.rresp = response
                if response:
                    data = self.owner.garbage(BEAT_BYTES)
                else:
                    data = self.target.read(address % ADDRESS_SPACE, BEAT_BYTES)
                r.rdata = int.from_bytes(data, "little")
                await self.r_channel.send(r)
                address += BEAT_BYTES


# ===========================================================================
# Write side
# ===========================================================================
class MemoryWrite(AxiSlaveWrite):

    def __init__(self, bus, clock, target, owner):
        self.owner = owner
        super().__init__(bus, clock, None, target)
        self.log.setLevel("WARNING")
        for channel in (self.aw_channel, self.w_channel, self.b_channel):
            channel.log.setLevel("WARNING")

    async def _process_write(self):
        clock_edge = RisingEdge(self.clock)
        while True:
            aw = await self.aw_channel.recv()
            address = int(aw.awaddr) - int(aw.awaddr) % BEAT_BYTES
            beats = int(aw.awlen) + 1
            response = int(AxiResp.OKAY)
            for _ in range(beats):
                w = await self.w_channel.recv()
                beat_response = self.owner.errors.lookup(address, BEAT_BYTES, write=True)
                if beat_response:
                    response = response or beat_response
                else:
                    data = int(w.wdata).to_bytes(BEAT_BYTES, "little")
                    strobes = int(w.wstrb)
                    for lane in range(BEAT_BYTES):
                        if strobes >> lane & 1:
                            self.target.write((address + lane) % ADDRESS_SPACE, data[lane:lane + 1])
                address += BEAT_BYTES

            for _ in range(self.owner.draw_write_latency()):
                await clock_edge
            b = self.b_channel._transaction_obj()
            b.bid = int(aw.awid)
            b.bresp = response
            await self.b_channel.send(b)


# ===========================================================================
# Memory
# ===========================================================================
class AxiMemory:
    """Sparse memory on the m_axi port.

    The slave takes rst_n as the block does, sampled on the clock, and drops
    every request and beat in flight, so no response from before a reset
    arrives after it. The contents survive a reset.
    """

    def __init__(self, dut, rng=None, read_latency=(1, 4), write_latency=(0, 2)):
        self.dut = dut
        self.clock = dut.clk
        self.rng = rng or random.Random(1)
        self.read_latency = read_latency
        self.write_latency = write_latency
        self.cycle = 0
        self.in_reset = True
        self.mem = SparseMemory(ADDRESS_SPACE)
        self.errors = ErrorMap()

        bus = AxiBus.from_prefix(dut, "m_axi")
        self.write_if = MemoryWrite(bus.write, self.clock, self.mem, self)
        self.read_if = MemoryRead(bus.read, self.clock, self.mem, self)
        self.channels = {
            "aw": self.write_if.aw_channel,
            "w": self.write_if.w_channel,
            "b": self.write_if.b_channel,
            "ar": self.read_if.ar_channel,
            "r": self.read_if.r_channel,
        }
        self.pauses = {name: PauseControl(self.rng) for name in self.channels}
        for name, channel in self.channels.items():
            channel.set_pause_generator(self.pauses[name])
        self._set_reset(True)
        self._follower = cocotb.start_soon(self._follow_reset())

    # -------------------------------------------------------------------------
    # Reset and timing
    # -------------------------------------------------------------------------
    def _set_reset(self, state):
        self.in_reset = state
        for part in (self.write_if, self.read_if, *self.channels.values()):
            part.assert_reset(state)

    async def _follow_reset(self):
        clock_edge = RisingEdge(self.clock)
        while True:
            await clock_edge
            self.cycle += 1
            value = self.dut.rst_n.value
            low = not value.is_resolvable or int(value) == 0
            if low != self.in_reset:
                self._set_reset(low)

    def draw_read_latency(self):
        return self.rng.randint(*self.read_latency)

    def draw_write_latency(self):
        return self.rng.randint(*self.write_latency)

    def garbage(self, length):
        return bytes(self.rng.getrandbits(8) for _ in range(length))

    # -------------------------------------------------------------------------
    # Traffic shape
    # -------------------------------------------------------------------------
    def set_backpressure(self, rate, read_latency=None, write_latency=None):
        for control in self.pauses.values():
            control.rate = rate
        if read_latency is not None:
            self.read_latency = read_latency
        if write_latency is not None:
            self.write_latency = write_latency

    # -------------------------------------------------------------------------
    # Contents
    # -------------------------------------------------------------------------
    def write(self, address, data):
        self.mem.write(address, bytes(data))

    def read(self, address, length):
        return self.mem.read(address, length)
