# ---------------------------------------------------------------------------
# test_bsched_stress.py : scheduler under aborts and random traffic
# ---------------------------------------------------------------------------

import random

import cocotb

from bsched_env import RING_HP, RING_NP, SCL_CODES, ST_ABORTED, Bench, add_jobs, statuses


@cocotb.test()
async def test_abort(dut):
    """Aborts of each ring with jobs in every state; one result per job."""
    bench = Bench(dut, seed=5, watchdog_cycles=200000, res_ready_rate=0.3)
    await bench.start()
    rng = random.Random(5)
    jobs = add_jobs(bench, rng, 400, hp_share=0.5)
    plan = {"next": 300}

    def hook(bench):
        for ring in (RING_HP, RING_NP):
            if bench.abort[ring]:
                if not any(job.ring == ring for job in bench.outstanding.values()):
                    bench.set_abort(ring, False)
        if bench.cycle >= plan["next"]:
            ring = rng.choice([RING_HP, RING_NP, None])
            for target in ((RING_HP, RING_NP) if ring is None else (ring,)):
                bench.set_abort(target, True)
            plan["next"] = bench.cycle + rng.randint(200, 1500)

    await bench.run(hook)
    aborted = [job for job in jobs if job.result and job.result["status"] == ST_ABORTED]
    in_engine = [job for job in aborted if job.result["engine"] in SCL_CODES]
    assert len(bench.completed) == 400
    assert len(aborted) >= 40, f"{len(aborted)} aborted"
    assert bench.scl_abort_pulses >= 5 and len(in_engine) >= 5
    dut._log.info("%d aborted, %d of them in the engine, %d pulses", len(aborted),
                  len(in_engine), bench.scl_abort_pulses)


@cocotb.test()
async def test_random_mix(dut):
    """Random outcomes, delays and back-pressure over a long run."""
    bench = Bench(dut, seed=6, watchdog_cycles=400000, res_ready_rate=0.5, next_free_rate=0.8,
                  rr_depth=2)
    await bench.start()
    rng = random.Random(6)
    jobs = add_jobs(bench, rng, 700)
    await bench.run()
    assert len(bench.completed) == 700
    bench.check_dispatch_order()
    dut._log.info("statuses %s, retries %d, most passes %d", statuses(jobs), bench.retries,
                  bench.most_passes)
