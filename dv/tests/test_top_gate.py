# ---------------------------------------------------------------------------
# test_top_gate.py : known outputs after reset from x, then decoding
# ---------------------------------------------------------------------------
import time

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from tb.env import TopTest, run
from tmg_model.layout import RING_HP, RING_NP

CONTROL_PORTS = (
    "s_apb_pready", "s_apb_pslverr",
    "m_axi_awid", "m_axi_awaddr", "m_axi_awlen", "m_axi_awsize", "m_axi_awburst",
    "m_axi_awlock", "m_axi_awcache", "m_axi_awprot", "m_axi_awqos", "m_axi_awvalid",
    "m_axi_wstrb", "m_axi_wlast", "m_axi_wvalid",
    "m_axi_bready",
    "m_axi_arid", "m_axi_araddr", "m_axi_arlen", "m_axi_arsize", "m_axi_arburst",
    "m_axi_arlock", "m_axi_arcache", "m_axi_arprot", "m_axi_arqos", "m_axi_arvalid",
    "m_axi_rready",
    "irq",
)
# PRDATA and WDATA are only read in an access phase or with WVALID, where the
# port monitor requires them known, so here they are only logged.
DATA_PORTS = ("s_apb_prdata", "m_axi_wdata")
IDLE_CYCLES = 16
PROGRESS_CYCLES = 250


def unknown_ports(dut, names):
    """Ports of `names` holding an x or z bit, with their values."""
    unknown = []
    for name in names:
        value = getattr(dut, name).value
        if not value.is_resolvable:
            unknown.append(f"{name} = {value}")
    return unknown


async def log_progress(dut, log):
    """Logs the cycles run and the wall time, as netlist runs are slow."""
    start = time.monotonic()
    cycles = 0
    while True:
        await RisingEdge(dut.clk)
        cycles += 1
        if cycles % PROGRESS_CYCLES == 0:
            log(f"{cycles} cycles in {time.monotonic() - start:.0f} s")


# ===========================================================================
# Reset from x
# ===========================================================================
class KnownAfterReset(TopTest):
    """The block starts from x and leaves reset with every control output at
    0 or 1, which stays so while it idles."""

    max_cycles = 1_000
    internal_probes = False

    async def scenario(self):
        dut = self.env.dut

        # the cycle in which rst_n rises
        await ReadOnly()
        unknown = unknown_ports(dut, CONTROL_PORTS)
        if unknown:
            raise AssertionError(f"{len(unknown)} control outputs unknown as rst_n rises: "
                                 + "; ".join(unknown))
        for item in unknown_ports(dut, DATA_PORTS):
            self.logger.info(f"data output unknown as rst_n rises: {item}")

        for cycle in range(1, IDLE_CYCLES + 1):
            await FallingEdge(dut.clk)
            await ReadOnly()
            unknown = unknown_ports(dut, CONTROL_PORTS)
            if unknown:
                raise AssertionError(f"{len(unknown)} control outputs unknown {cycle} cycles "
                                     "after reset: " + "; ".join(unknown))
        self.logger.info(f"{len(CONTROL_PORTS)} control outputs known from the release of "
                         f"reset for {IDLE_CYCLES} cycles")
        await FallingEdge(dut.clk)


# ===========================================================================
# Short decode
# ===========================================================================
class ShortDecode(TopTest):
    """Two noise-free DCIs and a PBCH, with the checks of every top-level
    test. Run after the reset test, it starts with every register that has no
    reset still at x."""

    max_cycles = 40_000
    internal_probes = False

    async def scenario(self):
        fw, jobs = self.fw, self.jobs
        cocotb.start_soon(log_progress(self.env.dut, self.logger.info))
        await fw.setup(hp_size=8, np_size=4, cq_size=8)
        await fw.submit(RING_HP, [jobs.dci(64, 216, rntis=[0x1111, 0x2222], tx_rnti=0x2222),
                                  jobs.dci(36, 108)])
        await fw.submit(RING_NP, [jobs.pbch()])
        await self.env.finish()


async def hold_clock_low(dut):
    """Drives the clock low before a test starts it, so its first rising edge
    goes from 0 to 1. The cell models' flip-flops do not load on an edge from
    x, which only the start of a simulation has."""
    dut.clk.value = 0
    await Timer(1, unit="ns")


@cocotb.test()
async def known_after_reset(dut):
    await hold_clock_low(dut)
    await run(KnownAfterReset)


@cocotb.test()
async def short_decode(dut):
    await hold_clock_low(dut)
    await run(ShortDecode)
