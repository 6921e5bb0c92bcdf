# ---------------------------------------------------------------------------
# test_top_random.py : random jobs on fixed seeds with backpressure
# ---------------------------------------------------------------------------
import os

import cocotb

from tb.env import TopTest, run
from tmg_model.layout import RING_HP, RING_NP, TERM_RESERVED, TYPE_DCI, Descriptor

SLVERR = 2
DECERR = 3


def setting(name, default):
    return type(default)(os.environ.get(name, default))


# ===========================================================================
# Random jobs
# ===========================================================================
class RandomTraffic(TopTest):
    """Random DCI occasions and PBCH batches on small rings that wrap, with
    backpressure on every channel, occasional field checks and descriptor
    read errors, and firmware that consumes by polling, by interrupt or both.
    TB_LLR_FAULTS adds LLR read errors and blanked PBCH jobs, which end a job
    before any engine runs."""

    max_cycles = setting("TB_MAX_CYCLES", 400_000)
    backpressure = setting("TB_BACKPRESSURE", 0.3)
    read_latency = (1, 24)
    write_latency = (0, 10)

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        rng = env.rng
        total = setting("TB_JOBS", 40)
        self.llr_faults = bool(setting("TB_LLR_FAULTS", 0))
        fw.mode = rng.choice(("poll", "irq", "both"))
        fw.consume_batch = rng.randint(1, 3)
        hp_size = rng.randint(4, 12)
        cq_size = rng.randint(4, 10)
        await fw.setup(hp_size=hp_size, np_size=rng.randint(2, 6), cq_size=cq_size)
        self.logger.info(f"consumer {fw.mode}, HP ring {hp_size}, CQ ring {cq_size}")

        submitted = 0
        while submitted < total:
            if rng.random() < 0.6:
                count = rng.randint(1, min(6, hp_size - 1))
                group = [self.random_dci(rng) for _ in range(count)]
                if rng.random() < 0.5:
                    group[0].desc.occ_start = 1
                    group[0].desc.occ_cnt = count
                await fw.submit_group(RING_HP, group)
            else:
                count = rng.randint(1, 3)
                await fw.submit(RING_NP, [self.random_pbch(rng) for _ in range(count)])
            submitted += count
            if submitted // 25 != (submitted - count) // 25:
                self.logger.info(f"{submitted} jobs submitted, {env.scoreboard.completed} records "
                                 f"at cycle {env.monitor.cycle}")
            await env.cycles(rng.choice((0, 0, 50, 400, 1500)))
        await env.finish()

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
        job = jobs.dci(K, E, log2n=log2n, list_log2=rng.choice((0, 0, 1, 2, 3)), rntis=rntis,
                       tx_rnti=tx_rnti, es_n0_db=es_n0_db, link=rng.random() < 0.1,
                       term=rng.randint(0, 2), cce=rng.randint(0, 255),
                       agg=rng.choice((1, 2, 4, 8, 16)))
        if roll > 0.95:
            targets = ("llr", "descriptor") if self.llr_faults else ("descriptor",)
            job.error = (rng.choice(targets), rng.choice((SLVERR, DECERR)), rng.choice((0, -1, 1)))
            job.noise_free = False
        return job

    def random_pbch(self, rng):
        jobs = self.jobs
        log2n = rng.randint(7, 9)
        E = rng.choice((864, rng.randint(56, 1 << log2n), rng.randint(1 << log2n, 2048)))
        job = jobs.pbch(E=E, log2n=log2n, list_log2=rng.choice((0, 0, 1, 3)),
                        es_n0_db=None if rng.random() < 0.4 else rng.uniform(-6.0, 2.0))
        if self.llr_faults and rng.random() < 0.05:
            job = jobs.blank_pbch()
        return job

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
