# ---------------------------------------------------------------------------
# port_monitor.py : cycle monitor of the AXI, APB and interrupt ports
# ---------------------------------------------------------------------------

import collections
from dataclasses import dataclass, field

from cocotb.triggers import Event, RisingEdge

from .defs import D

BEAT_BYTES = 16
PAGE_BYTES = 4096


class PortError(AssertionError):
    pass


@dataclass
class ReadBurst:
    address: int
    beats: int
    ar_cycle: int
    received: int = 0
    responses: list = field(default_factory=list)


@dataclass
class WriteBurst:
    address: int
    beats: int
    aw_cycle: int
    data: list = field(default_factory=list)      # (bytes, strobes) per beat
    w_cycles: list = field(default_factory=list)
    b_cycle: int = -1
    response: int = 0


def _bit(signal):
    value = signal.value
    if not value.is_resolvable:
        return None
    return int(value)


class PortMonitor:
    """Watches the ports; subscribers get complete write bursts and events."""

    OUTPUTS_LOW_IN_RESET = ("m_axi_awvalid", "m_axi_wvalid", "m_axi_arvalid",
                            "m_axi_bready", "m_axi_rready", "s_apb_pready", "irq")

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.reset_seen = False
        self.was_reset = True
        self.reads = collections.deque()
        self.writes = collections.deque()
        self.write_data = collections.deque()
        self.write_sent = collections.deque()
        self.burst_listeners = []
        self.beat_listeners = []
        self.aw_listeners = []
        self.ar_listeners = []
        self.read_done_listeners = []
        self.reset_listeners = []
        self.irq = 0
        self.irq_event = Event()
        self.irq_rises = 0
        self.max_reads = 0
        self.read_beats = 0
        self.reset_cycles = 0
        self.apb_access = None
        # Outputs checked in the cycle before the edge that ends a reset. PREADY
        # is left to the reset test, which sees it rise with rst_n in that cycle.
        self.check_release = tuple(name for name in self.OUTPUTS_LOW_IN_RESET
                                   if name != "s_apb_pready")

    # -------------------------------------------------------------------------
    # State seen by tests
    # -------------------------------------------------------------------------
    @property
    def reads_outstanding(self):
        return len(self.reads)

    @property
    def writes_outstanding(self):
        return len(self.writes) + len(self.write_sent)

    def write_beats_pending(self):
        """Beats sent of the oldest write burst whose data is not complete."""
        if not self.writes:
            return None
        burst = self.writes[0]
        return len(burst.data), burst.beats

    # -------------------------------------------------------------------------
    # Sampling loop
    # -------------------------------------------------------------------------
    async def run(self):
        dut = self.dut
        clock_edge = RisingEdge(dut.clk)
        while True:
            await clock_edge
            self.cycle += 1
            rst_n = _bit(dut.rst_n)
            in_reset = rst_n != 1

            if in_reset:
                # Reset is synchronous and the outputs are registered, so the values
                # sampled here are low from the second edge that samples rst_n low,
                # after the first has reset the block.
                if self.reset_seen and self.was_reset:
                    self._check_reset_outputs("with rst_n low")
                if not self.was_reset:
                    for listener in self.reset_listeners:
                        listener(self.cycle)
                self.reset_seen = True
                self.reset_cycles += 1
                self._drop_traffic()
                self.was_reset = True
                self.irq = 0
                continue
            if not self.reset_seen:
                continue
            if self.was_reset and self.check_release:
                # the cycle before the first edge that samples rst_n high
                self._check_reset_outputs("in the last cycle of reset", self.check_release)
            self.was_reset = False
            self._sample_apb()
            self._sample_reads()
            self._sample_writes()
            self._sample_irq()

    def _check_reset_outputs(self, when, names=OUTPUTS_LOW_IN_RESET):
        for name in names:
            if _bit(getattr(self.dut, name)) != 0:
                raise PortError(f"cycle {self.cycle}: {name} is {getattr(self.dut, name).value} "
                                f"{when}")

    def _drop_traffic(self):
        self.reads.clear()
        self.writes.clear()
        self.write_data.clear()
        self.write_sent.clear()
        self.apb_access = None

    # -------------------------------------------------------------------------
    # APB
    # -------------------------------------------------------------------------
    def _sample_apb(self):
        dut = self.dut
        psel = _bit(dut.s_apb_psel)
        penable = _bit(dut.s_apb_penable)
        if not psel:
            self.apb_access = None
            return
        if not penable:
            self.apb_access = self.cycle
            return
        pready = _bit(dut.s_apb_pready)
        if pready != 1:
            raise PortError(f"cycle {self.cycle}: PREADY {dut.s_apb_pready.value} in an access "
                            "phase (the slave has no wait states)")
        if _bit(dut.s_apb_pslverr) is None:
            raise PortError(f"cycle {self.cycle}: PSLVERR is {dut.s_apb_pslverr.value}")
        if not _bit(dut.s_apb_pwrite) and not dut.s_apb_prdata.value.is_resolvable:
            raise PortError(f"cycle {self.cycle}: PRDATA is {dut.s_apb_prdata.value}")

    # -------------------------------------------------------------------------
    # Reads
    # -------------------------------------------------------------------------
    def _sample_reads(self):
        dut = self.dut
        arvalid = _bit(dut.m_axi_arvalid)
        rready = _bit(dut.m_axi_rready)
        rvalid = _bit(dut.m_axi_rvalid)
        if arvalid is None or rready is None:
            raise PortError(f"cycle {self.cycle}: ARVALID or RREADY unknown")

        if self.reads and rready != 1:
            raise PortError(f"cycle {self.cycle}: RREADY low with {len(self.reads)} reads "
                            "outstanding")

        if rvalid and rready:
            if not self.reads:
                raise PortError(f"cycle {self.cycle}: read beat with no read outstanding")
            burst = self.reads[0]
            burst.received += 1
            burst.responses.append(int(dut.m_axi_rresp.value))
            self.read_beats += 1
            if burst.received == burst.beats:
                self.reads.popleft()
                for listener in self.read_done_listeners:
                    listener(burst, self.cycle)

        if arvalid and _bit(dut.m_axi_arready):
            address = int(dut.m_axi_araddr.value)
            length = int(dut.m_axi_arlen.value)
            self._check_burst("AR", address, length, dut.m_axi_arid, dut.m_axi_arsize,
                              dut.m_axi_arburst, dut.m_axi_arlock, dut.m_axi_arcache,
                              dut.m_axi_arprot, dut.m_axi_arqos)
            self.reads.append(ReadBurst(address, length + 1, self.cycle))
            for listener in self.ar_listeners:
                listener(address, length + 1, self.cycle)
            if len(self.reads) > D.AXI_READS_IN_FLIGHT:
                raise PortError(f"cycle {self.cycle}: {len(self.reads)} reads in flight")
            self.max_reads = max(self.max_reads, len(self.reads))

    def _check_burst(self, channel, address, length, *fields):
        ident, size, burst, lock, cache, prot, qos = (int(f.value) for f in fields)
        expected = {"ID": (ident, 0), "SIZE": (size, 4), "BURST": (burst, 1), "LOCK": (lock, 0),
                    "CACHE": (cache, 0b0011), "PROT": (prot, 0), "QOS": (qos, 0)}
        for name, (seen, wanted) in expected.items():
            if seen != wanted:
                raise PortError(f"cycle {self.cycle}: {channel}{name} {seen}, expected {wanted}")
        if length > D.AXI_MAX_BEATS - 1:
            raise PortError(f"cycle {self.cycle}: {channel}LEN {length}")
        if address % BEAT_BYTES:
            raise PortError(f"cycle {self.cycle}: {channel}ADDR {address:#x} not 16-byte aligned")
        if address % PAGE_BYTES + (length + 1) * BEAT_BYTES > PAGE_BYTES:
            raise PortError(f"cycle {self.cycle}: {channel} burst at {address:#x} of "
                            f"{length + 1} beats crosses 4 KB")

    # -------------------------------------------------------------------------
    # Writes
    # -------------------------------------------------------------------------
    def _sample_writes(self):
        dut = self.dut
        awvalid = _bit(dut.m_axi_awvalid)
        wvalid = _bit(dut.m_axi_wvalid)
        bready = _bit(dut.m_axi_bready)
        if awvalid is None or wvalid is None or bready is None:
            raise PortError(f"cycle {self.cycle}: AWVALID, WVALID or BREADY unknown")

        if (self.writes or self.write_sent) and bready != 1:
            raise PortError(f"cycle {self.cycle}: BREADY low with a write outstanding")

        if _bit(dut.m_axi_bvalid) and bready:
            if not self.write_sent:
                raise PortError(f"cycle {self.cycle}: write response with no complete burst")
            burst = self.write_sent.popleft()
            burst.b_cycle = self.cycle
            burst.response = int(dut.m_axi_bresp.value)
            for listener in self.burst_listeners:
                listener(burst)

        if awvalid and _bit(dut.m_axi_awready):
            address = int(dut.m_axi_awaddr.value)
            length = int(dut.m_axi_awlen.value)
            self._check_burst("AW", address, length, dut.m_axi_awid, dut.m_axi_awsize,
                              dut.m_axi_awburst, dut.m_axi_awlock, dut.m_axi_awcache,
                              dut.m_axi_awprot, dut.m_axi_awqos)
            burst = WriteBurst(address, length + 1, self.cycle)
            self.writes.append(burst)
            for listener in self.aw_listeners:
                listener(burst)

        if wvalid and _bit(dut.m_axi_wready):
            if not dut.m_axi_wdata.value.is_resolvable or not dut.m_axi_wstrb.value.is_resolvable:
                raise PortError(f"cycle {self.cycle}: write beat with unknown data or strobes")
            data = int(dut.m_axi_wdata.value).to_bytes(BEAT_BYTES, "little")
            self.write_data.append((data, int(dut.m_axi_wstrb.value), _bit(dut.m_axi_wlast),
                                    self.cycle))
        self._pair_write_data()

    def _pair_write_data(self):
        while self.writes and self.write_data:
            burst = self.writes[0]
            data, strobes, last, cycle = self.write_data.popleft()
            beat = len(burst.data)
            burst.data.append((data, strobes))
            burst.w_cycles.append(cycle)
            address = burst.address + BEAT_BYTES * beat
            for listener in self.beat_listeners:
                listener(burst, address, data, strobes, cycle)
            if bool(last) != (beat == burst.beats - 1):
                raise PortError(f"cycle {cycle}: WLAST {last} on beat {beat} of "
                                f"{burst.beats}")
            if len(burst.data) == burst.beats:
                self.write_sent.append(self.writes.popleft())

    # -------------------------------------------------------------------------
    # Interrupt
    # -------------------------------------------------------------------------
    def _sample_irq(self):
        value = _bit(self.dut.irq)
        if value is None:
            raise PortError(f"cycle {self.cycle}: irq is {self.dut.irq.value}")
        if value and not self.irq:
            self.irq_rises += 1
            self.irq_event.set()
        self.irq = value
