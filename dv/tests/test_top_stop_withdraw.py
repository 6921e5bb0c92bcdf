# ---------------------------------------------------------------------------
# test_top_stop_withdraw.py : ring stops that meet descriptor reads in wait
# ---------------------------------------------------------------------------
import cocotb

from tb.defs import D
from tb.env import run
from tb.firmware import ABORT_BIT, ENABLE_BIT, OFF_CI, OFF_PI, RING_REG
from test_top_ring_stop import OTHER, RING_NAMES, STROBE_ABORTS, STROBE_ENABLES, RingStopTest
from tmg_model.layout import RING_HP, RING_NP

REORDER_ENTRIES = {RING_HP: 16, RING_NP: 4}
POSTED = 8
OTHER_POSTED = 4
GAPS = range(13)
AR_PAUSE_RATE = 0.8
SETTLE_CYCLES = 20_000
# A quiet ring must not write a record or move CI for this long
QUIET_CYCLES = 200
# Rounds of one kind whose stop must meet a read of its ring in wait, so that
# the run cannot miss the withdrawal
MIN_MET = 6
STOP_CAUSE = {"disable": "disable", "abort": "abort", "setup": "disable"}


# ===========================================================================
# Stop right after a PI write, reads waiting on AR
# ===========================================================================
class StopWithdraw(RingStopTest):
    """Eight descriptors of TYPE 0xF, which fail check 1, made visible by
    one PI write, with ARREADY low 80 % of the time and a read latency of 20
    cycles. CTRL clears the ring's enable bit (the other kept), sets its
    abort bit, or clears the enable bit and a set-up follows in the next
    access, 0 to 12 cycles after the PI write. In odd rounds the other ring
    has four such descriptors made visible just before, so that its reads
    hold the AR channel too.

    A read offered up to the stop completes with its ERR_TYPE record, no
    read is offered after it, and the rest get no record while the ring is
    stopped. A disabled ring enabled again without a set-up reads the rest
    in ring order, once each. After an abort CI stops after the last read,
    and after a set-up PI and CI read 0 once the old reads have completed.
    Each round ends with a decode job whose record must be the model's.

    A stop meets a read in wait when a read of the ring is on AR at its
    edge, or when a posted slot with a free reorder buffer entry is not
    offered by an edge at least as far from the PI write as the earliest
    first read of the test: the block had that read ready, and the stop
    withdrew it. At least MIN_MET rounds must meet one.
    """

    ring = RING_NP
    kind = "disable"
    read_latency = (20, 20)
    max_cycles = 400_000

    async def scenario(self):
        await self.begin()
        self.ar_pauses(AR_PAUSE_RATE)
        self.tally = []
        for gap in GAPS:
            await self.round(gap)
        self.ar_pauses(0.0)
        self.report()
        await self.env.finish()

        name = f"{RING_NAMES[self.ring]} {self.kind}"
        # the fewest edges from a PI write to the ring's first descriptor read
        ready = min((first - pi_edge for _, pi_edge, _, first, _, _ in self.tally
                     if first is not None), default=None)
        if ready is None:
            raise AssertionError(f"{name}: no descriptor read offered before any stop")
        waited = [gap for gap, _, _, _, _, on_ar in self.tally if on_ar]
        held = [gap for gap, pi_edge, stop_edge, _, due, _ in self.tally
                if due and stop_edge - pi_edge >= ready]
        met = sorted(set(waited) | set(held))
        self.logger.info(f"WAIT {name}: {len(self.tally)} rounds, first read {ready} edges after "
                         f"the PI write at the earliest; a read of the ring on AR at the stop at "
                         f"gaps {waited}, a read due and not offered by the stop at gaps {held}, "
                         f"{len(met)} rounds met a read in wait")
        if len(met) < MIN_MET:
            raise AssertionError(f"{name}: {len(met)} stops met a read of the ring in wait, at "
                                 f"least {MIN_MET} wanted")

    def following(self):
        if self.ring == RING_HP:
            return self.jobs.dci(64, 216, label="following DCI")
        return self.jobs.pbch(label="following PBCH")

    # -------------------------------------------------------------------------
    # Round
    # -------------------------------------------------------------------------
    async def round(self, gap):
        fw, check = self.fw, self.check
        ring, other = self.ring, OTHER[self.ring]
        busy_other = gap % 2 == 1
        what = f"{RING_NAMES[ring]} {self.kind} {gap} cycles after PI"
        if busy_other:
            what += f", {RING_NAMES[other]} busy"
        check.label = what
        await self.renew(ring)
        jobs = self.stage(ring, POSTED, what)
        if busy_other:
            # the stop check takes the other ring's posted slots from its last CI read
            ci = await fw.read_reg(RING_REG[other] + OFF_CI)
            if ci != fw.rings[other].pi:
                raise AssertionError(f"{what}: {RING_NAMES[other]} CI {ci}, PI "
                                     f"{fw.rings[other].pi}")
            self.stage(other, OTHER_POSTED, f"{what}, {RING_NAMES[other]}")
        first_slot = jobs[0].notes["slot"]
        first_seq = fw.model.rings[ring].seq
        mark = check.mark()

        async with self.pins as pins:
            if busy_other:
                await pins.publish(other)
            pi_edge = await pins.publish(ring)
            setup_edge = pi_edge + gap + 1
            if self.kind == "abort":
                await pins.write(D.REG_CTRL, ABORT_BIT[ring], strb=STROBE_ABORTS, mirror=False,
                                 error=0, setup_edge=setup_edge)
            else:
                await pins.write(D.REG_CTRL, fw.ctrl & ~ENABLE_BIT[ring], strb=STROBE_ENABLES,
                                 setup_edge=setup_edge)
                fw.ctrl &= ~ENABLE_BIT[ring]
            if self.kind == "setup":
                await pins.write(RING_REG[ring], fw.rings[ring].base & 0xFFFFFFFF)
                setup_end = pins.last_edge
        stop_edge = pi_edge + gap + 2
        stops = check.rings[ring].stops
        first_stop = stops[-2] if self.kind == "setup" else stops[-1]
        if first_stop != (STOP_CAUSE[self.kind], stop_edge):
            raise AssertionError(f"{what}: stop seen as {first_stop}, the CTRL write ends its "
                                 f"access phase at edge {stop_edge}")
        if self.kind == "setup" and stops[-1] != ("set-up", setup_end):
            raise AssertionError(f"{what}: set-up seen as {stops[-1]}, written at edge "
                                 f"{setup_end}")
        fetched = len(check.ring_reads(ring, mark))

        if self.kind == "abort":
            _, unfetched = await fw.abort_wait(ring)
            fw.resync_after_abort(ring, unfetched)
            if unfetched != POSTED - fetched:
                raise AssertionError(f"{what}: {fetched} descriptor reads, CI moved over "
                                     f"{POSTED - unfetched}")
            await self.renew(ring)
            rest = []
        elif self.kind == "disable":
            await self.quiet_ring(ring, POSTED - fetched, mark, what)
            ci = await fw.read_reg(RING_REG[ring] + OFF_CI)
            if ci != (first_slot + fetched) % fw.rings[ring].size:
                raise AssertionError(f"{what}: CI {ci} after {fetched} reads from slot "
                                     f"{first_slot}")
            await fw.write_ctrl(fw.ctrl | ENABLE_BIT[ring])
            rest = jobs[fetched:]
        else:
            self.forget_unfetched(ring, first_seq, fetched)
            await fw.wait_records(SETTLE_CYCLES)
            self.all_done(mark, what)
            for offset in (OFF_PI, OFF_CI):
                value = await fw.read_reg(RING_REG[ring] + offset)
                if value:
                    raise AssertionError(f"{what}: register {RING_REG[ring] + offset:#05x} "
                                         f"reads {value} after the old reads completed")
            await fw.write_ctrl(fw.ctrl | ENABLE_BIT[ring])
            rest = []

        following = self.following()
        fw.stage(ring, following)
        await fw.publish(ring)
        await fw.wait_records(3 * SETTLE_CYCLES)
        self.all_done(mark, what)

        reads = check.ring_reads(ring, mark)
        self.check_fetches(ring, reads[:fetched], jobs, f"{what}, up to the stop")
        self.check_fetches(ring, reads[fetched:], rest + [following], f"{what}, after the stop")
        if len(reads) != fetched + len(rest) + 1:
            raise AssertionError(f"{what}: {len(reads) - fetched} reads after the stop for "
                                 f"{len(rest) + 1} descriptors")
        on_ar = any(read.offered <= stop_edge and not read.accepted <= stop_edge
                    for read in reads[:fetched])
        due = fetched < min(POSTED, REORDER_ENTRIES[ring])
        first = reads[0].offered if fetched else None
        self.tally.append((gap, pi_edge, stop_edge, first, due, on_ar))
        late = self.stop_figures(f"{RING_NAMES[ring]} {self.kind}", reads[:fetched], stop_edge)
        self.logger.info(f"{what}: PI at edge {pi_edge}, stop at edge {stop_edge}, first read "
                         f"offered at edge {first}, {fetched} read by the stop and {len(late)} of "
                         f"them in flight, one on AR at the stop: {on_ar}")

    # -------------------------------------------------------------------------
    # Steps
    # -------------------------------------------------------------------------
    async def quiet_ring(self, ring, unread, mark, what):
        """Waits for the records of the reads before a disable, then checks
        that the descriptors left unread stay without a record."""
        env = self.env
        start = env.monitor.cycle
        while env.scoreboard.pending(ring) > unread or env.scoreboard.pending(OTHER[ring]):
            if env.monitor.cycle - start > SETTLE_CYCLES:
                raise AssertionError(f"{what}: {env.scoreboard.pending(ring) - unread} records "
                                     "of reads before the disable missing")
            await env.cycles(8)
        self.all_done(mark, what)
        await env.cycles(QUIET_CYCLES)
        if env.scoreboard.pending(ring) != unread:
            raise AssertionError(f"{what}: {unread - env.scoreboard.pending(ring)} records of "
                                 "descriptors left unread while the ring was disabled")

    def forget_unfetched(self, ring, first_seq, fetched):
        """After a set-up the descriptors left unread get no record, and
        the sequence number continues after the last one read."""
        fw = self.fw
        expected = self.env.scoreboard.expected[ring]
        while expected and ((expected[-1].seq - first_seq) & 0xFFFF) >= fetched:
            expected.pop()
        fw.model.rings[ring].seq = (first_seq + fetched) & 0xFFFF
        fw.rings[ring].pi = 0
        fw.rings[ring].ci_seen = 0


class NormalAbort(StopWithdraw):
    kind = "abort"


class NormalSetup(StopWithdraw):
    kind = "setup"


class HighDisable(StopWithdraw):
    ring = RING_HP


class HighAbort(StopWithdraw):
    ring = RING_HP
    kind = "abort"


class HighSetup(StopWithdraw):
    ring = RING_HP
    kind = "setup"


@cocotb.test()
async def disable_np(dut):
    await run(StopWithdraw)


@cocotb.test()
async def abort_np(dut):
    await run(NormalAbort)


@cocotb.test()
async def setup_np(dut):
    await run(NormalSetup)


@cocotb.test()
async def disable_hp(dut):
    await run(HighDisable)


@cocotb.test()
async def abort_hp(dut):
    await run(HighAbort)


@cocotb.test()
async def setup_hp(dut):
    await run(HighSetup)
