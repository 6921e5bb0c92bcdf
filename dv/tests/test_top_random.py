# ---------------------------------------------------------------------------
# test_top_random.py : random jobs on fixed seeds with backpressure
# ---------------------------------------------------------------------------
import os

import cocotb

from occasion import member, share_buffer
from tb.bp_setup import bp_fields
from tb.defs import D
from tb.env import TopTest, run
from tb.firmware import ENABLE_BIT
from tmg_model.layout import (RING_HP, RING_NP, ST_ABORTED, ST_NOT_FOUND, ST_OK, TERM_RESERVED,
                              TYPE_DCI, Descriptor)

SLVERR = 2
DECERR = 3
QUANT_M_VALUES = (0, 1, 3, 5, 8, 8, 12, 20, 31)
DEMAPPER_SCALES = (1.0, 2.0, 4.0, 8.0, 16.0)
NOISE_FREE_MAGNITUDES = (2, 8, 24, 90, 127)


def setting(name, default):
    return type(default)(os.environ.get(name, default))


# ===========================================================================
# Random jobs
# ===========================================================================
class RandomTraffic(TopTest):
    """Random DCI occasions and PBCH batches on small rings that wrap, with
    backpressure on every channel, occasional field checks and descriptor
    read errors, and firmware that consumes by polling, by interrupt or both.
    TB_BP is the share of jobs with BP on (random caps, scales and modes, the
    BP registers drawn once) and TB_GROUPS the share of occasions whose
    candidates share LLR buffers and form decode groups. TB_LLR_FAULTS adds
    LLR read errors and blanked PBCH jobs, which end a job before any engine
    runs. TB_ABORTS aborts the high-priority ring now and then: every job
    that was accepted then completes with its result or ABORTED, and group
    members follow their leader's record. TB_UPSETS arms a store upset before
    some batches: a double-bit one retries the first job that loads its slot
    (any job of the batch may read RETRIED, at most one group does), a
    single-bit one is corrected and changes no record. TB_QUANT is the share
    of DCI and PBCH jobs in the adaptive mode, each at a demapper scale drawn
    from 1 to 16, and some group members get the other QUANT, so they decode
    on their own. TB_QUANT_M writes QUANT_M now and then, always with every
    record written, because a write with jobs in flight may reach any of them."""

    max_cycles = setting("TB_MAX_CYCLES", 400_000)
    backpressure = setting("TB_BACKPRESSURE", 0.3)
    read_latency = (1, 24)
    write_latency = (0, 10)

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        rng = env.rng
        total = setting("TB_JOBS", 40)
        self.llr_faults = bool(setting("TB_LLR_FAULTS", 0))
        self.bp_share = setting("TB_BP", 0.5)
        self.group_share = setting("TB_GROUPS", 0.5)
        self.quant_share = setting("TB_QUANT", 0.0)
        quant_writes = bool(setting("TB_QUANT_M", 0))
        aborts = bool(setting("TB_ABORTS", 0))
        upsets = bool(setting("TB_UPSETS", 0))
        self.retried_batches = []
        self.armed = False
        fw.mode = rng.choice(("poll", "irq", "both"))
        fw.consume_batch = rng.randint(1, 3)
        hp_size = rng.randint(4, 12)
        cq_size = rng.randint(4, 10)
        await fw.setup(hp_size=hp_size, np_size=rng.randint(2, 6), cq_size=cq_size)
        self.logger.info(f"consumer {fw.mode}, HP ring {hp_size}, CQ ring {cq_size}")
        shift, stable, osc, noprog = (rng.randint(0, 2), rng.randint(0, 3), rng.randint(0, 3),
                                      rng.randint(0, 6))
        await fw.set_bp(shift=shift, stable=stable, osc=osc, noprog=noprog)
        self.logger.info(f"BP_SHIFT {shift}, BP_STABLE {stable}, BP_OSC {osc}, BP_NOPROG {noprog}")

        submitted = 0
        while submitted < total:
            upset = None
            await self.disarm_unused()
            if quant_writes and rng.random() < 0.25:
                await fw.wait_records()
                await fw.set_quant_m(rng.choice(QUANT_M_VALUES))
                self.logger.info(f"QUANT_M {fw.model.quant_target()} at cycle {env.monitor.cycle}")
            if upsets and rng.random() < 0.2:
                upset = await self.arm_upset(rng)
            if rng.random() < 0.6:
                count = rng.randint(1, min(6, hp_size - 3))
                batch = (RING_HP, self.random_occasion(rng, count))
                await fw.submit_group(*batch)
            else:
                count = rng.randint(1, 3)
                batch = (RING_NP, [self.random_pbch(rng) for _ in range(count)])
                await fw.submit(*batch)
            if upset is not None:
                self.allow_retry(*batch, double=upset)
            submitted += len(batch[1])
            if aborts and rng.random() < 0.15:
                await self.abort_hp(rng, hp_size)
            if submitted // 25 != (submitted - count) // 25:
                self.logger.info(f"{submitted} jobs submitted, {env.scoreboard.completed} records "
                                 f"at cycle {env.monitor.cycle}")
            await env.cycles(rng.choice((0, 0, 50, 400, 1500)))
        await self.disarm_unused()
        await env.finish()
        self.check_retries()
        records = [record for ring in (RING_HP, RING_NP)
                   for _, record in env.scoreboard.matched[ring]]
        self.logger.info(f"records: {sum(r.follower for r in records)} followers, "
                         f"{sum(r.engine == 1 for r in records)} resolved by BP, "
                         f"{sum(r.bp_class > 1 for r in records)} BP misses, "
                         f"{sum(r.status == ST_ABORTED for r in records)} aborted, "
                         f"{sum(r.retried for r in records)} retried")
        if self.quant_share:
            shifts = [r.q_shift for r in records if r.status in (ST_OK, ST_NOT_FOUND)]
            self.logger.info(f"Q_SHIFT of the decoded records: "
                             f"{ {s: shifts.count(s) for s in sorted(set(shifts))} }")

    def random_occasion(self, rng, count):
        """DCI candidates, as an occasion half of the time; in some occasions
        candidates share an LLR buffer and CCEs with another, so they group."""
        fw, jobs = self.fw, self.jobs
        group = [self.random_dci(rng) for _ in range(count)]
        if rng.random() < 0.5:
            if rng.random() < self.group_share:
                sharing = [job for job in group if not job.desc.link and job.error is None
                           and job.llr is not None and job.label != "faulty DCI"]
                for base in sharing[:1]:
                    share_buffer(fw, [base])
                    for _ in range(rng.randint(1, 2)):
                        rntis = [jobs.rnti() for _ in range(rng.randint(1, 3))]
                        if rng.random() < 0.5 and base.rnti is not None:
                            rntis[0] = base.rnti
                        clone = member(jobs, base, rntis)
                        if self.quant_share and rng.random() < 0.3:
                            clone.desc.quant ^= 1
                        group.insert(rng.randint(group.index(base) + 1, len(group)), clone)
            group[0].desc.occ_start = 1
            group[0].desc.occ_cnt = len(group)
        return group

    async def arm_upset(self, rng):
        """Arms one store upset with the rings idle; True when it is uncorrectable."""
        fw = self.fw
        await fw.wait_records()
        double = rng.random() < 0.6
        bit0 = rng.randint(0, 103)
        value = ((1 << D.EI_ARM_BIT) | (D.ECC_MEM_STORE << D.EI_MEM_LSB)
                 | (bit0 << D.EI_BIT0_LSB))
        if double:
            bit1 = rng.choice([bit for bit in range(104) if bit != bit0])
            value |= (1 << D.EI_DOUBLE_BIT) | (bit1 << D.EI_BIT1_LSB)
        await fw.write_reg(D.REG_ECC_INJECT, value, mirror=False)
        self.armed = True
        return double

    async def disarm_unused(self):
        """An upset that found no store write in its batch is disarmed, so it
        cannot land in a batch that does not allow it."""
        if not self.armed:
            return
        self.armed = False
        fw = self.fw
        await fw.wait_records()
        value = await fw.read_reg(D.REG_ECC_INJECT, error=0)
        if value & (1 << D.EI_ARM_BIT):
            await fw.write_reg(D.REG_ECC_INJECT, 0, mirror=False)
            self.logger.info("upset found no store write in its batch")

    def allow_retry(self, ring, jobs, double):
        """Any decode job of the batch may read RETRIED after a double-bit upset."""
        if not double:
            return
        board = self.env.scoreboard
        entries = [entry for entry in board.expected[ring]
                   if any(entry.job is job for job in jobs)]
        for entry in entries:
            if entry.record.status in (ST_OK, ST_NOT_FOUND):
                retried = type(entry.record)(**entry.record.__dict__)
                retried.retried = 1
                entry.alternatives.append(retried)
        self.retried_batches.append((ring, {entry.seq for entry in entries}))

    def check_retries(self):
        """At most one group of each upset batch was retried."""
        board = self.env.scoreboard
        for ring, seqs in self.retried_batches:
            retried = [record for entry, record in board.matched[ring]
                       if entry.seq in seqs and record.retried]
            leaders = {entry.leader_seq if entry.leader_seq is not None else entry.seq
                       for entry, record in board.matched[ring]
                       if entry.seq in seqs and record.retried}
            if len(leaders) > 1:
                raise AssertionError(f"one store upset retried {len(leaders)} groups: "
                                     f"{sorted(leaders)}")
            for entry, record in board.matched[ring]:
                if entry.seq in seqs and record.follower:
                    leader = board.matched_record(ring, entry.leader_seq)
                    if record.retried != leader.retried:
                        raise AssertionError(f"follower seq {entry.seq} RETRIED "
                                             f"{record.retried}, its leader {leader.retried}")
            self.logger.info(f"upset on ring {ring}: {len(retried)} records with RETRIED")

    async def abort_hp(self, rng, hp_size):
        """Aborts the high-priority ring after a random delay, then sets it up again."""
        fw, env = self.fw, self.env
        await env.cycles(rng.choice((0, 20, 300, 2000)))
        status, unfetched = await fw.abort(RING_HP)
        fw.resync_after_abort(RING_HP, unfetched)
        await fw.resize_ring(RING_HP, hp_size)
        await fw.write_ctrl(fw.ctrl | ENABLE_BIT[RING_HP])
        self.logger.info(f"HP ring aborted at cycle {env.monitor.cycle}, {unfetched} "
                         "descriptors left unfetched")

    def random_dci(self, rng):
        jobs = self.jobs
        roll = rng.random()
        if roll < 0.05:
            return jobs.raw(self.faulty_dci(rng), llr_length=64, label="faulty DCI")
        log2n = rng.randint(6, 9)
        N = 1 << log2n
        K = rng.randint(36, min(164, N))
        E = rng.randint(K, 2 * N) if rng.random() < 0.8 else rng.randint(2 * N, 4096)
        if rng.random() < 0.3:
            log2n = None
        rntis = [jobs.rnti() for _ in range(rng.randint(1, 4))]
        tx_rnti = rng.choice(rntis) if rng.random() < 0.9 else jobs.rnti()
        es_n0_db = None if rng.random() < 0.4 else rng.uniform(-4.0, 4.0)
        fields = {}
        if rng.random() < self.bp_share:
            fields = bp_fields(bp_iter=rng.choice((1, 3, 8, 20, 63)),
                               bp_scale=rng.randint(1, 16))
        fields.update(self.random_quant(rng))
        job = jobs.dci(K, E, log2n=log2n, list_log2=rng.choice((0, 0, 1, 2, 3)), rntis=rntis,
                       tx_rnti=tx_rnti, es_n0_db=es_n0_db, link=rng.random() < 0.1,
                       cce=rng.randint(0, 255), agg=rng.choice((1, 2, 4, 8, 16)), **fields)
        job.desc.term = rng.randint(0, 2)
        if roll > 0.95:
            targets = ("llr", "descriptor") if self.llr_faults else ("descriptor",)
            job.error = (rng.choice(targets), rng.choice((SLVERR, DECERR)), rng.choice((0, -1, 1)))
            job.noise_free = False
        return job

    def random_pbch(self, rng):
        jobs = self.jobs
        log2n = rng.randint(7, 9)
        E = rng.choice((864, rng.randint(56, 1 << log2n), rng.randint(1 << log2n, 2048)))
        fields = bp_fields(bp_iter=rng.choice((2, 20))) if rng.random() < self.bp_share else {}
        fields.update(self.random_quant(rng))
        job = jobs.pbch(E=E, log2n=log2n, list_log2=rng.choice((0, 0, 1, 3)),
                        es_n0_db=None if rng.random() < 0.4 else rng.uniform(-6.0, 2.0),
                        **fields)
        if self.llr_faults and rng.random() < 0.05:
            job = jobs.blank_pbch()
        return job

    def random_quant(self, rng):
        """QUANT 1 and a demapper scale for a share of the jobs; no draw at a share of 0."""
        if not self.quant_share or rng.random() >= self.quant_share:
            return {}
        return {"quant": 1, "scale": rng.choice(DEMAPPER_SCALES),
                "magnitude": rng.choice(NOISE_FREE_MAGNITUDES)}

    @staticmethod
    def faulty_dci(rng):
        desc = Descriptor(type=TYPE_DCI, K=64, E=216, log2n=8, rnti_cnt=1, rntis=[5, 0, 0, 0])
        fault = rng.choice(("K", "E", "N", "RNTI", "TERM", "BP"))
        if fault == "K":
            desc.K = rng.choice((0, 35, 165, 2047))
        elif fault == "E":
            desc.E = rng.choice((0, 8193, 16383))
        elif fault == "N":
            desc.log2n = rng.choice((0, 4, 10, 15))
        elif fault == "RNTI":
            desc.rnti_cnt = rng.choice((0, 5, 7))
        elif fault == "TERM":
            desc.term = TERM_RESERVED
        else:
            desc.bp_en, desc.bp_iter = 1, 0
        return desc


@cocotb.test()
async def random_traffic(dut):
    await run(RandomTraffic)
