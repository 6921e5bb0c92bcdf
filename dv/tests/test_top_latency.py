# ---------------------------------------------------------------------------
# test_top_latency.py : SCL latency at the top level, BP off and on
# ---------------------------------------------------------------------------
import dataclasses

import cocotb
import numpy as np

from tb.bp_setup import CHOSEN, bp_fields, bp_outcome, chosen_registers
from tb.env import TopTest, run
from tb.jobs import Job
from tb.probes import ReadWatch, WriteWatch
from tmg_model import codecon, ratercv, scl_fixed
from tmg_model.layout import BP_RESOLVED, ENGINE_SCL, REC_BYTES, RING_HP

TARGET_CYCLES = 1_200
K = 164
E = 864
LOG2N = 9
LIST_LOG2 = 3
SEARCH_TRIES = 200


def bp_miss_scl_found(jobs):
    """A frame that the BP pass misses and list-8 SCL decodes, by the model."""
    tables = codecon.build_tables(codecon.JOB_DCI, LOG2N, K, E)
    for _ in range(SEARCH_TRIES):
        job = jobs.dci(K, E, log2n=LOG2N, list_log2=LIST_LOG2, es_n0_db=-4.0,
                       label="DCI N512 K164 L8 at -4 dB")
        trial = dataclasses.replace(job.desc, **bp_fields())
        result = bp_outcome(Job(desc=trial, llr=job.llr), CHOSEN)
        if result.cls == BP_RESOLVED:
            continue
        llr = np.frombuffer(job.llr, dtype=np.int8).astype(np.int64)
        llr6, _ = ratercv.recover(llr, K, 1 << LOG2N)
        decoded = scl_fixed.decode_scl(llr6, tables, 1 << LIST_LOG2, job.desc.job_rntis(),
                                       trace=False)
        if decoded.found and tuple(decoded.payload) == tuple(job.payload):
            job.notes["bp_iters"] = result.iters
            return job
    raise AssertionError(f"no frame with a BP miss and an SCL decode in {SEARCH_TRIES} tries")


class SclLatencyTop(TopTest):
    """Latency of one N = 512, K = 164, L = 8 job at the ports, alone in the
    block. The specification counts from the last LLR stored to the decision
    entering the reorder buffer; neither point is seen at the ports, so the
    test counts from the last R beat of the job's LLR buffer (before the last
    LLR is stored) to the AW handshake of the job's record body (after the
    decision), an upper bound of the specified figure. The same frame, one
    that BP misses, runs with BP off and then with BP on."""

    max_cycles = 100_000

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        await fw.setup(hp_size=8, np_size=4, cq_size=8)
        await chosen_registers(fw)
        records = WriteWatch(env.monitor, fw.layout.cq_base, REC_BYTES * fw.cq_size)
        base = bp_miss_scl_found(jobs)
        with_bp = dataclasses.replace(base.desc, tag=jobs.next_tag(), **bp_fields())
        figures = {}
        for name, job in (("BP off", base),
                          ("BP on", Job(desc=with_bp, llr=base.llr, payload=base.payload,
                                        rnti=base.rnti, label=f"{base.label}, BP on"))):
            await fw.submit(RING_HP, [job])
            record = job.notes["predicted"]
            if record.engine != ENGINE_SCL or not record.found:
                raise AssertionError(f"{job.label}: the model reports engine {record.engine}, "
                                     f"found {record.found}")
            watch = ReadWatch(env.monitor, job.desc.in_addr, E)
            await fw.wait_records(50_000)
            if watch.last_cycle is None:
                raise AssertionError(f"{job.label}: no read of its LLR buffer seen")
            first_write = records.first_aw_after(watch.last_cycle)
            if first_write is None:
                raise AssertionError(f"{job.label}: no record write after its last LLR beat")
            figures[name] = first_write - watch.last_cycle
            print(f"SCL latency top: {figures[name]} cycles ({name})", flush=True)
        self.logger.info(f"BP pass of the BP-on job: {base.notes['bp_iters']} iterations")
        await env.finish()
        if figures["BP off"] > TARGET_CYCLES:
            raise AssertionError(f"{figures['BP off']} cycles from the last LLR beat to the "
                                 f"record with BP off, above the {TARGET_CYCLES}-cycle target; "
                                 "the bound includes the drain and the record writer")


@cocotb.test()
async def scl_latency_top(dut):
    await run(SclLatencyTop)
