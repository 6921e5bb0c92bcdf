# ---------------------------------------------------------------------------
# test_top_regs2.py : reset rule, record interrupt delay, record write DECERR
# ---------------------------------------------------------------------------
import os

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from cocotbext.axi.constants import AxiResp

from tb import error_regs
from tb.defs import D
from tb.env import TopTest, run
from tmg_model.layout import RING_HP, RING_NP, Descriptor

DECERR = int(AxiResp.DECERR)
RESET_OUTPUTS = ("m_axi_awvalid", "m_axi_wvalid", "m_axi_arvalid", "m_axi_bready",
                 "m_axi_rready", "s_apb_pready", "irq")
IRQ_RECORD = 1 << D.IRQ_RECORD_BIT
IRQ_FATAL = 1 << D.IRQ_FATAL_BIT
SEQ_WRAP = 1 << 16


# ===========================================================================
# Reset outputs, cycle by cycle
# ===========================================================================
class ResetOutputCheck:
    """From the first edge that samples rst_n low until the first edge that
    samples it high, every output of RESET_OUTPUTS is low. Each cycle is
    checked right after its rising edge and again after its falling edge,
    where the testbench moves rst_n."""

    def __init__(self, dut):
        self.dut = dut
        self.in_reset = False
        self.cycles_checked = 0
        self.faults = []
        self.task = cocotb.start_soon(self._run())

    def _check(self, where):
        for name in RESET_OUTPUTS:
            value = getattr(self.dut, name).value
            if not value.is_resolvable or int(value) != 0:
                self.faults.append(f"{name} = {value} {where}")

    async def _run(self):
        dut = self.dut
        edge = 0
        while True:
            await RisingEdge(dut.clk)
            edge += 1
            sampled = dut.rst_n.value
            self.in_reset = not sampled.is_resolvable or int(sampled) == 0
            await ReadOnly()
            if self.in_reset:
                self._check(f"after edge {edge}, which sampled rst_n low")
            await FallingEdge(dut.clk)
            await ReadOnly()
            if self.in_reset:
                rst_n = dut.rst_n.value
                self._check(f"in the second half of the cycle after edge {edge} "
                            f"(rst_n now {rst_n})")
                self.cycles_checked += 1

    def verdict(self):
        if self.faults:
            shown = "; ".join(self.faults[:6])
            raise AssertionError(f"{len(self.faults)} outputs high in reset: {shown}")


async def apb_write_on_release(env, address, data, hold_cycles):
    """Releases a reset already driven and writes with the setup phase in the
    cycle in which rst_n rises, as the APB agent's read_on_release reads."""
    dut = env.dut
    apb = env.apb
    async with apb.lock:
        for _ in range(hold_cycles - 1):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        await RisingEdge(dut.clk)
        dut.s_apb_psel.value = 1
        dut.s_apb_penable.value = 0
        dut.s_apb_pwrite.value = 1
        dut.s_apb_paddr.value = address
        dut.s_apb_pwdata.value = data
        dut.s_apb_pstrb.value = 0xF
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        dut.s_apb_penable.value = 1
        await FallingEdge(dut.clk)
        ready, error = int(dut.s_apb_pready.value), int(dut.s_apb_pslverr.value)
        await RisingEdge(dut.clk)
        dut.s_apb_psel.value = 0
        dut.s_apb_penable.value = 0
        dut.s_apb_pwrite.value = 0
        dut.s_apb_pstrb.value = 0
    if (ready, error) != (1, 0):
        raise AssertionError(f"first APB write after reset: PREADY {ready}, PSLVERR {error}")


class ResetRule(TopTest):
    """Resets of 1, 2 and 6 cycles in mid-traffic, with every output checked
    low from the first edge that samples rst_n low, then an APB read or write
    whose setup phase is the cycle in which rst_n rises, and a job after each."""

    max_cycles = 250_000
    read_latency = (6, 20)

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        dut, monitor = env.dut, env.monitor
        error_regs.install(fw)
        checker = ResetOutputCheck(dut)
        await fw.setup(hp_size=16, np_size=8, cq_size=16)

        for trial, (hold, access) in enumerate(((6, "read"), (1, "write"), (2, "read"),
                                                (1, "read"), (2, "write"))):
            await fw.submit(RING_HP, [jobs.dci(164, 8192, log2n=9, label=f"long DCI {trial}")
                                      for _ in range(2)] + [jobs.dci(64, 216)])
            await fw.submit(RING_NP, [jobs.pbch(E=8192, log2n=9)])
            start = monitor.cycle
            while not (monitor.reads_outstanding >= 2 and monitor.read_beats > 40 * (trial + 1)):
                if monitor.cycle - start > 60_000:
                    raise AssertionError("no reads in flight to reset against")
                await RisingEdge(dut.clk)
            self.logger.info(f"reset of {hold} cycles at cycle {monitor.cycle} with "
                             f"{monitor.reads_outstanding} reads and {monitor.writes_outstanding} "
                             "writes in flight")

            fw.mode = "off"
            await FallingEdge(dut.clk)
            dut.rst_n.value = 0
            if access == "read":
                identity = await fw.apb.read_on_release(D.REG_ID, hold)
                if identity != D.ID_VALUE:
                    raise AssertionError(f"ID {identity:#x} in the first access after reset")
            else:
                await apb_write_on_release(env, D.REG_WDOG_SCL, 0x0ABCD, hold)

            env.scoreboard.clear_expectations()
            env.scoreboard.reset_state()
            fw.model.reset()
            if access == "write":
                fw.model.apb_write(D.REG_WDOG_SCL, 0x0ABCD)
                value = await fw.read_reg(D.REG_WDOG_SCL)
                if value != 0x0ABCD:
                    raise AssertionError(f"WDOG_SCL {value:#x} after the first write after reset")
            for address in (D.REG_STATUS, D.REG_IRQ_STATUS, D.REG_CTRL, D.REG_ECC_CORR,
                            D.REG_ECC_UNCORR, D.REG_ECC_FIRST, D.REG_WDOG_EXP, D.REG_HP_CI):
                value = await fw.read_reg(address)
                if value != fw.model.apb_read(address)[0]:
                    raise AssertionError(f"register {address:#05x} reads {value:#x} after reset")
            fw.mode = "both"
            await fw.setup(hp_size=16, np_size=8, cq_size=16)

        await fw.submit(RING_HP, [jobs.dci(64, 216), jobs.dci(100, 432)])
        await fw.submit(RING_NP, [jobs.pbch()])
        await env.finish()
        self.logger.info(f"outputs checked low in {checker.cycles_checked} reset cycles")
        checker.verdict()


# ===========================================================================
# Record interrupt delay
# ===========================================================================
class RecordInterruptDelay(TopTest):
    """IRQ_STATUS.RECORD is set at most 4 cycles after the cycle in which the
    phase write's response is accepted. irq is registered, so it follows the
    bit one cycle later: the rise of irq is seen at most 5 edges after the
    edge that takes the response."""

    max_cycles = 120_000

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        dut, monitor = env.dut, env.monitor
        error_regs.install(fw)
        phase_cycles = []
        delays = []

        def on_burst(burst):
            if burst.beats == 1 and burst.data and burst.data[0][1] == 0x000F:
                phase_cycles.append(burst.b_cycle)

        monitor.burst_listeners.append(on_burst)
        await fw.setup(hp_size=8, np_size=4, cq_size=8, irq_enable=IRQ_RECORD)
        for index in range(12):
            ring = RING_HP if index % 3 else RING_NP
            job = jobs.dci(64, 216) if ring == RING_HP else jobs.pbch()
            taken = len(phase_cycles)
            await fw.submit(ring, [job])
            start = monitor.cycle
            while len(phase_cycles) == taken:
                if monitor.cycle - start > 20_000:
                    raise AssertionError(f"no record for job {index}")
                await RisingEdge(dut.clk)
            response = phase_cycles[-1]
            if monitor.irq:
                raise AssertionError(f"irq already high at the phase response of job {index}")
            while not monitor.irq:
                if monitor.cycle - response > 40:
                    raise AssertionError(f"irq not raised 40 cycles after the phase response of "
                                         f"job {index} at cycle {response}")
                await RisingEdge(dut.clk)
            delays.append(monitor.cycle - response)
            await fw.wait_records()
            await env.cycles(20)
        self.logger.info(f"irq rose {sorted(set(delays))} edges after the phase response edge "
                         f"(IRQ_STATUS.RECORD {sorted(set(d - 1 for d in delays))} cycles)")
        if max(delays) > 5:
            raise AssertionError(f"irq rose {max(delays)} edges after the phase response, so "
                                 f"IRQ_STATUS.RECORD was set {max(delays) - 1} cycles after it "
                                 "(at most 4)")
        await env.finish()


# ===========================================================================
# Record write DECERR
# ===========================================================================
class RecordWriteDecerr(TopTest):
    """A record write answered with DECERR halts both rings and sets
    STATUS.HALTED, STATUS.FATAL and IRQ_STATUS.FATAL; nothing more is written
    and no descriptor is fetched until reset."""

    max_cycles = 80_000

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        monitor = env.monitor
        error_regs.install(fw)
        await fw.setup(hp_size=16, np_size=8, cq_size=8, irq_enable=IRQ_RECORD | IRQ_FATAL)
        slot = fw.layout.cq_base + 32 * 3
        env.memory.errors.add(slot, 32, DECERR, reads=False, writes=True)
        env.scoreboard.write_error_expected = True
        await fw.submit(RING_HP, [jobs.dci(64, 216) for _ in range(5)])
        await fw.submit(RING_NP, [jobs.pbch(), jobs.pbch()])

        start = monitor.cycle
        while not env.scoreboard.halted:
            if monitor.cycle - start > 40_000:
                raise AssertionError("the record write into the DECERR slot never came")
            await env.cycles(1)
        halted_at = monitor.cycle
        aw_after = []
        ar_after = []
        monitor.aw_listeners.append(lambda burst: aw_after.append(burst.aw_cycle))
        monitor.ar_listeners.append(lambda address, beats, cycle: ar_after.append(address))
        descriptors_before = (await fw.read_reg(D.REG_HP_CI), await fw.read_reg(D.REG_NP_CI))

        # more work offered to the halted block
        await fw.submit(RING_HP, [jobs.dci(64, 216)], publish=False)
        state = fw.rings[RING_HP]
        state.staged.clear()
        await fw.write_reg(D.REG_HP_PI, state.pi, mirror=False, error=0)
        await env.cycles(4000)

        if env.scoreboard.completed != 3:
            raise AssertionError(f"{env.scoreboard.completed} records before the failing slot")
        if aw_after:
            raise AssertionError(f"{len(aw_after)} write bursts after the DECERR response at "
                                 f"cycle {halted_at}, the first at cycle {aw_after[0]}")
        descriptors_after = (await fw.read_reg(D.REG_HP_CI), await fw.read_reg(D.REG_NP_CI))
        if descriptors_after != descriptors_before:
            raise AssertionError(f"descriptors fetched after the halt: CI {descriptors_before} "
                                 f"then {descriptors_after}")
        status = await fw.read_reg(D.REG_STATUS)
        fatal = (1 << D.STAT_FATAL_BIT) | (1 << D.STAT_HALTED_BIT)
        if status & fatal != fatal:
            raise AssertionError(f"STATUS {status:#x} after a record write DECERR")
        pending = await fw.read_reg(D.REG_IRQ_STATUS)
        if not (fw.irq_status_seen | pending) & IRQ_FATAL:
            raise AssertionError("IRQ_STATUS.FATAL not set")
        cq_pi = await fw.read_reg(D.REG_CQ_PI)
        if cq_pi != 3:
            raise AssertionError(f"CQ_PI {cq_pi} after the failed record, 3 records written")
        await fw.write_reg(D.REG_STATUS, 0xFFFFFFFF, mirror=False, error=0)
        if await fw.read_reg(D.REG_STATUS) & fatal != fatal:
            raise AssertionError("a write to STATUS cleared HALTED or FATAL")
        self.logger.info(f"halted at cycle {halted_at}; {len(ar_after)} reads after it")

        fw.mode = "off"
        env.scoreboard.clear_expectations()
        await env.reset()
        env.scoreboard.halted = False
        env.scoreboard.write_error_expected = False
        env.memory.errors.clear()
        await env.cycles(4)
        status = await fw.apb.read(D.REG_STATUS)
        if status:
            raise AssertionError(f"STATUS {status:#x} after reset")


# ===========================================================================
# Sequence number wrap
# ===========================================================================
class SequenceWrap(TopTest):
    """More than 65,536 descriptors on the high-priority ring, so SEQ wraps
    from 0xFFFF to 0. Descriptors with TYPE 0 fail the first field check, so
    each costs a descriptor read and a record and runs no engine."""

    max_cycles = 6_000_000
    read_latency = (0, 1)
    write_latency = (0, 0)

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        error_regs.install(fw)
        await fw.setup(hp_size=1024, np_size=4, cq_size=1024)
        fw.poll_interval = 1
        fw.consume_batch = 256
        total = int(os.environ.get("TB_SEQ_RECORDS", SEQ_WRAP + 700))
        batch = 600
        submitted = 0
        start = env.monitor.cycle
        while submitted < total:
            count = min(batch, total - submitted)
            await fw.submit(RING_HP, [jobs.raw(Descriptor(type=0), label="type 0")
                                      for _ in range(count)])
            submitted += count
            if submitted % 6000 < batch:
                self.logger.info(f"{submitted} descriptors submitted, "
                                 f"{env.scoreboard.completed} records, cycle {env.monitor.cycle}")
        await env.finish()
        seqs = [record.seq for _, record in env.scoreboard.matched[RING_HP]]
        if seqs != [number % SEQ_WRAP for number in range(total)]:
            raise AssertionError(f"{len(seqs)} records of {total}, sequence numbers not 0 to "
                                 "0xFFFF and on from 0")
        if total <= SEQ_WRAP:
            raise AssertionError(f"{total} records do not wrap SEQ")
        self.logger.info(f"{total} records in {env.monitor.cycle - start} cycles")


@cocotb.test()
async def reset_rule(dut):
    await run(ResetRule)


@cocotb.test()
async def record_interrupt_delay(dut):
    await run(RecordInterruptDelay)


@cocotb.test()
async def record_write_decerr(dut):
    await run(RecordWriteDecerr)


@cocotb.test()
async def sequence_wrap(dut):
    await run(SequenceWrap)
