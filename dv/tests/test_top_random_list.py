# ---------------------------------------------------------------------------
# test_top_random_list.py : random jobs in the BP list mode
# ---------------------------------------------------------------------------
import collections
import math
import os
import random
from dataclasses import dataclass

import cocotb
from cocotb.triggers import RisingEdge

from occasion import member, share_buffer
from tb import bp_list
from tb.bp_setup import bp_fields
from tb.defs import D
from tb.engine_probes import BpTraceWatch
from tb.env import run
from tb.firmware import ENABLE_BIT
from tb.scoreboard import same_as_prediction
from test_top_random import DECERR, SLVERR, RandomTraffic
from test_top_uci import UciOutputs, UciTest
from tmg_model import bp, scl_fixed
from tmg_model.block import BlockModel
from tmg_model.layout import (BP_CONVERGED, BP_OSCILLATION, BP_UNCONVERGED, ENGINE_BP,
                              ENGINE_SCL, RING_HP, RING_NP, SCL_ENGINES, ST_ABORTED, ST_ERR_BP,
                              ST_NOT_FOUND, ST_OK, TYPE_DCI, Record)

ARM = 1 << D.EI_ARM_BIT
DOUBLE = 1 << D.EI_DOUBLE_BIT
CACHE_CODE_BITS = 256
STORE_CODE_BITS = 104
MISS_CLASSES = (BP_CONVERGED, BP_OSCILLATION, BP_UNCONVERGED)
DECIDED = (ST_OK, ST_NOT_FOUND)
# cycles either side of a register write in which BP may take either value
WRITE_SLACK = 3
RECORD_LIMIT = 150_000
EXTRA_ATTEMPT_LIMIT = 20_000
AIM_TRIES = 6
TOP_UP_TRIES = 160
# gap of the decoders to QPSK capacity at their operating point, in dB
CAPACITY_GAP_DB = 2.8

BP_FIRST = "BP at attempt 0"
BP_LATER = "BP at a later attempt"
GATE_CLOSED = "gate closed"
SCL_AFTER_ALL = "every attempt missed, SCL found"
SCL_MISSED = "SCL missed"
PATHS = (BP_FIRST, BP_LATER, GATE_CLOSED, SCL_AFTER_ALL, SCL_MISSED)

OPEN_GATE = bp_list.ListSettings(amp=4, seed=D.BP_SEED_RESET, flips=bp_list.FLIPS_MAX,
                                 conv=1, osc=1)
LIST_REGISTERS = (D.REG_BP_AMP, D.REG_BP_SEED, D.REG_BP_GATE)
REGISTER_NAMES = {D.REG_BP_AMP: "BP_AMP", D.REG_BP_SEED: "BP_SEED", D.REG_BP_GATE: "BP_GATE"}
# UCI jobs that the code-block rule admits: (A, E, log2 N)
UCI_SHAPES = ((12, 44, 6), (19, 400, 10), (20, 60, 6), (37, 68, 7), (64, 120, 10),
              (100, 300, 9), (200, 600, 9), (360, 1088, 10))
BP_PORT = ("bp_job_valid", "bp_job_ready", "bp_job_type", "bp_job_k", "bp_job_e",
           "bp_job_log2n", "bp_job_rnti_cnt", "bp_job_rnti", "bp_job_list", "bp_job_attempt")


def setting(name, default):
    return type(default)(os.environ.get(name, default))


def operating_point(K, E):
    """Es/N0 in dB near the decoders' threshold for K bits in E."""
    return 10.0 * math.log10(2.0 ** (2.0 * K / E) - 1.0) + CAPACITY_GAP_DB


def record_paths(record, bp_list_field, scl_found=None):
    """Paths of a list-mode record; `scl_found` stands in for the status where
    a leader's own RNTI filter hides a payload that SCL found."""
    if record.engine == ENGINE_BP and record.found:
        return {BP_FIRST if record.bp_extra == 0 else BP_LATER}
    paths = set()
    if record.engine not in SCL_ENGINES or record.status not in DECIDED:
        return paths
    if record.bp_class in MISS_CLASSES and record.bp_extra < bp_list_field:
        paths.add(GATE_CLOSED)
    found = record.status == ST_OK if scl_found is None else scl_found
    if found and record.bp_class in MISS_CLASSES and record.bp_extra == bp_list_field:
        paths.add(SCL_AFTER_ALL)
    if not found:
        paths.add(SCL_MISSED)
    return paths


def _int(signal):
    value = signal.value
    return int(value) if value.is_resolvable else None


# ===========================================================================
# BP job port
# ===========================================================================
@dataclass
class BpAccept:
    cycle: int
    type: int
    K: int
    E: int
    log2n: int
    rntis: tuple
    bp_list: int
    attempt: int


class BpAcceptWatch:
    """Every job that the BP engine accepts, from the scheduler's BP job port."""

    def __init__(self, dut, monitor):
        self.dut = dut
        self.monitor = monitor
        scheduler = getattr(dut, "u_bsched", None)
        missing = [name for name in BP_PORT
                   if scheduler is None or not hasattr(scheduler, name)]
        if missing:
            raise AssertionError(f"BP job port signals missing from this build: {missing}")
        self.port = {name: getattr(scheduler, name) for name in BP_PORT}
        self.accepts = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        port = self.port
        edge = RisingEdge(self.dut.clk)
        while True:
            await edge
            if _int(port["bp_job_valid"]) != 1 or _int(port["bp_job_ready"]) != 1:
                continue
            count = _int(port["bp_job_rnti_cnt"]) or 0
            lanes = _int(port["bp_job_rnti"]) or 0
            rntis = tuple((lanes >> (16 * lane)) & 0xFFFF for lane in range(min(count, 4)))
            self.accepts.append(BpAccept(
                cycle=self.monitor.cycle, type=_int(port["bp_job_type"]),
                K=_int(port["bp_job_k"]), E=_int(port["bp_job_e"]),
                log2n=_int(port["bp_job_log2n"]), rntis=rntis,
                bp_list=_int(port["bp_job_list"]), attempt=_int(port["bp_job_attempt"])))


# ===========================================================================
# Random list-mode traffic
# ===========================================================================
class RandomListTraffic(RandomTraffic, UciTest):
    """Random DCI occasions on the high-priority ring and PBCH and UCI batches
    on the normal ring, with BP_LIST 0 to 3 and some descriptors that the
    field checks must reject with ERR_BP, under random BP_AMP, BP_SEED and
    BP_GATE written while the block is idle. TB_MIDRUN is the share of
    batches run alone during which one of the three registers is written:
    each job then completes with the values of its own BP acceptance, taken
    from the scheduler's BP job port, and either value within WRITE_SLACK
    cycles of the write. Occasions share buffers so followers copy BP_EXTRA,
    SCL_EN is written now and then, store and outcome-cache upsets are armed
    before some batches and the high-priority ring is aborted now and then.
    Some candidates are chosen with the model so that every path of a
    list-mode job is reached, and the run fails when one is not."""

    max_cycles = setting("TB_MAX_CYCLES", 500_000)
    backpressure = setting("TB_BACKPRESSURE", 0.3)
    read_latency = (1, 24)
    write_latency = (0, 10)

    async def scenario(self):
        fw, env = self.fw, self.env
        rng = env.rng
        total = setting("TB_JOBS", 36)
        self.aborts_on = bool(setting("TB_ABORTS", 1))
        upsets = bool(setting("TB_UPSETS", 1))
        cache_upsets = bool(setting("TB_CACHE_UPSETS", 1))
        midrun_share = setting("TB_MIDRUN", 0.2)
        self.llr_faults = False
        self.bp_share = setting("TB_BP", 0.8)
        self.group_share = setting("TB_GROUPS", 0.7)
        self.retried_batches = []
        self.alone_batches = []
        self.armed = False
        self.midrun = []
        self.midrun_done = 0
        self.midrun_tally = collections.Counter()
        self.expect_err_bp = []
        self.paths = collections.Counter()
        self.extras = collections.Counter()
        self.aimed = collections.Counter()
        self.referenced = 0
        self.aborts = 0
        self.extra_aborts = 0
        self.extra_beats = 0

        fw.model.units.add("uci")
        self.outputs = UciOutputs(env)
        fw.mode = rng.choice(("irq", "both"))
        fw.consume_batch = rng.randint(1, 3)
        self.hp_size = rng.randint(10, 14)
        cq_size = rng.randint(5, 12)
        await fw.setup(hp_size=self.hp_size, np_size=rng.randint(4, 6), cq_size=cq_size)
        shift, stable, osc, noprog = (rng.randint(0, 2), rng.randint(0, 3), rng.randint(0, 3),
                                      rng.randint(1, 6))
        await fw.set_bp(shift=shift, stable=stable, osc=osc, noprog=noprog)
        self.logger.info(f"consumer {fw.mode}, HP ring {self.hp_size}, CQ ring {cq_size}, "
                         f"BP_SHIFT {shift}, BP_STABLE {stable}, BP_OSC {osc}, BP_NOPROG {noprog}")
        self.bp_port = BpAcceptWatch(env.dut, env.monitor)
        self.trace = BpTraceWatch(env.dut)
        if not self.trace.available or self.trace.attempt is None:
            raise AssertionError("the BP trace or its trace_attempt is missing from this build")
        self.trace.listeners.append(self._take_beat)
        env.scoreboard.record_listeners.append(self._count_paths)
        toggler = cocotb.start_soon(self.toggle_scl(random.Random(rng.getrandbits(32))))

        try:
            submitted = 0
            batches = 0
            while submitted < total:
                await self.disarm_unused()
                if batches and rng.random() < midrun_share:
                    batch = await self.run_midrun(rng)
                else:
                    batch = await self.run_batch(rng, upsets, cache_upsets, batches == 0)
                submitted += len(batch)
                batches += 1
                await env.cycles(rng.choice((0, 0, 50, 400, 1500)))
            await self.disarm_unused()
            toggler.cancel()
            await self.top_up(rng)
            await env.finish()
        finally:
            if not toggler.done():
                toggler.cancel()
        self.finish_check()
        self.check_retries()
        self.check_alone()
        self.check_followers()
        self.check_midrun()
        self.check_paths()
        self.check_cases()
        self.check_engines()
        records = [record for ring in (RING_HP, RING_NP)
                   for _, record in env.scoreboard.matched[ring]]
        self.logger.info(f"records: {sum(r.follower for r in records)} followers, "
                         f"{sum(r.status == ST_ERR_BP for r in records)} ERR_BP, "
                         f"{sum(r.status == ST_ABORTED for r in records)} aborted, "
                         f"{sum(r.retried for r in records)} retried; {self.aborts} aborts; "
                         f"{fw.irq_services} interrupts serviced")
        if not fw.irq_services:
            raise AssertionError(f"consumer {fw.mode} serviced no interrupt")

    async def run_batch(self, rng, upsets, cache_upsets, first):
        """One random batch, with register writes at idle, an upset or an abort."""
        fw, env = self.fw, self.env
        if first or rng.random() < 0.3:
            await fw.wait_records(RECORD_LIMIT)
            await self.write_idle(rng, self.draw_list_registers(rng))
        ring, batch = self.random_batch(rng)
        injection = None
        if rng.random() < 0.4:
            kinds = [kind for kind, on in (("store", upsets), ("cache", cache_upsets))
                     if on and (kind == "store" or ring == RING_HP)]
            injection = rng.choice(kinds) if kinds else None
        double = False
        if injection == "store":
            double = await self.arm_upset(rng)
        elif injection == "cache":
            double = await self.arm_cache(rng)
        entries = await self.submit_batch(ring, batch)
        if injection == "store":
            self.allow_retry(ring, batch, double)
        elif injection == "cache" and double:
            self.allow_alone(ring, entries)
        aborted = self.aborts_on and ring == RING_HP and rng.random() < 0.2
        self.logger.info(f"batch of {len(batch)} jobs on ring {ring}"
                         f"{', ' + injection + ' upset' if injection else ''}"
                         f"{', aborted' if aborted else ''}; {env.scoreboard.completed} "
                         f"records at cycle {env.monitor.cycle}")
        if aborted:
            await self.abort_hp(rng, self.hp_size)
            self.aborts += 1
        return batch

    async def run_midrun(self, rng):
        """A batch of list-mode candidates run alone, with one list-mode
        register written after BP has accepted the first of them."""
        fw = self.fw
        await fw.wait_records(RECORD_LIMIT)
        lively = bp_list.ListSettings(amp=rng.choice((2, 3, 4, 6)), seed=rng.getrandbits(16),
                                      flips=rng.choice((16, 24, 64, bp_list.FLIPS_MAX)),
                                      conv=1, osc=1)
        await self.write_idle(rng, lively)
        batch = [self.midrun_dci(rng) for _ in range(rng.randint(3, 5))]
        for job in batch:
            self.check_reference(job)
        entries = await self.submit_batch(RING_HP, batch)
        await self.write_midrun(rng, entries, lively)
        return batch

    def midrun_dci(self, rng):
        jobs = self.jobs
        K = rng.choice((40, 64, 100))
        E = rng.choice((108, 216, 216, 432))
        rntis = [jobs.rnti() for _ in range(rng.randint(1, 4))]
        fields = bp_fields(bp_iter=rng.choice((8, 12, 20)), bp_scale=rng.randint(10, 16),
                           bp_list=rng.choice((2, 3, 3)), cce=rng.randint(0, 255),
                           agg=rng.choice((1, 2, 4, 8)))
        return jobs.dci(K, E, list_log2=rng.choice((2, 3)), rntis=rntis,
                        tx_rnti=rng.choice(rntis),
                        es_n0_db=operating_point(K, E) + rng.uniform(-2.5, 0.5),
                        scale=rng.choice((2.0, 4.0)), label=f"list DCI K{K} E{E}", **fields)

    # -------------------------------------------------------------------------
    # Registers
    # -------------------------------------------------------------------------
    @staticmethod
    def draw_list_registers(rng):
        return bp_list.ListSettings(
            amp=rng.choice((0, 1, 2, 2, 3, 4, 4, 6, 8, 12, 31)),
            seed=rng.getrandbits(16),
            flips=rng.choice((0, 2, 4, 4, 6, 8, 16, 24, 64, bp_list.FLIPS_MAX)),
            conv=int(rng.random() < 0.7), osc=int(rng.random() < 0.7))

    async def write_idle(self, rng, mode):
        await self.fw.set_bp_list(mode)
        self.logger.info(f"idle: BP_AMP {mode.amp}, BP_SEED {mode.seed:#06x}, BP_GATE "
                         f"{mode.gate_word:#07x}")

    async def toggle_scl(self, rng):
        while True:
            await self.env.cycles(rng.randint(300, 5000))
            await self.fw.write_reg(D.REG_SCL_EN, rng.choice((0x3, 0x3, 0x1, 0x2, 0x0)))

    # -------------------------------------------------------------------------
    # Jobs
    # -------------------------------------------------------------------------
    def random_batch(self, rng):
        if rng.random() < 0.55:
            count = rng.randint(1, min(6, self.hp_size - 3))
            batch = self.random_occasion(rng, count)
            return RING_HP, batch
        jobs = []
        for _ in range(rng.randint(1, 4)):
            jobs.append(self.random_uci(rng) if rng.random() < 0.3 else self.random_pbch(rng))
        return RING_NP, jobs

    def random_occasion(self, rng, count):
        """DCI candidates, as an occasion half of the time, with groups on a
        shared buffer and now and then a member whose BP_LIST differs."""
        jobs = self.jobs
        group = [self.random_dci(rng) for _ in range(count)]
        aimed = self.aim_now(rng)
        if aimed is not None:
            group.insert(rng.randint(0, len(group)), aimed)
        if rng.random() < 0.5:
            if rng.random() < self.group_share:
                sharing = [job for job in group if not job.desc.link and job.error is None
                           and job.llr is not None and job.label != "faulty DCI"]
                sharing.sort(key=lambda job: -job.desc.bp_list)
                for base in sharing[:1]:
                    share_buffer(self.fw, [base])
                    for _ in range(rng.randint(1, 2)):
                        rntis = [jobs.rnti() for _ in range(rng.randint(1, 3))]
                        if rng.random() < 0.5 and base.rnti is not None:
                            rntis[0] = base.rnti
                        fields = {}
                        if rng.random() < 0.2:
                            fields["bp_list"] = (base.desc.bp_list + rng.randint(1, 3)) % 4
                        clone = member(jobs, base, rntis, **fields)
                        self.note_err_bp(clone)
                        group.insert(rng.randint(group.index(base) + 1, len(group)), clone)
            group[0].desc.occ_start = 1
            group[0].desc.occ_cnt = len(group)
        return group

    def bp_setting(self, rng, list_log2, pbch=False):
        """(fields, list_log2) of a job: BP on or off, BP_LIST 0 to 3, and
        now and then BP_LIST above 0 with L = 1 or 2."""
        if rng.random() >= self.bp_share:
            fields = {"bp_list": rng.randint(1, 3)} if rng.random() < 0.3 else {}
            return fields, list_log2
        count = rng.choice((0, 1, 2, 3, 3, 3))
        if count and list_log2 < 2 and rng.random() > 0.12:
            list_log2 = rng.choice((2, 3))
        iters = (2, 8, 20) if pbch else (2, 5, 8, 12, 20)
        fields = bp_fields(bp_iter=rng.choice(iters), bp_scale=rng.randint(6, 16),
                           bp_list=count)
        return fields, list_log2

    def note_err_bp(self, job):
        desc = job.desc
        if desc.bp_en and desc.bp_list and desc.list_log2 < 2 and job.error is None:
            self.expect_err_bp.append(job)
            job.noise_free = False

    def random_dci(self, rng):
        jobs = self.jobs
        roll = rng.random()
        if roll < 0.04:
            return jobs.raw(self.faulty_dci(rng), llr_length=64, label="faulty DCI")
        log2n = rng.randint(6, 9)
        N = 1 << log2n
        K = rng.randint(36, min(164, N))
        E = rng.randint(K, 2 * N) if rng.random() < 0.85 else rng.randint(2 * N, 3072)
        if rng.random() < 0.3:
            log2n = None
        rntis = [jobs.rnti() for _ in range(rng.randint(1, 4))]
        fields, list_log2 = self.bp_setting(rng, rng.choice((0, 1, 2, 3)))
        fields.update(cce=rng.randint(0, 255), agg=rng.choice((1, 2, 4, 8, 16)))
        scale = rng.choice((2.0, 4.0))
        snr = operating_point(K, E) + rng.uniform(-3.0, 2.0)
        kind = rng.random()
        if kind < 0.12:
            job = jobs.noise(K, E, snr, log2n=log2n, list_log2=list_log2, rntis=rntis,
                             scale=scale, **fields)
        else:
            tx_rnti = rng.choice(rntis) if kind > 0.2 else jobs.rnti()
            job = jobs.dci(K, E, log2n=log2n, list_log2=list_log2, rntis=rntis,
                           tx_rnti=tx_rnti, es_n0_db=None if rng.random() < 0.15 else snr,
                           link=rng.random() < 0.08, scale=scale, **fields)
        job.desc.term = rng.randint(0, 2)
        if roll > 0.96:
            job.error = ("descriptor", rng.choice((SLVERR, DECERR)), rng.choice((0, -1, 1)))
            job.noise_free = False
        self.note_err_bp(job)
        return job

    def random_pbch(self, rng):
        jobs = self.jobs
        log2n = rng.randint(7, 9)
        E = rng.choice((864, rng.randint(56, 1 << log2n), rng.randint(1 << log2n, 2048)))
        fields, list_log2 = self.bp_setting(rng, rng.choice((0, 1, 2, 3)), pbch=True)
        snr = None if rng.random() < 0.15 else operating_point(56, E) + rng.uniform(-3.0, 2.0)
        job = jobs.pbch(E=E, log2n=log2n, list_log2=list_log2, es_n0_db=snr,
                        scale=rng.choice((2.0, 4.0)), **fields)
        self.note_err_bp(job)
        return job

    def random_uci(self, rng):
        A, E, log2n = rng.choice(UCI_SHAPES)
        job = self.uci_job(A, E, log2n)
        job.desc.bp_list = rng.randint(0, 3)
        return job

    async def submit_batch(self, ring, batch):
        """Publishes a batch with one PI write where it fits; returns its entries."""
        board = self.env.scoreboard
        if ring == RING_HP:
            await self.fw.submit_group(ring, batch)
        else:
            await self.submit_uci(ring, batch)
        ids = {id(job) for job in batch}
        for job in self.expect_err_bp:
            if id(job) in ids and job.notes["predicted"].status != ST_ERR_BP:
                raise AssertionError(f"{job.label}: BP_LIST {job.desc.bp_list} at L "
                                     f"{job.desc.list_size} with BP on, model status "
                                     f"{job.notes['predicted'].status:#x}, ERR_BP wanted")
        return [entry for entry in board.expected[ring] if id(entry.job) in ids]

    # -------------------------------------------------------------------------
    # Paths
    # -------------------------------------------------------------------------
    def _count_paths(self, entry, record):
        job = entry.job
        if job is None or not job.desc.is_decode or not job.desc.bp_en or \
                not job.desc.bp_list or record.follower or record.status not in DECIDED:
            return
        self.extras[record.bp_extra] += 1
        scl_found = None
        outcome = entry.outcome
        if outcome is not None and not same_as_prediction(entry.record, record) and \
                outcome.engine == ENGINE_SCL:
            scl_found = outcome.found
        for path in record_paths(record, job.desc.bp_list, scl_found):
            self.paths[path] += 1

    def predicted_paths(self, job):
        """Paths of a job under the model's registers, before it is published."""
        llr6, tables, rntis = bp_list.job_inputs(job)
        result = bp.bp_decode(llr6, tables, rntis, settings=self.fw.model.bp_settings(job.desc))
        record = Record(bp_class=result.cls, bp_iters=result.iters,
                        bp_extra=getattr(result, "extra", 0))
        if result.found:
            record.engine, record.found = ENGINE_BP, 1
            return record_paths(record, job.desc.bp_list)
        scl = scl_fixed.decode_scl(llr6, tables, job.desc.list_size, list(rntis), trace=False)
        record.engine = ENGINE_SCL
        record.status = ST_OK if scl.found else ST_NOT_FOUND
        return record_paths(record, job.desc.bp_list)

    def aimed_job(self, rng, path):
        jobs = self.jobs
        K = rng.choice((40, 64, 64, 100))
        E = rng.choice((108, 216, 216)) if K < 100 else 216
        rntis = [jobs.rnti() for _ in range(rng.randint(1, 4))]
        fields = bp_fields(bp_iter=rng.choice((8, 12, 20)), bp_scale=rng.randint(10, 16),
                           bp_list=rng.randint(1, 3), cce=rng.randint(0, 255),
                           agg=rng.choice((1, 2, 4)))
        list_log2 = rng.choice((2, 3))
        point = operating_point(K, E)
        if path == BP_FIRST:
            return jobs.dci(K, E, list_log2=list_log2, rntis=rntis, tx_rnti=rntis[0],
                            es_n0_db=point + rng.uniform(0.5, 3.0), scale=4.0, **fields)
        if path in (BP_LATER, SCL_AFTER_ALL):
            fields["bp_list"] = 3
            return jobs.dci(K, E, list_log2=list_log2, rntis=rntis, tx_rnti=rntis[-1],
                            es_n0_db=point + rng.uniform(-2.5, -0.5), scale=4.0, **fields)
        if rng.random() < 0.5:
            return jobs.noise(K, E, point + rng.uniform(-1.0, 1.0), list_log2=list_log2,
                              rntis=rntis, scale=4.0, **fields)
        return jobs.dci(K, E, list_log2=list_log2, rntis=rntis, tx_rnti=jobs.rnti(),
                        es_n0_db=point + rng.uniform(0.0, 2.0), scale=4.0, **fields)

    def aim(self, rng, path, tries):
        for _ in range(tries):
            job = self.aimed_job(rng, path)
            if path in self.predicted_paths(job):
                job.label += f", aimed at {path}"
                self.aimed[path] += 1
                self.check_reference(job)
                return job
        return None

    def check_reference(self, job):
        """The model's BP attempts of a job against the list-mode reference."""
        settings = self.fw.model.bp_settings(job.desc)
        mode = bp_list.ListSettings(amp=settings.amp, seed=settings.seed,
                                    flips=settings.gate_flips, conv=settings.gate_conv,
                                    osc=settings.gate_osc)
        llr6, tables, rntis = bp_list.job_inputs(job)
        model = bp.bp_decode(llr6, tables, rntis, settings=settings)
        reference = bp_list.list_decode(llr6, tables, rntis, settings, job.desc.bp_list, mode)
        seen = dict(bp_class=model.cls, bp_iters=model.iters, bp_extra=model.extra,
                    resolved=bool(model.found))
        wanted = dict(bp_class=reference.last.cls, bp_iters=reference.last.iters,
                      bp_extra=reference.extra, resolved=bool(reference.found))
        if seen != wanted:
            raise AssertionError(f"{job.label}: the model's BP pass gives {seen}, the "
                                 f"list-mode reference {wanted}")
        self.referenced += 1

    def aim_now(self, rng):
        """Now and then a candidate aimed at a path that no record has taken yet."""
        missing = [path for path in PATHS if not self.paths[path] and not self.aimed[path]]
        if not missing or rng.random() > 0.4:
            return None
        return self.aim(rng, rng.choice(missing), AIM_TRIES)

    async def top_up(self, rng):
        """Jobs aimed alone at every path that no record has taken, with
        registers under which the path can be taken, then the cases of the
        run that chance may have left out: an ERR_BP record, a follower that
        copies BP_EXTRA above 0, a job on each side of a register write in
        flight, and an abort."""
        fw, board = self.fw, self.env.scoreboard
        for path in PATHS:
            await fw.wait_records(RECORD_LIMIT)
            if self.paths[path]:
                continue
            if path in (BP_LATER, SCL_AFTER_ALL):
                await fw.set_bp_list(OPEN_GATE)
            elif path == GATE_CLOSED:
                await fw.set_bp_list(bp_list.RESET)
            job = self.aim(rng, path, TOP_UP_TRIES)
            if job is None:
                raise AssertionError(f"no candidate takes the path '{path}' in {TOP_UP_TRIES} "
                                     "tries")
            self.logger.info(f"top-up: {job.label}")
            await self.submit_batch(RING_HP, [job])
        await fw.wait_records(RECORD_LIMIT)

        records = [record for ring in (RING_HP, RING_NP) for _, record in board.matched[ring]]
        if not any(record.status == ST_ERR_BP for record in records):
            job = self.jobs.dci(64, 216, list_log2=rng.randint(0, 1),
                                label="DCI with BP_LIST above 0 at L 1 or 2",
                                **bp_fields(bp_list=rng.randint(1, 3)))
            self.note_err_bp(job)
            self.logger.info(f"top-up: {job.label}")
            await self.submit_batch(RING_HP, [job])

        if not any(record.follower and record.bp_extra for record in records):
            await fw.wait_records(RECORD_LIMIT)
            await fw.set_bp_list(OPEN_GATE)
            leader = self.aim(rng, BP_LATER, TOP_UP_TRIES)
            if leader is None:
                raise AssertionError(f"no leader resolved after extra attempts in "
                                     f"{TOP_UP_TRIES} tries")
            share_buffer(fw, [leader])
            follower = member(self.jobs, leader, [leader.rnti],
                              label=f"follower of {leader.label}")
            occasion = [leader, follower]
            occasion[0].desc.occ_start = 1
            occasion[0].desc.occ_cnt = 2
            self.logger.info(f"top-up: {leader.label} with a follower")
            entries = await self.submit_batch(RING_HP, occasion)
            if not entries[1].record.follower or not entries[1].record.bp_extra:
                raise AssertionError(f"model gives the follower of {leader.label} FOLLOWER "
                                     f"{entries[1].record.follower}, BP_EXTRA "
                                     f"{entries[1].record.bp_extra}")

        for _ in range(3):
            await fw.wait_records(RECORD_LIMIT)
            self.check_midrun(final=False)
            if self.midrun_tally["old"] and self.midrun_tally["new"]:
                break
            await self.run_midrun(rng)

        records = [record for ring in (RING_HP, RING_NP) for _, record in board.matched[ring]]
        if not any(record.retried for record in records):
            await self.lone_store_upset(rng)
        if not self.alone_seen():
            await self.lone_cache_upset(rng)

        seen = board.engines_seen()
        for engine, enable in ((ENGINE_SCL, 0x1), (SCL_ENGINES[1], 0x2)):
            if seen[engine]:
                continue
            await fw.wait_records(RECORD_LIMIT)
            await fw.write_reg(D.REG_SCL_EN, enable)
            job = self.jobs.dci(64, 216, list_log2=3, label=f"DCI with SCL_EN {enable:#x}")
            self.logger.info(f"top-up: {job.label}")
            await self.submit_batch(RING_HP, [job])
            await fw.wait_records(RECORD_LIMIT)
            await fw.write_reg(D.REG_SCL_EN, 0x3)

        if self.aborts_on:
            await self.abort_in_extra_attempt(rng)
        await fw.wait_records(RECORD_LIMIT)

    def _take_beat(self, beat):
        if beat.attempt:
            self.extra_beats += 1

    async def abort_in_extra_attempt(self, rng):
        """A job that misses every attempt, with the ring aborted once the BP
        trace shows an extra attempt of it; it has no result yet, so its
        record must be ABORTED."""
        fw, env = self.fw, self.env
        await fw.wait_records(RECORD_LIMIT)
        await fw.set_bp_list(OPEN_GATE)
        job = self.aim(rng, SCL_AFTER_ALL, TOP_UP_TRIES)
        if job is None:
            raise AssertionError(f"no candidate misses every attempt in {TOP_UP_TRIES} tries")
        seen = self.extra_beats
        entry = (await self.submit_batch(RING_HP, [job]))[0]
        entry.record = Record(ring=RING_HP, seq=entry.seq, status=ST_ABORTED,
                              tag=entry.record.tag)
        limit = env.monitor.cycle + EXTRA_ATTEMPT_LIMIT
        while self.extra_beats == seen:
            if env.monitor.cycle > limit:
                raise AssertionError(f"{job.label}: no trace beat of an extra attempt in "
                                     f"{EXTRA_ATTEMPT_LIMIT} cycles")
            await RisingEdge(env.dut.clk)
        self.logger.info(f"top-up: {job.label}, ring aborted in an extra attempt at cycle "
                         f"{env.monitor.cycle}")
        status, unfetched = await fw.abort(RING_HP)
        fw.resync_after_abort(RING_HP, unfetched)
        await fw.resize_ring(RING_HP, self.hp_size)
        await fw.write_ctrl(fw.ctrl | ENABLE_BIT[RING_HP])
        await fw.wait_records(RECORD_LIMIT)
        self.aborts += 1
        self.extra_aborts += 1

    def check_paths(self):
        self.logger.info("list-mode paths: " + ", ".join(f"{path} {self.paths[path]}"
                                                         for path in PATHS)
                         + f"; aimed {dict(self.aimed)}; {self.referenced} jobs checked "
                         "against the list-mode reference; BP_EXTRA "
                         f"{dict(sorted(self.extras.items()))}")
        missing = [path for path in PATHS if not self.paths[path]]
        if missing:
            raise AssertionError(f"list-mode paths never taken: {missing}")

    def check_cases(self):
        """The cases that the top-up adds where chance left them out."""
        board = self.env.scoreboard
        records = [record for ring in (RING_HP, RING_NP) for _, record in board.matched[ring]]
        cases = {
            "an ERR_BP record": any(record.status == ST_ERR_BP for record in records),
            "a follower with BP_EXTRA above 0": any(record.follower and record.bp_extra
                                                    for record in records),
            "a retried record": any(record.retried for record in records),
            "a follower decoded alone after a cache upset": self.alone_seen() > 0,
            "an abort in an extra BP attempt": self.extra_aborts > 0 or not self.aborts_on,
        }
        missing = [name for name, seen in cases.items() if not seen]
        if missing:
            raise AssertionError(f"cases never reached: {missing}")

    def check_engines(self):
        seen = self.env.scoreboard.engines_seen()
        self.logger.info(f"records by ENGINE {dict(sorted(seen.items()))}")
        if not (seen[ENGINE_SCL] and seen[SCL_ENGINES[1]] and seen[ENGINE_BP]):
            raise AssertionError(f"records carry ENGINE {dict(seen)}, not BP and both SCL "
                                 "engines")

    # -------------------------------------------------------------------------
    # Outcome cache upsets
    # -------------------------------------------------------------------------
    async def arm_cache(self, rng, double=None):
        """Arms one outcome-cache upset with the rings idle; True when uncorrectable."""
        fw = self.fw
        await fw.wait_records()
        if double is None:
            double = rng.random() < 0.6
        bit0 = rng.randrange(CACHE_CODE_BITS)
        value = ARM | (D.ECC_MEM_CACHE << D.EI_MEM_LSB) | (bit0 << D.EI_BIT0_LSB)
        if double:
            bit1 = rng.choice([bit for bit in range(CACHE_CODE_BITS) if bit != bit0])
            value |= DOUBLE | (bit1 << D.EI_BIT1_LSB)
        await fw.write_reg(D.REG_ECC_INJECT, value, mirror=False)
        self.armed = True
        return double

    def scratch_model(self):
        """A model with the live model's memory and registers, for other outcomes."""
        live = self.fw.model
        model = BlockModel(memory=live.memory, units=tuple(live.units))
        model.unit_values = dict(live.unit_values)
        return model

    def allow_alone(self, ring, entries):
        """After an uncorrectable cache upset a follower may be decoded alone."""
        model = self.scratch_model()
        seqs = set()
        for entry in entries:
            record = entry.record
            if not record.follower or record.status not in DECIDED:
                continue
            desc = entry.job.desc
            outcome = model.decode(desc, desc.job_rntis())
            alone = model.member_record(Record(ring=ring, seq=entry.seq, tag=desc.tag), desc,
                                        outcome)
            entry.alternatives.append(alone)
            seqs.add(entry.seq)
        self.alone_batches.append((ring, seqs))

    def alone_seen(self):
        board = self.env.scoreboard
        return sum(1 for ring, seqs in self.alone_batches for entry, record in board.matched[ring]
                   if entry.seq in seqs and not record.follower and record.status in DECIDED)

    async def expect_disarmed(self, what):
        value = await self.fw.read_reg(D.REG_ECC_INJECT, error=0)
        if value & ARM:
            raise AssertionError(f"{what}: ECC_INJECT {value:#010x}, ARM kept")
        self.armed = False

    async def lone_store_upset(self, rng):
        """A double-bit store upset under one list-mode job alone: its first
        load meets it, and the job is retried with the fields of an
        undisturbed job and RETRIED set."""
        fw = self.fw
        await fw.wait_records(RECORD_LIMIT)
        await fw.set_bp_list(OPEN_GATE)
        K, E = 64, 216
        job = self.jobs.dci(K, E, list_log2=3, es_n0_db=operating_point(K, E) - 1.0,
                            scale=4.0, label="list DCI under a store upset",
                            **bp_fields(bp_list=3))
        bit0 = rng.randrange(STORE_CODE_BITS)
        bit1 = rng.choice([bit for bit in range(STORE_CODE_BITS) if bit != bit0])
        await fw.write_reg(D.REG_ECC_INJECT, ARM | DOUBLE | (D.ECC_MEM_STORE << D.EI_MEM_LSB)
                           | (bit0 << D.EI_BIT0_LSB) | (bit1 << D.EI_BIT1_LSB), mirror=False)
        self.armed = True
        self.logger.info(f"top-up: {job.label}, bits {bit0} and {bit1}")
        entries = await self.submit_batch(RING_HP, [job])
        entries[0].record.retried = 1
        await fw.wait_records(RECORD_LIMIT)
        await self.expect_disarmed(job.label)

    async def lone_cache_upset(self, rng):
        """A double-bit outcome-cache upset under one group alone: the
        follower reads an uncorrectable outcome and is decoded alone."""
        fw = self.fw
        await fw.wait_records(RECORD_LIMIT)
        K, E = 64, 216
        rntis = [self.jobs.rnti() for _ in range(2)]
        leader = self.jobs.dci(K, E, list_log2=3, rntis=rntis[:1], tx_rnti=rntis[1],
                               es_n0_db=operating_point(K, E) - 0.5, scale=4.0,
                               label="leader under a cache upset", **bp_fields(bp_list=3))
        share_buffer(fw, [leader])
        follower = member(self.jobs, leader, rntis[1:], label="follower under a cache upset")
        leader.desc.occ_start = 1
        leader.desc.occ_cnt = 2
        double = await self.arm_cache(rng, double=True)
        self.logger.info(f"top-up: {leader.label} and {follower.label}")
        entries = await self.submit_batch(RING_HP, [leader, follower])
        if not entries[1].record.follower:
            raise AssertionError("the model does not make the second candidate a follower")
        self.allow_alone(RING_HP, entries)
        alone = entries[1].alternatives.pop()
        entries[1].record = alone
        await fw.wait_records(RECORD_LIMIT)
        await self.expect_disarmed(leader.label)
        return double

    def check_alone(self):
        """At most one group of each cache upset batch had its followers decoded alone."""
        board = self.env.scoreboard
        for ring, seqs in self.alone_batches:
            leaders = {entry.leader_seq for entry, record in board.matched[ring]
                       if entry.seq in seqs and not record.follower
                       and record.status in DECIDED}
            if len(leaders) > 1:
                raise AssertionError(f"one cache upset sent the followers of {len(leaders)} "
                                     f"groups to decode alone: leaders {sorted(leaders)}")

    # -------------------------------------------------------------------------
    # Followers
    # -------------------------------------------------------------------------
    def check_followers(self):
        """A follower's record copies its leader's engine and BP fields."""
        board = self.env.scoreboard
        copied = 0
        for ring in (RING_HP, RING_NP):
            for entry, record in board.matched[ring]:
                if not record.follower:
                    continue
                leader = board.matched_record(ring, entry.leader_seq)
                fields = ("engine", "bp_iters", "bp_class", "bp_extra", "retried", "metric")
                different = [name for name in fields
                             if getattr(record, name) != getattr(leader, name)]
                if different:
                    raise AssertionError(f"follower seq {entry.seq} differs from its leader "
                                         f"seq {entry.leader_seq} in {different}")
                copied += record.bp_extra > 0
        self.logger.info(f"followers copying BP_EXTRA above 0: {copied}")

    # -------------------------------------------------------------------------
    # Register writes while jobs run
    # -------------------------------------------------------------------------
    async def write_midrun(self, rng, entries, old):
        """Writes one list-mode register once BP has accepted a job of the
        batch; each job may then end with the old or the new value, as its
        own BP acceptance decides."""
        fw, env = self.fw, self.env
        published = min(entry.published for entry in entries)
        wanted = rng.randint(1, 2)
        limit = env.monitor.cycle + 20_000
        while env.monitor.cycle < limit and \
                sum(accept.cycle >= published and accept.attempt == 0
                    for accept in self.bp_port.accepts) < wanted:
            await RisingEdge(env.dut.clk)
        await env.cycles(rng.choice((2 * WRITE_SLACK, 40, 150, 400)))
        address = rng.choice((D.REG_BP_SEED, D.REG_BP_SEED, D.REG_BP_AMP, D.REG_BP_GATE))
        if address == D.REG_BP_SEED:
            value = rng.choice([seed for seed in (rng.getrandbits(16),) if seed != old.seed]
                               or [old.seed ^ 0x5A5A])
        elif address == D.REG_BP_AMP:
            value = rng.choice([amp for amp in (1, 2, 3, 4, 6, 8, 12) if amp != old.amp])
        else:
            closed = bp_list.ListSettings(flips=rng.choice((0, 2, 4)), conv=rng.randint(0, 1),
                                          osc=rng.randint(0, 1))
            value = closed.gate_word
        reserved = {D.REG_BP_AMP: ~bp_list.AMP_MAX, D.REG_BP_SEED: ~bp_list.SEED_MASK,
                    D.REG_BP_GATE: ~bp_list.OPEN_GATE.gate_word}[address]
        await fw.write_reg(address, value | (rng.getrandbits(32) & reserved & 0xFFFFFFFF))
        cycle = next(item[0] for item in reversed(env.apb.history)
                     if item[1] == "write" and item[2] == address)
        pending = {id(entry) for ring in (RING_HP, RING_NP)
                   for entry in env.scoreboard.expected[ring]}
        added = self.allow_new_value(entries, pending, cycle)
        readback = await fw.read_reg(address)
        if readback != value:
            raise AssertionError(f"{REGISTER_NAMES[address]} reads {readback:#x} after "
                                 f"{value:#x} was written with jobs in flight")
        self.logger.info(f"batch of {len(entries)} list-mode jobs, {REGISTER_NAMES[address]} "
                         f"= {value:#x} written at cycle {cycle} after {wanted} BP "
                         f"acceptances or more; {len(added)} jobs in flight whose record it "
                         "would change")

    def allow_new_value(self, entries, pending, cycle):
        """Adds the records of the new register value to the pending jobs of a batch."""
        model = self.scratch_model()
        members = collections.defaultdict(list)
        for entry in entries:
            if entry.leader_seq is not None:
                members[entry.leader_seq].append(entry)
        outcomes = {}
        added = []
        for entry in entries:
            if id(entry) not in pending or entry.record.status not in DECIDED:
                continue
            desc = entry.job.desc
            if not (desc.is_decode and desc.bp_en and desc.bp_list):
                continue
            if entry.record.follower:
                outcome = outcomes.get(entry.leader_seq)
                if outcome is None:
                    continue
            else:
                rntis = desc.job_rntis() if desc.type == TYPE_DCI else []
                if entry.leader_seq is None and desc.type == TYPE_DCI:
                    for other in members.get(entry.seq, []):
                        rntis += [rnti for rnti in other.job.desc.job_rntis()
                                  if rnti not in rntis]
                outcome = model.decode(desc, rntis)
                outcomes[entry.seq] = outcome
            new = model.member_record(Record(ring=entry.ring, seq=entry.seq, tag=desc.tag),
                                      desc, outcome)
            if entry.record.follower:
                new.follower = 1
                new.leader = entry.record.leader
            if not new.same_fields(entry.record):
                continue
            entry.alternatives.append(new)
            added.append(entry)
            key = None
            if not entry.record.follower:
                key = (desc.type, desc.K, desc.E, desc.log2n, desc.bp_list,
                       frozenset(rntis) if desc.type == TYPE_DCI else None)
            self.midrun.append((cycle, entry, new, key))
        return added

    def check_midrun(self, final=True):
        """Each job in flight at a register write took the value of its BP
        acceptance; at the end, at least one job took each value by it."""
        board = self.env.scoreboard
        tally = self.midrun_tally
        while self.midrun_done < len(self.midrun):
            cycle, entry, new, key = self.midrun[self.midrun_done]
            record = board.matched_record(entry.ring, entry.seq)
            if record is None:
                break
            self.midrun_done += 1
            if record.status == ST_ABORTED:
                tally["aborted"] += 1
                continue
            took_new = not same_as_prediction(new, record)
            if entry.record.follower:
                tally["follower"] += 1
                continue
            accepts = self.acceptances(entry, key)
            if not accepts:
                raise AssertionError(f"seq {entry.seq} ({entry.job.label}): no BP acceptance "
                                     "with its fields on the BP job port")
            if len(accepts) > 1:
                tally["ambiguous"] += 1
                continue
            accept = accepts[0]
            if accept.cycle < cycle - WRITE_SLACK and took_new:
                raise AssertionError(
                    f"seq {entry.seq} ({entry.job.label}): BP accepted it at cycle "
                    f"{accept.cycle}, before the register write at cycle {cycle}, and its "
                    "record has the new value")
            if accept.cycle > cycle + WRITE_SLACK and not took_new:
                raise AssertionError(
                    f"seq {entry.seq} ({entry.job.label}): BP accepted it at cycle "
                    f"{accept.cycle}, after the register write at cycle {cycle}, and its "
                    "record has the old value")
            if abs(accept.cycle - cycle) <= WRITE_SLACK:
                tally["within the slack"] += 1
            else:
                tally["new" if took_new else "old"] += 1
        if final:
            self.logger.info(f"jobs whose record a register write in flight would change, by "
                             f"the value they took: {dict(tally)}")
            if not (tally["old"] and tally["new"]):
                raise AssertionError(f"register writes in flight checked {dict(tally)}, not a "
                                     "job accepted before and one after a write")

    def acceptances(self, entry, key):
        """BP acceptances of attempt 0 after the job was published that carry its fields."""
        kind, K, E, log2n, count, rntis = key
        found = []
        for accept in self.bp_port.accepts:
            if accept.cycle < entry.published or accept.attempt != 0:
                continue
            if (accept.type, accept.K, accept.E, accept.log2n, accept.bp_list) != \
                    (kind, K, E, log2n, count):
                continue
            if rntis is not None and frozenset(accept.rntis) != rntis:
                continue
            found.append(accept)
        return found


@cocotb.test()
async def random_list_traffic(dut):
    await run(RandomListTraffic)
