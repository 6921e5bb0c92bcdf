# ---------------------------------------------------------------------------
# test_top_abort.py : abort during bursts and of an empty ring
# ---------------------------------------------------------------------------
import cocotb

from tb.defs import D
from tb.env import TopTest, run
from tb.firmware import ABORTING_BIT, DRAINED_BIT, ENABLE_BIT, IRQ_DRAINED_BIT
from tmg_model.layout import RING_HP, RING_NP


# ===========================================================================
# Abort
# ===========================================================================
class AbortDuringBurst(TopTest):
    """Abort of the high-priority ring with LLR bursts in flight, an enable
    write refused while it aborts, abort of an empty ring, and a job
    completed after both rings are set up again."""

    max_cycles = 200_000
    read_latency = (4, 24)

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        await fw.setup(hp_size=16, np_size=8, cq_size=32,
                       irq_enable=1 << D.IRQ_RECORD_BIT)
        await fw.submit(RING_HP, [jobs.dci(164, 8192, log2n=9, es_n0_db=2.0,
                                           label=f"long DCI {n}") for n in range(6)])

        while env.monitor.reads_outstanding < 2 or env.monitor.read_beats < 600:
            await env.cycles(1)
        pause = env.memory.pauses["r"]
        pause.force(True)
        await env.cycles(4)
        if not env.monitor.reads_outstanding:
            raise AssertionError("no read burst in flight at the abort")

        await fw.write_ctrl((1 << D.CTRL_HP_ABORT_BIT) | ENABLE_BIT[RING_NP], mirror=False)
        self.logger.info(f"abort written at cycle {env.monitor.cycle} with "
                         f"{env.monitor.reads_outstanding} reads in flight")
        fw.allow_abort(RING_HP)
        env.coverage.sample_abort(env.monitor.reads_outstanding > 0, False)
        status = await fw.read_reg(D.REG_STATUS)
        if not status & ABORTING_BIT[RING_HP] or status & DRAINED_BIT[RING_HP]:
            raise AssertionError(f"STATUS {status:#x} with reads held in flight after the abort")
        await fw.write_reg(D.REG_CTRL, ENABLE_BIT[RING_HP] | ENABLE_BIT[RING_NP], mirror=False,
                           error=0)
        ctrl = await fw.read_reg(D.REG_CTRL)
        if ctrl & ENABLE_BIT[RING_HP] or not ctrl & ENABLE_BIT[RING_NP]:
            raise AssertionError(f"CTRL {ctrl:#x}: an enable write was taken while aborting")
        pause.release()
        self.logger.info(f"read data released at cycle {env.monitor.cycle}")

        status, unfetched = await fw.abort_wait(RING_HP)
        monitor = env.monitor
        if monitor.reads_outstanding or monitor.writes_outstanding:
            reads = ", ".join(f"{burst.address:#x} ({burst.received} of {burst.beats} beats, "
                              f"issued at cycle {burst.ar_cycle})" for burst in monitor.reads)
            raise AssertionError(f"cycle {monitor.cycle}: STATUS.HP_DRAINED read with "
                                 f"{monitor.reads_outstanding} reads [{reads}] and "
                                 f"{monitor.writes_outstanding} writes in flight")
        fw.resync_after_abort(RING_HP, unfetched)

        # abort of the empty normal ring
        status, unfetched = await fw.abort(RING_NP)
        fw.resync_after_abort(RING_NP, unfetched)
        seen = fw.irq_status_seen | await fw.read_reg(D.REG_IRQ_STATUS)
        for ring in (RING_HP, RING_NP):
            if not seen & IRQ_DRAINED_BIT[ring]:
                raise AssertionError(f"IRQ_STATUS never showed the drain of ring {ring}")

        # both rings again
        await fw.resize_ring(RING_HP, 8)
        await fw.resize_ring(RING_NP, 4)
        await fw.write_ctrl(ENABLE_BIT[RING_HP] | ENABLE_BIT[RING_NP])
        status = await fw.read_reg(D.REG_STATUS)
        if status & (DRAINED_BIT[RING_HP] | DRAINED_BIT[RING_NP]):
            raise AssertionError(f"STATUS {status:#x}: drained bits kept after enabling")
        await fw.submit(RING_HP, [jobs.dci(64, 216), jobs.dci(100, 432)])
        await fw.submit(RING_NP, [jobs.pbch()])
        await env.finish()


@cocotb.test()
async def abort_during_burst(dut):
    await run(AbortDuringBurst)
