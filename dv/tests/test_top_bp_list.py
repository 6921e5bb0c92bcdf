# ---------------------------------------------------------------------------
# test_top_bp_list.py : BP list mode at the top level
# ---------------------------------------------------------------------------
import dataclasses

import cocotb

from occasion import as_occasion, member, share_buffer
from secded_code import CODE_W
from tb import bp_list
from tb.bp_list import FLIPS_MAX, ListSettings, job_outcome, smallest_flips
from tb.bp_setup import CHOSEN, TARGET_LLR_SCALE, THRESHOLD_DB, bp_fields, chosen_registers
from tb.defs import D
from tb.engine_probes import BpTraceWatch, EngineProbe, upset_store_row
from tb.env import TopTest, run
from tb.jobs import Job
from test_top_uci import UciTest
from test_top_watchdog import BP_ITERATION_MAX, BP_LOAD_CYCLES, WDOG_DEFAULT
from tmg_model import bp
from tmg_model.layout import (BP_NOT_RUN, BP_WATCHDOG, ENGINE_BP, RING_HP, RING_NP,
                              SCL_ENGINES, ST_ERR_BP, ST_NOT_FOUND, ST_OK)

SEARCH_TRIES = 400
RECORD_LIMIT = 100_000
# perturbation for the directed cases: small beside LLR bytes at scale 4, every miss let through
LIST_MODE = ListSettings(amp=4, seed=D.BP_SEED_RESET, flips=FLIPS_MAX, conv=1, osc=1)
CLOSED_GATE = ListSettings(amp=4, seed=D.BP_SEED_RESET, flips=0, conv=0, osc=0)
SCALE = TARGET_LLR_SCALE
ARM = 1 << D.EI_ARM_BIT
DOUBLE = 1 << D.EI_DOUBLE_BIT
REGISTER_MASKS = {
    D.REG_BP_AMP: (1 << D.BP_AMP_W) - 1,
    D.REG_BP_SEED: (1 << D.BP_SEED_W) - 1,
    D.REG_BP_GATE: (FLIPS_MAX << D.BP_GATE_FLIPS_LSB | 1 << D.BP_GATE_CONV_BIT
                    | 1 << D.BP_GATE_OSC_BIT),
}
REGISTER_RESETS = {
    D.REG_BP_AMP: D.BP_AMP_RESET,
    D.REG_BP_SEED: D.BP_SEED_RESET,
    D.REG_BP_GATE: (D.BP_GATE_FLIPS_RESET << D.BP_GATE_FLIPS_LSB
                    | D.BP_GATE_CONV_RESET << D.BP_GATE_CONV_BIT
                    | D.BP_GATE_OSC_RESET << D.BP_GATE_OSC_BIT),
}
REGISTER_NAMES = {D.REG_BP_AMP: "BP_AMP", D.REG_BP_SEED: "BP_SEED", D.REG_BP_GATE: "BP_GATE"}


def list_fields(bp_list=3, **override):
    return bp_fields(bp_list=bp_list, **override)


def predicted(job):
    return job.notes["predicted"]


def find(make, accept, what, registers=CHOSEN, mode=LIST_MODE, rntis=None):
    """First job from make() whose attempts, as the reference runs them, pass accept()."""
    for _ in range(SEARCH_TRIES):
        job = make()
        outcome = job_outcome(job, registers, mode, rntis=rntis)
        if accept(outcome):
            job.notes["list"] = outcome
            job.label = (f"{what} ({outcome.extra} extra, {bp.CLASS_NAMES[outcome.last.cls]} "
                         f"after {outcome.last.iters})")
            return job
    raise AssertionError(f"no {what} in {SEARCH_TRIES} tries")


def resolved_at(attempt):
    return lambda outcome: outcome.found and outcome.extra == attempt


def agree(job, outcome=None):
    """The model's record of a job ends as the list-mode reference says."""
    outcome = outcome or job.notes["list"]
    record = predicted(job)
    wanted = dict(bp_extra=outcome.extra, bp_class=outcome.last.cls,
                  bp_iters=outcome.last.iters, resolved_by_bp=outcome.found)
    seen = dict(bp_extra=record.bp_extra, bp_class=record.bp_class, bp_iters=record.bp_iters,
                resolved_by_bp=bool(record.found and record.engine == ENGINE_BP))
    if wanted != seen:
        raise AssertionError(f"{job.label}: the model predicts {seen}, the list-mode reference "
                             f"{wanted}")


def copy_job(jobs, job, label):
    """The same descriptor and buffer again, with a tag of its own."""
    desc = dataclasses.replace(job.desc, tag=jobs.next_tag())
    copy = Job(desc=desc, llr=job.llr, payload=job.payload, rnti=job.rnti,
               noise_free=job.noise_free, label=label)
    copy.notes.update({key: value for key, value in job.notes.items() if key == "noise"})
    return copy


# ===========================================================================
# Base
# ===========================================================================
class ListTest(TopTest):
    """BP trace and engine probes, and one job at a time with its trace."""

    max_cycles = 600_000

    def start_probes(self):
        env = self.env
        self.trace = BpTraceWatch(env.dut)
        if not self.trace.available or self.trace.attempt is None:
            raise AssertionError("the BP trace or its trace_attempt is missing from this build")
        self.beats = []
        self.beat_cycles = []
        self.trace.listeners.append(self._take_beat)
        self.probe = EngineProbe(env.dut, env.monitor)

    def _take_beat(self, beat):
        self.beats.append(beat)
        self.beat_cycles.append(self.env.monitor.cycle)

    async def run_one(self, ring, job, check_model=True):
        """Submits one job alone, waits for its record and checks its trace."""
        start = len(self.beats)
        await self.fw.submit(ring, [job])
        if check_model:
            agree(job)
        await self.fw.wait_records(RECORD_LIMIT)
        self.check_trace(job, self.beats[start:])

    @staticmethod
    def expected_beats(outcome):
        return [(attempt, step.t, step.flips, int(step.g_pass), step.crc_pass)
                for attempt, result in enumerate(outcome.attempts) for step in result.trace]

    def check_trace(self, job, beats, outcome=None):
        outcome = outcome or job.notes["list"]
        wanted = self.expected_beats(outcome)
        seen = [(beat.attempt, beat.iteration, beat.flips, beat.g_pass, beat.crc_pass)
                for beat in beats]
        if seen != wanted:
            first = next((index for index, (a, b) in enumerate(zip(seen, wanted)) if a != b),
                         min(len(seen), len(wanted)))
            raise AssertionError(
                f"{job.label}: BP trace differs from the reference at beat {first} of "
                f"{len(wanted)} (attempt, iteration, flips, G, CRC): seen "
                f"{seen[first:first + 3]}, expected {wanted[first:first + 3]}")


# ===========================================================================
# Attempts that resolve
# ===========================================================================
class ListResolved(ListTest):
    """DCIs at E = 216 and 864 and a PBCH below the BP threshold, which the
    first pass misses and attempt 1, 2 or 3 resolves: records as the model
    predicts, BP_EXTRA the resolving attempt, and every trace beat with its
    attempt as the reference gives it."""

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        self.start_probes()
        await fw.setup(hp_size=8, np_size=8, cq_size=16)
        await chosen_registers(fw)
        await fw.set_bp_list(LIST_MODE)

        cases = []
        for E, offset in ((216, -2.0), (864, -1.0)):
            snr = THRESHOLD_DB[E] + offset
            for attempt in (1, 2, 3):
                cases.append((RING_HP, find(
                    lambda E=E, snr=snr: jobs.dci(64, E, es_n0_db=snr, list_log2=3, scale=SCALE,
                                                  **list_fields()),
                    resolved_at(attempt), f"DCI E{E} at {snr:+.2f} dB")))
        cases.append((RING_NP, find(
            lambda: jobs.pbch(es_n0_db=-8.5, list_log2=3, scale=SCALE, **list_fields()),
            lambda outcome: outcome.found and outcome.extra >= 1, "PBCH at -8.50 dB")))
        for ring, job in cases:
            await self.run_one(ring, job)
        await env.finish()
        resolved = sorted({record.bp_extra for _, record in env.scoreboard.matched[RING_HP]
                           if record.engine == ENGINE_BP})
        if resolved != [1, 2, 3]:
            raise AssertionError(f"DCIs resolved by BP after extra attempts {resolved}")


# ===========================================================================
# Gate
# ===========================================================================
class ListGate(ListTest):
    """Noise candidates with BP_LIST 3 that the reset gate stops (unconverged
    with a smallest flip count above BP_GATE.FLIPS) take no extra attempt.
    With CONV and OSC off, a converged and an oscillating candidate are
    stopped too; with the gate open, a candidate whose later attempt
    oscillates goes on, and a noise candidate takes its attempts and still
    reports nothing."""

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        self.start_probes()
        await fw.setup(hp_size=8, np_size=8, cq_size=16)
        await chosen_registers(fw)
        reset = bp_list.RESET

        def noise(E):
            return lambda: jobs.noise(64, E, THRESHOLD_DB[864 if E >= 864 else 216], list_log2=3,
                                      scale=SCALE, **list_fields())

        def stopped(cls):
            return lambda outcome: outcome.extra == 0 and outcome.last.cls == cls

        # the reset gate on noise
        await fw.set_bp_list(reset)
        for E in (108, 216, 864):
            job = find(noise(E), stopped(bp.CLASS_UNCONVERGED), f"noise E{E}", mode=reset)
            if smallest_flips(job.notes["list"].last) <= reset.flips:
                raise AssertionError(f"{job.label}: smallest flip count within BP_GATE.FLIPS")
            await self.run_one(RING_HP, job)

        # converged and oscillation refused with CONV and OSC off
        await fw.set_bp_list(CLOSED_GATE)
        other = find(lambda: jobs.dci(64, 216, rntis=[0x0101], tx_rnti=0x0202, list_log2=3,
                                      **list_fields()),
                     stopped(bp.CLASS_CONVERGED), "DCI for another RNTI", mode=CLOSED_GATE)
        await self.run_one(RING_HP, other)
        oscillating = dataclasses.replace(CHOSEN, osc=1, noprog=0)
        await chosen_registers(fw, osc=1, noprog=0)
        swinging = find(lambda: jobs.dci(64, 216, es_n0_db=-1.5, list_log2=3,
                                         **list_fields(bp_iter=40)),
                        stopped(bp.CLASS_OSCILLATION), "DCI at -1.50 dB",
                        registers=oscillating, mode=CLOSED_GATE)
        await self.run_one(RING_HP, swinging)

        # the same classes let through with the gate open
        await fw.set_bp_list(LIST_MODE)
        allowed = find(lambda: jobs.dci(64, 216, es_n0_db=-1.5, list_log2=3,
                                        **list_fields(bp_iter=40)),
                       lambda outcome: any(result.cls == bp.CLASS_OSCILLATION
                                           for result in outcome.attempts[1:-1]),
                       "DCI at -1.50 dB, gate open", registers=oscillating)
        await self.run_one(RING_HP, allowed)
        await chosen_registers(fw)
        other_open = find(lambda: jobs.dci(64, 216, rntis=[0x0101], tx_rnti=0x0202, list_log2=3,
                                           **list_fields()),
                          lambda outcome: outcome.extra == 3 and not outcome.found,
                          "DCI for another RNTI, gate open")
        through = find(noise(216), lambda outcome: outcome.extra >= 1,
                       "noise E216, gate open")
        for job in (other_open, through):
            await self.run_one(RING_HP, job)
        await env.finish()
        for job in (through, other_open):
            if predicted(job).found:
                raise AssertionError(f"{job.label}: the model reports a DCI")


# ===========================================================================
# Groups
# ===========================================================================
class ListGroup(ListTest):
    """An occasion whose leader, with BP_LIST 3, is resolved after extra
    attempts: a follower with the sent RNTI copies the outcome with BP_EXTRA,
    one without it copies BP_EXTRA and reports not found, and a candidate on
    the same CCEs with BP_LIST 2 forms a group of its own."""

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        self.start_probes()
        await fw.setup(hp_size=16, np_size=8, cq_size=16)
        await chosen_registers(fw)
        await fw.set_bp_list(LIST_MODE)
        sent, second, third = 0x3A01, 0x3A02, 0x3A03
        union = [sent, second, third]
        leader = find(lambda: jobs.dci(64, 216, rntis=[sent], es_n0_db=THRESHOLD_DB[216] - 2.0,
                                       list_log2=3, scale=SCALE, cce=4, agg=2,
                                       **list_fields()),
                      lambda outcome: outcome.found and outcome.extra >= 1, "leader",
                      rntis=union)
        share_buffer(fw, [leader])
        found = member(jobs, leader, [third, sent], label="follower with the sent RNTI")
        missing = member(jobs, leader, [second], label="follower without the sent RNTI")
        apart = member(jobs, leader, [sent], label="same CCEs, BP_LIST 2", bp_list=2)
        occasion = as_occasion([leader, found, missing, apart])
        await fw.submit_group(RING_HP, occasion)
        agree(leader)
        roles = [predicted(job).follower for job in occasion]
        if roles != [0, 1, 1, 0]:
            raise AssertionError(f"model roles {roles}, the test built leader, two followers "
                                 "and a group of its own")
        extra = predicted(leader).bp_extra
        for job in (found, missing):
            if predicted(job).bp_extra != extra:
                raise AssertionError(f"{job.label}: model BP_EXTRA {predicted(job).bp_extra}, "
                                     f"leader {extra}")
        if not predicted(found).found or predicted(missing).found:
            raise AssertionError("model follower outcomes differ from the RNTIs the test chose")
        await env.finish()


# ===========================================================================
# Store errors
# ===========================================================================
class ListStoreErrors(ListTest):
    """Design review R33 and the reload rule.

    A job misses all four attempts and its SCL load finds an uncorrectable
    row: the retry goes to SCL, BP is not run again (no second BP job and no
    trace beat after the BP result), and the record keeps BP_EXTRA 3 with
    RETRIED. An uncorrectable row on the reload of attempt 1 and of attempt
    3 makes the retry resume at that attempt, so the trace holds every
    attempt exactly once. ECC_INJECT on the first load does the same from
    attempt 0."""

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        self.start_probes()
        await fw.setup(hp_size=8, np_size=8, cq_size=16)
        await chosen_registers(fw)
        await fw.set_bp_list(LIST_MODE)

        def low_snr():
            return jobs.dci(64, 216, es_n0_db=THRESHOLD_DB[216] - 2.5, list_log2=3,
                            scale=SCALE, **list_fields())

        # SCL load error after four missed attempts
        missed = find(low_snr, lambda outcome: outcome.extra == 3 and not outcome.found,
                      "four missed attempts")
        before = await fw.read_reg(D.REG_ECC_UNCORR)
        bp_jobs = len(self.probe.bp_jobs)
        start = len(self.beats)
        await fw.submit(RING_HP, [missed])
        agree(missed)
        env.scoreboard.expected[RING_HP][-1].record.retried = 1
        while len(self.probe.bp_jobs) == bp_jobs or self.probe.bp_jobs[-1].result is None:
            await env.cycles(1)
        result = self.probe.bp_jobs[-1]
        if result.status != ST_NOT_FOUND:
            raise AssertionError(f"BP result status {result.status:#x} for {missed.label}")
        upset_store_row(env.dut, result.slot, 0)
        env.coverage.note_store_upset()
        upset_beats = len(self.beats)
        await fw.wait_records(RECORD_LIMIT)
        if len(self.probe.bp_jobs) != bp_jobs + 1:
            raise AssertionError(f"{len(self.probe.bp_jobs) - bp_jobs} BP jobs for "
                                 f"{missed.label}, BP ran again after the SCL store error")
        if len(self.beats) != upset_beats:
            raise AssertionError(f"{len(self.beats) - upset_beats} BP trace beats after the SCL "
                                 "store error")
        self.check_trace(missed, self.beats[start:])
        after = await fw.read_reg(D.REG_ECC_UNCORR)
        if after <= before:
            raise AssertionError(f"ECC_UNCORR {after} after an uncorrectable SCL load, "
                                 f"{before} before")

        # reload errors at attempts 1 and 3
        for attempt in (1, 3):
            job = find(low_snr, lambda outcome, attempt=attempt: (
                outcome.extra >= attempt and outcome.attempts[attempt - 1].iters >= 3),
                f"reload error at attempt {attempt}")
            await self.reload_error(job, attempt)

        # ECC_INJECT on the first load
        job = find(low_snr, lambda outcome: outcome.extra >= 1, "store error on the first load")
        await fw.write_reg(D.REG_ECC_INJECT, ARM | DOUBLE | (D.ECC_MEM_STORE << D.EI_MEM_LSB)
                           | (5 << D.EI_BIT0_LSB) | ((CODE_W - 1) << D.EI_BIT1_LSB))
        await self.retried(job, 2)
        await env.finish()

    async def reload_error(self, job, attempt):
        """An uncorrectable row placed in the slot while attempt - 1 iterates."""
        env = self.env
        armed = {"done": False}

        def upset(beat):
            if armed["done"] or beat.attempt != attempt - 1 or beat.iteration != 1:
                return
            armed["done"] = True
            upset_store_row(env.dut, self.probe.bp_jobs[-1].slot, attempt % 4 + 1)
            env.coverage.note_store_upset()

        self.trace.listeners.append(upset)
        try:
            await self.retried(job, 2)
        finally:
            self.trace.listeners.remove(upset)
        if not armed["done"]:
            raise AssertionError(f"{job.label}: attempt {attempt - 1} never iterated")

    async def retried(self, job, bp_runs):
        """Runs a job whose first BP run meets an uncorrectable row."""
        fw, env = self.fw, self.env
        bp_jobs = len(self.probe.bp_jobs)
        start = len(self.beats)
        await fw.submit(RING_HP, [job])
        agree(job)
        env.scoreboard.expected[RING_HP][-1].record.retried = 1
        await fw.wait_records(RECORD_LIMIT)
        runs = self.probe.bp_jobs[bp_jobs:]
        statuses = [run.status for run in runs]
        if len(runs) != bp_runs or statuses[0] != D.ST_ERR_ECC:
            raise AssertionError(f"{job.label}: BP results {statuses}, expected ERR_ECC and one "
                                 "retry")
        self.check_trace(job, self.beats[start:])


# ===========================================================================
# Field checks and BP_LIST 0
# ===========================================================================
class ListFieldChecks(UciTest):
    """BP_LIST above 0 with L = 1 or 2 and BP on is rejected with ERR_BP for
    DCI and PBCH; with L = 4 and 8 it is accepted. With BP_EN 0, BP_LIST is
    ignored, and a UCI job ignores it too. BP_LIST 0 gives the single pass of
    the release with BP_EXTRA 0."""

    backpressure = 0.0

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        await self.start_uci(np_size=16, cq_size=32)
        await chosen_registers(fw)
        await fw.set_bp_list(LIST_MODE)
        rejected = [jobs.dci(64, 216, list_log2=size, label=f"DCI L{1 << size} BP_LIST {count}",
                             **list_fields(count)) for size in (0, 1) for count in (1, 3)]
        pbch_rejected = [jobs.pbch(list_log2=size, label=f"PBCH L{1 << size} BP_LIST 2",
                                   **list_fields(2)) for size in (0, 1)]
        accepted = [jobs.dci(64, 216, list_log2=size, label=f"DCI L{1 << size} BP_LIST 3",
                             **list_fields()) for size in (2, 3)]
        ignored = [jobs.dci(64, 216, list_log2=1, bp_list=3, label="DCI BP off, BP_LIST 3"),
                   jobs.dci(64, 216, list_log2=0, bp_list=2, es_n0_db=0.0,
                            label="DCI BP off, L1, BP_LIST 2")]
        single = [jobs.dci(64, 216, es_n0_db=THRESHOLD_DB[216] - 2.0, list_log2=3, scale=SCALE,
                           label="DCI BP_LIST 0", **list_fields(0)) for _ in range(3)]
        pbch_single = jobs.pbch(es_n0_db=-8.0, list_log2=3, scale=SCALE, label="PBCH BP_LIST 0",
                                **list_fields(0))
        for job in rejected + pbch_rejected:
            job.noise_free = False
        await fw.submit(RING_HP, rejected + accepted + ignored + single)
        uci_job = self.uci_job(20, 128, 7)
        uci_job.desc.bp_list = 3
        await self.submit_uci(RING_NP, pbch_rejected + [uci_job, pbch_single])

        for job in rejected + pbch_rejected:
            if predicted(job).status != ST_ERR_BP:
                raise AssertionError(f"{job.label}: model status {predicted(job).status:#x}, "
                                     "ERR_BP wanted")
        for job in accepted:
            if predicted(job).status != ST_OK:
                raise AssertionError(f"{job.label}: model status {predicted(job).status:#x}")
        for job in ignored:
            record = predicted(job)
            if record.bp_class != BP_NOT_RUN or record.bp_extra or \
                    record.engine not in SCL_ENGINES:
                raise AssertionError(f"{job.label}: model runs BP with BP_EN 0")
        if predicted(uci_job).status != ST_OK:
            raise AssertionError("UCI job with BP_LIST 3 not encoded by the model")
        for job in single + [pbch_single]:
            release = bp_list.job_outcome(job, CHOSEN, LIST_MODE, bp_list=0)
            if release.extra:
                raise AssertionError("reference ran an extra attempt with BP_LIST 0")
            agree(job, release)
        await env.finish()
        self.finish_check()


# ===========================================================================
# All-zero input rule
# ===========================================================================
class ListAllZero(ListTest):
    """With BP_SHIFT 2 a PBCH whose LLRs are all in [-1, +1] has an all-zero
    BP input: a miss with class not run, 0 iterations and BP_EXTRA 0 even
    with BP_LIST 3. A DCI whose first input is not zero but whose attempt-1
    input is all zero after the perturbation and the shift is not stopped
    by that rule: attempt 1 iterates."""

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        self.start_probes()
        await fw.setup(hp_size=8, np_size=8, cq_size=16)
        await chosen_registers(fw, shift=2)
        await fw.set_bp_list(LIST_MODE)
        registers = dataclasses.replace(CHOSEN, shift=2)
        for sent in (False, True):
            weak = jobs.weak_pbch(sent=sent, list_log2=3, **list_fields())
            outcome = job_outcome(weak, registers, LIST_MODE)
            weak.notes["list"] = outcome
            await self.run_one(RING_NP, weak)
            record = predicted(weak)
            if (record.bp_class, record.bp_iters, record.bp_extra) != (BP_NOT_RUN, 0, 0):
                raise AssertionError(f"{weak.label}: model BP class {record.bp_class}, "
                                     f"{record.bp_iters} iterations, BP_EXTRA {record.bp_extra}")

        strong = ListSettings(amp=bp_list.AMP_MAX, seed=0x5EED, flips=FLIPS_MAX, conv=1, osc=1)
        await fw.set_bp_list(strong)
        job = self.zero_at_attempt_one(registers, strong)
        await self.run_one(RING_HP, job)
        await env.finish()

    def zero_at_attempt_one(self, registers, mode):
        """A repetition-mode DCI whose slot is -d(S, 1, i)."""
        jobs = self.jobs
        K, E, log2n = 64, 864, 9
        N = 1 << log2n
        slot = -bp_list.perturbation(mode.seed, 1, N, mode.amp)
        job = jobs.dci(K, E, log2n=log2n, list_log2=3, label="DCI zero at attempt 1",
                       **list_fields())
        job.llr = bp_list.bytes_for_slot(slot, K, E, N)
        job.noise_free = False
        job.notes["noise"] = True
        llr6, tables, rntis = bp_list.job_inputs(job)
        fixed = bp_list.fixed_positions(K, E, N)
        first = bp.bp_shift(llr6, registers.shift)
        again = bp.bp_shift(bp_list.perturbed(llr6, mode.seed, 1, mode.amp, fixed),
                            registers.shift)
        if not first.any() or again.any():
            raise AssertionError("attempt inputs are not nonzero and then zero")
        outcome = job_outcome(job, registers, mode)
        if outcome.extra < 1 or outcome.attempts[1].iters < 1:
            raise AssertionError(f"reference does not reach attempt 1: {outcome.extra} extra")
        job.notes["list"] = outcome
        job.label += f" ({outcome.extra} extra, attempt 1 ran {outcome.attempts[1].iters})"
        return job


# ===========================================================================
# Registers
# ===========================================================================
class ListRegisters(TopTest):
    """BP_AMP, BP_SEED and BP_GATE: reset values, every writable bit, byte
    strobes, unused bits reading 0, and the reset values again after a
    reset."""

    async def scenario(self):
        fw, env = self.fw, self.env
        await self.expect_resets("after the first reset")
        for address, mask in REGISTER_MASKS.items():
            for value, strobes in ((0xFFFF_FFFF, 0xF), (0, 0xF), (0xFFFF_FFFF, 0x1),
                                   (0xFFFF_FFFF, 0x2), (0, 0x1), (0xFFFF_FFFF, 0x4),
                                   (0xA5A5_5A5A, 0xF), (0x1234_5678, 0x0)):
                old = await fw.read_reg(address)
                await fw.write_reg(address, value, strb=strobes)
                byte_mask = sum(0xFF << (8 * byte) for byte in range(4) if strobes >> byte & 1)
                wanted = (old & ~byte_mask | value & byte_mask) & mask
                await self.expect(address, wanted, f"after {value:#010x} with strobes "
                                                   f"{strobes:#x}")
        await fw.write_reg(D.REG_BP_AMP, 0x1F)
        fw.mode = "off"
        await env.reset()
        fw.model.reset()
        env.scoreboard.reset_state()
        fw.mode = "both"
        await self.expect_resets("after a second reset")
        await fw.setup(hp_size=4, np_size=4, cq_size=8)
        await fw.submit(RING_HP, [self.jobs.dci(64, 216, list_log2=3, **list_fields())])
        await env.finish()

    async def expect(self, address, wanted, what):
        value = await self.fw.read_reg(address)
        model = self.fw.model.apb_read(address)[0]
        if value != wanted or model != wanted:
            raise AssertionError(f"{REGISTER_NAMES[address]} {what}: read {value:#x}, model "
                                 f"{model:#x}, expected {wanted:#x}")

    async def expect_resets(self, what):
        for address, value in REGISTER_RESETS.items():
            await self.expect(address, value, what)


# ===========================================================================
# Seed and amplitude
# ===========================================================================
class ListSeedAmplitude(ListTest):
    """One DCI run under three perturbations (the reset seed, another seed,
    a larger amplitude), chosen so that the reference ends the three runs
    differently, two of them in the attempt count or the outcome: each record
    and trace as the model and the reference give it for the registers of
    its run."""

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        self.start_probes()
        await fw.setup(hp_size=8, np_size=8, cq_size=16)
        await chosen_registers(fw)
        modes = [LIST_MODE, dataclasses.replace(LIST_MODE, seed=0x1D2B),
                 dataclasses.replace(LIST_MODE, amp=9)]

        def ending(outcome):
            return (outcome.extra, outcome.last.cls, outcome.last.iters, outcome.found)

        for _ in range(SEARCH_TRIES):
            job = jobs.dci(64, 216, es_n0_db=THRESHOLD_DB[216] - 2.0, list_log2=3, scale=SCALE,
                           **list_fields())
            outcomes = [job_outcome(job, CHOSEN, mode) for mode in modes]
            endings = [ending(outcome) for outcome in outcomes]
            attempts_found = {(end[0], end[3]) for end in endings}
            if len(set(endings)) == len(modes) and all(end[0] >= 1 for end in endings) and \
                    len(attempts_found) >= 2:
                break
        else:
            raise AssertionError(f"no DCI with three different endings in {SEARCH_TRIES} tries")

        for index, (mode, outcome) in enumerate(zip(modes, outcomes)):
            copy = copy_job(jobs, job, f"DCI run {index}, BP_AMP {mode.amp} BP_SEED "
                                       f"{mode.seed:#06x}")
            copy.notes["list"] = outcome
            await fw.set_bp_list(mode)
            await self.run_one(RING_HP, copy)
            self.logger.info(f"{copy.label}: {ending(outcome)}")
        await env.finish()


# ===========================================================================
# Watchdog
# ===========================================================================
class ListWatchdogRestart(ListTest):
    """With every rule but the cap off, each attempt runs the cap of 8
    iterations, and WDOG_BP is set above one attempt and below two. The
    watchdog restarts at each reload, so none expires and all four
    attempts end unconverged, as the model predicts."""

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        self.start_probes()
        await fw.setup(hp_size=8, np_size=8, cq_size=16)
        cap = 8
        limit = BP_LOAD_CYCLES + (cap + 2) * BP_ITERATION_MAX
        await chosen_registers(fw, stable=0, osc=0, noprog=0, wdog=limit)
        await fw.set_bp_list(LIST_MODE)
        registers = dataclasses.replace(CHOSEN, stable=0, osc=0, noprog=0)
        job = find(lambda: jobs.noise(164, 864, -4.0, log2n=9, list_log2=3, scale=SCALE,
                                      **list_fields(bp_iter=cap)),
                   lambda outcome: outcome.extra == 3, "noise N512 cap 8",
                   registers=registers)
        if any(result.iters != cap or result.cls != bp.CLASS_UNCONVERGED
               for result in job.notes["list"].attempts):
            raise AssertionError(f"{job.label}: an attempt ends before the cap")
        expiries = await fw.read_reg(D.REG_WDOG_EXP)
        await self.run_one(RING_HP, job)
        if await fw.read_reg(D.REG_WDOG_EXP) != expiries:
            raise AssertionError(f"BP watchdog expired with WDOG_BP {limit} above one attempt")
        await chosen_registers(fw, wdog=WDOG_DEFAULT)
        await env.finish()


class ListWatchdogLater(ListTest):
    """A job whose first attempt ends after a few iterations and whose
    second runs much longer, first with the default WDOG_BP to time both
    attempts from the trace, then again with a limit between the two: the
    second attempt expires, the record gives class watchdog, BP_EXTRA 1 and
    the iterations that attempt completed (within one of the count that a
    counter restarted at the reload allows), and SCL decodes the job."""

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        self.start_probes()
        await fw.setup(hp_size=8, np_size=8, cq_size=16)
        await chosen_registers(fw)
        await fw.set_bp_list(LIST_MODE)
        job = find(lambda: jobs.dci(64, 216, es_n0_db=THRESHOLD_DB[216] - 2.5, list_log2=3,
                                    scale=SCALE, **list_fields()),
                   lambda outcome: (not outcome.found and outcome.extra >= 1
                                    and outcome.attempts[0].iters <= 8
                                    and outcome.attempts[1].iters
                                    >= outcome.attempts[0].iters + 7),
                   "short first attempt, long second")
        outcome = job.notes["list"]

        # timing run
        start = len(self.beats)
        accepted = len(self.probe.bp_jobs)
        await self.run_one(RING_HP, job)
        beats = list(zip(self.beats[start:], self.beat_cycles[start:]))
        accept = self.probe.bp_jobs[accepted].accepted
        first_end = max(cycle for beat, cycle in beats if beat.attempt == 0)
        second = [cycle for beat, cycle in beats if beat.attempt == 1]
        iteration = (second[-1] - second[0]) // max(1, len(second) - 1)
        limit = first_end - accept + 3 * iteration
        if limit + 2 * iteration >= second[-1] - first_end:
            raise AssertionError(f"{job.label}: attempts of {first_end - accept} and "
                                 f"{second[-1] - first_end} cycles leave no room for the limit")
        restarted = sum(1 for cycle in second if cycle - first_end < limit)
        self.logger.info(f"attempt 0 ends {first_end - accept} cycles after acceptance, "
                         f"iterations of {iteration} cycles, WDOG_BP {limit}, "
                         f"{restarted} iterations of attempt 1 within it")

        # expiry in attempt 1
        await chosen_registers(fw, wdog=limit)
        copy = copy_job(jobs, job, f"{job.label}, WDOG_BP {limit}")
        expiries = await fw.read_reg(D.REG_WDOG_EXP)
        await fw.submit(RING_HP, [copy])
        entry = env.scoreboard.expected[RING_HP][-1]
        choices = []
        for count in range(max(0, restarted - 1), min(restarted + 2, outcome.attempts[1].iters)):
            choice = dataclasses.replace(entry.record, bp_class=BP_WATCHDOG, bp_extra=1,
                                         bp_iters=count)
            choices.append(choice)
        entry.record, entry.alternatives = choices[0], choices[1:]
        await fw.wait_records(RECORD_LIMIT)
        if await fw.read_reg(D.REG_WDOG_EXP) != expiries + 1:
            raise AssertionError("WDOG_EXP did not count one BP expiry")
        await chosen_registers(fw, wdog=WDOG_DEFAULT)
        await env.finish()


@cocotb.test()
async def list_resolved(dut):
    await run(ListResolved)


@cocotb.test()
async def list_gate(dut):
    await run(ListGate)


@cocotb.test()
async def list_group(dut):
    await run(ListGroup)


@cocotb.test()
async def list_store_errors(dut):
    await run(ListStoreErrors)


@cocotb.test()
async def list_field_checks(dut):
    await run(ListFieldChecks)


@cocotb.test()
async def list_all_zero(dut):
    await run(ListAllZero)


@cocotb.test()
async def list_registers(dut):
    await run(ListRegisters)


@cocotb.test()
async def list_seed_amplitude(dut):
    await run(ListSeedAmplitude)


@cocotb.test()
async def list_watchdog_restart(dut):
    await run(ListWatchdogRestart)


@cocotb.test()
async def list_watchdog_later(dut):
    await run(ListWatchdogLater)
