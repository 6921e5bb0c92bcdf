# ---------------------------------------------------------------------------
# test_top_latency.py : top-level SCL latency, BP off and on
# ---------------------------------------------------------------------------
import dataclasses

import cocotb
import numpy as np

from tb.bp_setup import CHOSEN, bp_fields, bp_outcome, chosen_registers
from tb.engine_probes import EngineProbe
from tb.env import TopTest, run
from tb.jobs import Job
from tmg_model import codecon, ratercv, scl_fixed
from tmg_model.layout import BP_RESOLVED, ENGINE_SCL, RING_HP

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
    """SCL latency of N = 512, K = 164, L = 8 jobs alone in the block, from
    the last LLR row written to the channel store to the SCL decision, seen
    on the store's write port and the SCL result port inside the top. Three
    frames run with BP off, and the frame that BP misses runs again with BP
    on, whose figure includes the BP pass."""

    max_cycles = 150_000

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        await fw.setup(hp_size=8, np_size=4, cq_size=8)
        await chosen_registers(fw)
        probe = EngineProbe(env.dut)
        base = bp_miss_scl_found(jobs)
        with_bp = dataclasses.replace(base.desc, tag=jobs.next_tag(), **bp_fields())
        runs = [("BP off", jobs.dci(K, E, log2n=LOG2N, list_log2=LIST_LOG2,
                                    label="DCI N512 K164 L8 noise-free")),
                ("BP off", jobs.dci(K, E, log2n=LOG2N, list_log2=LIST_LOG2, es_n0_db=0.0,
                                    label="DCI N512 K164 L8 at 0 dB")),
                ("BP off", base),
                ("BP on", Job(desc=with_bp, llr=base.llr, payload=base.payload,
                              rnti=base.rnti, label=f"{base.label}, BP on"))]
        figures = {"BP off": [], "BP on": []}
        for name, job in runs:
            taken = len(probe.scl_jobs)
            await fw.submit(RING_HP, [job])
            record = job.notes["predicted"]
            if record.engine != ENGINE_SCL:
                raise AssertionError(f"{job.label}: the model reports engine {record.engine}")
            await fw.wait_records(50_000)
            if len(probe.scl_jobs) != taken + 1:
                raise AssertionError(f"{job.label}: {len(probe.scl_jobs) - taken} SCL jobs "
                                     "accepted for one descriptor")
            scl = probe.scl_jobs[-1]
            stored = probe.last_store_write(scl.slot, scl.accepted)
            if stored is None or scl.result is None:
                raise AssertionError(f"{job.label}: store write {stored}, SCL result "
                                     f"{scl.result} in slot {scl.slot}")
            if name == "BP on" and not (probe.bp_jobs and stored < probe.bp_jobs[-1].accepted):
                raise AssertionError(f"{job.label}: no BP pass seen after its last store row")
            figure = scl.result - stored
            figures[name].append(figure)
            print(f"SCL latency top: {figure} cycles ({name}, {job.label}; SCL job to "
                  f"decision {scl.result - scl.accepted})", flush=True)
        self.logger.info(f"BP pass of the BP-on job: {base.notes['bp_iters']} iterations")
        await env.finish()
        worst = max(figures["BP off"])
        print(f"SCL latency top: worst {worst} cycles with BP off (target {TARGET_CYCLES}), "
              f"{figures['BP on'][0]} with BP on (information)", flush=True)
        if worst > TARGET_CYCLES:
            raise AssertionError(f"{worst} cycles from the last LLR stored to the SCL decision "
                                 f"with BP off, above the {TARGET_CYCLES}-cycle target")


@cocotb.test()
async def scl_latency_top(dut):
    await run(SclLatencyTop)
