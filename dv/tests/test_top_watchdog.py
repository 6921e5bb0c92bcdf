# ---------------------------------------------------------------------------
# test_top_watchdog.py : SCL, BP and UCI watchdogs at the ports
# ---------------------------------------------------------------------------
import dataclasses

import cocotb
import numpy as np

from tb import error_regs
from tb.bp_setup import CHOSEN, bp_fields, chosen_registers
from tb.defs import D
from tb.engine_probes import EngineProbe
from tb.env import TopTest, run
from tb.probes import ReadWatch
from tmg_model import bp, codecon, ratercv, scl_fixed
from tmg_model.layout import (BP_RESOLVED, BP_WATCHDOG, ENGINE_NONE, ENGINE_SCL, RING_HP,
                              RING_NP, TYPE_DCI, Record)
from test_top_uci import UciTest

IRQ_RECORD = 1 << D.IRQ_RECORD_BIT
IRQ_WATCHDOG = 1 << D.IRQ_WATCHDOG_BIT
WDOG_DEFAULT = 0x02000
WDOG_UCI_DEFAULT = 0x10000
SEARCH_TRIES = 200

# BP at N = 512: 32 load cycles, then 36 to 90 cycles an iteration
BP_LOAD_CYCLES = 32
BP_ITERATION_MIN = 36
BP_ITERATION_MAX = 90


def watchdog_failed(entry, engine=ENGINE_SCL, retried=1):
    """Record of a job that its watchdog ended."""
    return Record(ring=entry.ring, seq=entry.seq, tag=entry.record.tag,
                  status=D.ST_ERR_WATCHDOG, retried=retried, engine=engine)


def entry_of(env, job):
    for ring in (RING_HP, RING_NP):
        for entry in env.scoreboard.expected[ring]:
            if entry.job is job:
                return entry
    raise AssertionError(f"{job.label}: no expected record")


# ===========================================================================
# Base
# ===========================================================================
class WatchdogTest(TopTest):
    """WDOG_EXP and IRQ_STATUS.WATCHDOG are checked against the expiries
    that each scenario causes."""

    max_cycles = 300_000

    def start_model(self):
        self.model = error_regs.install(self.fw)
        self.expiries = 0

    async def clear_irq(self):
        """Clears every cause but RECORD, which the firmware model owns."""
        await self.fw.write_reg(D.REG_IRQ_STATUS, 0xFF & ~IRQ_RECORD)
        self.fw.irq_status_seen &= IRQ_RECORD

    async def expect_expiries(self, what, raised):
        fw = self.fw
        value = await fw.read_reg(D.REG_WDOG_EXP)
        if value != self.expiries:
            raise AssertionError(f"{what}: WDOG_EXP {value}, expected {self.expiries}")
        pending = await fw.read_reg(D.REG_IRQ_STATUS)
        seen = bool((fw.irq_status_seen | pending) & IRQ_WATCHDOG)
        if seen != raised:
            raise AssertionError(f"{what}: IRQ_STATUS.WATCHDOG {'set' if seen else 'clear'}")
        await self.clear_irq()

    async def set_limit(self, address, value):
        await self.fw.write_reg(address, value)
        readback = await self.fw.read_reg(address)
        if readback != value:
            raise AssertionError(f"register {address:#05x} reads {readback:#x}, written {value:#x}")


# ===========================================================================
# SCL watchdog
# ===========================================================================
class SclWatchdogTwice(WatchdogTest):
    """Every SCL job expires, is retried from memory, expires again and
    completes with ERR_WATCHDOG, RETRIED and ENGINE SCL; each job counts two
    expiries. A job after the limit is restored decodes normally."""

    limit = 0

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        limit = self.limit
        self.start_model()
        await fw.setup(hp_size=8, np_size=4, cq_size=16)
        probe = EngineProbe(env.dut)
        await self.expect_expiries("after reset", False)

        await self.set_limit(D.REG_WDOG_SCL, limit)
        batch = {RING_HP: [jobs.dci(164, 864, log2n=9, list_log2=3,
                                    label=f"DCI L8, WDOG_SCL {limit}"),
                           jobs.dci(64, 216, es_n0_db=1.0, label=f"DCI L1, WDOG_SCL {limit}")],
                 RING_NP: [jobs.pbch(list_log2=2, label=f"PBCH L4, WDOG_SCL {limit}")]}
        for ring, ring_jobs in batch.items():
            await fw.submit(ring, ring_jobs)
            for job in ring_jobs:
                entry = entry_of(env, job)
                entry.record = watchdog_failed(entry)
        await fw.wait_records(60_000)
        if len(probe.scl_jobs) != 6:
            raise AssertionError(f"WDOG_SCL {limit}: {len(probe.scl_jobs)} SCL acceptances for "
                                 "three jobs, each tried twice")
        self.expiries += 6
        await self.expect_expiries(f"WDOG_SCL {limit}", True)

        await self.set_limit(D.REG_WDOG_SCL, WDOG_DEFAULT)
        await fw.submit(RING_HP, [jobs.dci(164, 864, log2n=9, list_log2=3)])
        await fw.submit(RING_NP, [jobs.pbch()])
        await fw.wait_records(60_000)
        await self.expect_expiries("limit restored", False)
        await env.finish()


class SclWatchdogMidDecode(SclWatchdogTwice):
    """The same with a limit of 150 cycles, so each pass is abandoned in
    mid-decode and the next job follows at once."""

    limit = 150


class SclWatchdogOnce(WatchdogTest):
    """A job whose first SCL pass expires is retried from memory; the limit
    is raised while the LLRs are read again, so the retry decodes and the
    record is the model's with RETRIED set. One expiry is counted."""

    read_latency = (8, 24)

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        self.start_model()
        await fw.setup(hp_size=8, np_size=4, cq_size=16,
                       irq_enable=IRQ_RECORD | IRQ_WATCHDOG)
        probe = EngineProbe(env.dut)

        for job in (jobs.dci(164, 8192, log2n=9, list_log2=3, es_n0_db=-12.0,
                             label="DCI E8192 L8 at -12 dB"),
                    jobs.dci(100, 8192, log2n=8, list_log2=2, label="DCI E8192 L4")):
            await self.set_limit(D.REG_WDOG_SCL, 150)
            taken = len(probe.scl_jobs)
            await fw.submit(RING_HP, [job])
            reads = ReadWatch(env.monitor, job.desc.in_addr, job.desc.E)
            entry = entry_of(env, job)
            if entry.record.engine != ENGINE_SCL:
                raise AssertionError(f"{job.label}: model engine {entry.record.engine}")
            entry.record.retried = 1

            # raise the limit after the first expiry, while rate recovery reads again
            start = env.monitor.cycle
            while await fw.read_reg(D.REG_WDOG_EXP) != self.expiries + 1:
                if env.monitor.cycle - start > 20_000:
                    raise AssertionError(f"{job.label}: no SCL watchdog expiry")
            await self.set_limit(D.REG_WDOG_SCL, WDOG_DEFAULT)
            raised_at = probe.cycle
            await fw.wait_records(60_000)
            passes = probe.scl_jobs[taken:]
            if len(passes) != 2 or passes[1].accepted <= raised_at:
                raise AssertionError(f"{job.label}: SCL acceptances at "
                                     f"{[p.accepted for p in passes]}, limit raised at "
                                     f"{raised_at}; the retry must start after it")
            rows = probe.store_writes.get(passes[1].slot, [])
            if not any(passes[0].accepted < cycle < passes[1].accepted for cycle in rows):
                raise AssertionError(f"{job.label}: the retry was not read again into the store")
            if len(reads.ar_cycles) < 2:
                raise AssertionError(f"{job.label}: its LLR buffer was read from memory "
                                     f"{len(reads.ar_cycles)} times")
            self.expiries += 1
            await self.expect_expiries(job.label, True)
        await env.finish()


# ===========================================================================
# BP watchdog in mid-pass
# ===========================================================================
def bp_never_resolves(jobs, settings):
    """A DCI that the BP pass does not resolve within its cap and that SCL
    decodes, by the model."""
    for _ in range(SEARCH_TRIES):
        job = jobs.dci(164, 864, log2n=9, list_log2=3, es_n0_db=-4.0,
                       label="DCI N512 K164 at -4 dB", **bp_fields(bp_iter=63))
        llr = np.frombuffer(job.llr, dtype=np.int8).astype(np.int64)
        llr6, _ = ratercv.recover(llr, 164, 512)
        tables = codecon.build_tables(codecon.JOB_DCI, 9, 164, 864)
        result = bp.bp_decode(llr6, tables, job.desc.job_rntis(), settings=settings)
        if result.cls == BP_RESOLVED:
            continue
        decoded = scl_fixed.decode_scl(llr6, tables, 8, job.desc.job_rntis(), trace=False)
        if decoded.found:
            return job
    raise AssertionError(f"no frame that BP misses and SCL decodes in {SEARCH_TRIES} tries")


class BpWatchdogMidPass(WatchdogTest):
    """WDOG_BP set to the load plus four of the longest iterations ends the
    pass after some iterations: the job goes to SCL with class WATCHDOG,
    the iterations completed, and the model's SCL result. The iteration
    count lies between what the shortest and the longest iteration allow."""

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        self.start_model()
        await fw.setup(hp_size=8, np_size=4, cq_size=16)
        limit = BP_LOAD_CYCLES + 4 * BP_ITERATION_MAX
        await chosen_registers(fw, stable=0, osc=0, noprog=0, wdog=limit)
        settings = dataclasses.replace(CHOSEN, iter_cap=63, stable=0, osc=0, noprog=0)
        low = 2
        high = (limit - BP_LOAD_CYCLES) // BP_ITERATION_MIN
        batch = [bp_never_resolves(jobs, settings) for _ in range(2)]
        batch.append(jobs.noise(164, 864, -4.0, log2n=9, list_log2=3, label="noise candidate",
                                **bp_fields(bp_iter=63)))
        await fw.submit(RING_HP, batch)
        for job in batch:
            entry = entry_of(env, job)
            if entry.record.engine != ENGINE_SCL:
                raise AssertionError(f"{job.label}: model engine {entry.record.engine}")
            entry.resolve = self._any_count(entry.record, low, high)
        await fw.wait_records(100_000)
        counts = [record.bp_iters for _, record in env.scoreboard.matched[RING_HP][-3:]]
        self.logger.info(f"WDOG_BP {limit}: iterations completed {counts}, allowed {low} to "
                         f"{high}")
        self.expiries += 3
        await self.expect_expiries("BP watchdog", True)
        await chosen_registers(fw, wdog=WDOG_DEFAULT)
        await env.finish()

    @staticmethod
    def _any_count(record, low, high):
        choices = []
        for iterations in range(low, high + 1):
            choice = Record(**{**record.__dict__})
            choice.bp_class = BP_WATCHDOG
            choice.bp_iters = iterations
            choices.append(choice)
        return lambda scoreboard: choices


# ===========================================================================
# BP watchdog at its reset value
# ===========================================================================
def bp_iteration_cycles(log2n):
    """Longest BP iteration of the specification, 2n (ceil(N/256) + 3)."""
    return 2 * log2n * (-(-(1 << log2n) // 256) + 3)


def full_bp_pass(make_job, settings):
    """A job whose BP pass runs to its cap without resolving and that SCL
    decodes, by the model."""
    for _ in range(SEARCH_TRIES):
        job = make_job()
        desc = job.desc
        llr = np.frombuffer(job.llr, dtype=np.int8).astype(np.int64)
        llr6, _ = ratercv.recover(llr, desc.K, desc.N)
        job_type = codecon.JOB_DCI if desc.type == TYPE_DCI else codecon.JOB_PBCH
        tables = codecon.build_tables(job_type, desc.log2n, desc.K, desc.E)
        rntis = desc.job_rntis() if desc.type == TYPE_DCI else ()
        result = bp.bp_decode(llr6, tables, rntis, settings=settings)
        if result.cls == BP_RESOLVED or result.iters != settings.iter_cap:
            continue
        if scl_fixed.decode_scl(llr6, tables, 8, rntis, trace=False).found:
            return job
    raise AssertionError(f"no frame whose BP pass runs {settings.iter_cap} iterations and that "
                         f"SCL decodes in {SEARCH_TRIES} tries")


class BpWatchdogLongestPass(WatchdogTest):
    """With WDOG_BP at its reset value, BP passes of 63 iterations at N = 512
    (a DCI candidate and a PBCH job) run to the cap and go to SCL with
    the model's class and count. No expiry is counted, and each pass lasts
    at least 63 of the longest iterations."""

    iterations = 63

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        self.start_model()
        await fw.setup(hp_size=8, np_size=4, cq_size=16, irq_enable=IRQ_RECORD | IRQ_WATCHDOG)
        probe = EngineProbe(env.dut)
        limit = await fw.read_reg(D.REG_WDOG_BP)
        if limit != WDOG_DEFAULT:
            raise AssertionError(f"WDOG_BP reads {limit:#x} after reset, expected "
                                 f"{WDOG_DEFAULT:#x}")
        await self.expect_expiries("after reset", False)

        # early stops off, so only the cap ends each pass
        await chosen_registers(fw, stable=0, osc=0, noprog=0)
        cap = self.iterations
        settings = dataclasses.replace(CHOSEN, iter_cap=cap, stable=0, osc=0, noprog=0)
        fields = bp_fields(bp_iter=cap)
        candidates = [full_bp_pass(lambda: jobs.dci(164, 864, log2n=9, list_log2=3,
                                                    es_n0_db=-4.0,
                                                    label="DCI N512 K164 at -4 dB",
                                                    **fields), settings)]
        pbch = [full_bp_pass(lambda: jobs.pbch(864, log2n=9, list_log2=3, es_n0_db=-9.5,
                                               label="PBCH N512 at -9.5 dB", **fields),
                             settings)]

        taken = len(probe.bp_jobs)
        await fw.submit(RING_HP, candidates)
        await fw.submit(RING_NP, pbch)
        for job in candidates + pbch:
            record = entry_of(env, job).record
            if record.engine != ENGINE_SCL or record.bp_iters != cap or \
                    record.bp_class in (BP_RESOLVED, BP_WATCHDOG):
                raise AssertionError(f"{job.label}: model engine {record.engine}, BP class "
                                     f"{record.bp_class} after {record.bp_iters} iterations")
        await fw.wait_records(100_000)

        # pass lengths
        passes = probe.bp_jobs[taken:]
        if len(passes) != 2 or any(run.result is None for run in passes):
            raise AssertionError(f"{len(passes)} BP jobs for two passes, results at "
                                 f"{[run.result for run in passes]}")
        least = cap * bp_iteration_cycles(9)
        lengths = [run.result - run.accepted for run in passes]
        self.logger.info(f"WDOG_BP {limit}: {cap}-iteration passes of {lengths} cycles, at "
                         f"least {least} expected")
        if min(lengths) < least:
            raise AssertionError(f"BP passes of {lengths} cycles, shorter than {cap} iterations "
                                 f"of {bp_iteration_cycles(9)} cycles")
        await self.expect_expiries(f"{cap} iterations under WDOG_BP {limit}", False)
        await env.finish()


# ===========================================================================
# UCI watchdog
# ===========================================================================
class UciWatchdog(UciTest):
    """A UCI job expires at once with WDOG_UCI at 0 and in mid-encode with
    100 cycles; each completes with ERR_WATCHDOG after every write response
    of its buffer and counts one expiry. PBCH jobs between them decode, and
    a UCI job after the limit is restored encodes the model's image."""

    backpressure = 0.0

    async def scenario(self):
        fw, env = self.fw, self.env
        error_regs.install(fw)
        await self.start_uci()
        expiries = 0
        for limit in (0, 100):
            await fw.write_reg(D.REG_WDOG_UCI, limit)
            job = self.uci_job(1706, 8192, 10)
            job.label = f"UCI A1706 E8192, WDOG_UCI {limit}"
            await self.submit_uci(RING_NP, [job, self.jobs.pbch()])
            entry = entry_of(env, job)
            entry.record = watchdog_failed(entry, engine=ENGINE_NONE, retried=0)
            await fw.wait_records(60_000)
            expiries += 1
            value = await fw.read_reg(D.REG_WDOG_EXP)
            if value != expiries:
                raise AssertionError(f"WDOG_UCI {limit}: WDOG_EXP {value}, expected {expiries}")
        pending = await fw.read_reg(D.REG_IRQ_STATUS)
        if not (fw.irq_status_seen | pending) & IRQ_WATCHDOG:
            raise AssertionError("IRQ_STATUS.WATCHDOG not set by the UCI watchdog")

        await fw.write_reg(D.REG_WDOG_UCI, WDOG_UCI_DEFAULT)
        await self.submit_uci(RING_NP, [self.uci_job(1706, 8192, 10), self.jobs.pbch()])
        await env.finish()
        self.finish_check()
        if await fw.read_reg(D.REG_WDOG_EXP) != expiries:
            raise AssertionError("WDOG_EXP counted a UCI job under the reset limit")


@cocotb.test()
async def scl_watchdog_at_accept(dut):
    await run(SclWatchdogTwice)


@cocotb.test()
async def scl_watchdog_once(dut):
    await run(SclWatchdogOnce)


@cocotb.test()
async def bp_watchdog_mid_pass(dut):
    await run(BpWatchdogMidPass)


@cocotb.test()
async def bp_watchdog_longest_pass(dut):
    await run(BpWatchdogLongestPass)


@cocotb.test()
async def uci_watchdog(dut):
    await run(UciWatchdog)


@cocotb.test()
async def scl_watchdog_mid_decode(dut):
    await run(SclWatchdogMidDecode)
