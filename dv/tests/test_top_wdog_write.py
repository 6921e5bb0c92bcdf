# ---------------------------------------------------------------------------
# test_top_wdog_write.py : WDOG_SCL written while SCL jobs decode
# ---------------------------------------------------------------------------
import dataclasses
from dataclasses import dataclass

import cocotb
from cocotb.triggers import RisingEdge

from engines import BOTH, NAMES, ONLY, SCL0, SCL1, running, set_scl_enable, wait_until
from tb.defs import D
from tb.engine_probes import EngineProbe
from tb.env import run
from tb.jobs import Job
from tb.probes import ReadWatch, WriteWatch
from test_top_watchdog import WDOG_DEFAULT, WatchdogTest, entry_of, watchdog_failed
from tmg_model.layout import REC_BYTES, RING_HP

K = 164
E = 600
LOG2N = 9
LIST_LOG2 = 3
ES_N0_DB = 0.0
LIMIT_MASK = 0xFFFFF

# write point after the last LLR beat, about half of the record's delay on an idle bus
HALF_WAY = 480

# A limit held since acceptance in cycle a expires in cycle a + WDOG_SCL + 2
# (unit ports, section 12). A limit written below the age already reached
# expires at once, taken here as within this many cycles of the access phase.
EXPIRY_DELAY = 2
ONCE_SLACK = 4


@dataclass
class Reference:
    """One undisturbed pass of the job: SCL acceptance to result, and the
    last LLR beat to the record's first write address."""

    decode: int
    beat_to_record: int


# ===========================================================================
# WDOG_SCL writes and expiry pulses
# ===========================================================================
def _word(signal):
    value = signal.value
    return int(value) if value.is_resolvable else None


class LimitWatch:
    """Access phases of APB writes to WDOG_SCL and the expiry pulses of each
    SCL engine, stamped in the port monitor's cycles."""

    def __init__(self, dut, monitor):
        self.dut = dut
        self.cycle = monitor.cycle
        self.pulse = dut.u_bsched.scl_wdog_pulse
        self.writes = []
        self.expiries = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        edge = RisingEdge(dut.clk)
        while True:
            await edge
            self.cycle += 1
            if _word(dut.rst_n) != 1:
                continue

            # register writes
            if _word(dut.s_apb_psel) and _word(dut.s_apb_penable) and \
                    _word(dut.s_apb_pwrite) and _word(dut.s_apb_paddr) == D.REG_WDOG_SCL:
                self.writes.append((self.cycle, _word(dut.s_apb_pwdata) & LIMIT_MASK))

            # expiries
            pulse = _word(self.pulse)
            if pulse is None:
                raise AssertionError(f"cycle {self.cycle}: scl_wdog_pulse is "
                                     f"{self.pulse.value}")
            for lane in (SCL0, SCL1):
                if pulse >> lane & 1:
                    self.expiries.append((self.cycle, lane))

    def expiries_after(self, cycle):
        return [(stamp, lane) for stamp, lane in self.expiries if stamp > cycle]


# ===========================================================================
# Base
# ===========================================================================
class LimitWriteTest(WatchdogTest):
    """A DCI job alone on the high-priority ring with the bus at its
    shortest latency: N = 512, K = 164, E = 600, L = 8, BP off, LLRs at
    0 dB. A first pass runs undisturbed and gives the decode time. The block
    model has no notion of time, so the records of the disturbed passes
    follow the interface specification (sections 3.6 and 5.5): WDOG_SCL is
    compared as it stands, a limit below the age already reached expires at
    once, the job is read again from memory and retried once, and a second
    expiry completes it ERR_WATCHDOG with RETRIED set and the ENGINE of the
    expiring engine. Every expiry counts in WDOG_EXP and sets
    IRQ_STATUS.WATCHDOG. A job after the limit is restored is the model's."""

    max_cycles = 150_000
    read_latency = (0, 0)
    write_latency = (0, 0)
    engines = ONLY[SCL0]

    async def start(self):
        fw, env = self.fw, self.env
        self.start_model()
        await fw.setup(hp_size=8, np_size=4, cq_size=16)
        await set_scl_enable(fw, self.engines)
        self.probe = EngineProbe(env.dut, env.monitor)
        self.watch = LimitWatch(env.dut, env.monitor)
        self.records = WriteWatch(env.monitor, fw.layout.cq_base, REC_BYTES * fw.cq_size)
        await self.expect_expiries("after reset", False)

    def decode_job(self, label):
        return self.jobs.dci(K, E, log2n=LOG2N, list_log2=LIST_LOG2, es_n0_db=ES_N0_DB,
                             label=label)

    def same_input(self, job, label):
        desc = dataclasses.replace(job.desc, tag=self.jobs.next_tag())
        return Job(desc=desc, llr=job.llr, payload=job.payload, rnti=job.rnti, label=label)

    async def publish(self, batch):
        """Publishes jobs on the high-priority ring; returns a read watch of
        each LLR buffer, in order."""
        fw = self.fw
        await fw.wait_space(RING_HP, len(batch))
        watches = []
        for job in batch:
            fw.stage(RING_HP, job)
            watches.append(ReadWatch(self.env.monitor, job.desc.in_addr, job.desc.E))
        await fw.publish(RING_HP)
        return watches

    async def reference(self, job):
        probe = self.probe
        taken = len(probe.scl_jobs)
        reads, = await self.publish([job])
        await self.fw.wait_records(30_000)
        passes = probe.scl_jobs[taken:]
        if len(passes) != 1 or passes[0].result is None:
            raise AssertionError(f"{job.label}: {len(passes)} SCL passes, results at "
                                 f"{[p.result for p in passes]}")
        record = self.records.first_aw_after(reads.last_cycle)
        figures = Reference(decode=passes[0].result - passes[0].accepted,
                            beat_to_record=record - reads.last_cycle)
        self.logger.info(f"{job.label}: SCL decode {figures.decode} cycles, last LLR beat to "
                         f"record address {figures.beat_to_record} cycles")
        if self.watch.expiries_after(passes[0].accepted):
            raise AssertionError(f"{job.label}: expiry under WDOG_SCL {WDOG_DEFAULT:#x}")
        return figures

    async def write_limit_at(self, cycle, value):
        """Writes WDOG_SCL with its access phase near `cycle`; returns the
        cycle of the access phase."""
        while self.env.monitor.cycle < cycle - 2:
            await RisingEdge(self.env.dut.clk)
        count = len(self.watch.writes)
        await self.fw.write_reg(D.REG_WDOG_SCL, value)

        # the host may return before the watch samples the access phase
        for _ in range(2):
            if len(self.watch.writes) > count:
                break
            await RisingEdge(self.env.dut.clk)
        if len(self.watch.writes) != count + 1 or self.watch.writes[-1][1] != value:
            raise AssertionError(f"WDOG_SCL write of {value:#x} seen as "
                                 f"{self.watch.writes[count:]}")
        written = self.watch.writes[-1][0]
        self.logger.info(f"WDOG_SCL {value} written in cycle {written}")
        readback = await self.fw.read_reg(D.REG_WDOG_SCL)
        if readback != value:
            raise AssertionError(f"WDOG_SCL reads {readback:#x}, written {value:#x}")
        return written

    async def wait_last_beat(self, reads, job):
        await wait_until(self.env, lambda: reads.last_cycle is not None, 30_000,
                         f"{job.label}: last LLR beat")
        return reads.last_cycle

    def expect_failed(self, job):
        entry = entry_of(self.env, job)
        entry.record = watchdog_failed(entry)

    def expect_normal(self, job):
        record = entry_of(self.env, job).record
        if record.status not in (D.ST_OK, D.ST_NOT_FOUND) or record.retried:
            raise AssertionError(f"{job.label}: model record status {record.status:#x}, "
                                 f"RETRIED {record.retried}")

    def first_pass(self, what, taken):
        if len(self.probe.scl_jobs) <= taken:
            raise AssertionError(f"{what}: no SCL pass")
        return self.probe.scl_jobs[taken]

    @staticmethod
    def check_running(what, run, written):
        """`run` was accepted before the write and had no result at it."""
        if run.accepted >= written or (run.result is not None and run.result <= written):
            raise AssertionError(f"{what}: SCL pass accepted at {run.accepted}, result at "
                                 f"{run.result}; the write at {written} must fall inside it")

    @staticmethod
    def check_pulse(what, pulses, lane, first, last):
        """Exactly one of `pulses` on `lane` lies in [first, last]; returns its cycle."""
        inside = [stamp for stamp, seen in pulses if seen == lane and first <= stamp <= last]
        if len(inside) != 1:
            raise AssertionError(f"{what}: expiries {pulses}, one on {NAMES[lane]} in cycles "
                                 f"{first} to {last} expected")
        return inside[0]

    def check_reread(self, what, reads, after):
        """The retry reads the job's LLR buffer again after the expiry."""
        if len(reads.ar_cycles) < 2 or reads.ar_cycles[-1] <= after:
            raise AssertionError(f"{what}: LLR reads at {reads.ar_cycles}, a second read after "
                                 f"the expiry at {after} expected")

    async def next_job_exact(self, what):
        """A fresh job under the reset limit gives the model's record and no
        expiry."""
        await self.set_limit(D.REG_WDOG_SCL, WDOG_DEFAULT)
        cycle = self.watch.cycle
        job = self.decode_job(f"DCI after {what}")
        await self.publish([job])
        self.expect_normal(job)
        await self.fw.wait_records(30_000)
        if self.watch.expiries_after(cycle):
            raise AssertionError(f"{job.label}: expiries {self.watch.expiries_after(cycle)}")
        await self.expect_expiries(job.label, False)

    async def expire_twice(self, what, job, limit, written, reads, taken, first_window):
        """Checks a job whose first pass expired in `first_window` and whose
        retry expired under `limit` held since its acceptance."""
        passes = self.probe.scl_jobs[taken:]
        if len(passes) != 2:
            raise AssertionError(f"{what}: {len(passes)} SCL passes, two expected")
        first, retry = passes
        self.check_running(what, first, written)
        pulses = self.watch.expiries_after(first.accepted)
        if len(pulses) != 2:
            raise AssertionError(f"{what}: expiries {pulses}, two expected")
        expired = self.check_pulse(f"{what}, first pass", pulses, first.engine, *first_window)
        if retry.accepted <= expired:
            raise AssertionError(f"{what}: retry accepted at {retry.accepted}, before the "
                                 f"expiry at {expired}")
        due = retry.accepted + limit + EXPIRY_DELAY
        again = self.check_pulse(f"{what}, retry", pulses, retry.engine, due, due)
        self.check_reread(what, reads, expired)
        self.logger.info(f"{what}: accepted at {first.accepted}, WDOG_SCL {limit} written at "
                         f"{written} (age {written - first.accepted}), expiry at {expired}, "
                         f"retry accepted at {retry.accepted}, expiry at {again}")
        self.expiries += 2
        await self.expect_expiries(what, True)


# ===========================================================================
# Limit lowered below the age reached
# ===========================================================================
class LimitOneHalfWay(LimitWriteTest):
    """WDOG_SCL is written with 1 half-way through the decode, 480 cycles
    after the last LLR beat: the job expires at once, is retried, expires
    again 3 cycles after the retry's acceptance and completes ERR_WATCHDOG
    with ENGINE SCL0 and RETRIED set, and WDOG_EXP rises by 2."""

    def limit(self, figures):
        return 1

    async def scenario(self):
        await self.start()
        base = self.decode_job("DCI N512 K164 E600 L8, undisturbed")
        figures = await self.reference(base)
        limit = self.limit(figures)
        what = f"WDOG_SCL {limit} written half-way"
        job = self.same_input(base, f"DCI N512 K164 E600 L8, {what}")

        taken = len(self.probe.scl_jobs)
        reads, = await self.publish([job])
        self.expect_failed(job)
        beat = await self.wait_last_beat(reads, job)
        written = await self.write_limit_at(beat + HALF_WAY, limit)
        await self.fw.wait_records(30_000)
        first = self.first_pass(what, taken)
        if written - first.accepted <= limit:
            raise AssertionError(f"{what}: age {written - first.accepted} at the write, not "
                                 f"above the limit")
        await self.expire_twice(what, job, limit, written, reads, taken,
                                 (written + 1, written + ONCE_SLACK))
        await self.next_job_exact(what)
        await self.env.finish()


class LimitQuarterHalfWay(LimitOneHalfWay):
    """The same with a quarter of the undisturbed decode time, below the age
    reached at the write."""

    def limit(self, figures):
        return figures.decode // 4


class LimitThirdHalfWay(LimitOneHalfWay):
    """The same with a third of the undisturbed decode time."""

    def limit(self, figures):
        return figures.decode // 3


# ===========================================================================
# Limit lowered to a value not yet reached
# ===========================================================================
class LimitAboveAge(LimitWriteTest):
    """WDOG_SCL is lowered half-way to three quarters of the decode time,
    above the age reached: the job expires when its age reaches the new
    limit, in cycle a + WDOG_SCL + 2 as for a limit held since acceptance,
    and its retry expires the same way, so it completes ERR_WATCHDOG."""

    async def scenario(self):
        await self.start()
        base = self.decode_job("DCI N512 K164 E600 L8, undisturbed")
        figures = await self.reference(base)
        limit = 3 * figures.decode // 4
        what = f"WDOG_SCL {limit} written half-way"
        job = self.same_input(base, f"DCI N512 K164 E600 L8, {what}")

        taken = len(self.probe.scl_jobs)
        reads, = await self.publish([job])
        self.expect_failed(job)
        beat = await self.wait_last_beat(reads, job)
        written = await self.write_limit_at(beat + HALF_WAY, limit)
        await self.fw.wait_records(30_000)
        first = self.first_pass(what, taken)
        if written + ONCE_SLACK >= first.accepted + limit:
            raise AssertionError(f"{what}: age {written - first.accepted} at the write, not "
                                 f"below the limit")
        due = first.accepted + limit + EXPIRY_DELAY
        await self.expire_twice(what, job, limit, written, reads, taken, (due, due))
        await self.next_job_exact(what)
        await self.env.finish()


class LimitAtDecodeEnd(LimitWriteTest):
    """WDOG_SCL is lowered half-way to the decode time less one, so the
    result is offered in cycle a + WDOG_SCL + 1 and kept: the record is the
    model's, with no expiry. Lowered to the decode time less two, the
    result comes a cycle late: the pass expires in the cycle of its result,
    the retry likewise, and the job completes ERR_WATCHDOG."""

    async def scenario(self):
        await self.start()
        probe, fw = self.probe, self.fw
        base = self.decode_job("DCI N512 K164 E600 L8, undisturbed")
        figures = await self.reference(base)

        # result in the last cycle allowed
        limit = figures.decode - 1
        what = f"WDOG_SCL {limit} written half-way"
        job = self.same_input(base, f"DCI N512 K164 E600 L8, {what}")
        taken = len(probe.scl_jobs)
        reads, = await self.publish([job])
        self.expect_normal(job)
        beat = await self.wait_last_beat(reads, job)
        written = await self.write_limit_at(beat + HALF_WAY, limit)
        await fw.wait_records(30_000)
        passes = probe.scl_jobs[taken:]
        if len(passes) != 1 or passes[0].result is None:
            raise AssertionError(f"{what}: {len(passes)} SCL passes, one with a result expected")
        self.check_running(what, passes[0], written)
        decode = passes[0].result - passes[0].accepted
        if decode != figures.decode:
            raise AssertionError(f"{what}: decode of {decode} cycles, {figures.decode} "
                                 "undisturbed")
        if self.watch.expiries_after(passes[0].accepted):
            raise AssertionError(f"{what}: expiries "
                                 f"{self.watch.expiries_after(passes[0].accepted)}")
        await self.expect_expiries(what, False)

        # result a cycle too late
        limit = figures.decode - 2
        await self.set_limit(D.REG_WDOG_SCL, WDOG_DEFAULT)
        what = f"WDOG_SCL {limit} written half-way"
        job = self.same_input(base, f"DCI N512 K164 E600 L8, {what}")
        taken = len(probe.scl_jobs)
        reads, = await self.publish([job])
        self.expect_failed(job)
        beat = await self.wait_last_beat(reads, job)
        written = await self.write_limit_at(beat + HALF_WAY, limit)
        await fw.wait_records(30_000)
        first = self.first_pass(what, taken)
        due = first.accepted + limit + EXPIRY_DELAY
        await self.expire_twice(what, job, limit, written, reads, taken, (due, due))
        await self.next_job_exact(what)
        await self.env.finish()


# ===========================================================================
# Limit raised
# ===========================================================================
class LimitRaised(LimitWriteTest):
    """With WDOG_SCL at half the decode time when the job is accepted, the
    limit is raised to its reset value at a quarter of the decode, before
    the age reaches the old limit: the job decodes in one pass and its
    record is the model's, RETRIED clear, with no expiry counted."""

    async def scenario(self):
        await self.start()
        probe, fw, env = self.probe, self.fw, self.env
        base = self.decode_job("DCI N512 K164 E600 L8, undisturbed")
        figures = await self.reference(base)
        low = figures.decode // 2
        await self.set_limit(D.REG_WDOG_SCL, low)
        what = f"WDOG_SCL raised from {low} to {WDOG_DEFAULT:#x}"
        job = self.same_input(base, f"DCI N512 K164 E600 L8, {what}")

        taken = len(probe.scl_jobs)
        await self.publish([job])
        self.expect_normal(job)
        await wait_until(env, lambda: len(probe.scl_jobs) > taken, 30_000,
                         f"{job.label}: SCL acceptance")
        accepted = probe.scl_jobs[taken].accepted
        written = await self.write_limit_at(accepted + figures.decode // 4, WDOG_DEFAULT)
        if written + ONCE_SLACK >= accepted + low + EXPIRY_DELAY:
            raise AssertionError(f"{what}: written at age {written - accepted}, too close to the "
                                 f"old limit {low}")
        await fw.wait_records(30_000)
        passes = probe.scl_jobs[taken:]
        if len(passes) != 1:
            raise AssertionError(f"{what}: {len(passes)} SCL passes, one expected")
        self.check_running(what, passes[0], written)
        if self.watch.expiries_after(accepted):
            raise AssertionError(f"{what}: expiries {self.watch.expiries_after(accepted)}")
        self.logger.info(f"{what}: accepted at {accepted}, written at age {written - accepted}, "
                         f"result at age {passes[0].result - accepted}")
        await self.expect_expiries(what, False)
        await self.next_job_exact(what)
        await env.finish()


# ===========================================================================
# Both SCL engines
# ===========================================================================
class LimitBothEngines(LimitWriteTest):
    """With SCL_EN = 3, one job on each engine, WDOG_SCL is written with 1
    while both decode: each engine expires its own job at once, each job is
    retried on either engine and expires again, and both complete
    ERR_WATCHDOG with RETRIED set. WDOG_EXP rises by 4."""

    engines = BOTH

    async def scenario(self):
        await self.start()
        probe, fw, env, watch = self.probe, self.fw, self.env, self.watch
        figures = await self.reference(self.decode_job("DCI N512 K164 E600 L8, undisturbed"))
        limit = 1
        what = f"WDOG_SCL {limit} written with both engines decoding"
        batch = [self.decode_job(f"DCI N512 K164 E600 L8 {index}, {what}") for index in (0, 1)]

        taken = len(probe.scl_jobs)
        reads = await self.publish(batch)
        for job in batch:
            self.expect_failed(job)
        await wait_until(env, lambda: running(probe, SCL0) and running(probe, SCL1), 30_000,
                         "a job on each SCL engine")
        later = max(run.accepted for run in probe.scl_jobs[taken:])
        written = await self.write_limit_at(later + figures.decode // 4, limit)
        await fw.wait_records(30_000)

        passes = probe.scl_jobs[taken:]
        if len(passes) != 4:
            raise AssertionError(f"{what}: {len(passes)} SCL passes, four expected")
        firsts, retries = passes[:2], passes[2:]
        if {run.engine for run in firsts} != {SCL0, SCL1}:
            raise AssertionError(f"{what}: first passes on {[run.engine for run in firsts]}")
        pulses = watch.expiries_after(min(run.accepted for run in firsts))
        if len(pulses) != 4:
            raise AssertionError(f"{what}: expiries {pulses}, four expected")
        expired = []
        for run in firsts:
            self.check_running(what, run, written)
            if written - run.accepted <= limit:
                raise AssertionError(f"{what}: age {written - run.accepted} at the write")
            expired.append(self.check_pulse(f"{what}, {NAMES[run.engine]}", pulses, run.engine,
                                            written + 1, written + ONCE_SLACK))
        for run in retries:
            if run.accepted <= min(expired):
                raise AssertionError(f"{what}: retry accepted at {run.accepted}, before the "
                                     f"expiries at {expired}")
            due = run.accepted + limit + EXPIRY_DELAY
            self.check_pulse(f"{what}, retry on {NAMES[run.engine]}", pulses, run.engine, due,
                             due)
        for job, watch_reads in zip(batch, reads):
            self.check_reread(job.label, watch_reads, min(expired))
        self.logger.info(f"{what}: written at {written}, first passes accepted at "
                         f"{[run.accepted for run in firsts]}, expiries {pulses}, retries on "
                         f"{[NAMES[run.engine] for run in retries]}")
        self.expiries += 4
        await self.expect_expiries(what, True)
        await self.next_job_exact(what)
        await env.finish()


@cocotb.test()
async def scl_limit_one_half_way(dut):
    await run(LimitOneHalfWay)


@cocotb.test()
async def scl_limit_quarter_half_way(dut):
    await run(LimitQuarterHalfWay)


@cocotb.test()
async def scl_limit_third_half_way(dut):
    await run(LimitThirdHalfWay)


@cocotb.test()
async def scl_limit_above_age(dut):
    await run(LimitAboveAge)


@cocotb.test()
async def scl_limit_at_decode_end(dut):
    await run(LimitAtDecodeEnd)


@cocotb.test()
async def scl_limit_raised(dut):
    await run(LimitRaised)


@cocotb.test()
async def scl_limit_both_engines(dut):
    await run(LimitBothEngines)
