# ---------------------------------------------------------------------------
# test_top_corners.py : corner cases of the requirements at the ports
# ---------------------------------------------------------------------------
import cocotb
import numpy as np

from tb import error_regs
from tb.defs import D
from tb.engine_probes import EngineProbe
from tb.env import TopTest, run
from tb.jobs import PBCH_K, Job, encode
from tmg_model import codecon, crc, ratercv, scl_fixed
from tmg_model.layout import (ENGINE_SCL, RING_HP, RING_NP, ST_NOT_FOUND, TERM_CRC, TYPE_DCI,
                              TYPE_PBCH, Descriptor, Record)
from test_top_uci import UciTest

SEARCH_TRIES = 40
NOISE_FREE = 24
ARM = 1 << D.EI_ARM_BIT
DOUBLE = 1 << D.EI_DOUBLE_BIT


# ===========================================================================
# Every path killed at the first CRC bit
# ===========================================================================
def first_crc_kill(tables, llr, list_size, rntis):
    """True when the model's decoder loses every path at the leaf of the
    first parity bit in decoding order, and no path is killed earlier."""
    llr6, _ = ratercv.recover(llr, tables.K, tables.N)
    result = scl_fixed.decode_scl(llr6, tables, list_size, rntis, trace=True)
    first = int(np.flatnonzero(tables.is_crc)[0])
    position = int(tables.info_positions[first])
    kills = [index for index, event in enumerate(result.trace) if event.kind == "kill"]
    if not result.early_stop or not kills:
        return False
    event = result.trace[kills[0]]
    inside = event.leaf.start <= position < event.leaf.start + event.leaf.size
    return inside and kills[0] == len(result.trace) - 1


def wrong_parity_job(jobs, job_type, K, E, log2n, list_log2):
    """A noise-free frame whose first parity bit in decoding order is inverted
    before encoding, kept when the model kills every path at that bit."""
    tables = codecon.build_tables(codecon.JOB_DCI if job_type == TYPE_DCI else codecon.JOB_PBCH,
                                  log2n, K, E)
    first = int(np.flatnonzero(tables.is_crc)[0])
    parity_bit = int(tables.index[first])
    A = K - crc.crc_length(crc.DCI_CRC)
    for _ in range(SEARCH_TRIES):
        payload = jobs.rng.integers(0, 2, A).astype(np.uint8)
        if job_type == TYPE_DCI:
            rnti = jobs.rnti()
            block = crc.dci_attach(payload, rnti)
            rntis = [rnti]
        else:
            block = crc.attach_crc(payload, crc.DCI_CRC)
            rntis = []
        block[A + parity_bit] ^= 1
        bits = encode(block, K, E, log2n)
        llr = np.where(bits == 0, NOISE_FREE, -NOISE_FREE).astype(np.int64)
        if not first_crc_kill(tables, llr, 1 << list_log2, rntis):
            continue
        desc = Descriptor(type=job_type, K=K, E=E, log2n=log2n, list_log2=list_log2,
                          term=TERM_CRC, tag=jobs.next_tag(), rnti_cnt=len(rntis),
                          rntis=rntis + [0] * (4 - len(rntis)))
        return Job(desc=desc, llr=llr.astype(np.int8).tobytes(),
                   label=f"{'DCI' if job_type == TYPE_DCI else 'PBCH'} K{K} E{E} "
                         f"L{1 << list_log2}, parity bit {parity_bit} inverted")
    raise AssertionError(f"no frame of K {K} E {E} L {1 << list_log2} whose paths all die at "
                         f"the first parity bit in {SEARCH_TRIES} tries")


class PathsKilledAtFirstCrcBit(TopTest):
    """Noise-free frames with their first parity bit in decoding order
    inverted, chosen so that the model kills every path at that bit, at
    L = 1 to 8 for DCI and PBCH. Each record is NOT_FOUND from SCL, and each
    decode ends sooner than a full decode of the same code."""

    max_cycles = 300_000

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        await fw.setup(hp_size=16, np_size=8, cq_size=16)
        probe = EngineProbe(env.dut)
        cases = [(TYPE_DCI, 164, 864, 9, list_log2) for list_log2 in range(4)]
        cases += [(TYPE_DCI, 64, 216, 8, 2), (TYPE_PBCH, PBCH_K, 128, 7, 3)]
        for job_type, K, E, log2n, list_log2 in cases:
            killed = wrong_parity_job(jobs, job_type, K, E, log2n, list_log2)
            if job_type == TYPE_DCI:
                full = jobs.dci(K, E, log2n=log2n, list_log2=list_log2)
            else:
                full = jobs.pbch(E=E, log2n=log2n, list_log2=list_log2)
            ring = RING_HP if job_type == TYPE_DCI else RING_NP
            spans = []
            for job in (killed, full):
                taken = len(probe.scl_jobs)
                await fw.submit(ring, [job])
                await fw.wait_records(60_000)
                passes = probe.scl_jobs[taken:]
                if len(passes) != 1 or passes[0].result is None:
                    raise AssertionError(f"{job.label}: {len(passes)} SCL passes seen")
                spans.append(passes[0].result - passes[0].accepted)
            record = killed.notes["predicted"]
            if record.status != ST_NOT_FOUND or record.engine != ENGINE_SCL:
                raise AssertionError(f"{killed.label}: the model gives status "
                                     f"{record.status:#x} engine {record.engine}")
            self.logger.info(f"{killed.label}: SCL pass of {spans[0]} cycles, "
                             f"{spans[1]} for the full decode")
            if spans[0] >= spans[1]:
                raise AssertionError(f"{killed.label}: {spans[0]} cycles with every path "
                                     f"killed, {spans[1]} for a full decode of the same code")
        await env.finish()


# ===========================================================================
# N = 32
# ===========================================================================
class UciAtN32(UciTest):
    """Every decode K exceeds 32, so N = 32 is reached by UCI alone: A = 12
    to 20 with shortening and repetition (puncturing needs E >= 16K/7,
    above 32), and code blocks that do not fit, which fail ERR_UCI_CB.
    Decode descriptors at N = 32 fail ERR_K_N."""

    async def scenario(self):
        await self.start_uci()
        cases = [(12, 21), (12, 24), (13, 31), (15, 30), (19, 28), (19, 32), (19, 40),
                 (16, 100), (20, 40), (12, 255), (19, 27), (26, 40)]
        batch = [self.uci_job(A, E, 5) for A, E in cases]
        batch.insert(4, self.jobs.pbch())
        await self.submit_uci(RING_NP, batch)
        statuses = [job.notes["predicted"].status for job in batch if job.desc.type != TYPE_PBCH]
        if statuses.count(D.ST_ERR_UCI_CB) != 2 or statuses.count(D.ST_OK) != len(cases) - 2:
            raise AssertionError(f"model statuses {statuses} at N = 32")
        refused = self.jobs.raw(Descriptor(type=TYPE_DCI, K=36, E=64, log2n=5, rnti_cnt=1,
                                           rntis=[0x77, 0, 0, 0]), llr_length=64,
                                label="DCI at N = 32")
        await self.fw.submit(RING_HP, [refused, self.jobs.dci(64, 216)])
        if refused.notes["predicted"].status != D.ST_ERR_K_N:
            raise AssertionError("the model does not refuse a DCI at N = 32")
        await self.env.finish()
        self.finish_check()


# ===========================================================================
# Double-bit store error in mid-decode
# ===========================================================================
class DoubleErrorMidDecode(TopTest):
    """While SCL decodes a long L = 8 job, a double-bit injection is armed,
    so it lands in a row of the next jobs, which rate recovery writes while
    the engine is busy. Three jobs are queued behind. Exactly one queued
    job is retried from memory and reports the model's result with RETRIED,
    ECC_UNCORR counts one, and the decoding job completes unchanged."""

    max_cycles = 300_000
    read_latency = (1, 4)

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        model = error_regs.install(fw)
        await fw.setup(hp_size=16, np_size=4, cq_size=16)
        probe = EngineProbe(env.dut)
        for round_number, bits in enumerate(((7, 90), (20, 101))):
            first = jobs.dci(164, 864, log2n=9, list_log2=3, es_n0_db=0.0,
                             label=f"round {round_number}: decoding job")
            queued = [jobs.dci(64, 216, list_log2=2, label=f"round {round_number}: queued 1"),
                      jobs.dci(100, 432, es_n0_db=1.0, label=f"round {round_number}: queued 2"),
                      jobs.dci(164, 864, log2n=9, list_log2=3,
                               label=f"round {round_number}: queued 3")]
            taken = len(probe.scl_jobs)
            await fw.submit(RING_HP, [first] + queued)
            for job in queued:
                entry = next(e for e in env.scoreboard.expected[RING_HP] if e.job is job)
                retried = Record(**{**entry.record.__dict__})
                retried.retried = 1
                entry.alternatives.append(retried)

            while len(probe.scl_jobs) == taken:
                await env.cycles(1)
            decoding = probe.scl_jobs[taken]
            inject = (ARM | DOUBLE | (D.ECC_MEM_STORE << D.EI_MEM_LSB)
                      | (bits[0] << D.EI_BIT0_LSB) | (bits[1] << D.EI_BIT1_LSB))
            await fw.write_reg(D.REG_ECC_INJECT, inject)
            armed_at = probe.cycle
            await fw.wait_records(100_000)
            model.inject_taken()

            if decoding.result is None or decoding.result <= armed_at:
                raise AssertionError(f"round {round_number}: the first job's SCL decision at "
                                     f"{decoding.result}, injection armed at {armed_at}")
            later = [cycle for cycle in sum(probe.store_writes.values(), []) if cycle > armed_at]
            if not later or min(later) >= decoding.result:
                raise AssertionError(f"round {round_number}: no store row written while the "
                                     "first job decoded")
            matched = env.scoreboard.matched[RING_HP][-4:]
            retried = [entry.job.label for entry, record in matched if record.retried]
            if len(retried) != 1 or matched[0][1].retried:
                raise AssertionError(f"round {round_number}: retried jobs {retried}")
            value = await fw.read_reg(D.REG_ECC_UNCORR)
            if value != round_number + 1:
                raise AssertionError(f"round {round_number}: ECC_UNCORR {value}")
            model.expect_count(D.REG_ECC_UNCORR, value)
            self.logger.info(f"round {round_number}: {retried[0]} retried")
        await env.finish()


@cocotb.test()
async def paths_killed_at_first_crc_bit(dut):
    await run(PathsKilledAtFirstCrcBit)


@cocotb.test()
async def uci_at_n32(dut):
    await run(UciAtN32)


@cocotb.test()
async def double_error_mid_decode(dut):
    await run(DoubleErrorMidDecode)
