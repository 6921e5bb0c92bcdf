# ---------------------------------------------------------------------------
# test_top_false_list.py : weak PBCH and DCI slots under BP and its list mode
# ---------------------------------------------------------------------------
import dataclasses

import cocotb
import numpy as np

from test_top_bp_list import ListTest, predicted
from tb import bp_list
from tb.bp_setup import CHOSEN, bp_fields, chosen_registers
from tb.env import run
from tb.jobs import Job
from tmg_model import bp, codecon, far_weak, ratercv
from tmg_model.layout import (ENGINE_BP, RING_HP, RING_NP, ST_NOT_FOUND, TERM_BOTH, TERM_CRC,
                              TYPE_DCI, TYPE_PBCH, Descriptor)

PBCH_LOG2N = 9
BATCH = 40
BATCH_TRIES = 10
RECORD_LIMIT = 100_000
DCI_RNTI = 0x4601

# PBCH slots with BP_LIST 0: (far_weak source, BP_SHIFT, TERM, misses wanted too)
PBCH_SINGLE = (
    ("weak K+8", 0, TERM_CRC, True),
    ("weak K+0", 1, TERM_CRC, True),
    ("weak 2K", 2, TERM_CRC, True),
    ("awgn -18.00 dB", 2, TERM_CRC, True),
    ("awgn -26.00 dB", 0, TERM_CRC, True),
    ("weak K+8, one 2", 2, TERM_BOTH, False),
)

# PBCH slots with BP_LIST 3 and the list registers at reset, resolved after attempt 0
PBCH_LIST = (
    ("weak K+8", 2),
    ("awgn -20.00 dB", 2),
)

# DCI slots of one RNTI: (E, far_weak source, BP_SHIFT, BP_LIST)
DCI_SLOTS = (
    (108, "weak K+8", 0, 3),
    (108, "awgn -18.00 dB", 2, 3),
    (216, "weak K+8", 2, 3),
    (216, "awgn -20.00 dB", 0, 0),
    (864, "weak K+8", 2, 3),
    (864, "weak K+0", 0, 0),
    (864, "awgn -24.00 dB", 2, 3),
)


# ===========================================================================
# Jobs
# ===========================================================================
def slot_job(jobs, code, data, label, **fields):
    """A descriptor over far_weak's LLR bytes of `code`; nothing was sent."""
    tables = far_weak.code_tables(code)
    dci = tables.job_type == codecon.JOB_DCI
    desc = Descriptor(type=TYPE_DCI if dci else TYPE_PBCH, K=tables.K, E=tables.E,
                      log2n=tables.n_log, list_log2=3, term=TERM_CRC, tag=jobs.next_tag())
    if dci:
        desc.rnti_cnt = 1
        desc.rntis = [DCI_RNTI, 0, 0, 0]
    for name, value in fields.items():
        setattr(desc, name, value)
    job = Job(desc=desc, llr=np.asarray(data).astype(np.int8).tobytes(), label=label)
    job.notes["carries_nothing"] = True
    return job


def search(jobs, code, source, registers, accept, what, traced=None):
    """LLR bytes of one slot of a far_weak source whose batch BP outcome
    passes accept(result, row) and, if given, whose traced BP pass passes
    traced(result, tables). The test runs the reference on it again."""
    tables = far_weak.code_tables(code)
    rntis = (DCI_RNTI,) if tables.job_type == codecon.JOB_DCI else ()
    for _ in range(BATCH_TRIES):
        data = far_weak.candidate_bytes(code, source, BATCH, jobs.rng)
        slot, empty = ratercv.recover(data, tables.K, tables.N)
        result = bp.bp_decode_batch(slot, tables, rntis, settings=registers)
        for row in range(BATCH):
            if empty[row] or not accept(result, row):
                continue
            if traced is None or traced(bp.bp_decode(slot[row], tables, rntis,
                                                     settings=registers), tables, registers):
                return data[row]
    raise AssertionError(f"no {what} among {BATCH * BATCH_TRIES} slots of {code} {source}")


def missed(result, row):
    return not result.found[row] and result.cls[row] != bp.CLASS_NOT_RUN


def counted_zero_words(trace, tables, registers):
    """Iterations whose word is the all-zero PBCH word and passes the test
    beside the CRC, so that a CRC pass of it would end the attempt. Such a
    word passes the PBCH CRC whatever the slot holds. The trace up to the
    first of them does not depend on the rule that leaves it uncounted."""
    info = [int(position) for position in tables.info_positions]
    found = []
    for step in trace:
        if any(step.u[position] for position in info):
            continue
        second = step.g_pass or (step.t > 1 and step.flips == 0)
        if registers.term == TERM_BOTH:
            second = second and step.g_pass
        if second:
            found.append(step)
    return found


def zero_word_at_first_attempt(result, tables, registers):
    return any(step.attempt == 0 for step in counted_zero_words(result.trace, tables, registers))


def zero_word_at_later_attempt(result, tables, registers):
    attempts = {step.attempt for step in counted_zero_words(result.trace, tables, registers)}
    return bool(attempts) and min(attempts) >= 1


def record_text(record):
    payload = "0" if not any(record.payload) else "nonzero"
    return (f"status {record.status:#x}, found {record.found}, engine {record.engine}, "
            f"BP class {bp.CLASS_NAMES.get(record.bp_class, record.bp_class)}, BP_ITERS "
            f"{record.bp_iters}, BP_EXTRA {record.bp_extra}, payload {payload}")


# ===========================================================================
# Base
# ===========================================================================
class FalseListTest(ListTest):
    """One job at a time, each checked against the model and the list-mode
    reference. A slot that carries nothing must complete as not found; every
    report is collected and fails the test at its end, after the records have
    been compared, so that the block's records are still checked."""

    def start(self):
        self.start_probes()
        self.false_reports = []

    async def decode(self, ring, job, registers, mode=bp_list.RESET):
        job.notes["list"] = bp_list.job_outcome(job, registers, mode)
        await self.run_one(ring, job)
        record = self.env.scoreboard.matched_record(ring, job.notes["seq"])
        if record is None:
            raise AssertionError(f"{job.label}: no record from the block")
        if record.found:
            self.false_reports.append(f"{job.label}: expected status {ST_NOT_FOUND:#x} "
                                      f"(not found), seen {record_text(record)}")
        return record

    async def bp_off(self, ring, job):
        """The same slot with BP off, so that SCL decodes it alone."""
        desc = dataclasses.replace(job.desc, tag=self.jobs.next_tag(), bp_en=0, bp_list=0)
        copy = Job(desc=desc, llr=job.llr, label=f"{job.label}, BP off")
        copy.notes["carries_nothing"] = True
        await self.fw.submit(ring, [copy])
        await self.fw.wait_records(RECORD_LIMIT)
        record = self.env.scoreboard.matched_record(ring, copy.notes["seq"])
        if record is None:
            raise AssertionError(f"{copy.label}: no record from the block")
        if record.found:
            self.false_reports.append(f"{copy.label}: expected not found, seen "
                                      f"{record_text(record)}")

    def verdict(self):
        if self.false_reports:
            raise AssertionError(f"{len(self.false_reports)} false reports on slots that carry "
                                 "no codeword:\n  " + "\n  ".join(self.false_reports))


# ===========================================================================
# Tests
# ===========================================================================
class WeakPbchSingle(FalseListTest):
    """PBCH slots that carry nothing, with K or more small nonzero LLRs
    (far_weak's weak sources) or of AWGN far below the PBCH operating point,
    with BP_LIST 0. For each source, BP_SHIFT and TERM one slot is taken that
    the model would report without the all-zero PBCH word rule (an all-zero
    word that passes the test beside the CRC) and, where the model misses
    any other, one that it misses.
    Each goes to SCL with BP off as well. Records and traces must equal the model's, and no record
    may report a MIB."""

    max_cycles = 800_000

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        self.start()
        await fw.setup(hp_size=8, np_size=8, cq_size=16)
        for source, shift, term, with_miss in PBCH_SINGLE:
            await chosen_registers(fw, shift=shift)
            registers = dataclasses.replace(CHOSEN, shift=shift, term=term)
            term_name = "CRC" if term == TERM_CRC else "BOTH"
            kinds = [(missed, zero_word_at_first_attempt, "all-zero word counted before the rule")]
            if with_miss:
                kinds.append((missed, None, "model miss"))
            for accept, traced, kind in kinds:
                data = search(jobs, "pbch", source, registers, accept, kind, traced)
                job = slot_job(jobs, "pbch", data,
                               f"PBCH {source}, BP_SHIFT {shift}, TERM {term_name} ({kind})",
                               **bp_fields(bp_list=0, term=term))
                await self.decode(RING_NP, job, registers)
                await self.bp_off(RING_NP, job)
        await env.finish()
        self.verdict()


class WeakPbchList(FalseListTest):
    """PBCH slots that carry nothing, with BP_LIST 3 and the list-mode
    registers at reset, whose attempt 0 misses and whose later attempt
    decides the all-zero word with the test beside the CRC passed, which
    the list mode resolved before the all-zero PBCH word rule. BP_EXTRA, the
    record and every trace beat must equal the model's and the reference's,
    and no record may report a MIB."""

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        self.start()
        await fw.setup(hp_size=8, np_size=8, cq_size=16)
        await fw.set_bp_list(bp_list.RESET)
        for source, shift in PBCH_LIST:
            await chosen_registers(fw, shift=shift)
            registers = dataclasses.replace(CHOSEN, shift=shift)
            search_settings = dataclasses.replace(registers, bp_list=bp.LIST_MAX)
            data = search(jobs, "pbch", source, search_settings,
                          lambda result, row: bool(result.extra[row] >= 1),
                          "all-zero word counted at an extra attempt before the rule",
                          zero_word_at_later_attempt)
            job = slot_job(jobs, "pbch", data, f"PBCH {source}, BP_SHIFT {shift}, BP_LIST 3",
                           **bp_fields(bp_list=bp.LIST_MAX))
            outcome = bp_list.job_outcome(job, registers, bp_list.RESET)
            if outcome.extra < 1:
                raise AssertionError(f"{job.label}: the reference ends after attempt 0")
            job.label += (f" (all-zero word at an extra attempt, reference ends at attempt "
                          f"{outcome.extra})")
            record = await self.decode(RING_NP, job, registers)
            if record.engine == ENGINE_BP and record.bp_extra != outcome.extra:
                raise AssertionError(f"{job.label}: BP_EXTRA {record.bp_extra}")
        await env.finish()
        self.verdict()


class WeakDciSingleRnti(FalseListTest):
    """DCI candidates of one RNTI that carry nothing, at E = 108, 216 and
    864 (shortening, puncturing, repetition), on far_weak's weak and lowest
    AWGN sources, with BP_LIST 0 and 3 and the list-mode registers at reset.
    Records and the trace of every attempt must equal the model's, and no
    engine may report a DCI."""

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        self.start()
        await fw.setup(hp_size=8, np_size=8, cq_size=16)
        await fw.set_bp_list(bp_list.RESET)
        for E, source, shift, list_count in DCI_SLOTS:
            await chosen_registers(fw, shift=shift)
            registers = dataclasses.replace(CHOSEN, shift=shift)
            code = f"dci{E}"
            data = search(jobs, code, source, registers, lambda result, row: True,
                          "slot that is not empty")
            job = slot_job(jobs, code, data,
                           f"DCI E{E} {source}, BP_SHIFT {shift}, BP_LIST {list_count}",
                           **bp_fields(bp_list=list_count))
            await self.decode(RING_HP, job, registers)
        await env.finish()
        self.verdict()


@cocotb.test()
async def weak_pbch_single(dut):
    await run(WeakPbchSingle)


@cocotb.test()
async def weak_pbch_list(dut):
    await run(WeakPbchList)


@cocotb.test()
async def weak_dci_single_rnti(dut):
    await run(WeakDciSingleRnti)
