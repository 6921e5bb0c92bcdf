# ---------------------------------------------------------------------------
# test_top_scl2.py : both SCL engines at the top level
# ---------------------------------------------------------------------------
import os
import random

import cocotb

from engines import (BOTH, CODE, NAMES, ONLY, SCL0, SCL1, check_choices,
                     check_commits_started, check_engine_tally, engine_summary, overlap, running,
                     scl_records, set_scl_enable, wait_until)
from occasion import as_occasion, member, share_buffer
from secded_code import CODE_W, column
from tb import error_regs
from tb.bp_setup import bp_fields, chosen_registers
from tb.defs import D
from tb.engine_probes import EngineProbe
from tb.env import TopTest, run
from tb.firmware import ENABLE_BIT
from test_top_ecc import ecc_failed, inject_value
from test_top_random import RandomTraffic
from test_top_watchdog import entry_of, watchdog_failed
from tmg_model.layout import (ENGINE_BP, ENGINE_SCL, ENGINE_SCL1, RING_HP, RING_NP,
                              SCL_ENGINES, ST_ABORTED)

WDOG_DEFAULT = 0x02000
FIRST_CLEAR = 1 << D.EF_VALID_BIT


# ===========================================================================
# Base
# ===========================================================================
class Scl2Test(TopTest):
    """Every record is the model's, with ENGINE 2 or 3 for an SCL result as
    SCL_EN allowed between the PI write and the record, and the engine of
    its leader for a follower. The probe stamps each engine's jobs."""

    max_cycles = 300_000
    read_latency = (1, 8)

    async def start(self, hp_size=32, np_size=8, cq_size=32):
        self.model = error_regs.install(self.fw)
        await self.fw.setup(hp_size=hp_size, np_size=np_size, cq_size=cq_size)
        self.probe = EngineProbe(self.env.dut, self.env.monitor)

    def long_dci(self, label="long DCI", **fields):
        return self.jobs.dci(164, 864, log2n=9, list_log2=3, es_n0_db=2.0, label=label, **fields)

    def mid_dci(self, label="DCI N256", **fields):
        return self.jobs.dci(100, 432, log2n=8, list_log2=3, es_n0_db=1.0, label=label, **fields)

    def pbch(self, label="PBCH L8", **fields):
        return self.jobs.pbch(list_log2=3, es_n0_db=-2.0, label=label, **fields)

    def committed_waiting(self, engine):
        """A job is committed to `engine` and has not started, behind a running one."""
        return (self.env.commits.count(engine) > len(self.probe.jobs_of(engine))
                and running(self.probe, engine))

    def published_after(self, cycle):
        return [(entry, record) for ring in (RING_HP, RING_NP)
                for entry, record in self.env.scoreboard.matched[ring]
                if entry.published > cycle]

    async def expect_expiries(self, what):
        value = await self.fw.read_reg(D.REG_WDOG_EXP)
        if value != self.model.wdog_expiries:
            raise AssertionError(f"{what}: WDOG_EXP {value}, expected {self.model.wdog_expiries}")

    def report(self):
        self.logger.info(engine_summary(self.env, self.probe))

    def check_choices(self, what):
        checked, skipped = check_choices(self.env, self.probe)
        self.logger.info(f"{what}: {checked} commits checked against the choice rule, "
                         f"{skipped} too close to another event to tell")
        if not checked:
            raise AssertionError(f"{what}: no commit could be checked against the choice rule")


# ===========================================================================
# Both engines at once
# ===========================================================================
class BothEnginesBusy(Scl2Test):
    """Long L = 8 DCI candidates and PBCH jobs keep both engines busy at
    once. Every record is the model's, both ENGINE codes are seen, every
    commit starts on its engine, and each engine's results match the
    records that name it."""

    async def scenario(self):
        fw, env = self.fw, self.env
        await self.start()
        probe = self.probe
        await fw.submit(RING_HP, [self.long_dci(f"long DCI {n}") for n in range(8)]
                        + [self.mid_dci(f"DCI N256 {n}") for n in range(4)])
        await fw.submit(RING_NP, [self.pbch(f"PBCH {n}") for n in range(3)])
        await env.finish()
        self.report()
        seen = env.scoreboard.engines_seen()
        if not (seen[ENGINE_SCL] and seen[ENGINE_SCL1]):
            raise AssertionError(f"records carry ENGINE {dict(seen)}, not both SCL engines")
        if not overlap(probe):
            raise AssertionError("the two SCL engines never decoded at the same time")
        check_commits_started(env, probe, "both engines busy")
        check_engine_tally(env, probe, "both engines busy")
        self.check_choices("both engines busy")


# ===========================================================================
# SCL_EN in mid-traffic
# ===========================================================================
class DisableMidTraffic(Scl2Test):
    """SCL1 is disabled while it runs a job and holds another committed to
    it: both finish there, no job is committed to SCL1 after the write, and
    the jobs published after it carry ENGINE 2 only. SCL1 takes jobs again
    after it is enabled. Then the same for SCL0."""

    async def scenario(self):
        fw, env = self.fw, self.env
        await self.start()
        for engine in (SCL1, SCL0):
            other = 1 - engine
            await fw.submit(RING_HP, [self.long_dci(f"long DCI {n}") for n in range(6)])
            await fw.submit(RING_NP, [self.pbch("PBCH")])
            await wait_until(env, lambda: self.committed_waiting(engine), 60_000,
                             f"a job committed to {NAMES[engine]} behind a running one")
            written = await set_scl_enable(fw, ONLY[other])
            pending = (env.commits.count(engine, last=written)
                       - sum(1 for job in self.probe.jobs_of(engine) if job.accepted <= written))
            self.logger.info(f"{NAMES[engine]} disabled at cycle {written} with {pending} "
                             "committed jobs not yet started")

            await fw.submit(RING_HP, [self.mid_dci(f"DCI N256 {n}") for n in range(4)])
            await fw.submit(RING_NP, [self.pbch("PBCH")])
            await fw.wait_records(200_000)
            env.commits.check()
            late = env.commits.count(engine, first=written + 3)
            started = [job for job in self.probe.jobs_of(engine) if job.accepted > written]
            if late or len(started) != pending:
                raise AssertionError(f"{NAMES[engine]} disabled at cycle {written}: {late} "
                                     f"commits after it, {len(started)} jobs started after it, "
                                     f"{pending} were committed before it")
            unanswered = [job.accepted for job in self.probe.jobs_of(engine) if job.result is None]
            if unanswered:
                raise AssertionError(f"{NAMES[engine]} jobs accepted at {unanswered} never ended")
            if not any(job.accepted > written for job in self.probe.jobs_of(other)):
                raise AssertionError(f"{NAMES[other]} took no job after {NAMES[engine]} was "
                                     "disabled")
            wrong = [entry.seq for entry, record in self.published_after(written)
                     if record.engine == CODE[engine]]
            if wrong:
                raise AssertionError(f"records of seq {wrong}, published after the disable, "
                                     f"carry ENGINE {CODE[engine]}")

            enabled = await set_scl_enable(fw, BOTH)
            await fw.submit(RING_HP, [self.long_dci(f"long DCI {n}") for n in range(3)])
            await fw.wait_records(100_000)
            if not any(job.accepted > enabled for job in self.probe.jobs_of(engine)):
                raise AssertionError(f"{NAMES[engine]} took no job after it was enabled again")
        await env.finish()
        self.report()
        check_commits_started(env, self.probe, "disable in mid-traffic")
        check_engine_tally(env, self.probe, "disable in mid-traffic")
        self.check_choices("disable in mid-traffic")


class WriteZero(Scl2Test):
    """A write of 0 to SCL_EN while both engines run leaves SCL0 enabled and
    reads 0x1, also from SCL1 alone; a write of 0 without PSTRB[0] changes
    nothing. Traffic goes on, and the jobs published after it run on SCL0."""

    async def scenario(self):
        fw, env = self.fw, self.env
        await self.start()
        await fw.submit(RING_HP, [self.long_dci(f"long DCI {n}") for n in range(5)])
        await fw.submit(RING_NP, [self.pbch("PBCH")])
        await wait_until(env, lambda: running(self.probe, SCL1), 60_000, "a job on SCL1")
        written = await set_scl_enable(fw, 0x0, expected=0x1)
        await set_scl_enable(fw, 0x0, strb=0xE, expected=0x1)
        await set_scl_enable(fw, 0x2, strb=0x1, expected=0x2)
        await set_scl_enable(fw, 0x0, strb=0x1, expected=0x1)
        await set_scl_enable(fw, 0xFFFF_FFFC, strb=0xF, expected=0x1)
        last = env.monitor.cycle

        await fw.submit(RING_HP, [self.mid_dci(f"DCI N256 {n}") for n in range(4)])
        await fw.submit(RING_NP, [self.pbch("PBCH")])
        await fw.wait_records(200_000)
        env.commits.check()
        if env.commits.count(SCL1, first=last + 3):
            raise AssertionError("jobs committed to SCL1 after SCL_EN was left at 0x1")
        wrong = [entry.seq for entry, record in self.published_after(last)
                 if record.engine == ENGINE_SCL1]
        if wrong:
            raise AssertionError(f"records of seq {wrong} carry ENGINE 3 after SCL_EN 0x1")
        self.logger.info(f"SCL_EN written 0 at cycle {written}")
        await set_scl_enable(fw, BOTH)
        await env.finish()
        self.report()
        check_commits_started(env, self.probe, "write of zero")


# ===========================================================================
# Watchdog and store errors per engine
# ===========================================================================
class WatchdogEachEngine(Scl2Test):
    """With one engine enabled at a time: WDOG_SCL 0 makes each job expire,
    retry and expire again on that engine (ERR_WATCHDOG with its ENGINE),
    and a limit of 150 raised after the first expiry lets the retry decode
    (RETRIED set). Then both engines expire jobs at once; WDOG_EXP counts
    the expiries of both, as the probe sees them on each engine."""

    read_latency = (8, 24)

    async def scenario(self):
        fw, env = self.fw, self.env
        await self.start(hp_size=8, np_size=4, cq_size=16)
        probe = self.probe
        for engine in (SCL0, SCL1):
            await set_scl_enable(fw, ONLY[engine])
            await fw.write_reg(D.REG_WDOG_SCL, 0)
            batch = {RING_HP: [self.long_dci(f"long DCI, {NAMES[engine]} expires")],
                     RING_NP: [self.jobs.pbch(list_log2=2, label=f"PBCH, {NAMES[engine]} "
                                              "expires")]}
            before = list(probe.expiries)
            for ring, jobs in batch.items():
                await fw.submit(ring, jobs)
                for job in jobs:
                    entry = entry_of(env, job)
                    entry.record = watchdog_failed(entry)
            await fw.wait_records(60_000)
            self.model.expiry(4)
            await self.expect_expiries(f"WDOG_SCL 0 on {NAMES[engine]}")
            counted = [probe.expiries[lane] - before[lane] for lane in (SCL0, SCL1)]
            if counted[engine] != 4 or counted[1 - engine]:
                raise AssertionError(f"expiries per engine {counted} with only {NAMES[engine]} "
                                     "enabled, 4 expected on it")
            for _, record in env.scoreboard.matched[RING_HP][-1:] + \
                    env.scoreboard.matched[RING_NP][-1:]:
                if record.engine != CODE[engine]:
                    raise AssertionError(f"ERR_WATCHDOG record with ENGINE {record.engine}, "
                                         f"only {NAMES[engine]} enabled")

            await fw.write_reg(D.REG_WDOG_SCL, 150)
            job = self.jobs.dci(164, 8192, log2n=9, list_log2=3, es_n0_db=-12.0,
                                label=f"DCI E8192 L8, one expiry on {NAMES[engine]}")
            await fw.submit(RING_HP, [job])
            entry_of(env, job).record.retried = 1
            first = probe.expiries[engine]
            await wait_until(env, lambda: probe.expiries[engine] > first, 20_000,
                             f"an expiry on {NAMES[engine]}")
            await fw.write_reg(D.REG_WDOG_SCL, WDOG_DEFAULT)
            await fw.wait_records(60_000)
            self.model.expiry(1)
            await self.expect_expiries(f"one expiry on {NAMES[engine]}")

        # both engines, each counting its own jobs
        await set_scl_enable(fw, BOTH)
        await fw.write_reg(D.REG_WDOG_SCL, 0)
        before = list(probe.expiries)
        batch = [self.long_dci(f"long DCI {n}, both engines expire") for n in range(4)]
        await fw.submit(RING_HP, batch)
        pbch = [self.jobs.pbch(list_log2=2, label=f"PBCH {n}, both engines expire")
                for n in range(2)]
        await fw.submit(RING_NP, pbch)
        for job in batch + pbch:
            entry = entry_of(env, job)
            entry.record = watchdog_failed(entry)
        await fw.wait_records(60_000)
        counted = [probe.expiries[lane] - before[lane] for lane in (SCL0, SCL1)]
        self.model.expiry(12)
        await self.expect_expiries("both engines")
        if sum(counted) != 12 or not all(counted):
            raise AssertionError(f"expiries per engine {counted}, 12 in all on both expected")
        await fw.write_reg(D.REG_WDOG_SCL, WDOG_DEFAULT)
        await fw.submit(RING_HP, [self.long_dci("long DCI after the limit is restored")])
        await env.finish()
        await self.expect_expiries("limit restored")
        self.report()


class UncorrectableEachLoader(Scl2Test):
    """A double-bit store upset found by the load of each SCL engine alone
    retries the job, and ECC_FIRST.ENGINE names that engine; a persistent
    one ends the job with ERR_ECC and the engine's ENGINE code. A BP load
    names BP. With both engines on and one busy, the upset of the next job
    is found by the other engine, which ECC_FIRST names."""

    async def scenario(self):
        fw, env = self.fw, self.env
        await self.start(hp_size=8, np_size=4, cq_size=16)
        probe, model, rng = self.probe, self.model, env.rng
        await chosen_registers(fw)

        for engine in (SCL0, SCL1):
            await set_scl_enable(fw, ONLY[engine])
            await self.clear_first()
            bit0, bit1 = rng.sample(range(CODE_W), 2)
            await fw.write_reg(D.REG_ECC_INJECT, inject_value(bit0, bit1, double=True))
            job = self.mid_dci(f"DCI N256, upset loaded by {NAMES[engine]}")
            passes = len(probe.jobs_of(engine))
            await fw.submit(RING_HP, [job])
            entry_of(env, job).record.retried = 1
            await fw.wait_records(60_000)
            model.inject_taken()
            model.store_error(True, column(bit0) ^ column(bit1), CODE[engine])
            await self.expect_errors(f"upset loaded by {NAMES[engine]}")
            ran = probe.jobs_of(engine)[passes:]
            if len(ran) != 2 or ran[0].status != D.ST_ERR_ECC:
                raise AssertionError(f"{job.label}: passes on {NAMES[engine]} with statuses "
                                     f"{[p.status for p in ran]}, an ERR_ECC load then a decode "
                                     "expected")

            # every write flipped: the retry fails too
            await fw.write_reg(D.REG_ECC_INJECT, inject_value(bit0, bit1, double=True,
                                                                persist=True))
            job = self.mid_dci(f"DCI N256, every row upset, {NAMES[engine]}")
            await fw.submit(RING_HP, [job])
            entry = entry_of(env, job)
            entry.record = ecc_failed(entry)
            await fw.wait_records(60_000)
            await fw.write_reg(D.REG_ECC_INJECT, 0)
            counted = await fw.read_reg(D.REG_ECC_UNCORR)
            if counted < model.counts[D.REG_ECC_UNCORR] + 2:
                raise AssertionError(f"ECC_UNCORR {counted} after two failed loads, "
                                     f"{model.counts[D.REG_ECC_UNCORR]} before")
            model.expect_count(D.REG_ECC_UNCORR, counted)
            await self.expect_errors(f"every row upset, {NAMES[engine]}")

        # the BP loader
        await set_scl_enable(fw, BOTH)
        await self.clear_first()
        bit0, bit1 = rng.sample(range(CODE_W), 2)
        await fw.write_reg(D.REG_ECC_INJECT, inject_value(bit0, bit1, double=True))
        job = self.jobs.dci(64, 432, es_n0_db=4.0, list_log2=3, label="DCI resolved by BP, upset",
                            **bp_fields())
        await fw.submit(RING_HP, [job])
        entry = entry_of(env, job)
        if entry.record.engine != ENGINE_BP:
            raise AssertionError(f"{job.label}: the model reports ENGINE {entry.record.engine}")
        entry.record.retried = 1
        await fw.wait_records(60_000)
        model.inject_taken()
        model.store_error(True, column(bit0) ^ column(bit1), D.ENG_BP)
        await self.expect_errors("upset loaded by BP")

        # both engines on: the upset job goes to the idle engine
        await self.clear_first()
        busy = self.long_dci("long DCI that keeps one engine busy")
        await fw.submit(RING_HP, [busy])
        await wait_until(env, lambda: any(running(probe, lane) for lane in (SCL0, SCL1)), 20_000,
                         "the long job started")
        taken = [len(probe.jobs_of(lane)) for lane in (SCL0, SCL1)]
        bit0, bit1 = rng.sample(range(CODE_W), 2)
        await fw.write_reg(D.REG_ECC_INJECT, inject_value(bit0, bit1, double=True))
        job = self.mid_dci("DCI N256 upset, beside the long job")
        await fw.submit(RING_HP, [job])
        entry_of(env, job).record.retried = 1
        await fw.wait_records(60_000)
        failed = [(lane, run) for lane in (SCL0, SCL1)
                  for run in probe.jobs_of(lane)[taken[lane]:] if run.status == D.ST_ERR_ECC]
        if len(failed) != 1:
            raise AssertionError(f"{len(failed)} failed loads seen for one upset")
        engine = failed[0][0]
        model.inject_taken()
        model.store_error(True, column(bit0) ^ column(bit1), CODE[engine])
        await self.expect_errors(f"upset found by {NAMES[engine]} beside the long job")
        self.logger.info(f"the upset beside the long job was loaded by {NAMES[engine]}")
        await env.finish()
        self.report()

    async def clear_first(self):
        await self.fw.write_reg(D.REG_ECC_FIRST, FIRST_CLEAR, strb=0x8)

    async def expect_errors(self, what):
        fw, model = self.fw, self.model
        for address, name in ((D.REG_ECC_CORR, "ECC_CORR"), (D.REG_ECC_UNCORR, "ECC_UNCORR"),
                              (D.REG_ECC_INJECT, "ECC_INJECT")):
            value = await fw.read_reg(address)
            expected = model.apb_read(address)[0]
            if value != expected:
                raise AssertionError(f"{what}: {name} {value:#x}, expected {expected:#x}")
        problem = model.first_differences(await fw.read_reg(D.REG_ECC_FIRST))
        if problem:
            raise AssertionError(f"{what}: {problem}")


# ===========================================================================
# Abort, PBCH and occasions
# ===========================================================================
class AbortBothBusy(Scl2Test):
    """The high-priority ring is aborted while both engines decode its jobs
    and PBCH jobs run beside them: every accepted job completes with its
    result or ABORTED, both engines return to idle, and the ring set up
    again runs jobs on both engines."""

    read_latency = (2, 12)

    async def scenario(self):
        fw, env = self.fw, self.env
        await self.start(hp_size=16, np_size=8, cq_size=16)
        probe = self.probe
        await chosen_registers(fw)
        hp = [self.long_dci(f"long DCI {n}") for n in range(7)]
        hp += [self.jobs.dci(164, 864, log2n=9, list_log2=3, es_n0_db=-4.0,
                             label=f"DCI with a BP miss {n}", **bp_fields()) for n in range(3)]
        await fw.submit(RING_HP, hp)
        await fw.submit(RING_NP, [self.pbch(f"PBCH {n}") for n in range(3)])
        await wait_until(env, lambda: running(probe, SCL0) and running(probe, SCL1), 60_000,
                         "both engines decoding")
        self.logger.info(f"abort at cycle {env.monitor.cycle} with both engines decoding")
        status, unfetched = await fw.abort(RING_HP)
        fw.resync_after_abort(RING_HP, unfetched)
        await fw.wait_records(100_000)
        left = [(NAMES[job.engine], job.accepted) for job in probe.scl_jobs if job.result is None]
        if left:
            raise AssertionError(f"SCL jobs without a result after the drain: {left}")
        statuses = [record.status for _, record in env.scoreboard.matched[RING_HP]]
        self.logger.info(f"{statuses.count(ST_ABORTED)} of {len(statuses)} records ABORTED")

        aborted_at = env.monitor.cycle
        await fw.resize_ring(RING_HP, 16)
        await fw.write_ctrl(ENABLE_BIT[RING_HP] | ENABLE_BIT[RING_NP])
        await fw.submit(RING_HP, [self.long_dci(f"long DCI after the abort {n}")
                                  for n in range(4)])
        await env.finish()
        for engine in (SCL0, SCL1):
            if not any(job.accepted > aborted_at for job in probe.jobs_of(engine)):
                raise AssertionError(f"{NAMES[engine]} took no job after the drain")
        self.report()


class PbchBesideDci(Scl2Test):
    """PBCH jobs on the normal ring, with BP off and with a BP miss, beside
    DCI candidates on the high-priority ring; PBCH and DCI are each decoded
    by both engines."""

    async def scenario(self):
        fw, env = self.fw, self.env
        await self.start(hp_size=32, np_size=8, cq_size=32)
        await chosen_registers(fw)
        for index in range(4):
            await fw.submit(RING_HP, [self.long_dci(f"long DCI {index}a"),
                                      self.mid_dci(f"DCI N256 {index}b")])
            await fw.submit(RING_NP, [
                self.pbch(f"PBCH {index}"),
                self.jobs.pbch(list_log2=3, es_n0_db=-6.0, label=f"PBCH with BP {index}",
                               **bp_fields())])
            await env.cycles(300 * index)
        await env.finish()
        self.report()
        for ring, name in ((RING_NP, "PBCH"), (RING_HP, "DCI")):
            engines = {record.engine for _, record in scl_records(self.env, (ring,))}
            if not set(SCL_ENGINES) <= engines:
                raise AssertionError(f"{name} records carry ENGINE {sorted(engines)}, not both "
                                     "SCL engines")
        check_commits_started(env, self.probe, "PBCH beside DCI")
        self.check_choices("PBCH beside DCI")


class OccasionsBothEngines(Scl2Test):
    """Two occasions back to back, BP on in the first and off in the second,
    each with four groups of a leader and two followers: the followers copy
    their leader's ENGINE, and followers of both engines are seen."""

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        await self.start(hp_size=64, np_size=8, cq_size=32)
        await chosen_registers(fw)
        occasions = []
        for name, fields, es_n0_db in (("A", bp_fields(), -3.0), ("B", {}, 1.0)):
            members = []
            for index in range(4):
                base = jobs.dci(64 + 8 * index, 432, list_log2=3, rntis=[0x1000 + index],
                                tx_rnti=0x2000 + index, es_n0_db=es_n0_db,
                                label=f"{name}{index} leader", **fields)
                share_buffer(fw, [base])
                members += [base, member(jobs, base, [0x2000 + index],
                                         label=f"{name}{index} follower for its DCI"),
                            member(jobs, base, [0x3000 + index, 0x1000 + index],
                                   label=f"{name}{index} follower")]
            members.append(self.long_dci(f"{name} long candidate alone"))
            occasions.append(as_occasion(members))
        for occasion in occasions:
            for job in occasion:
                fw.stage(RING_HP, job)
        await fw.publish(RING_HP)
        await env.finish()
        self.report()
        followers = [(entry, record) for entry, record in env.scoreboard.matched[RING_HP]
                     if record.follower]
        engines = {record.engine for _, record in followers}
        if len(followers) != 16 or not set(SCL_ENGINES) <= engines:
            raise AssertionError(f"{len(followers)} follower records with ENGINE "
                                 f"{sorted(engines)}; 16 with both SCL engines expected")
        for entry, record in followers:
            leader = env.scoreboard.matched_record(RING_HP, entry.leader_seq)
            if record.engine != leader.engine:
                raise AssertionError(f"follower seq {entry.seq} ENGINE {record.engine}, its "
                                     f"leader {leader.engine}")


# ===========================================================================
# Random traffic
# ===========================================================================
class RandomBothEngines(RandomTraffic):
    """Random occasions, groups and PBCH batches with BP on and off, 30 %
    backpressure and rings that wrap, while SCL_EN is written now and then
    with every value, 0 included. Both ENGINE codes must be seen."""

    DEFAULTS = {"TB_JOBS": "48", "TB_BP": "0.4", "TB_GROUPS": "0.5"}

    async def scenario(self):
        for name, value in self.DEFAULTS.items():
            os.environ.setdefault(name, value)
        rng = random.Random(self.env.rng.getrandbits(32))
        toggler = cocotb.start_soon(self.toggle(rng))
        try:
            await RandomTraffic.scenario(self)
        finally:
            toggler.cancel()
        seen = self.env.scoreboard.engines_seen()
        self.logger.info(f"records by ENGINE {dict(sorted(seen.items()))}, SCL_EN writes "
                         f"{self.toggles}")
        if not (seen[ENGINE_SCL] and seen[ENGINE_SCL1]):
            raise AssertionError(f"records carry ENGINE {dict(seen)}, not both SCL engines")

    async def toggle(self, rng):
        self.toggles = 0
        while True:
            await self.env.cycles(rng.randint(200, 4000))
            value = rng.choice((0x3, 0x3, 0x1, 0x2, 0x0))
            await self.fw.write_reg(D.REG_SCL_EN, value)
            self.toggles += 1


@cocotb.test()
async def both_engines_busy(dut):
    await run(BothEnginesBusy)


@cocotb.test()
async def disable_mid_traffic(dut):
    await run(DisableMidTraffic)


@cocotb.test()
async def write_zero(dut):
    await run(WriteZero)


@cocotb.test()
async def watchdog_each_engine(dut):
    await run(WatchdogEachEngine)


@cocotb.test()
async def uncorrectable_each_loader(dut):
    await run(UncorrectableEachLoader)


@cocotb.test()
async def abort_both_busy(dut):
    await run(AbortBothBusy)


@cocotb.test()
async def pbch_beside_dci(dut):
    await run(PbchBesideDci)


@cocotb.test()
async def occasions_both_engines(dut):
    await run(OccasionsBothEngines)


@cocotb.test()
async def random_both_engines(dut):
    await run(RandomBothEngines)
