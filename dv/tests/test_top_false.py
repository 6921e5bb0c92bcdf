# ---------------------------------------------------------------------------
# test_top_false.py : false-report rules at the top level
# ---------------------------------------------------------------------------
import dataclasses

import cocotb
import numpy as np

from occasion import as_occasion, member, share_buffer
from tb.bp_setup import TARGET_LLR_SCALE, THRESHOLD_DB, bp_fields, bp_outcome, chosen_registers
from tb.engine_probes import BpTraceWatch, EngineProbe
from tb.env import TopTest, run
from tb.jobs import PBCH_E, PBCH_K, Job, encode
from tmg_model import bp, codecon, construct, crc, ratercv, scl_fixed
from tmg_model.codecon import SCRAMBLED_FROM
from tmg_model.construct import PUNCTURING, REPETITION, SHORTENING, rate_matching_mode
from tmg_model.layout import (BP_NOT_RUN, BP_RESOLVED, ENGINE_BP, ENGINE_NONE, ENGINE_SCL,
                              RING_HP, RING_NP, ST_NOT_FOUND, ST_OK, TERM_BOTH, TERM_CRC, TERM_G,
                              TYPE_DCI, TYPE_PBCH, Descriptor)
from tmg_model.ratematch import buffer_positions

LIST_8 = 3
SEARCH_TRIES = 200
BP_SEARCH_TRIES = 150
NOISE_SEARCH_TRIES = 800
RECORD_CYCLES = 80_000
CHANNEL_MAX = 31
SLOT_LLR = 20
DCI_K = 64


# ===========================================================================
# Model replays
# ===========================================================================
def four_rntis(jobs):
    rntis = []
    while len(rntis) < 4:
        value = jobs.rnti()
        if value not in rntis:
            rntis.append(value)
    return rntis


def tables_of(desc):
    job_type = codecon.JOB_DCI if desc.type == TYPE_DCI else codecon.JOB_PBCH
    return codecon.build_tables(job_type, desc.log2n, desc.K, desc.E)


def slot_of(job):
    llr = np.frombuffer(job.llr, dtype=np.int8).astype(np.int64)
    return ratercv.recover(llr, job.desc.K, job.desc.N)[0]


def scl_replay(job):
    desc = job.desc
    rntis = desc.job_rntis() if desc.type == TYPE_DCI else []
    return scl_fixed.decode_scl(slot_of(job), tables_of(desc), desc.list_size, rntis, trace=True)


def dead_counts(result):
    """Dead paths in the list after every event of the trace."""
    return [len(event.paths) - event.alive_paths for event in result.trace]


def ends_at(result, kind):
    """The job ends early at an event of this kind (a sort or a kill)."""
    return result.early_stop and result.trace[-1].kind == kind


def pushed_out(result):
    """The last alive path leaves the list at a sort, to dead paths of smaller metric."""
    return (ends_at(result, "sort") and len(result.trace) > 1
            and result.trace[-2].alive_paths > 0)


def dead_ahead_of_choice(result):
    """A dead path at the end has a smaller metric than the path chosen."""
    final = result.trace[-1].paths
    chosen = final[result.slot]
    return any(path.dead and path.metric < chosen.metric for path in final)


def total_sorts(tables, list_size):
    return sum(scl_fixed.split_steps(leaf, list_size)
               for leaf in scl_fixed.plan_leaves(tables.frozen))


def sorts_left(result, tables, list_size):
    return total_sorts(tables, list_size) - sum(1 for e in result.trace if e.kind == "sort")


def kill_leaves(result):
    return sorted({event.leaf.start for event in result.trace if event.kind == "kill"})


def check_leaves(result, leaves):
    """Leaves among `leaves` whose parity checks killed a path or cleared an alive bit."""
    return sorted({event.leaf.start for event in result.trace
                   if event.kind in ("kill", "mask") and event.leaf.start in leaves})


def scrambled_leaves(tables):
    """Start of every leaf that holds one of the RNTI-scrambled parity bits."""
    leaves = scl_fixed.plan_leaves(tables.frozen)
    starts = set()
    for entry in np.flatnonzero(tables.is_crc):
        if tables.index[entry] < SCRAMBLED_FROM:
            continue
        position = int(tables.info_positions[entry])
        starts.update(leaf.start for leaf in leaves
                      if leaf.start <= position < leaf.start + leaf.size)
    return sorted(starts)


def sent_payload_found(job, result):
    return result.found and np.array_equal(result.payload[:job.payload.size], job.payload)


def search(make, accept, what, replay=scl_replay, tries=SEARCH_TRIES):
    """First job from make() whose model replay passes accept()."""
    for _ in range(tries):
        job = make()
        result = replay(job)
        if accept(job, result):
            return job, result
    raise AssertionError(f"no {what} in {tries} tries")


def received_nonzero(job):
    """Nonzero saturated sums over the received circular-buffer positions."""
    desc = job.desc
    values = np.clip(np.frombuffer(job.llr, dtype=np.int8).astype(np.int64), -CHANNEL_MAX,
                     CHANNEL_MAX)
    positions = buffer_positions(desc.K, desc.E, desc.N)
    sums = np.zeros(desc.N, dtype=np.int64)
    for value, position in zip(values, positions):
        sums[position] = min(max(sums[position] + value, -CHANNEL_MAX), CHANNEL_MAX)
    return int(np.count_nonzero(sums[np.unique(positions)]))


def expect_model(job, status, engine, **fields):
    """The model's record of a job is the case that the test set out to build."""
    record = job.notes["predicted"]
    wanted = dict(status=status, engine=engine, **fields)
    wrong = [f"{name} {getattr(record, name)}, wanted {value}" for name, value in wanted.items()
             if getattr(record, name) != value]
    if wrong:
        raise AssertionError(f"{job.label}: the model gives " + ", ".join(wrong))


def quantize(received, n0, scale):
    llr = np.round(scale * 2.0 * np.sqrt(2.0) * received / n0)
    return np.clip(llr, -128, 127).astype(np.int8).tobytes()


# ===========================================================================
# Base test
# ===========================================================================
class FalseReportTest(TopTest):
    """Probes of the BP trace and both engines' handshakes. Jobs are decoded
    one at a time, so every BP pass and engine handshake seen between a
    publication and its record belongs to that job."""

    async def start_probes(self):
        dut = self.env.dut
        self.trace = BpTraceWatch(dut)
        self.engines = EngineProbe(dut)
        self.full_cycles = {}
        if not self.trace.available:
            raise AssertionError("no iteration trace at u_bp.u_term in tmg_top")

    async def decode_alone(self, ring, job, limit=RECORD_CYCLES):
        marks = (len(self.trace.passes), len(self.engines.scl_jobs), len(self.engines.bp_jobs))
        await self.fw.submit(ring, [job])
        await self.fw.wait_records(limit)
        job.notes["bp_passes"] = self.trace.passes[marks[0]:]
        job.notes["scl_jobs"] = self.engines.scl_jobs[marks[1]:]
        job.notes["engine_jobs"] = (len(self.engines.bp_jobs) - marks[2],
                                    len(self.engines.scl_jobs) - marks[1])
        return self.record_of(ring, job)

    def record_of(self, ring, job):
        record = self.env.scoreboard.matched_record(ring, job.notes["seq"])
        if record is None:
            raise AssertionError(f"{job.label}: no record")
        return record

    def scl_cycles(self, job):
        """Cycles from the SCL job handshake to its result, for the one SCL job."""
        runs = job.notes["scl_jobs"]
        if len(runs) != 1 or runs[0].result is None:
            raise AssertionError(f"{job.label}: {len(runs)} SCL jobs seen, one expected")
        return runs[0].result - runs[0].accepted

    async def full_decode(self, desc):
        """SCL cycles of a noise-free DCI that decodes to the end, once a shape."""
        key = (desc.K, desc.E, desc.log2n, desc.list_log2)
        if key not in self.full_cycles:
            rntis = four_rntis(self.jobs)
            job = self.jobs.dci(desc.K, desc.E, log2n=desc.log2n, rntis=rntis,
                                tx_rnti=rntis[0], list_log2=desc.list_log2,
                                label=f"full decode K{desc.K} E{desc.E} L{desc.list_size}")
            await self.decode_alone(RING_HP, job)
            expect_model(job, ST_OK, ENGINE_SCL, found=1)
            self.full_cycles[key] = self.scl_cycles(job)
        return self.full_cycles[key]

    async def check_early_end(self, job, result):
        """A job that the model ends early is answered sooner than a full
        decode of its code, by at least 2 cycles for every sort it skips.
        The split loop takes 4 cycles a sort, so half of that leaves room
        for the engine's few cycles of wind-down."""
        if not result.early_stop:
            raise AssertionError(f"{job.label}: the model decodes to the end")
        left = sorts_left(result, tables_of(job.desc), job.desc.list_size)
        cycles = self.scl_cycles(job)
        full = await self.full_decode(job.desc)
        self.logger.info(f"{job.label}: ends at a {result.trace[-1].kind} with {left} sorts "
                         f"left, {cycles} SCL cycles against {full} for a full decode")
        if cycles > full - 2 * left:
            raise AssertionError(f"{job.label}: {cycles} SCL cycles, a full decode takes "
                                 f"{full} and the model skips {left} sorts")

    def check_trace(self, job, result):
        """One BP pass whose iteration trace equals the model's."""
        passes = job.notes["bp_passes"]
        if len(passes) != 1:
            raise AssertionError(f"{job.label}: {len(passes)} BP passes seen, one expected")
        seen = [(beat.iteration, beat.g_pass, beat.crc_pass, beat.flips) for beat in passes[0]]
        expected = [(step.t, int(step.g_pass), step.crc_pass, step.flips)
                    for step in result.trace]
        if seen != expected:
            raise AssertionError(f"{job.label}: BP trace (t, G, CRC, flips) {seen}, model "
                                 f"{expected}")

    def check_no_engine(self, job):
        bp_jobs, scl_jobs = job.notes["engine_jobs"]
        if bp_jobs or scl_jobs:
            raise AssertionError(f"{job.label}: {bp_jobs} BP and {scl_jobs} SCL jobs for a "
                                 "slot that completes without a decode")


# ===========================================================================
# SCL dead marks
# ===========================================================================
class NoiseListFillsWithDead(FalseReportTest):
    """Noise-only DCI candidates, L = 8 and four RNTIs, BP off, chosen with
    the model so that the list holds seven dead paths and one alive before
    the job ends at the check where the last alive path dies, four sorts or
    more before the end of the code. Each record
    is NOT_FOUND from SCL, and each SCL job ends sooner than a full decode
    of the same code."""

    max_cycles = 200_000

    async def scenario(self):
        fw, jobs = self.fw, self.jobs
        await fw.setup(hp_size=8, np_size=4, cq_size=8)
        await self.start_probes()
        for E in (108, 216, 864):
            job, result = search(
                lambda: jobs.noise(DCI_K, E, THRESHOLD_DB[216 if E == 108 else E],
                                   rntis=four_rntis(jobs), list_log2=LIST_8,
                                   scale=TARGET_LLR_SCALE, label=f"noise K64 E{E} L8"),
                lambda job, result: (ends_at(result, "kill")
                                     and max(dead_counts(result)[:-1], default=0) == 7
                                     and sorts_left(result, tables_of(job.desc), 8) >= 4),
                f"noise candidate at E {E} whose list fills with dead paths")
            await self.decode_alone(RING_HP, job)
            expect_model(job, ST_NOT_FOUND, ENGINE_SCL, found=0)
            await self.check_early_end(job, result)
        await self.env.finish()


class DeadPathsHoldMostOfList(FalseReportTest):
    """DCIs over AWGN 1 dB below the SCL BLER 1e-3 point, four RNTIs, BP
    off, L = 8 and 4, chosen with the model so that dead paths hold more
    than half of the list at the end while the DCI sent is found, and a dead
    path has a smaller metric than the path chosen. Each record reports
    that DCI with the model's metric."""

    max_cycles = 150_000

    async def scenario(self):
        fw, jobs = self.fw, self.jobs
        await fw.setup(hp_size=8, np_size=4, cq_size=8)
        await self.start_probes()
        for E, list_log2 in ((216, 3), (864, 3), (216, 2)):
            def make(E=E, list_log2=list_log2):
                rntis = four_rntis(jobs)
                return jobs.dci(DCI_K, E, rntis=rntis, tx_rnti=rntis[3],
                                es_n0_db=THRESHOLD_DB[E] - 1.0, scale=TARGET_LLR_SCALE,
                                list_log2=list_log2)

            job, result = search(
                make,
                lambda job, result: (sent_payload_found(job, result)
                                     and 2 * result.dead_paths[-1] > job.desc.list_size
                                     and dead_ahead_of_choice(result)),
                f"DCI at E {E} found among dead paths")
            job.label = f"DCI K64 E{E} L{1 << list_log2} at {THRESHOLD_DB[E] - 1.0:+.2f} dB"
            record = await self.decode_alone(RING_HP, job)
            expect_model(job, ST_OK, ENGINE_SCL, found=1, rnti=job.rnti, rnti_idx=3,
                         metric=result.metric)
            if tuple(record.payload[:job.payload.size]) != tuple(int(b) for b in job.payload):
                raise AssertionError(f"{job.label}: payload differs from the DCI sent")
            self.logger.info(f"{job.label}: found with {result.dead_paths[-1]} dead paths in "
                             f"the list")
        await self.env.finish()


class AlivePathPushedOut(FalseReportTest):
    """DCIs over AWGN 2 to 3 dB below the SCL BLER 1e-3 point, four RNTIs,
    BP off, L = 8, chosen with the model so that a sort fills the list with
    children of dead paths whose metrics are smaller than those of the last
    alive path's children. The job ends at that sort: each record is
    NOT_FOUND from SCL, and the SCL job ends sooner than a full decode."""

    max_cycles = 150_000

    async def scenario(self):
        fw, jobs = self.fw, self.jobs
        await fw.setup(hp_size=8, np_size=4, cq_size=8)
        await self.start_probes()
        for E, below in ((216, 3.0), (864, 2.0)):
            def make(E=E, below=below):
                rntis = four_rntis(jobs)
                return jobs.dci(DCI_K, E, rntis=rntis, tx_rnti=rntis[1],
                                es_n0_db=THRESHOLD_DB[E] - below, scale=TARGET_LLR_SCALE,
                                list_log2=LIST_8,
                                label=f"DCI K64 E{E} L8 at {THRESHOLD_DB[E] - below:+.2f} dB")

            job, result = search(make, lambda job, result: pushed_out(result),
                                 f"DCI at E {E} whose last alive path is pushed out",
                                 tries=NOISE_SEARCH_TRIES)
            await self.decode_alone(RING_HP, job)
            expect_model(job, ST_NOT_FOUND, ENGINE_SCL, found=0)
            await self.check_early_end(job, result)
        await self.env.finish()


def all_die_at_first_bit(result, tables):
    """Every path is alive up to the leaf of the first parity bit in decoding
    order and dead after its check, which ends the job."""
    position = int(tables.info_positions[np.flatnonzero(tables.is_crc)[0]])
    last = result.trace[-1]
    kills = [event for event in result.trace if event.kind == "kill"]
    return (ends_at(result, "kill") and len(kills) == 1
            and last.leaf.start <= position < last.leaf.start + last.leaf.size
            and all(event.alive_paths == len(event.paths) for event in result.trace[:-1])
            and set(last.killed) == {path.slot for path in last.paths})


def first_parity_job(jobs, K, E, list_log2, rntis):
    """A noise-free DCI whose first parity bit in decoding order is inverted
    before encoding, kept when the model kills every path at that bit."""
    log2n = construct.select_n(K, E, construct.N_MAX_DOWNLINK).bit_length() - 1
    tables = codecon.build_tables(codecon.JOB_DCI, log2n, K, E)
    parity_bit = int(tables.index[np.flatnonzero(tables.is_crc)[0]])
    for _ in range(SEARCH_TRIES):
        payload = jobs.rng.integers(0, 2, K - 24).astype(np.uint8)
        block = crc.dci_attach(payload, rntis[0])
        block[K - 24 + parity_bit] ^= 1
        bits = encode(block, K, E, log2n)
        desc = Descriptor(type=TYPE_DCI, K=K, E=E, log2n=log2n, list_log2=list_log2,
                          term=TERM_CRC, tag=jobs.next_tag(), rnti_cnt=len(rntis),
                          rntis=rntis + [0] * (4 - len(rntis)))
        llr = np.where(bits == 0, SLOT_LLR, -SLOT_LLR).astype(np.int8)
        job = Job(desc=desc, llr=llr.tobytes(),
                  label=f"DCI K{K} E{E} L{1 << list_log2}, parity bit {parity_bit} inverted")
        result = scl_replay(job)
        if all_die_at_first_bit(result, tables):
            return job, result
    raise AssertionError(f"no DCI of K {K} E {E} L {1 << list_log2} whose paths all die at "
                         f"the first parity bit in {SEARCH_TRIES} tries")


class EveryPathKilledAtFirstCrcBit(FalseReportTest):
    """Noise-free DCIs with the first parity bit in decoding order
    inverted, four RNTIs, L = 1 to 8 at E = 216, L = 2 at E = 108 and L = 8
    at E = 864, chosen so that in the model every path is alive up to the leaf of
    that bit and dead after its check, which ends the job. Each record is NOT_FOUND from
    SCL, and each SCL job ends sooner than a full decode of the same code."""

    max_cycles = 250_000

    async def scenario(self):
        fw, jobs = self.fw, self.jobs
        await fw.setup(hp_size=8, np_size=4, cq_size=8)
        await self.start_probes()
        cases = [(216, list_log2) for list_log2 in range(4)] + [(108, 1), (864, 3)]
        for E, list_log2 in cases:
            job, result = first_parity_job(jobs, DCI_K, E, list_log2, four_rntis(jobs))
            await self.decode_alone(RING_HP, job)
            expect_model(job, ST_NOT_FOUND, ENGINE_SCL, found=0)
            await self.check_early_end(job, result)
        await self.env.finish()


class ScrambledBitsInSeveralLeaves(FalseReportTest):
    """K = 64 at E = 108 (N = 128, shortening), whose 16 RNTI-scrambled
    parity bits lie in three leaves with splits between them, four RNTIs
    and L = 8: a DCI whose paths meet scrambled bits in two of those leaves,
    a noise-only candidate with a path left after the first of them (about
    one in a hundred), and noise-only candidates whose paths all die there.
    The DCI is reported, no noise candidate is, and every noise candidate's
    SCL job ends sooner than a full decode."""

    max_cycles = 250_000

    async def scenario(self):
        fw, jobs = self.fw, self.jobs
        await fw.setup(hp_size=8, np_size=4, cq_size=8)
        await self.start_probes()
        E = 108
        shape = Descriptor(type=TYPE_DCI, K=DCI_K, E=E, log2n=7)
        scrambled = scrambled_leaves(tables_of(shape))
        if rate_matching_mode(DCI_K, E, shape.N) != SHORTENING or len(scrambled) < 2:
            raise AssertionError(f"K 64 E 108: scrambled bits in leaves {scrambled}")
        self.logger.info(f"K 64 E 108: scrambled parity bits in the leaves at {scrambled}")

        def in_scrambled(result):
            return len(check_leaves(result, scrambled)) >= 2

        def make_dci():
            rntis = four_rntis(jobs)
            return jobs.dci(DCI_K, E, rntis=rntis, tx_rnti=rntis[1], es_n0_db=3.0,
                            scale=TARGET_LLR_SCALE, list_log2=LIST_8,
                            label="DCI K64 E108 L8 at +3.00 dB")

        def make_noise():
            return jobs.noise(DCI_K, E, THRESHOLD_DB[216], rntis=four_rntis(jobs),
                              list_log2=LIST_8, scale=TARGET_LLR_SCALE,
                              label="noise K64 E108 L8")

        true_job, true_result = search(
            make_dci, lambda job, result: sent_payload_found(job, result) and in_scrambled(result),
            "DCI at E 108 with kills in two scrambled leaves")
        noise = [search(make_noise, lambda job, result: in_scrambled(result),
                        "noise candidate at E 108 alive after the first scrambled leaf",
                        tries=NOISE_SEARCH_TRIES)]
        noise += [search(make_noise,
                         lambda job, result: check_leaves(result, scrambled) == scrambled[:1],
                         "noise candidate at E 108 emptied in the first scrambled leaf")
                  for _ in range(2)]

        await self.decode_alone(RING_HP, true_job)
        expect_model(true_job, ST_OK, ENGINE_SCL, found=1, rnti=true_job.rnti)
        for job, result in noise:
            await self.decode_alone(RING_HP, job)
            expect_model(job, ST_NOT_FOUND, ENGINE_SCL, found=0)
            if result.early_stop:
                await self.check_early_end(job, result)
        await self.env.finish()


class DeadCountValues(FalseReportTest):
    """DCI and PBCH jobs at L = 1, 2, 4 and 8, over AWGN and of noise
    alone, added until the model's lists have held every number of dead
    paths from 0 to L at each list size, with an end at a check at each
    list size and an end at a sort at L = 4 and 8. Every record is compared
    with the model's, and every job that the model ends early is answered
    sooner than a full decode of its code."""

    max_cycles = 600_000
    SHAPES = ((48, 216), (64, 108), (88, 432), (124, 864))

    async def scenario(self):
        fw, jobs = self.fw, self.jobs
        await fw.setup(hp_size=8, np_size=8, cq_size=8)
        await self.start_probes()
        wanted = {(1 << log2, value) for log2 in range(4) for value in range((1 << log2) + 1)}
        wanted |= {(1 << log2, "end", "kill") for log2 in range(4)}
        wanted |= {(size, "end", "sort") for size in (4, 8)}
        chosen = []
        for attempt in range(4 * SEARCH_TRIES):
            if not wanted:
                break
            list_log2 = attempt % 4
            K, E = self.SHAPES[attempt // 4 % len(self.SHAPES)]
            rntis = four_rntis(jobs)[:1 + attempt % 4]
            kind = attempt // 16 % 3
            if kind == 0:
                job = jobs.noise(K, E, 0.0, rntis=rntis, list_log2=list_log2)
            elif kind == 1:
                job = jobs.dci(K, E, rntis=rntis, es_n0_db=-4.0 + (attempt % 7), scale=1.0,
                               list_log2=list_log2)
            else:
                job = jobs.pbch(es_n0_db=-10.0 + (attempt % 7), list_log2=list_log2)
            result = scl_replay(job)
            size = job.desc.list_size
            reached = {(size, value) for value in dead_counts(result)}
            if result.early_stop:
                reached.add((size, "end", result.trace[-1].kind))
            new = reached & wanted
            if new:
                wanted -= new
                chosen.append((job, result))
        if wanted:
            raise AssertionError(f"dead-path counts never reached by the model: "
                                 f"{sorted(wanted, key=str)}")

        for job, result in chosen:
            ring = RING_HP if job.desc.type == TYPE_DCI else RING_NP
            await self.decode_alone(ring, job)
            self.logger.info(f"{job.label}: dead paths {dead_counts(result)}")
            if result.early_stop and job.desc.type == TYPE_DCI:
                await self.check_early_end(job, result)
        await self.env.finish()


# ===========================================================================
# BP second test
# ===========================================================================
def bp_pass(fw, job):
    return bp_outcome(job, fw.model.bp_settings(job.desc))


class BpCrcPassNotCounted(FalseReportTest):
    """DCIs over AWGN with BP on in CRC mode, chosen from the model's BP
    trace: iteration t tests a word that passes the CRC but neither the
    G-matrix test nor the unchanged-word test. With the iteration cap at
    t the pass ends there as a miss and the job goes to SCL; the same frame
    runs in G-matrix and both modes. A second frame has a CRC pass on an
    unchanged word that fails the G-matrix test, which counts, so BP
    resolves it at that iteration. Every BP trace is the model's."""

    max_cycles = 300_000

    async def scenario(self):
        fw, jobs = self.fw, self.jobs
        await fw.setup(hp_size=8, np_size=4, cq_size=8)
        await chosen_registers(fw)
        await self.start_probes()
        open_cap = bp.ITER_MAX

        def make():
            rntis = four_rntis(jobs)
            return jobs.dci(DCI_K, 216, rntis=rntis, tx_rnti=rntis[2],
                            es_n0_db=THRESHOLD_DB[216] - 1.0, scale=TARGET_LLR_SCALE,
                            list_log2=LIST_8, **bp_fields(term=TERM_CRC, bp_iter=open_cap))

        def first_step(result, wanted):
            for step in result.trace:
                if step.crc_pass and not step.g_pass and wanted(step.flips):
                    return step.t
            return None

        neither, neither_pass = search(
            make, lambda job, result: first_step(result, lambda flips: flips > 0) is not None,
            "BP pass with a CRC pass on a changed word that fails the G-matrix test",
            replay=lambda job: bp_pass(fw, job), tries=BP_SEARCH_TRIES)
        last = first_step(neither_pass, lambda flips: flips > 0)
        for term in (TERM_CRC, TERM_G, TERM_BOTH):
            job = Job(desc=dataclasses.replace(neither.desc, tag=jobs.next_tag(), term=term,
                                               bp_iter=last),
                      llr=neither.llr, payload=neither.payload, rnti=neither.rnti,
                      label=f"DCI K64 E216, TERM {term}, cap {last} at a CRC pass of neither test")
            result = bp_pass(fw, job)
            await self.decode_alone(RING_HP, job)
            self.check_trace(job, result)
            record = job.notes["predicted"]
            if record.bp_class == BP_RESOLVED or record.engine != ENGINE_SCL:
                raise AssertionError(f"{job.label}: BP class {record.bp_class}, engine "
                                     f"{record.engine} in the model")
            if term != TERM_CRC:
                continue
            if record.bp_iters != last:
                raise AssertionError(f"{job.label}: {record.bp_iters} iterations in the model")
            final = job.notes["bp_passes"][0][-1]
            if not final.crc_pass or final.g_pass or final.flips == 0:
                raise AssertionError(f"{job.label}: last BP beat {final}")

        unchanged, unchanged_pass = search(
            make, lambda job, result: first_step(result, lambda flips: flips == 0) is not None,
            "BP pass with a CRC pass on an unchanged word that fails the G-matrix test",
            replay=lambda job: bp_pass(fw, job), tries=BP_SEARCH_TRIES)
        step = first_step(unchanged_pass, lambda flips: flips == 0)
        unchanged.desc.bp_iter = step
        unchanged.label = f"DCI K64 E216, TERM CRC, cap {step} at a CRC pass of an unchanged word"
        result = bp_pass(fw, unchanged)
        await self.decode_alone(RING_HP, unchanged)
        expect_model(unchanged, ST_OK, ENGINE_BP, bp_class=BP_RESOLVED, bp_iters=step)
        self.check_trace(unchanged, result)
        await self.env.finish()


# ===========================================================================
# Empty slots
# ===========================================================================
def sparse_job(jobs, desc, count, label):
    """`count` received positions of +SLOT_LLR, every other byte 0."""
    positions = buffer_positions(desc.K, desc.E, desc.N)
    first = np.unique(positions, return_index=True)[1]
    chosen = jobs.rng.choice(first, size=count, replace=False)
    llr = np.zeros(desc.E, dtype=np.int8)
    llr[chosen] = SLOT_LLR
    desc.tag = jobs.next_tag()
    return Job(desc=desc, llr=llr.tobytes(), label=label)


class EmptySlots(FalseReportTest):
    """Slots with K - 1 nonzero LLRs of one sign at received positions
    complete NOT_FOUND without a decode: ENGINE 0, BP class not run, and no
    job reaches either engine. PBCH in repetition and DCI in shortening,
    whose 20 shortened positions hold +31 and do not count, and in
    puncturing. The same jobs with exactly K nonzero LLRs are decoded. BP
    is on, so every decode goes through an engine."""

    max_cycles = 200_000

    async def scenario(self):
        fw, jobs = self.fw, self.jobs
        await fw.setup(hp_size=8, np_size=8, cq_size=8)
        await chosen_registers(fw)
        await self.start_probes()
        shapes = [(TYPE_PBCH, PBCH_K, PBCH_E, 9, REPETITION),
                  (TYPE_DCI, DCI_K, 108, 7, SHORTENING),
                  (TYPE_DCI, DCI_K, 216, 8, PUNCTURING)]
        for job_type, K, E, log2n, mode in shapes:
            if rate_matching_mode(K, E, 1 << log2n) != mode:
                raise AssertionError(f"K {K} E {E} N {1 << log2n} is not in {mode}")
            for count in (K - 1, K):
                name = "PBCH" if job_type == TYPE_PBCH else "DCI"
                rntis = four_rntis(jobs) if job_type == TYPE_DCI else []
                desc = Descriptor(type=job_type, K=K, E=E, log2n=log2n, list_log2=LIST_8,
                                  rnti_cnt=len(rntis),
                                  rntis=rntis + [0] * (4 - len(rntis)), **bp_fields())
                job = sparse_job(jobs, desc, count,
                                 f"{name} K{K} E{E} {mode}, {count} nonzero LLRs")
                if received_nonzero(job) != count:
                    raise AssertionError(f"{job.label}: {received_nonzero(job)} nonzero sums")
                ring = RING_NP if job_type == TYPE_PBCH else RING_HP
                record = await self.decode_alone(ring, job)
                if count < K:
                    expect_model(job, ST_NOT_FOUND, ENGINE_NONE, bp_class=BP_NOT_RUN,
                                 bp_iters=0, found=0)
                    self.check_no_engine(job)
                else:
                    bp_jobs, scl_jobs = job.notes["engine_jobs"]
                    if record.engine == ENGINE_NONE or not bp_jobs:
                        raise AssertionError(f"{job.label}: not decoded (ENGINE "
                                             f"{record.engine}, {bp_jobs} BP jobs)")
        await self.env.finish()


class EmptyLeaderFollower(FalseReportTest):
    """An occasion whose group leader has an empty slot (K - 1 nonzero
    LLRs): the leader completes NOT_FOUND with ENGINE 0, its follower copies
    that outcome with FOLLOWER set and the leader's index, and only the
    third candidate, a noise-free DCI, reaches an engine."""

    max_cycles = 100_000

    async def scenario(self):
        fw, jobs = self.fw, self.jobs
        await fw.setup(hp_size=8, np_size=4, cq_size=8)
        await chosen_registers(fw)
        await self.start_probes()
        rntis = four_rntis(jobs)
        desc = Descriptor(type=TYPE_DCI, K=DCI_K, E=216, log2n=8, list_log2=LIST_8,
                          rnti_cnt=2, rntis=rntis[:2] + [0, 0], cce=8, agg=2,
                          **bp_fields())
        leader = sparse_job(jobs, desc, DCI_K - 1, "leader with 63 nonzero LLRs")
        share_buffer(fw, [leader])
        follower = member(jobs, leader, rntis[2:], label="follower of the empty leader")
        third = jobs.dci(DCI_K, 216, rntis=[rntis[0]], cce=0, agg=2, label="DCI, own buffer",
                         **bp_fields())
        occasion = as_occasion([leader, follower, third])
        marks = (len(self.engines.bp_jobs), len(self.engines.scl_jobs))
        await fw.submit_group(RING_HP, occasion)
        await fw.wait_records(RECORD_CYCLES)

        expect_model(leader, ST_NOT_FOUND, ENGINE_NONE, follower=0, bp_class=BP_NOT_RUN)
        expect_model(follower, ST_NOT_FOUND, ENGINE_NONE, follower=1,
                     leader=leader.notes["slot"], bp_class=BP_NOT_RUN)
        expect_model(third, ST_OK, ENGINE_BP, found=1)
        engines = (len(self.engines.bp_jobs) - marks[0], len(self.engines.scl_jobs) - marks[1])
        if engines != (1, 0):
            raise AssertionError(f"{engines[0]} BP and {engines[1]} SCL jobs, only the third "
                                 "candidate's BP pass expected")
        await self.env.finish()


# ===========================================================================
# Demapper scale
# ===========================================================================
def decision(record):
    return (record.status, record.found, record.rnti, record.rnti_idx, tuple(record.payload))


class DemapperScales(FalseReportTest):
    """Design review R22: one received frame quantized at demapper scales
    2, 4 and 8, the last of which saturates many bytes at 6 bits, and one
    noise-only candidate at the same scales, L = 8 and four RNTIs, BP off
    and on. Every scale of a frame gives the same decision (status, FOUND,
    RNTI, RNTI_IDX and payload), in the model and in the records."""

    max_cycles = 300_000
    SCALES = (2.0, TARGET_LLR_SCALE, 8.0)

    def frames(self, bp_on):
        jobs = self.jobs
        E = 216
        es_n0_db = THRESHOLD_DB[E] + 1.5
        n0 = 10.0 ** (-es_n0_db / 10.0)
        fields = bp_fields() if bp_on else {}
        rntis = four_rntis(jobs)
        sent = jobs.dci(DCI_K, E, rntis=rntis, tx_rnti=rntis[1], list_log2=LIST_8, **fields)
        bits = (np.frombuffer(sent.llr, dtype=np.int8) < 0).astype(np.float64)
        signal = (1.0 - 2.0 * bits) / np.sqrt(2.0)
        noise = jobs.rng.normal(0.0, np.sqrt(n0 / 2.0), E)
        sets = []
        for what, received in (("DCI", signal + noise), ("noise", noise)):
            group = []
            for scale in self.SCALES:
                job = Job(desc=dataclasses.replace(sent.desc, tag=jobs.next_tag()),
                          llr=quantize(received, n0, scale),
                          payload=sent.payload if what == "DCI" else None,
                          rnti=sent.rnti if what == "DCI" else None,
                          label=f"{what} E{E} BP {int(bp_on)} at scale {scale:g}")
                job.notes["noise"] = what == "noise"
                group.append(job)
            sets.append(group)
        return sets

    async def scenario(self):
        fw = self.fw
        await fw.setup(hp_size=16, np_size=4, cq_size=16)
        await chosen_registers(fw)
        await self.start_probes()
        for bp_on in (False, True):
            for group in self.frames(bp_on):
                predicted, decisions = [], []
                for job in group:
                    record = await self.decode_alone(RING_HP, job)
                    predicted.append(decision(job.notes["predicted"]))
                    decisions.append(decision(record))
                for source, values in (("model", predicted), ("block", decisions)):
                    if len(set(values)) != 1:
                        raise AssertionError(f"{group[0].label}: the {source}'s decisions differ "
                                             f"between the scales {self.SCALES}: {values}")
                self.logger.info(f"{group[0].label}: status {decisions[0][0]:#x} at every "
                                 "scale")
        await self.env.finish()


@cocotb.test()
async def noise_list_fills_with_dead(dut):
    await run(NoiseListFillsWithDead)


@cocotb.test()
async def dead_paths_hold_most_of_list(dut):
    await run(DeadPathsHoldMostOfList)


@cocotb.test()
async def alive_path_pushed_out(dut):
    await run(AlivePathPushedOut)


@cocotb.test()
async def every_path_killed_at_first_crc_bit(dut):
    await run(EveryPathKilledAtFirstCrcBit)


@cocotb.test()
async def scrambled_bits_in_several_leaves(dut):
    await run(ScrambledBitsInSeveralLeaves)


@cocotb.test()
async def dead_count_values(dut):
    await run(DeadCountValues)


@cocotb.test()
async def bp_crc_pass_not_counted(dut):
    await run(BpCrcPassNotCounted)


@cocotb.test()
async def empty_slots(dut):
    await run(EmptySlots)


@cocotb.test()
async def empty_leader_follower(dut):
    await run(EmptyLeaderFollower)


@cocotb.test()
async def demapper_scales(dut):
    await run(DemapperScales)
