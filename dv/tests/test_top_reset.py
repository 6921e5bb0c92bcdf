# ---------------------------------------------------------------------------
# test_top_reset.py : reset in mid-traffic, first access after it
# ---------------------------------------------------------------------------
import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from tb import error_regs
from tb.defs import D
from tb.env import RESET_CYCLES, TopTest, run
from tmg_model.block import UNIT_REGS
from tmg_model.layout import RING_HP, RING_NP

# registers whose reset value is fixed, with the ring registers
RESET_CHECKED = [D.REG_ID, D.REG_CTRL, D.REG_STATUS, D.REG_IRQ_STATUS, D.REG_IRQ_ENABLE,
                 D.REG_SCL_EN,
                 D.REG_HP_BASE_LO, D.REG_HP_BASE_HI, D.REG_HP_SIZE, D.REG_HP_PI, D.REG_HP_CI,
                 D.REG_NP_BASE_LO, D.REG_NP_BASE_HI, D.REG_NP_SIZE, D.REG_NP_PI, D.REG_NP_CI,
                 D.REG_CQ_BASE_LO, D.REG_CQ_BASE_HI, D.REG_CQ_SIZE, D.REG_CQ_PI, D.REG_CQ_CI,
                 D.REG_ECC_CORR, D.REG_ECC_UNCORR, D.REG_ECC_FIRST, D.REG_INTERNAL_ERR,
                 D.REG_WDOG_EXP, *sorted(UNIT_REGS)]


class ResetMidTraffic(TopTest):
    """Reset with LLR reads outstanding and a record write burst half sent,
    an APB read whose setup phase is the first cycle with rst_n high, then a
    complete job on freshly programmed rings (design review R7)."""

    max_cycles = 150_000
    read_latency = (6, 20)

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        monitor = env.monitor
        error_regs.install(fw)
        wdata = env.memory.pauses["w"]
        wdata.force(True)
        await fw.setup(hp_size=16, np_size=8, cq_size=16)
        await fw.submit(RING_HP, [jobs.dci(64, 216, label="short DCI")]
                        + [jobs.dci(164, 8192, log2n=9, label="long DCI") for _ in range(3)])
        await fw.submit(RING_NP, [jobs.pbch(E=8192, log2n=9, label="long PBCH")])

        # a record burst waiting on WREADY while reads are in flight
        start = monitor.cycle
        while not (monitor.writes and int(env.dut.m_axi_wvalid.value)
                   and monitor.reads_outstanding):
            if monitor.cycle - start > 60_000:
                raise AssertionError("no record write met outstanding reads")
            await RisingEdge(env.dut.clk)
        beats = monitor.writes[0].beats
        if beats < 2:
            raise AssertionError(f"record write of {beats} beat")
        wdata.open_for(1)
        for _ in range(4):
            await RisingEdge(env.dut.clk)
        sent, beats = monitor.write_beats_pending()
        if sent != 1 or not monitor.reads_outstanding:
            raise AssertionError(f"{sent} of {beats} beats sent, {monitor.reads_outstanding} reads "
                                 "outstanding before the reset")
        env.coverage.sample_reset(monitor.reads_outstanding, True)
        self.logger.info(f"reset with {monitor.reads_outstanding} reads outstanding and beat 1 "
                         f"of {beats} sent")

        # reset, with an access in the first cycle after it
        await fw.write_reg(D.REG_SCL_EN, 0x2)
        fw.mode = "off"
        await FallingEdge(env.dut.clk)
        env.dut.rst_n.value = 0
        identity = await fw.apb.read_on_release(D.REG_ID, RESET_CYCLES)
        if identity != D.ID_VALUE:
            raise AssertionError(f"ID {identity:#x} in the first access after reset")
        wdata.release()

        env.scoreboard.clear_expectations()
        env.scoreboard.reset_state()
        fw.model.reset()
        for address in RESET_CHECKED:
            value = await fw.read_reg(address)
            expected = fw.model.apb_read(address)[0]
            if value != expected:
                raise AssertionError(f"register {address:#05x} reads {value:#x} after reset, "
                                     f"expected {expected:#x}")
        if monitor.reads_outstanding or monitor.writes_outstanding:
            raise AssertionError("AXI traffic issued after reset before any ring was set up")

        fw.mode = "both"
        await fw.setup(hp_size=8, np_size=4, cq_size=8)
        await fw.submit(RING_HP, [jobs.dci(64, 216), jobs.dci(124, 432, es_n0_db=2.0)])
        await fw.submit(RING_NP, [jobs.pbch()])
        await env.finish()


@cocotb.test()
async def reset_mid_traffic(dut):
    await run(ResetMidTraffic)
