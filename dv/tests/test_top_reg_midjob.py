# ---------------------------------------------------------------------------
# test_top_reg_midjob.py : registers written while a job runs
# ---------------------------------------------------------------------------
import dataclasses

import cocotb

from engines import BOTH, CODE, NAMES, SCL1, check_commits_started, check_engine_tally, \
    set_scl_enable, wait_until
from secded_code import CODE_W
from tb import error_regs
from tb.bp_list import job_inputs
from tb.bp_setup import CHOSEN, TARGET_LLR_SCALE, THRESHOLD_DB, bp_fields, bp_outcome, \
    chosen_registers
from tb.defs import D
from tb.engine_probes import EngineProbe
from tb.env import run
from tb.probes import WriteWatch
from test_top_bp_list import LIST_MODE, find, list_fields
from test_top_ecc import inject_value
from test_top_scl2 import Scl2Test
from test_top_uci import UciTest
from test_top_watchdog import (BP_ITERATION_MAX, BP_ITERATION_MIN, BP_LOAD_CYCLES, entry_of,
                               full_bp_pass, watchdog_failed)
from tmg_model import bp, uci
from tmg_model.layout import (BP_RESOLVED, BP_WATCHDOG, ENGINE_BP, ENGINE_NONE, RING_HP,
                              RING_NP)

WDOG_BP_RESET = 0x02000
WDOG_SCL_RESET = 0x02000
WDOG_UCI_RESET = 0x10000
WDOG_MAX = 0xFFFFF
RECORD_LIMIT = 150_000
SEARCH_TRIES = 400
BEAT_BYTES = 16
IRQ_RECORD = 1 << D.IRQ_RECORD_BIT
IRQ_WATCHDOG = 1 << D.IRQ_WATCHDOG_BIT
IRQ_ALL = (1 << D.IRQ_W) - 1

REGISTER_NAMES = {
    D.REG_WDOG_BP: "WDOG_BP", D.REG_WDOG_SCL: "WDOG_SCL", D.REG_WDOG_UCI: "WDOG_UCI",
    D.REG_BP_SHIFT: "BP_SHIFT", D.REG_BP_STABLE: "BP_STABLE", D.REG_BP_OSC: "BP_OSC",
    D.REG_BP_NOPROG: "BP_NOPROG", D.REG_QUANT_M: "QUANT_M", D.REG_IRQ_ENABLE: "IRQ_ENABLE",
}
BP_FIELDS = {D.REG_BP_SHIFT: "shift", D.REG_BP_STABLE: "stable", D.REG_BP_OSC: "osc",
             D.REG_BP_NOPROG: "noprog"}
RULES_OFF = dict(stable=0, osc=0, noprog=0)
LIST_REGISTERS = dict(amp=LIST_MODE.amp, seed=LIST_MODE.seed, gate_flips=LIST_MODE.flips,
                      gate_conv=LIST_MODE.conv, gate_osc=LIST_MODE.osc)


# ===========================================================================
# Reads of one buffer
# ===========================================================================
class BufferReads:
    """AR cycles and end cycles of the read bursts that touch one buffer, and
    the end of the burst that holds its last beat."""

    def __init__(self, monitor, start, length):
        self.start = start - start % BEAT_BYTES
        self.stop = start + max(length, 1)
        self.last_beat = (self.stop - 1) - (self.stop - 1) % BEAT_BYTES
        self.issued = []
        self.done = []
        self.last_done = None
        monitor.ar_listeners.append(self._on_ar)
        monitor.read_done_listeners.append(self._on_done)

    def _inside(self, address, beats):
        return address < self.stop and address + BEAT_BYTES * beats > self.start

    def _on_ar(self, address, beats, cycle):
        if self._inside(address, beats):
            self.issued.append(cycle)

    def _on_done(self, burst, cycle):
        if self._inside(burst.address, burst.beats):
            self.done.append(cycle)
            if burst.address <= self.last_beat < burst.address + BEAT_BYTES * burst.beats:
                self.last_done = cycle


def fewest_bursts(start, length):
    """Bursts of 16 beats, split at 4 KB, that cover a buffer."""
    address = start - start % BEAT_BYTES
    count = 0
    while address < start + length:
        page_end = (address // 4096 + 1) * 4096
        address = min(address + 16 * BEAT_BYTES, page_end)
        count += 1
    return count


# ===========================================================================
# Model searches
# ===========================================================================
def bp_ending(result):
    return (bp.CLASS_NAMES[result.cls], result.iters, result.extra, bool(result.found))


def register_settings(job, registers):
    """BpSettings of a job from its descriptor and the register values given."""
    desc = job.desc
    return dataclasses.replace(CHOSEN, **registers, term=desc.term, iter_cap=desc.bp_iter,
                               scale=desc.bp_scale, bp_list=desc.bp_list)


def with_late_write(job, settings, field, value):
    """The BP pass of a job whose attempt 0 runs with `settings` and whose
    later attempts take `field` at `value`."""
    llr6, tables, rntis = job_inputs(job)
    first = bp.bp_decode(llr6, tables, rntis, settings=dataclasses.replace(settings, bp_list=0))
    if first.found or not first.attempts or settings.bp_list == 0 or \
            not bp.gate_allows(settings, first.cls, first.attempts[-1].min_flips):
        return first
    later = dataclasses.replace(settings, **{field: value})
    return bp.bp_decode(llr6, tables, rntis, settings=later, start_attempt=1)


def changed_by(job, registers, field, value):
    """(ending with the accepted values, ending the write would give) of a
    job: a whole pass with the new value for a single pass, the new value
    from attempt 1 on in the list mode."""
    settings = register_settings(job, registers)
    llr6, tables, rntis = job_inputs(job)
    accepted = bp.bp_decode(llr6, tables, rntis, settings=settings)
    if settings.bp_list == 0:
        other = bp.bp_decode(llr6, tables, rntis,
                             settings=dataclasses.replace(settings, **{field: value}))
    else:
        if accepted.extra == 0:
            return bp_ending(accepted), bp_ending(accepted)
        other = with_late_write(job, settings, field, value)
    return bp_ending(accepted), bp_ending(other)


def search(make, accept, what):
    for _ in range(SEARCH_TRIES):
        job = make()
        found = accept(job)
        if found:
            return job, found
    raise AssertionError(f"no {what} in {SEARCH_TRIES} tries")


def any_iterations(record, low, high):
    """Records of a BP watchdog expiry after `low` to `high` iterations."""
    choices = [dataclasses.replace(record, bp_class=BP_WATCHDOG, bp_iters=count)
               for count in range(low, high + 1)]
    return lambda scoreboard: choices


# ===========================================================================
# Base
# ===========================================================================
class MidJobTest(UciTest):
    """One job at a time, a register written while it runs and restored
    before the next one is published; every record is the model's with the
    values that the job was published with."""

    max_cycles = 600_000
    backpressure = 0.0
    read_latency = (1, 4)
    write_latency = (0, 2)

    async def start(self):
        self.model = error_regs.install(self.fw)
        await self.start_uci()
        self.probe = EngineProbe(self.env.dut, self.env.monitor)

    async def write_checked(self, address, value):
        """Writes a register and reads it back; returns the cycle that ended the write."""
        fw = self.fw
        await fw.write_reg(address, value)
        cycle = self.env.monitor.cycle
        readback = await fw.read_reg(address)
        wanted = fw.model.apb_read(address)[0]
        if readback != wanted:
            raise AssertionError(f"{REGISTER_NAMES[address]} reads {readback:#x} after "
                                 f"{value:#x} was written, expected {wanted:#x}")
        return cycle

    async def expect_expiries(self, what):
        fw = self.fw
        value = await fw.read_reg(D.REG_WDOG_EXP)
        if value != self.model.wdog_expiries:
            raise AssertionError(f"{what}: WDOG_EXP {value}, expected "
                                 f"{self.model.wdog_expiries}")
        pending = await fw.read_reg(D.REG_IRQ_STATUS)
        seen = bool((fw.irq_status_seen | pending) & IRQ_WATCHDOG)
        if seen != bool(self.model.wdog_expiries):
            raise AssertionError(f"{what}: IRQ_STATUS.WATCHDOG {'set' if seen else 'clear'} "
                                 f"after {self.model.wdog_expiries} expiries")

    async def bp_accepted(self, taken, job):
        probe = self.probe
        await wait_until(self.env, lambda: len(probe.bp_jobs) > taken, RECORD_LIMIT,
                         f"{job.label}: BP acceptance")
        return probe.bp_jobs[taken]

    async def bp_ended(self, attempt, job):
        await wait_until(self.env, lambda: attempt.result is not None, RECORD_LIMIT,
                         f"{job.label}: BP result")

    async def bp_job_with_write(self, ring, job, address, value, delay=0):
        """Runs a job alone. `value` is written to `address` `delay` cycles
        after BP accepted the job and stays until BP has ended it, then the
        old value is written back."""
        fw, env = self.fw, self.env
        name = REGISTER_NAMES[address]
        old = fw.model.apb_read(address)[0]
        taken = len(self.probe.bp_jobs)
        await fw.submit(ring, [job])
        attempt = await self.bp_accepted(taken, job)
        await env.cycles(delay)
        written = await self.write_checked(address, value)
        await self.bp_ended(attempt, job)
        if attempt.result <= written:
            raise AssertionError(f"{job.label}: BP ended at cycle {attempt.result}, before "
                                 f"{name} was written at cycle {written}")
        await self.write_checked(address, old)
        await fw.wait_records(RECORD_LIMIT)
        if len(self.probe.bp_jobs) != taken + 1:
            raise AssertionError(f"{job.label}: BP accepted it "
                                 f"{len(self.probe.bp_jobs) - taken} times")
        self.logger.info(f"{job.label}: BP accepted at cycle {attempt.accepted}, {name} "
                         f"{value:#x} written at {written}, BP ended at {attempt.result}")
        return attempt, written

    async def stage_uci(self, job):
        """Stages a UCI job on the normal ring with watches on its buffers."""
        fw = self.fw
        await fw.wait_space(RING_NP, 1)
        fw.stage(RING_NP, job)
        self.outputs.expect(job)
        desc = job.desc
        work = uci.plan(desc.K, desc.E, desc.log2n)
        payload = BufferReads(self.env.monitor, desc.in_addr, work.in_bytes)
        output = WriteWatch(self.env.monitor, desc.out_addr, work.out_bytes)
        return payload, output


# ===========================================================================
# WDOG_BP
# ===========================================================================
class BpLimitLowered(MidJobTest):
    """WDOG_BP written to 1 and to 0 while BP runs a pass of 63 iterations,
    once at acceptance and once in mid-pass, and to 1 during the first of
    four list-mode attempts and kept until BP ends: no expiry, and each
    record is the model's with the limit that BP accepted the job with."""

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        await self.start()
        await chosen_registers(fw, **RULES_OFF)
        settings = dataclasses.replace(CHOSEN, iter_cap=63, **RULES_OFF)
        for value, delay in ((1, 0), (0, 600)):
            job = full_bp_pass(lambda: jobs.dci(164, 864, log2n=9, list_log2=3, es_n0_db=-4.0,
                                                label=f"DCI N512, WDOG_BP {value} after "
                                                      f"{delay} cycles",
                                                **bp_fields(bp_iter=63)), settings)
            await self.bp_job_with_write(RING_HP, job, D.REG_WDOG_BP, value, delay)

        await fw.set_bp_list(LIST_MODE)
        cap = 12
        registers = dataclasses.replace(CHOSEN, **RULES_OFF)
        job = find(lambda: jobs.noise(164, 864, -4.0, log2n=9, list_log2=3,
                                      scale=TARGET_LLR_SCALE, **list_fields(bp_iter=cap)),
                   lambda outcome: outcome.extra == 3, "noise N512, WDOG_BP 1 in attempt 0",
                   registers=registers)
        await self.bp_job_with_write(RING_HP, job, D.REG_WDOG_BP, 1)
        record = job.notes["predicted"]
        if record.bp_extra != 3 or record.bp_class == BP_WATCHDOG:
            raise AssertionError(f"{job.label}: the model gives BP_EXTRA {record.bp_extra}, "
                                 f"class {record.bp_class}")
        await self.expect_expiries("WDOG_BP lowered in mid-pass")
        await env.finish()
        self.finish_check()


class BpLimitRaised(MidJobTest):
    """A pass of 63 iterations accepted with WDOG_BP at the load plus six of
    the longest iterations, and WDOG_BP raised to its largest value right
    after the acceptance: the pass still expires, the record gives class
    watchdog and the iterations that the limit allows, and WDOG_EXP counts
    one expiry."""

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        await self.start()
        limit = BP_LOAD_CYCLES + 6 * BP_ITERATION_MAX
        await chosen_registers(fw, wdog=limit, **RULES_OFF)
        settings = dataclasses.replace(CHOSEN, iter_cap=63, **RULES_OFF)
        job = full_bp_pass(lambda: jobs.dci(164, 864, log2n=9, list_log2=3, es_n0_db=-4.0,
                                            label=f"DCI N512, WDOG_BP {limit} raised",
                                            **bp_fields(bp_iter=63)), settings)
        taken = len(self.probe.bp_jobs)
        await fw.submit(RING_HP, [job])
        entry = entry_of(env, job)
        low = (limit - BP_LOAD_CYCLES) // BP_ITERATION_MAX - 2
        high = (limit - BP_LOAD_CYCLES) // BP_ITERATION_MIN
        entry.resolve = any_iterations(entry.record, low, high)
        attempt = await self.bp_accepted(taken, job)
        written = await self.write_checked(D.REG_WDOG_BP, WDOG_MAX)
        if written >= attempt.accepted + limit:
            raise AssertionError(f"WDOG_BP raised at cycle {written}, not before the limit of "
                                 f"the job accepted at {attempt.accepted}")
        await self.bp_ended(attempt, job)
        length = attempt.result - attempt.accepted
        if not limit - 4 <= length <= limit + 64:
            raise AssertionError(f"{job.label}: BP ended {length} cycles after acceptance, "
                                 f"the limit at acceptance was {limit}")
        await fw.wait_records(RECORD_LIMIT)
        self.model.expiry()
        await self.expect_expiries("WDOG_BP raised in mid-pass")
        record = env.scoreboard.matched[RING_HP][-1][1]
        self.logger.info(f"{job.label}: BP ended {length} cycles after acceptance with "
                         f"{record.bp_iters} iterations ({low} to {high} allowed)")
        await chosen_registers(fw, wdog=WDOG_BP_RESET)
        await env.finish()
        self.finish_check()


# ===========================================================================
# BP settings
# ===========================================================================
def dci_near_threshold(jobs, bp_list):
    return jobs.dci(64, 216, es_n0_db=THRESHOLD_DB[216] - 2.0, list_log2=3,
                    scale=TARGET_LLR_SCALE, **bp_fields(bp_list=bp_list))


def dci_other_rnti(jobs, bp_list):
    # a noise-free codeword of another RNTI converges on a word whose CRC fails
    return jobs.dci(64, 216, rntis=[0x0101], tx_rnti=0x0202, list_log2=3,
                    **bp_fields(bp_list=bp_list))


def dci_oscillating(jobs, bp_list):
    return jobs.dci(64, 216, es_n0_db=-1.5, list_log2=3, **bp_fields(bp_iter=40, bp_list=bp_list))


# register, registers at acceptance, value written, job
SETTING_CASES = (
    (D.REG_BP_SHIFT, {}, 3, dci_near_threshold),
    (D.REG_BP_STABLE, {}, 0, dci_other_rnti),
    (D.REG_BP_OSC, dict(osc=0, noprog=0), 1, dci_oscillating),
    (D.REG_BP_NOPROG, {}, 1, dci_near_threshold),
)


class BpSettingsWritten(MidJobTest):
    """BP_SHIFT, BP_STABLE, BP_OSC and BP_NOPROG each written right after BP
    accepted a job, kept until BP ended it and then restored, for a single
    pass and for a list-mode job of several attempts. Each job is chosen on
    the model so that the written value would end its pass differently (in
    the list mode, from attempt 1 on): every record is the model's with the
    values of the acceptance."""

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        await self.start()
        await fw.set_bp_list(LIST_MODE)
        for address, accepted, value, make in SETTING_CASES:
            name = REGISTER_NAMES[address]
            field = BP_FIELDS[address]
            registers = dict(shift=CHOSEN.shift, stable=CHOSEN.stable, osc=CHOSEN.osc,
                             noprog=CHOSEN.noprog, **LIST_REGISTERS)
            registers.update(accepted)
            await chosen_registers(fw, **{key: registers[key] for key in BP_FIELDS.values()})
            for bp_list in (0, 3):
                def differs(job):
                    before, after = changed_by(job, registers, field, value)
                    return (before, after) if before != after else None

                job, (before, after) = search(lambda: make(jobs, bp_list), differs,
                                              f"job that {name} {value} changes")
                job.label = (f"{name} {registers[field]} to {value}, BP_LIST {bp_list}: "
                             f"{before} (written value {after})")
                await self.bp_job_with_write(RING_HP, job, address, value)
                record = job.notes["predicted"]
                seen = (bp.CLASS_NAMES[record.bp_class], record.bp_iters, record.bp_extra,
                        bool(record.found and record.engine == ENGINE_BP))
                if seen != before:
                    raise AssertionError(f"{job.label}: the model predicts {seen}")
        await chosen_registers(fw)
        await self.expect_expiries("BP settings written in mid-pass")
        await env.finish()
        self.finish_check()


# ===========================================================================
# BP registers and a retried job
# ===========================================================================
class RetryTakesNewValues(MidJobTest):
    """A double-bit upset injected into the first store row of a single-pass
    job makes its BP load fail, and BP_NOPROG (5 to 1) or WDOG_BP (to 0) is
    written after that BP result and before BP accepts the retry: the retry
    runs with the new value, so the record is the model's for the new value
    with RETRIED set. The job is chosen so that the two values of BP_NOPROG
    end its pass differently, and WDOG_BP 0 ends the retried pass at once."""

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        await self.start()
        for address, value in ((D.REG_BP_NOPROG, 1), (D.REG_WDOG_BP, 0)):
            name = REGISTER_NAMES[address]
            await chosen_registers(fw)
            old = fw.model.apb_read(address)[0]
            registers = dict(shift=CHOSEN.shift, stable=CHOSEN.stable, osc=CHOSEN.osc,
                             noprog=CHOSEN.noprog)

            def differs(job):
                before, after = changed_by(job, registers, "noprog", 1)
                return (before, after) if before != after else None

            job, (before, after) = search(lambda: dci_near_threshold(jobs, 0), differs,
                                          "job that BP_NOPROG 1 changes")
            job.label = f"retried DCI, {name} {old:#x} to {value:#x}"
            if address == D.REG_BP_NOPROG:
                job.label += f": {before} at acceptance, {after} with the new value"

            # the model decodes with the value that the retry will take
            fw.model.apb_write(address, value)
            await fw.write_reg(D.REG_ECC_INJECT, inject_value(5, CODE_W - 1, double=True))
            taken = len(self.probe.bp_jobs)
            await fw.submit(RING_HP, [job])
            entry = entry_of(env, job)
            entry.record.retried = 1
            first = await self.bp_accepted(taken, job)
            await self.bp_ended(first, job)
            if first.status != D.ST_ERR_ECC:
                raise AssertionError(f"{job.label}: first BP result {first.status}, ERR_ECC "
                                     "expected from the injected row")
            await fw.write_reg(address, value, mirror=False)
            written = env.monitor.cycle
            readback = await fw.read_reg(address)
            if readback != value:
                raise AssertionError(f"{name} reads {readback:#x} after {value:#x} was written")
            await fw.wait_records(RECORD_LIMIT)
            runs = self.probe.bp_jobs[taken:]
            if len(runs) != 2 or runs[1].accepted <= written:
                raise AssertionError(f"{job.label}: BP acceptances at "
                                     f"{[run.accepted for run in runs]}, {name} written at "
                                     f"{written}")
            self.model.inject_taken()
            self.logger.info(f"{job.label}: first BP run {first.accepted} to {first.result}, "
                             f"{name} written at {written}, retry accepted at "
                             f"{runs[1].accepted}")
            await self.write_checked(address, old)
        await self.expect_expiries("BP registers written before a retry")
        await env.finish()
        self.finish_check()


# ===========================================================================
# QUANT_M
# ===========================================================================
class QuantTargetWritten(MidJobTest):
    """QUANT_M written while rate recovery accumulates an adaptive-mode job of
    E = 8192 (after its first LLR burst, after half of its bursts and after
    its last beat), to a value that gives another shift, and
    restored once the record is written: Q_SHIFT and the rest of every
    record are the model's with the M that the job was published with."""

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        await self.start()
        for point in ("first burst", "half the bursts", "last beat"):
            job = jobs.dci(64, 8192, list_log2=2, es_n0_db=0.0, quant=1,
                           label=f"DCI E8192 QUANT 1, QUANT_M written at its {point}")
            old = fw.model.quant_target()
            shift = job.recovered(old)[2]
            value = next(m for m in (31, 0, 1, 16) if job.recovered(m)[2] != shift)
            await fw.wait_space(RING_HP, 1)
            fw.stage(RING_HP, job)
            reads = BufferReads(env.monitor, job.desc.in_addr, job.desc.E)
            half = fewest_bursts(job.desc.in_addr, job.desc.E) // 2
            await fw.publish(RING_HP)
            reached = {"first burst": lambda: len(reads.done) >= 1,
                       "half the bursts": lambda: len(reads.done) >= half,
                       "last beat": lambda: reads.last_done is not None}[point]
            await wait_until(env, reached, RECORD_LIMIT, f"{job.label}: LLR reads")
            written = await self.write_checked(D.REG_QUANT_M, value)
            await fw.wait_records(RECORD_LIMIT)
            await self.write_checked(D.REG_QUANT_M, old)
            record = job.notes["predicted"]
            if record.q_shift != shift:
                raise AssertionError(f"{job.label}: the model gives Q_SHIFT {record.q_shift}, "
                                     f"rate recovery {shift}")
            self.logger.info(f"{job.label}: {len(reads.issued)} LLR bursts, QUANT_M {old} to "
                             f"{value} at cycle {written} (shift {shift}, "
                             f"{job.recovered(value)[2]} with the new M)")
        await env.finish()
        self.finish_check()


# ===========================================================================
# WDOG_SCL beside BP and UCI
# ===========================================================================
class SclLimitBesideBpUci(MidJobTest):
    """WDOG_SCL lowered while BP runs a job that it resolves, while BP runs
    a 63-iteration pass (and raised again before SCL takes the job), and
    while a UCI job encodes: no SCL expiry is counted and every record is
    the model's."""

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        await self.start()
        probe = self.probe

        # resolved by BP
        await chosen_registers(fw)

        def resolved_late(job):
            result = bp_outcome(job, CHOSEN)
            return result.cls == BP_RESOLVED and result.iters >= 5

        job, _ = search(lambda: jobs.dci(64, 216, es_n0_db=THRESHOLD_DB[216], list_log2=3,
                                         scale=TARGET_LLR_SCALE, **bp_fields()),
                        resolved_late, "DCI that BP resolves after 5 iterations or more")
        job.label = "DCI resolved by BP, WDOG_SCL 1"
        scl_taken = len(probe.scl_jobs)
        taken = len(probe.bp_jobs)
        await fw.submit(RING_HP, [job])
        if job.notes["predicted"].engine != ENGINE_BP:
            raise AssertionError(f"{job.label}: the model gives ENGINE "
                                 f"{job.notes['predicted'].engine}")
        await self.bp_accepted(taken, job)
        await self.write_checked(D.REG_WDOG_SCL, 1)
        await fw.wait_records(RECORD_LIMIT)
        await self.write_checked(D.REG_WDOG_SCL, WDOG_SCL_RESET)
        if len(probe.scl_jobs) != scl_taken:
            raise AssertionError(f"{job.label}: an SCL engine took a job")
        self.logger.info(f"{job.label}: BP iterations {job.notes['predicted'].bp_iters}")

        # missed by BP, limit raised before SCL
        await chosen_registers(fw, **RULES_OFF)
        settings = dataclasses.replace(CHOSEN, iter_cap=63, **RULES_OFF)
        job = full_bp_pass(lambda: jobs.dci(164, 864, log2n=9, list_log2=3, es_n0_db=-4.0,
                                            label="DCI N512, WDOG_SCL 0 during BP",
                                            **bp_fields(bp_iter=63)), settings)
        taken = len(probe.bp_jobs)
        scl_taken = len(probe.scl_jobs)
        await fw.submit(RING_HP, [job])
        attempt = await self.bp_accepted(taken, job)
        await env.cycles(10)
        lowered = await self.write_checked(D.REG_WDOG_SCL, 0)
        await env.cycles(2000)
        raised = await self.write_checked(D.REG_WDOG_SCL, WDOG_SCL_RESET)
        await fw.wait_records(RECORD_LIMIT)
        passes = probe.scl_jobs[scl_taken:]
        if attempt.result is None or attempt.result <= raised or len(passes) != 1 or \
                passes[0].accepted <= raised:
            raise AssertionError(f"{job.label}: WDOG_SCL 0 from cycle {lowered} to {raised}, "
                                 f"BP ended at {attempt.result}, SCL acceptances at "
                                 f"{[run.accepted for run in passes]}")
        self.logger.info(f"{job.label}: WDOG_SCL 0 from cycle {lowered} to {raised}, BP "
                         f"ended at {attempt.result}, SCL accepted it at {passes[0].accepted}")
        await chosen_registers(fw)

        # UCI encode
        job = self.uci_job(1706, 8192, 10)
        job.label = "UCI A1706 E8192, WDOG_SCL 0"
        payload, output = await self.stage_uci(job)
        await fw.publish(RING_NP)
        await wait_until(env, lambda: payload.issued, RECORD_LIMIT, f"{job.label}: payload read")
        lowered = await self.write_checked(D.REG_WDOG_SCL, 0)
        await fw.wait_records(RECORD_LIMIT)
        await self.write_checked(D.REG_WDOG_SCL, WDOG_SCL_RESET)
        last = max(burst.aw_cycle for burst in output.bursts)
        if last <= lowered:
            raise AssertionError(f"{job.label}: the last output burst at cycle {last} came "
                                 f"before the write at {lowered}")
        self.logger.info(f"{job.label}: WDOG_SCL 0 at cycle {lowered}, last output burst at "
                         f"{last}")

        await self.expect_expiries("WDOG_SCL lowered beside BP and UCI")
        await env.finish()
        self.finish_check()


# ===========================================================================
# WDOG_UCI
# ===========================================================================
class UciLimitWritten(MidJobTest):
    """WDOG_UCI written to 1 once the encoder has read the payload and to 0
    at the first output burst of a job of A = 1706 and E = 8192, restored
    after the record: no expiry and the model's image. Then a job accepted
    with a limit of half its encode time and the limit raised at once to
    its largest value: the job expires (ERR_WATCHDOG, ENGINE 0) and
    WDOG_EXP counts it."""

    async def scenario(self):
        fw, env = self.fw, self.env
        await self.start()
        spans = []
        for value, point in ((1, "payload"), (0, "output")):
            job = self.uci_job(1706, 8192, 10)
            job.label = f"UCI A1706 E8192, WDOG_UCI {value} at its {point}"
            payload, output = await self.stage_uci(job)
            await fw.publish(RING_NP)
            if point == "payload":
                await wait_until(env, lambda: payload.issued, RECORD_LIMIT,
                                 f"{job.label}: payload read")
            else:
                await wait_until(env, lambda: output.bursts, RECORD_LIMIT,
                                 f"{job.label}: output write")
            written = await self.write_checked(D.REG_WDOG_UCI, value)
            await fw.wait_records(RECORD_LIMIT)
            await self.write_checked(D.REG_WDOG_UCI, WDOG_UCI_RESET)
            last = max(burst.aw_cycle for burst in output.bursts)
            if last <= written:
                raise AssertionError(f"{job.label}: the last output burst at cycle {last} "
                                     f"came before the write at {written}")
            spans.append(last - payload.issued[0])
            self.logger.info(f"{job.label}: payload read at {payload.issued[0]}, written at "
                             f"{written}, last output burst at {last}")
        await self.expect_expiries("WDOG_UCI lowered in mid-encode")

        limit = min(spans) // 2
        await self.write_checked(D.REG_WDOG_UCI, limit)
        job = self.uci_job(1706, 8192, 10)
        job.label = f"UCI A1706 E8192, WDOG_UCI {limit} raised"
        payload, output = await self.stage_uci(job)
        await fw.publish(RING_NP)
        entry = entry_of(env, job)
        entry.record = watchdog_failed(entry, engine=ENGINE_NONE, retried=0)
        await wait_until(env, lambda: payload.issued, RECORD_LIMIT, f"{job.label}: payload read")
        written = await self.write_checked(D.REG_WDOG_UCI, WDOG_MAX)
        if written - payload.issued[0] >= limit // 2:
            raise AssertionError(f"{job.label}: limit raised {written - payload.issued[0]} "
                                 "cycles after the payload read")
        await fw.wait_records(RECORD_LIMIT)
        self.model.expiry()
        await self.expect_expiries("WDOG_UCI raised in mid-encode")
        self.logger.info(f"{job.label}: payload read at {payload.issued[0]}, limit raised at "
                         f"{written}")
        await self.write_checked(D.REG_WDOG_UCI, WDOG_UCI_RESET)
        job = self.uci_job(1706, 8192, 10)
        job.label = "UCI A1706 E8192 after the limits"
        await self.submit_uci(RING_NP, [job])
        await env.finish()
        self.finish_check()


# ===========================================================================
# SCL_EN
# ===========================================================================
class SclEnableZeroCommitted(Scl2Test):
    """SCL_EN written 0 while SCL1 runs a job and holds another committed to
    it: the register reads 0x1, the committed jobs finish on SCL1, no job is
    committed to SCL1 after the write, and every record is the model's with
    ENGINE 2 or 3 as SCL_EN allowed."""

    async def scenario(self):
        fw, env = self.fw, self.env
        await self.start()
        await fw.submit(RING_HP, [self.long_dci(f"long DCI {n}") for n in range(6)])
        await fw.submit(RING_NP, [self.pbch("PBCH")])
        await wait_until(env, lambda: self.committed_waiting(SCL1), 60_000,
                         "a job committed to SCL1 behind a running one")
        written = await set_scl_enable(fw, 0x0, expected=0x1)
        pending = (env.commits.count(SCL1, last=written)
                   - sum(1 for job in self.probe.jobs_of(SCL1) if job.accepted <= written))
        await fw.submit(RING_HP, [self.mid_dci(f"DCI N256 {n}") for n in range(3)])
        await fw.wait_records(200_000)
        env.commits.check()
        late = env.commits.count(SCL1, first=written + 3)
        started = [job for job in self.probe.jobs_of(SCL1) if job.accepted > written]
        if late or len(started) != pending or not pending:
            raise AssertionError(f"SCL_EN 0 at cycle {written}: {late} commits to SCL1 after "
                                 f"it, {len(started)} SCL1 jobs started after it, {pending} "
                                 "were committed before it")
        wrong = [entry.seq for entry, record in self.published_after(written)
                 if record.engine == CODE[SCL1]]
        if wrong:
            raise AssertionError(f"records of seq {wrong} carry ENGINE {CODE[SCL1]} after "
                                 "SCL_EN 0")
        self.logger.info(f"SCL_EN 0 at cycle {written} with {pending} jobs committed to "
                         f"{NAMES[SCL1]}")
        await set_scl_enable(fw, BOTH)
        await env.finish()
        self.report()
        check_commits_started(env, self.probe, "SCL_EN 0 with a committed job")
        check_engine_tally(env, self.probe, "SCL_EN 0 with a committed job")


# ===========================================================================
# IRQ_ENABLE
# ===========================================================================
class IrqEnableWritten(MidJobTest):
    """IRQ_ENABLE written while SCL jobs run and records are written, with
    the consumer polling so that IRQ_STATUS keeps its bits: wherever
    IRQ_STATUS reads the same before and after, irq is the OR of its bits
    that IRQ_ENABLE sets, both high and low."""

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        await self.start()
        fw.mode = "poll"
        values = (0, IRQ_ALL, IRQ_WATCHDOG, IRQ_RECORD, 0, IRQ_RECORD | IRQ_WATCHDOG)
        await fw.submit(RING_HP, [jobs.dci(164, 864, log2n=9, list_log2=3, es_n0_db=-4.0,
                                           label=f"long DCI {n}") for n in range(4)])
        checked = {0: 0, 1: 0}
        step = 0
        while env.scoreboard.pending():
            value = values[step % len(values)]
            step += 1
            await fw.write_reg(D.REG_IRQ_ENABLE, value)
            fw.irq_enable = value
            await env.cycles(2)
            before = await fw.read_reg(D.REG_IRQ_STATUS)
            line = env.monitor.irq
            after = await fw.read_reg(D.REG_IRQ_STATUS)
            if before == after:
                wanted = int(bool(before & value))
                if line != wanted:
                    raise AssertionError(f"cycle {env.monitor.cycle}: irq {line} with "
                                         f"IRQ_STATUS {before:#x} and IRQ_ENABLE {value:#x}")
                checked[wanted] += 1
            await env.cycles(37)
        self.logger.info(f"irq checked low {checked[0]} and high {checked[1]} times")
        if not (checked[0] and checked[1]):
            raise AssertionError(f"irq checked low {checked[0]} and high {checked[1]} times")
        await fw.write_reg(D.REG_IRQ_ENABLE, IRQ_RECORD)
        fw.irq_enable = IRQ_RECORD
        await fw.write_reg(D.REG_IRQ_STATUS, IRQ_ALL)
        fw.last_clear_cycle = env.monitor.cycle
        fw.mode = "both"
        await env.finish()


@cocotb.test()
async def bp_limit_lowered(dut):
    await run(BpLimitLowered)


@cocotb.test()
async def bp_limit_raised(dut):
    await run(BpLimitRaised)


@cocotb.test()
async def bp_settings_written(dut):
    await run(BpSettingsWritten)


@cocotb.test()
async def retry_takes_new_values(dut):
    await run(RetryTakesNewValues)


@cocotb.test()
async def quant_target_written(dut):
    await run(QuantTargetWritten)


@cocotb.test()
async def scl_limit_beside_bp_uci(dut):
    await run(SclLimitBesideBpUci)


@cocotb.test()
async def uci_limit_written(dut):
    await run(UciLimitWritten)


@cocotb.test()
async def scl_enable_zero_committed(dut):
    await run(SclEnableZeroCommitted)


@cocotb.test()
async def irq_enable_written(dut):
    await run(IrqEnableWritten)
