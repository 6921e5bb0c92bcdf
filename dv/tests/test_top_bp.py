# ---------------------------------------------------------------------------
# test_top_bp.py : BP pass at the top level
# ---------------------------------------------------------------------------
import cocotb

from tb.defs import D
from tb.env import TopTest, run
from tb.firmware import ABORT_BIT, ENABLE_BIT
from tb.bp_setup import CHOSEN, THRESHOLD_DB, bp_fields, bp_outcome, chosen_registers
from tb.probes import ReadWatch
from tmg_model import bp
from tmg_model.layout import (BP_CONVERGED, BP_NOT_RUN, BP_OSCILLATION, BP_RESOLVED,
                              BP_UNCONVERGED, BP_WATCHDOG, ENGINE_BP, ENGINE_SCL, RING_HP,
                              RING_NP, SCL_ENGINES, ST_ABORTED, TERM_BOTH, TERM_CRC, TERM_G,
                              Record)

DCI_SHAPES = [(36, 108), (48, 216), (64, 216), (64, 432), (88, 864), (124, 432), (164, 864),
              (60, 1728)]
FIRST_ITERATIONS = 3
SEARCH_TRIES = 400


def job_settings(job, **registers):
    desc = job.desc
    values = dict(term=desc.term, iter_cap=desc.bp_iter, scale=desc.bp_scale,
                  shift=CHOSEN.shift, stable=CHOSEN.stable, osc=CHOSEN.osc, noprog=CHOSEN.noprog)
    values.update(registers)
    return bp.BpSettings(**values)


def find_job(make, wanted, what, **registers):
    """First job from make() whose BP pass ends with class `wanted`."""
    for _ in range(SEARCH_TRIES):
        job = make()
        result = bp_outcome(job, job_settings(job, **registers))
        if result.cls == wanted:
            job.label = f"{what} ({bp.CLASS_NAMES[wanted]}, {result.iters} iterations)"
            return job
    raise AssertionError(f"no {what} with BP class {bp.CLASS_NAMES[wanted]} in "
                         f"{SEARCH_TRIES} tries")


def predicted(job):
    return job.notes["predicted"]


def expect_class(job, bp_class, engine=None, max_iters=None, iters=None):
    """The model's record of a job has the BP class the test set out to reach."""
    record = predicted(job)
    problems = []
    if record.bp_class != bp_class:
        problems.append(f"class {record.bp_class}, wanted {bp_class}")
    if engine is not None and record.engine != engine:
        problems.append(f"engine {record.engine}, wanted {engine}")
    if max_iters is not None and record.bp_iters > max_iters:
        problems.append(f"{record.bp_iters} iterations, at most {max_iters} wanted")
    if iters is not None and record.bp_iters != iters:
        problems.append(f"{record.bp_iters} iterations, wanted {iters}")
    if problems:
        raise AssertionError(f"{job.label}: " + ", ".join(problems))


def classes_seen(env, ring):
    return sorted({record.bp_class for _, record in env.scoreboard.matched[ring]})


# ===========================================================================
# Noise-free and AWGN frames
# ===========================================================================
class BpNoiseFree(TopTest):
    """Noise-free DCI and PBCH frames with BP on are resolved by BP in the
    first iterations and reported with ENGINE BP."""

    max_cycles = 150_000

    async def scenario(self):
        fw, jobs = self.fw, self.jobs
        await fw.setup(hp_size=32, np_size=8, cq_size=32)
        await chosen_registers(fw)
        candidates = []
        for index, (K, E) in enumerate(DCI_SHAPES):
            rntis = [jobs.rnti() for _ in range(1 + index % 4)]
            candidates.append(jobs.dci(K, E, rntis=rntis, tx_rnti=rntis[-1],
                                       list_log2=index % 4, **bp_fields()))
        pbch = [jobs.pbch(list_log2=0, **bp_fields()), jobs.pbch(list_log2=3, **bp_fields())]
        await fw.submit(RING_NP, pbch)
        await fw.submit(RING_HP, candidates)
        for job in candidates + pbch:
            expect_class(job, BP_RESOLVED, ENGINE_BP, max_iters=FIRST_ITERATIONS)
        await self.env.finish()


class BpAwgnSweep(TopTest):
    """DCIs over AWGN below, at and above the SCL BLER 1e-3 point with the
    chosen BP settings: every record as the model predicts, whichever engine."""

    max_cycles = 400_000

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        await fw.setup(hp_size=32, np_size=8, cq_size=16)
        await chosen_registers(fw)
        for E, threshold in THRESHOLD_DB.items():
            for offset in (-2.0, 0.0, 1.5):
                batch = [jobs.dci(64, E, es_n0_db=threshold + offset, list_log2=3,
                                  label=f"DCI E{E} at {threshold + offset:+.2f} dB",
                                  **bp_fields()) for _ in range(4)]
                await fw.submit(RING_HP, batch)
        await fw.submit(RING_NP, [jobs.pbch(es_n0_db=-6.0, list_log2=3, **bp_fields())])
        await env.finish()
        engines = {ENGINE_SCL if record.engine in SCL_ENGINES else record.engine
                   for _, record in env.scoreboard.matched[RING_HP]}
        if not {ENGINE_BP, ENGINE_SCL} <= engines:
            raise AssertionError(f"the sweep reached engines {sorted(engines)}, not both BP and "
                                 "SCL")


class BpTermModes(TopTest):
    """Each termination mode on a noise-free frame, a frame at the threshold
    and a frame sent to an RNTI outside the list."""

    max_cycles = 200_000

    async def scenario(self):
        fw, jobs = self.fw, self.jobs
        await fw.setup(hp_size=32, np_size=8, cq_size=16)
        await chosen_registers(fw)
        for term in (TERM_G, TERM_CRC, TERM_BOTH):
            fields = bp_fields(term=term)
            batch = [jobs.dci(64, 216, label=f"TERM {term} noise-free", **fields),
                     jobs.dci(64, 216, es_n0_db=THRESHOLD_DB[216],
                              label=f"TERM {term} at threshold", **fields),
                     jobs.dci(88, 432, rntis=[0x1357], tx_rnti=0x2468,
                              label=f"TERM {term} other RNTI", **fields)]
            await fw.submit(RING_HP, batch)
            expect_class(batch[0], BP_RESOLVED, ENGINE_BP)
            # a valid codeword for another RNTI passes the G-matrix test only
            expect_class(batch[2], BP_CONVERGED if term == TERM_G else predicted(batch[2]).bp_class)
            if predicted(batch[2]).found:
                raise AssertionError(f"{batch[2].label} reported as found by the model")
        await self.env.finish()


# ===========================================================================
# Termination classes
# ===========================================================================
class BpClasses(TopTest):
    """Every BP class reached on purpose: converged (G-matrix mode and the
    stable count), oscillation, unconverged by no progress and by the cap,
    watchdog with a limit of 0 and of 40 cycles; each miss then goes to SCL."""

    max_cycles = 400_000

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        await fw.setup(hp_size=32, np_size=8, cq_size=16)

        # converged and no progress with the chosen registers
        await chosen_registers(fw)
        converged_g = jobs.dci(64, 216, rntis=[0x0101], tx_rnti=0x0202,
                               label="G mode, other RNTI", **bp_fields(term=TERM_G))
        converged_stable = jobs.dci(64, 216, rntis=[0x0101], tx_rnti=0x0202,
                                    label="CRC mode, other RNTI", **bp_fields(term=TERM_CRC))
        stuck = find_job(lambda: jobs.noise(64, 216, THRESHOLD_DB[216], **bp_fields()),
                         BP_UNCONVERGED, "noise candidate")
        batch = [converged_g, converged_stable, stuck]
        await fw.submit(RING_HP, batch)
        expect_class(converged_g, BP_CONVERGED, ENGINE_SCL)
        expect_class(converged_stable, BP_CONVERGED, ENGINE_SCL)
        expect_class(stuck, BP_UNCONVERGED, ENGINE_SCL, max_iters=CHOSEN.iter_cap - 1)
        await fw.wait_records(100_000)

        # oscillation, counted from its first return with no-progress off
        await chosen_registers(fw, osc=1, noprog=0)
        oscillating = find_job(
            lambda: jobs.dci(64, 216, es_n0_db=-1.5, **bp_fields(bp_iter=40)),
            BP_OSCILLATION, "DCI at -1.5 dB", osc=1, noprog=0)
        await fw.submit(RING_HP, [oscillating])
        expect_class(oscillating, BP_OSCILLATION, ENGINE_SCL)
        await fw.wait_records(100_000)

        # the iteration cap, with every other rule off
        await chosen_registers(fw, stable=0, osc=0, noprog=0)
        capped = [jobs.noise(64, 216, THRESHOLD_DB[216], label=f"noise, cap {cap}",
                             **bp_fields(bp_iter=cap)) for cap in (1, 2, 7)]
        capped.append(jobs.dci(164, 864, es_n0_db=-8.0, label="DCI far below, cap 3",
                               **bp_fields(bp_iter=3)))
        await fw.submit(RING_HP, capped)
        for job in capped:
            record = predicted(job)
            if record.bp_class == BP_UNCONVERGED and record.bp_iters != job.desc.bp_iter:
                raise AssertionError(f"{job.label}: unconverged after {record.bp_iters} "
                                     "iterations with every rule but the cap off")
        for job in capped[:3]:
            expect_class(job, BP_UNCONVERGED, ENGINE_SCL, iters=job.desc.bp_iter)
        await fw.wait_records(100_000)

        # watchdog: a limit of 0 expires at acceptance, and 40 cycles is below
        # the 32-cycle load plus one iteration of at least 36 cycles at N = 512
        for limit in (0, 40):
            await chosen_registers(fw, wdog=limit)
            batch = [jobs.dci(164, 864, label=f"WDOG_BP {limit} noise-free", **bp_fields()),
                     jobs.dci(164, 864, es_n0_db=-6.0, label=f"WDOG_BP {limit} AWGN",
                              **bp_fields())]
            await fw.submit(RING_HP, batch)
            for job in batch:
                expect_class(job, BP_WATCHDOG, ENGINE_SCL, iters=0)
            await fw.wait_records(100_000)
        await chosen_registers(fw, wdog=0x02000)
        wdog_exp = await fw.read_reg(D.REG_WDOG_EXP)
        if wdog_exp != 4:
            raise AssertionError(f"WDOG_EXP {wdog_exp} after four BP watchdog expiries")
        await env.finish()
        seen = classes_seen(env, RING_HP)
        for wanted in (BP_CONVERGED, BP_OSCILLATION, BP_UNCONVERGED, BP_WATCHDOG):
            if wanted not in seen:
                raise AssertionError(f"BP class {wanted} never reported; classes seen {seen}")


class BpShiftScale(TopTest):
    """BP_SHIFT 0, 1 and 2, each with scales 4, 8, 12 and 16, on frames near
    the threshold and one noise-free frame."""

    max_cycles = 300_000

    async def scenario(self):
        fw, jobs = self.fw, self.jobs
        await fw.setup(hp_size=32, np_size=8, cq_size=16)
        for shift in (0, 1, 2):
            await chosen_registers(fw, shift=shift)
            batch = [jobs.dci(64, 432, es_n0_db=-3.0, label=f"shift {shift} scale {scale}",
                              **bp_fields(bp_scale=scale)) for scale in (4, 8, 12, 16)]
            batch.append(jobs.dci(100, 864, label=f"shift {shift} noise-free", **bp_fields()))
            await fw.submit(RING_HP, batch)
            expect_class(batch[-1], BP_RESOLVED, ENGINE_BP)
            await fw.wait_records(100_000)
        await self.env.finish()


class BpPbch(TopTest):
    """PBCH with BP: noise-free and over AWGN, list sizes 1 and 8."""

    max_cycles = 200_000

    async def scenario(self):
        fw, jobs = self.fw, self.jobs
        await fw.setup(hp_size=8, np_size=16, cq_size=16)
        await chosen_registers(fw)
        batch = [jobs.pbch(list_log2=0, **bp_fields()), jobs.pbch(list_log2=3, **bp_fields())]
        batch += [jobs.pbch(es_n0_db=snr, list_log2=size, **bp_fields())
                  for snr in (-9.0, -6.0, -3.0) for size in (0, 3)]
        await fw.submit(RING_NP, batch)
        for job in batch[:2]:
            expect_class(job, BP_RESOLVED, ENGINE_BP)
        await self.env.finish()


class BpWeakPbch(TopTest):
    """Design review R16: PBCH whose recovered LLRs are all in [-1, +1] and
    not all zero. BP_SHIFT 2 makes the BP input all zero, so the pass is a
    miss with class not run and 0 iterations, and SCL decodes the unshifted
    LLRs; no MIB is reported that was not sent. BP_SHIFT 1 keeps the +/-1."""

    max_cycles = 200_000

    async def scenario(self):
        fw, jobs = self.fw, self.jobs
        await fw.setup(hp_size=8, np_size=16, cq_size=16)
        for shift in (2, 1):
            await chosen_registers(fw, shift=shift)
            batch = [jobs.weak_pbch(sent=False, list_log2=size, **bp_fields())
                     for size in (0, 3)]
            batch += [jobs.weak_pbch(sent=True, list_log2=3, **bp_fields())]
            await fw.submit(RING_NP, batch)
            for job in batch:
                record = predicted(job)
                if shift == 2:
                    expect_class(job, BP_NOT_RUN, ENGINE_SCL, iters=0)
                elif record.bp_class == BP_NOT_RUN:
                    raise AssertionError(f"{job.label}: BP not run with BP_SHIFT 1")
                if record.found and job.payload is None:
                    raise AssertionError(f"{job.label}: the model reports a MIB")
            await fw.wait_records(100_000)
        await self.env.finish()


class BpNoiseCandidates(TopTest):
    """Candidates of noise alone with BP on, 1 to 4 RNTIs, several sizes and
    list sizes: none may report a DCI, and every miss goes to SCL."""

    max_cycles = 400_000

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        await fw.setup(hp_size=32, np_size=8, cq_size=16)
        await chosen_registers(fw)
        batch = []
        for index, (K, E) in enumerate(DCI_SHAPES * 2):
            rntis = [jobs.rnti() for _ in range(1 + index % 4)]
            es_n0_db = THRESHOLD_DB[864] if E >= 864 else THRESHOLD_DB[216]
            batch.append(jobs.noise(K, E, es_n0_db, rntis=rntis, list_log2=index % 4,
                                    **bp_fields()))
        await fw.submit(RING_HP, batch)
        for job in batch:
            if predicted(job).engine != ENGINE_SCL:
                raise AssertionError(f"{job.label} resolved by BP in the model")
        await env.finish()


# ===========================================================================
# Abort and reset in mid-iteration
# ===========================================================================
def long_pass(jobs, label):
    """A noise candidate at N = 512 that runs all 63 iterations, at least
    63 x 36 cycles, because every rule but the cap is off."""
    return jobs.noise(164, 1728, 0.0, list_log2=3, label=label, **bp_fields(bp_iter=63))


class BpAbortMidIteration(TopTest):
    """Abort of the high-priority ring while BP iterates on a long pass: that
    job has no result yet and completes ABORTED; the others complete with
    their result or ABORTED. The engine then takes new jobs."""

    max_cycles = 200_000

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        await fw.setup(hp_size=16, np_size=8, cq_size=16)
        await chosen_registers(fw, stable=0, osc=0, noprog=0)
        first = long_pass(jobs, "long pass in BP")
        batch = [first, long_pass(jobs, "long pass queued"), jobs.dci(64, 216, **bp_fields())]
        await fw.submit(RING_HP, batch)
        watch = ReadWatch(env.monitor, first.desc.in_addr, first.desc.E)
        while watch.last_cycle is None:
            await env.cycles(1)
        await env.cycles(200)
        if env.scoreboard.matched[RING_HP]:
            raise AssertionError("a record was written before the abort")

        entry = env.scoreboard.expected[RING_HP][0]
        fw.allow_abort(RING_HP)
        entry.record = Record(ring=RING_HP, seq=entry.seq, status=ST_ABORTED,
                              tag=entry.record.tag)
        entry.alternatives = []
        self.logger.info(f"abort at cycle {env.monitor.cycle}, {env.monitor.cycle - watch.last_cycle} "
                         "cycles after the last LLR beat of the long pass")
        await fw.write_ctrl(ABORT_BIT[RING_HP] | ENABLE_BIT[RING_NP], mirror=False)
        status, unfetched = await fw.abort_wait(RING_HP)
        fw.resync_after_abort(RING_HP, unfetched)
        await fw.wait_records(50_000)

        await fw.resize_ring(RING_HP, 8)
        await fw.write_ctrl(ENABLE_BIT[RING_HP] | ENABLE_BIT[RING_NP])
        await chosen_registers(fw)
        after = [jobs.dci(64, 216, label="after the abort", **bp_fields()),
                 jobs.dci(88, 864, es_n0_db=-5.0, **bp_fields())]
        await fw.submit(RING_HP, after)
        expect_class(after[0], BP_RESOLVED, ENGINE_BP)
        await env.finish()


class BpResetMidIteration(TopTest):
    """Reset while BP iterates on a long pass, then BP jobs on rings set up
    again complete as the model predicts."""

    max_cycles = 200_000

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        await fw.setup(hp_size=16, np_size=8, cq_size=16)
        await chosen_registers(fw, stable=0, osc=0, noprog=0)
        first = long_pass(jobs, "long pass in BP")
        await fw.submit(RING_HP, [first, jobs.dci(64, 216, **bp_fields())])
        await fw.submit(RING_NP, [jobs.pbch(**bp_fields())])
        watch = ReadWatch(env.monitor, first.desc.in_addr, first.desc.E)
        while watch.last_cycle is None:
            await env.cycles(1)
        await env.cycles(300)

        fw.mode = "off"
        await env.cycles(20)
        self.logger.info(f"reset at cycle {env.monitor.cycle}")
        await env.reset()
        env.scoreboard.clear_expectations()
        env.scoreboard.reset_state()
        fw.model.reset()
        value = await fw.read_reg(D.REG_BP_SHIFT)
        if value != fw.model.apb_read(D.REG_BP_SHIFT)[0]:
            raise AssertionError(f"BP_SHIFT {value} after reset")
        fw.mode = "both"
        await fw.setup(hp_size=8, np_size=4, cq_size=8)
        await chosen_registers(fw)
        after = [jobs.dci(64, 216, label="after the reset", **bp_fields()),
                 jobs.dci(124, 432, es_n0_db=0.0, **bp_fields())]
        await fw.submit(RING_HP, after)
        await fw.submit(RING_NP, [jobs.pbch(**bp_fields())])
        expect_class(after[0], BP_RESOLVED, ENGINE_BP)
        await env.finish()


@cocotb.test()
async def bp_noise_free(dut):
    await run(BpNoiseFree)


@cocotb.test()
async def bp_awgn_sweep(dut):
    await run(BpAwgnSweep)


@cocotb.test()
async def bp_term_modes(dut):
    await run(BpTermModes)


@cocotb.test()
async def bp_classes(dut):
    await run(BpClasses)


@cocotb.test()
async def bp_shift_scale(dut):
    await run(BpShiftScale)


@cocotb.test()
async def bp_pbch(dut):
    await run(BpPbch)


@cocotb.test()
async def bp_weak_pbch(dut):
    await run(BpWeakPbch)


@cocotb.test()
async def bp_noise_candidates(dut):
    await run(BpNoiseCandidates)


@cocotb.test()
async def bp_abort_mid_iteration(dut):
    await run(BpAbortMidIteration)


@cocotb.test()
async def bp_reset_mid_iteration(dut):
    await run(BpResetMidIteration)
