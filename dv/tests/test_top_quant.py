# ---------------------------------------------------------------------------
# test_top_quant.py : adaptive LLR quantization at the top level
# ---------------------------------------------------------------------------
import dataclasses

import cocotb
import numpy as np

from occasion import as_occasion, member, share_buffer
from tb.bp_setup import bp_fields, chosen_registers
from tb.defs import D
from tb.engine_probes import EngineProbe
from tb.env import TopTest, run
from tb.firmware import ENABLE_BIT
from tb.probes import ReadWatch
from test_top_uci import UciOutputs
from tmg_model import codecon, ratercv, scl_fixed
from tmg_model.construct import (PUNCTURING, REPETITION, SHORTENING, rate_matching_mode,
                                 subblock_indices)
from tmg_model.layout import (ENGINE_NONE, ENGINE_SCL, RING_HP, RING_NP, ST_ABORTED, ST_NOT_FOUND, ST_OK,
                              Record)
from tmg_model.ratematch import buffer_positions

SHIFTS = range(D.Q_SHIFT_MIN, D.Q_SHIFT_MAX + 1)
SLVERR = 2
WDOG_SCL_RESET = 0x02000
CODE_BITS = 104

# (K, E, log2 N) of a DCI in each rate-matching mode
MODE_CODES = {PUNCTURING: (64, 216, 8), SHORTENING: (100, 200, 8), REPETITION: (64, 432, 8)}
MODE_NAMES = {PUNCTURING: "puncturing", SHORTENING: "shortening", REPETITION: "repetition"}
DEMAPPER_SCALES = (1.0, 2.0, 4.0, 8.0, 16.0)

# M for a tie at each shift, chosen so the bytes stay between 1 and 127
TIE_TARGETS = {-2: 28, -1: 20, 0: 12, 1: 10, 2: 9, 3: 7, 4: 5}


# ===========================================================================
# Bytes
# ===========================================================================
def frame_signs(job):
    """+1 where the noise-free frame sends bit 0, -1 where it sends bit 1."""
    return np.where(np.frombuffer(job.llr, dtype=np.int8) >= 0, 1, -1)


def set_bytes(job, values, linked=None):
    job.llr = np.asarray(values, dtype=np.int64).astype(np.int8).tobytes()
    if linked is not None:
        job.linked = np.asarray(linked, dtype=np.int64).astype(np.int8).tobytes()
    job.noise_free = False
    return job


def spread(total, count):
    """`count` magnitudes that add up to `total`, differing by at most one."""
    low, extra = divmod(total, count)
    return np.array([low + 1] * extra + [low] * (count - extra), dtype=np.int64)


def positions_received(desc):
    return min(desc.E, desc.N)


def predicted(job):
    return job.notes["predicted"]


def model_shift(job, target):
    return job.recovered(target)[2]


# ===========================================================================
# Base
# ===========================================================================
class QuantTest(TopTest):
    """Helpers: QUANT_M is written only with every record written, and each
    job's record is the model's."""

    max_cycles = 600_000

    async def start(self):
        await self.fw.setup(hp_size=16, np_size=8, cq_size=32)

    async def batch(self, target, hp=(), np_jobs=(), limit=200_000):
        """Writes QUANT_M while idle, then runs the jobs of both rings."""
        fw = self.fw
        await fw.wait_records(limit)
        if fw.model.quant_target() != target:
            await fw.set_quant_m(target)
        if hp:
            await fw.submit(RING_HP, list(hp))
        if np_jobs:
            await fw.submit(RING_NP, list(np_jobs))
        await fw.wait_records(limit)

    def expect_shift(self, job, shift, what=""):
        record = predicted(job)
        if record.q_shift != shift:
            raise AssertionError(f"{what or job.label}: the model gives Q_SHIFT "
                                 f"{record.q_shift}, the test was built for {shift}")
        return record

    def dci(self, mode, **fields):
        K, E, log2n = MODE_CODES[mode]
        fields.setdefault("quant", 1)
        job = self.jobs.dci(K, E, log2n=log2n, **fields)
        if rate_matching_mode(K, E, 1 << log2n) != mode:
            raise AssertionError(f"K {K} E {E} is not in {MODE_NAMES[mode]}")
        return job


# ===========================================================================
# Every shift in every mode
# ===========================================================================
class ShiftPerMode(QuantTest):
    """Each shift from -2 to +4 in puncturing, shortening and repetition, on
    AWGN frames at demapper scales 1 to 16. For each case M is chosen on the
    model so that the case takes its shift, and the jobs run in batches of
    equal M, written while the block is idle."""

    async def scenario(self):
        fw, env = self.fw, self.env
        rng = env.rng
        await self.start()
        cases = []
        for mode in MODE_CODES:
            for shift in SHIFTS:
                job, target = self.find(mode, shift, rng)
                cases.append((target, shift, job))
        for target in sorted({case[0] for case in cases}):
            chosen = [case for case in cases if case[0] == target]
            await fw.wait_records()
            await fw.set_quant_m(target)
            await fw.submit(RING_HP, [job for _, _, job in chosen])
            for _, shift, job in chosen:
                self.expect_shift(job, shift)
            await fw.wait_records(200_000)
        found = sum(predicted(job).found for _, _, job in cases)
        self.logger.info(f"{len(cases)} cases, {found} found, M values "
                         f"{sorted({case[0] for case in cases})}")
        await env.finish()

    def find(self, mode, shift, rng):
        for _ in range(40):
            scale = rng.choice(DEMAPPER_SCALES)
            job = self.dci(mode, es_n0_db=rng.uniform(0.0, 6.0), scale=scale,
                           list_log2=rng.choice((0, 2, 3)))
            targets = [m for m in range(1 << D.QUANT_M_W) if model_shift(job, m) == shift]
            if targets:
                job.label = f"{MODE_NAMES[mode]} s {shift:+d} c {scale:g}"
                return job, rng.choice(targets)
        raise AssertionError(f"no frame takes shift {shift} in {MODE_NAMES[mode]}")


# ===========================================================================
# Ties, bytes of -128 and slots emptied by the gain
# ===========================================================================
class Ties(QuantTest):
    """4S = P M 2^(s+2) exactly picks s, and one byte magnitude less picks
    s - 1, in each mode. In a third job of each pair some bytes are -128 with
    S at the tie only if -128 counted as 128, so the shift is s - 1."""

    async def scenario(self):
        await self.start()
        for shift, target in TIE_TARGETS.items():
            jobs = []
            for mode in MODE_CODES:
                jobs += self.tie_jobs(mode, shift, target)
            await self.batch(target, hp=[job for job, _ in jobs])
            for job, want in jobs:
                self.expect_shift(job, want)
        await self.env.finish()

    def tie_jobs(self, mode, shift, target):
        base = self.dci(mode, list_log2=2)
        desc = base.desc
        signs = frame_signs(base)
        total = positions_received(desc) * target * 2 ** (shift + 2) // 4
        if 4 * total != positions_received(desc) * target * 2 ** (shift + 2):
            raise AssertionError(f"P M 2^(s+2) of {desc.E} is not a multiple of 4")
        magnitudes = spread(total, desc.E)
        if magnitudes.min() < 1 or magnitudes.max() > 127:
            raise AssertionError(f"tie bytes {magnitudes.min()} to {magnitudes.max()}")
        tie = set_bytes(base, signs * magnitudes)
        tie.label = f"{MODE_NAMES[mode]} tie at s {shift:+d}"
        below = dataclasses.replace(tie, desc=dataclasses.replace(
            tie.desc, tag=self.jobs.next_tag()), notes={})
        less = magnitudes.copy()
        less[0] -= 1
        set_bytes(below, signs * less)
        below.label = f"{MODE_NAMES[mode]} one below the tie at s {shift:+d}"
        cases = [(tie, shift), (below, max(shift - 1, D.Q_SHIFT_MIN))]

        # -128 bytes at the frame's ones, counted as 128 they would reach the tie
        negative = np.nonzero(signs < 0)[0][:4]
        wide = magnitudes.copy()
        wide[negative] = 128
        others = [j for j in range(desc.E) if j not in set(negative)]
        excess = int(wide.sum() - total)
        while excess > 0:
            room = [j for j in others if wide[j] > 1][:excess]
            if not room:
                raise AssertionError("no room for -128 bytes at this tie")
            wide[room] -= 1
            excess -= len(room)
        saturated = dataclasses.replace(tie, desc=dataclasses.replace(
            tie.desc, tag=self.jobs.next_tag()), notes={})
        set_bytes(saturated, signs * wide)
        saturated.label = f"{MODE_NAMES[mode]} -128 bytes at s {shift:+d}"
        if np.count_nonzero(np.frombuffer(saturated.llr, dtype=np.int8) == -128) != 4:
            raise AssertionError("the -128 bytes were lost")
        cases.append((saturated, max(shift - 1, D.Q_SHIFT_MIN)))
        return cases


class EmptyByGain(QuantTest):
    """K or more nonzero sums before the gain and fewer after it: the slot is
    empty and completes NOT_FOUND with ENGINE 0 and its Q_SHIFT. The same
    bytes in mode 0 and with exactly K sums left after the gain are decoded."""

    async def scenario(self):
        await self.start()
        jobs = []
        for mode in MODE_CODES:
            for extra in (-1, 0):
                base = self.dci(mode, list_log2=3)
                desc = base.desc
                strong = desc.K + extra
                values = self.weak_and_strong(desc, strong)
                job = set_bytes(base, frame_signs(base) * values)
                job.label = f"{MODE_NAMES[mode]}, {strong} strong sums"
                plain = dataclasses.replace(job, desc=dataclasses.replace(
                    job.desc, quant=0, tag=self.jobs.next_tag()), notes={})
                plain.label = job.label + ", mode 0"
                jobs += [job, plain]
        await self.batch(2, hp=jobs)
        for job in jobs:
            record = predicted(job)
            desc = job.desc
            slot, empty, shift = job.recovered()
            received = np.unique(buffer_positions(desc.K, desc.E, desc.N))
            nonzero = np.count_nonzero(slot[subblock_indices(desc.N)][received])
            if desc.quant and nonzero < desc.K:
                if not (empty and shift >= 2 and record.status == ST_NOT_FOUND
                        and record.engine == ENGINE_NONE and record.q_shift == shift):
                    raise AssertionError(f"{job.label}: the model does not empty the slot "
                                         f"(shift {shift}, record {record})")
            elif empty or record.engine == ENGINE_NONE:
                raise AssertionError(f"{job.label}: the model finds the slot empty")
        await self.env.finish()

    @staticmethod
    def weak_and_strong(desc, strong):
        """Magnitudes: 127 at the first byte of `strong` received positions, 1 at
        the first byte of every other one, and 0 at every repeated byte."""
        positions = buffer_positions(desc.K, desc.E, desc.N)
        values = np.zeros(desc.E, dtype=np.int64)
        seen = set()
        for j, k in enumerate(positions):
            if int(k) in seen:
                continue
            seen.add(int(k))
            values[j] = 127 if len(seen) <= strong else 1
        return values


# ===========================================================================
# Linked buffers at the accumulator bound
# ===========================================================================
class AccumulatorBound(QuantTest):
    """Design review R35: a linked pair at N = 512 and E = 1,728 where the
    primary buffer gives +127 four times at one position and the linked
    buffer +127 and then -127 three times, so the sum reaches 511 and comes
    back to 130, and 8 at s = +4 (16 if the sums did not saturate). The
    position carries a bit of 1, so its LLR adds to the reported METRIC,
    and the position is chosen where the model's METRIC shows the
    difference."""

    async def scenario(self):
        await self.start()
        N, E, K = 512, 1728, 64
        jobs = []
        for attempt in range(20):
            base = self.jobs.dci(K, E, log2n=9, list_log2=3, link=True, quant=1, cce=16,
                                 agg=16, label=f"R35 pair {attempt}")
            signs = frame_signs(base)
            ones = [j for j in range(E - 3 * N) if signs[j] < 0]
            primary = signs * 20
            linked = signs * 20
            position = ones[attempt % len(ones)]
            primary[position::N] = 127
            linked[position::N] = -127
            linked[position] = 127
            set_bytes(base, primary, linked)
            slot, _, shift = base.recovered(ratercv.TARGET_RESET)
            at = subblock_indices(N)[position]
            if shift != 4 or slot[at] != 8:
                raise AssertionError(f"R35 vector gives {slot[at]} at s {shift}, not 8 at +4")
            if self.metric_differs(base, slot, at):
                jobs.append(base)
            if len(jobs) == 2:
                break
        if len(jobs) < 2:
            raise AssertionError("no R35 position whose METRIC shows the saturation")
        await self.batch(ratercv.TARGET_RESET, hp=jobs)
        for job in jobs:
            record = self.expect_shift(job, 4)
            if not record.found:
                raise AssertionError(f"{job.label}: the model does not decode the pair")
        await self.env.finish()

    @staticmethod
    def metric_differs(job, slot, at):
        desc = job.desc
        tables = codecon.build_tables(codecon.JOB_DCI, desc.log2n, desc.K, desc.E)
        wrong = slot.copy()
        wrong[at] = 16
        right = scl_fixed.decode_scl(slot, tables, 8, desc.job_rntis(), trace=False)
        other = scl_fixed.decode_scl(wrong, tables, 8, desc.job_rntis(), trace=False)
        return right.found and other.found and right.metric != other.metric


# ===========================================================================
# Occasions
# ===========================================================================
class QuantGroups(QuantTest):
    """Occasions on one buffer: a QUANT 1 leader with a follower that copies
    its Q_SHIFT (and one whose RNTI filter turns it NOT_FOUND, keeping the
    Q_SHIFT), a candidate that differs from the leader only in QUANT and is
    decoded on its own, and its own follower with Q_SHIFT 0. One occasion
    has a positive shift, the other a negative one."""

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        await self.start()
        for scale, es_n0_db, sign in ((16.0, 3.0, 1), (1.0, 1.0, -1)):
            ue, other, third = jobs.rnti(), jobs.rnti(), jobs.rnti()
            head = jobs.dci(64, 432, log2n=9, list_log2=3, rntis=[ue], es_n0_db=es_n0_db,
                            scale=scale, quant=1, cce=8, agg=4, label=f"QUANT 1 leader c {scale:g}")
            share_buffer(fw, [head])
            members = [head,
                       member(jobs, head, [ue], quant=0, label="twin in mode 0"),
                       member(jobs, head, [other, ue], label="QUANT 1 follower"),
                       member(jobs, head, [third], label="QUANT 1 follower, filtered"),
                       member(jobs, head, [ue, third], quant=0, label="mode 0 follower")]
            await fw.wait_records()
            await fw.submit_group(RING_HP, as_occasion(members))
            records = [predicted(job) for job in members]
            roles = [(record.follower, record.leader) for record in records]
            index = [job.notes["slot"] for job in members]
            if roles != [(0, 0), (0, 0), (1, index[0]), (1, index[0]), (1, index[1])]:
                raise AssertionError(f"model groups the occasion as {roles}")
            shift = records[0].q_shift
            if shift * sign <= 0 or records[2].q_shift != shift or records[3].q_shift != shift:
                raise AssertionError(f"Q_SHIFT of the group {[r.q_shift for r in records]}")
            if records[1].q_shift or records[4].q_shift:
                raise AssertionError("a mode 0 record with Q_SHIFT")
            if records[0].found and records[3].status != ST_NOT_FOUND:
                raise AssertionError("the filtered follower is not NOT_FOUND")
            await fw.wait_records(200_000)
        await env.finish()


# ===========================================================================
# Retries and abort
# ===========================================================================
class RetryKeepsShift(QuantTest):
    """A job retried from memory chooses the same shift: once after an
    uncorrectable store row injected through ECC_INJECT, once after an SCL
    watchdog expiry with the limit raised while the LLRs are read again."""

    read_latency = (8, 24)

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        rng = env.rng
        await self.start()
        probe = EngineProbe(env.dut)

        # store upset
        for scale, target in ((16.0, 8), (1.0, 20)):
            await fw.wait_records()
            await fw.set_quant_m(target)
            bit0, bit1 = rng.sample(range(CODE_BITS), 2)
            value = ((1 << D.EI_ARM_BIT) | (1 << D.EI_DOUBLE_BIT)
                     | (D.ECC_MEM_STORE << D.EI_MEM_LSB) | (bit0 << D.EI_BIT0_LSB)
                     | (bit1 << D.EI_BIT1_LSB))
            await fw.write_reg(D.REG_ECC_INJECT, value, mirror=False)
            job = jobs.dci(100, 432, log2n=8, list_log2=2, es_n0_db=3.0, scale=scale, quant=1,
                           label=f"upset, c {scale:g}")
            await fw.submit(RING_HP, [job])
            entry = env.scoreboard.expected[RING_HP][-1]
            entry.record.retried = 1
            if not entry.record.q_shift:
                raise AssertionError(f"{job.label}: Q_SHIFT 0 does not show a retry's shift")
            await fw.wait_records(60_000)

        # SCL watchdog
        await fw.wait_records()
        await fw.set_quant_m(31)
        await fw.write_reg(D.REG_WDOG_SCL, 150)
        job = jobs.dci(164, 8192, log2n=9, list_log2=3, es_n0_db=-12.0, scale=2.0, quant=1,
                       label="DCI E8192 L8 at -12 dB")
        taken = len(probe.scl_jobs)
        expiries = await fw.read_reg(D.REG_WDOG_EXP)
        await fw.submit(RING_HP, [job])
        reads = ReadWatch(env.monitor, job.desc.in_addr, job.desc.E)
        entry = env.scoreboard.expected[RING_HP][-1]
        entry.record.retried = 1
        if not entry.record.q_shift:
            raise AssertionError(f"{job.label}: Q_SHIFT 0 does not show a retry's shift")
        start = env.monitor.cycle
        while await fw.read_reg(D.REG_WDOG_EXP) != expiries + 1:
            if env.monitor.cycle - start > 20_000:
                raise AssertionError(f"{job.label}: no SCL watchdog expiry")
        await fw.write_reg(D.REG_WDOG_SCL, WDOG_SCL_RESET)
        raised_at = probe.cycle
        await fw.wait_records(60_000)
        passes = probe.scl_jobs[taken:]
        if len(passes) != 2 or passes[1].accepted <= raised_at or len(reads.ar_cycles) < 2:
            raise AssertionError(f"{job.label}: SCL acceptances at "
                                 f"{[p.accepted for p in passes]}, limit raised at {raised_at}, "
                                 f"{len(reads.ar_cycles)} reads of the buffer")
        self.logger.info(f"retries kept Q_SHIFT; watchdog case at s {entry.record.q_shift:+d}")
        await env.finish()


class ErrorRecords(QuantTest):
    """Records of QUANT 1 jobs with another status carry Q_SHIFT 0: an LLR
    read error, ERR_ECC after an uncorrectable row on both loads (PERSIST),
    and ERR_WATCHDOG after two SCL expiries. Each job would have a nonzero
    shift."""

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        await self.start()
        await fw.set_quant_m(4)

        def job(label):
            made = jobs.dci(100, 432, log2n=8, list_log2=2, es_n0_db=3.0, scale=8.0, quant=1,
                            label=label)
            if not model_shift(made, 4):
                raise AssertionError(f"{label}: shift 0 on the model")
            return made

        faulty = job("LLR read error")
        faulty.error = ("llr", SLVERR, 1)
        await fw.submit(RING_HP, [faulty])
        if predicted(faulty).status != D.ST_ERR_RD_SLVERR or predicted(faulty).q_shift:
            raise AssertionError(f"model record of the read error {predicted(faulty)}")
        await fw.wait_records(60_000)

        value = ((1 << D.EI_ARM_BIT) | (1 << D.EI_DOUBLE_BIT) | (1 << D.EI_PERSIST_BIT)
                 | (D.ECC_MEM_STORE << D.EI_MEM_LSB) | (3 << D.EI_BIT0_LSB)
                 | (70 << D.EI_BIT1_LSB))
        await fw.write_reg(D.REG_ECC_INJECT, value, mirror=False)
        await fw.submit(RING_HP, [job("ERR_ECC")])
        entry = env.scoreboard.expected[RING_HP][-1]
        entry.record = Record(ring=RING_HP, seq=entry.seq, tag=entry.record.tag,
                              status=D.ST_ERR_ECC, retried=1, engine=ENGINE_SCL)
        await fw.wait_records(60_000)
        await fw.write_reg(D.REG_ECC_INJECT, 0, mirror=False)

        await fw.write_reg(D.REG_WDOG_SCL, 0)
        await fw.submit(RING_HP, [job("ERR_WATCHDOG")])
        entry = env.scoreboard.expected[RING_HP][-1]
        entry.record = Record(ring=RING_HP, seq=entry.seq, tag=entry.record.tag,
                              status=D.ST_ERR_WATCHDOG, retried=1, engine=ENGINE_SCL)
        await fw.wait_records(60_000)
        await fw.write_reg(D.REG_WDOG_SCL, WDOG_SCL_RESET)

        await fw.submit(RING_HP, [job("after the errors")])
        await env.finish()


class AbortMidAccumulation(QuantTest):
    """Abort with the LLR read of a QUANT 1 job in flight, its read data held
    after a part of the buffer: the job completes ABORTED with Q_SHIFT 0.
    The same bytes and another job then decode with the model's Q_SHIFT, so
    no magnitude sum or accumulator value is left from the aborted job."""

    read_latency = (4, 24)

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        await self.start()
        await fw.set_quant_m(12)
        job = jobs.dci(164, 8192, log2n=9, list_log2=1, es_n0_db=-6.0, scale=8.0, quant=1,
                       label="long QUANT 1 DCI")
        share_buffer(fw, [job])
        await fw.submit(RING_HP, [job])
        entry = env.scoreboard.expected[RING_HP][-1]
        entry.record = Record(ring=RING_HP, seq=entry.seq, tag=job.desc.tag, status=ST_ABORTED)
        entry.alternatives = []

        while env.monitor.reads_outstanding < 1 or env.monitor.read_beats < 200:
            await env.cycles(1)
        pause = env.memory.pauses["r"]
        pause.force(True)
        await env.cycles(4)
        if not env.monitor.reads_outstanding:
            raise AssertionError("no LLR read in flight at the abort")
        beats = env.monitor.read_beats
        await fw.write_ctrl((1 << D.CTRL_HP_ABORT_BIT) | ENABLE_BIT[RING_NP], mirror=False)
        pause.release()
        status, unfetched = await fw.abort_wait(RING_HP)
        fw.resync_after_abort(RING_HP, unfetched)
        self.logger.info(f"aborted after {beats} read beats of {job.desc.E // 16}")

        await fw.resize_ring(RING_HP, 16)
        await fw.write_ctrl(ENABLE_BIT[RING_HP] | ENABLE_BIT[RING_NP])
        again = member(jobs, job, job.desc.job_rntis(), label="same bytes after the abort")
        again.desc.occ_start = 0
        other = jobs.dci(64, 216, list_log2=2, es_n0_db=2.0, scale=16.0, quant=1,
                         label="next QUANT 1 DCI")
        await fw.submit(RING_HP, [again, other])
        for follow in (again, other):
            if predicted(follow).status not in (ST_OK, ST_NOT_FOUND):
                raise AssertionError(f"{follow.label}: model status {predicted(follow).status}")
        await env.finish()


# ===========================================================================
# QUANT_M, PBCH and UCI
# ===========================================================================
class TargetBetweenJobs(QuantTest):
    """One buffer decoded under QUANT_M values written while idle, M = 0
    (every comparison holds, s = +4) and 31 among them, then the reset value
    again; the shifts must follow the model."""

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        await self.start()
        value = await fw.read_reg(D.REG_QUANT_M)
        if value != D.QUANT_M_RESET:
            raise AssertionError(f"QUANT_M reads {value} after reset, expected {D.QUANT_M_RESET}")
        base = jobs.dci(64, 432, log2n=8, list_log2=3, es_n0_db=2.0, scale=4.0, quant=1)
        share_buffer(fw, [base])
        shifts = {}
        for target in (D.QUANT_M_RESET, 0, 31, 3, 17, 1, D.QUANT_M_RESET):
            job = member(jobs, base, base.desc.job_rntis(), label=f"M {target}")
            await self.batch(target, hp=[job])
            shifts[target] = predicted(job).q_shift
        if shifts[0] != D.Q_SHIFT_MAX or len(set(shifts.values())) < 3:
            raise AssertionError(f"shifts per M {shifts}")
        self.logger.info(f"shift per M: {shifts}")
        await env.finish()


class PbchAdaptive(QuantTest):
    """PBCH in the adaptive mode at demapper scales 1 to 16, with BP on and
    off and list sizes 1 to 8, beside the same buffers in mode 0, and UCI
    jobs with QUANT set, which ignore it."""

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        rng = env.rng
        fw.model.units.add("uci")
        outputs = UciOutputs(env)
        await self.start()
        await chosen_registers(fw)
        for target in (D.QUANT_M_RESET, 4, 24):
            batch = []
            for scale in DEMAPPER_SCALES:
                fields = bp_fields() if rng.random() < 0.5 else {}
                job = jobs.pbch(es_n0_db=rng.uniform(-3.0, 4.0), scale=scale,
                                list_log2=rng.choice((0, 2, 3)), quant=1,
                                label=f"PBCH c {scale:g} M {target}", **fields)
                share_buffer(fw, [job])
                plain = dataclasses.replace(job, desc=dataclasses.replace(
                    job.desc, quant=0, tag=jobs.next_tag()), notes={})
                plain.label = job.label + ", mode 0"
                batch += [job, plain]
            uci = jobs.uci(20, 100, 7, label="UCI with QUANT")
            uci.desc.quant = 1
            batch.append(uci)
            await fw.wait_records()
            await fw.set_quant_m(target)
            for job in batch:
                await fw.wait_space(RING_NP, 1)
                fw.stage(RING_NP, job)
                if job is uci:
                    outputs.expect(job)
            await fw.publish(RING_NP)
            await fw.wait_records(200_000)
            shifts = [predicted(job).q_shift for job in batch if job.desc.quant]
            if predicted(uci).q_shift or predicted(uci).status != ST_OK:
                raise AssertionError("the UCI job's record is not plain OK")
            self.logger.info(f"M {target}: PBCH shifts {shifts[:-1]}")
        await env.finish()
        if outputs.checked != 3 or outputs.windows:
            raise AssertionError(f"{outputs.checked} UCI outputs checked against the model")


@cocotb.test()
async def shift_per_mode(dut):
    await run(ShiftPerMode)


@cocotb.test()
async def ties(dut):
    await run(Ties)


@cocotb.test()
async def empty_by_gain(dut):
    await run(EmptyByGain)


@cocotb.test()
async def accumulator_bound(dut):
    await run(AccumulatorBound)


@cocotb.test()
async def quant_groups(dut):
    await run(QuantGroups)


@cocotb.test()
async def retry_keeps_shift(dut):
    await run(RetryKeepsShift)


@cocotb.test()
async def error_records(dut):
    await run(ErrorRecords)


@cocotb.test()
async def abort_mid_accumulation(dut):
    await run(AbortMidAccumulation)


@cocotb.test()
async def target_between_jobs(dut):
    await run(TargetBetweenJobs)


@cocotb.test()
async def pbch_adaptive(dut):
    await run(PbchAdaptive)
