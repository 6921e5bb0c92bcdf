# ---------------------------------------------------------------------------
# test_bsched_bp_stress.py : BP, SCL and watchdog under random traffic
# ---------------------------------------------------------------------------

import random

import cocotb

from bsched_env import RING_HP, RING_NP, ST_ABORTED, Bench, add_jobs, statuses

WEIGHTS = {"ok": 50, "notfound": 15, "ecc": 8, "hang": 6, "slverr": 5, "decerr": 4, "zero": 8}


@cocotb.test()
async def test_random_bp_mix(dut):
    """Random outcomes of both engines, expiries, delays and back-pressure."""
    bench = Bench(dut, seed=21, watchdog_cycles=400000, res_ready_rate=0.5, next_free_rate=0.8,
                  rr_depth=2, wdog_scl=320)
    await bench.start()
    rng = random.Random(21)
    jobs = add_jobs(bench, rng, 600, weights=WEIGHTS, bp_share=0.6)
    await bench.run()
    assert len(bench.completed) == 600
    bench.check_dispatch_order()
    assert bench.expiries >= 20 and bench.misses >= 100 and bench.both_busy > 0
    dut._log.info("statuses %s, retries %d, expiries %d, misses %d, most passes %s",
                  statuses(jobs), bench.retries, bench.expiries, bench.misses, bench.most_passes)


@cocotb.test()
async def test_random_bp_abort_reset(dut):
    """Aborts of each ring and resets in mid-traffic with both engines in use."""
    bench = Bench(dut, seed=22, watchdog_cycles=400000, res_ready_rate=0.4, wdog_scl=320)
    await bench.start()
    rng = random.Random(22)
    jobs = add_jobs(bench, rng, 500, hp_share=0.5, weights=WEIGHTS, bp_share=0.6)
    plan = {"abort": 300, "reset": 4000}

    def hook(bench):
        for ring in (RING_HP, RING_NP):
            if bench.abort[ring] and not any(job.ring == ring for job in bench.outstanding.values()):
                bench.set_abort(ring, False)
        if bench.cycle >= plan["abort"]:
            ring = rng.choice([RING_HP, RING_NP, None])
            for target in ((RING_HP, RING_NP) if ring is None else (ring,)):
                bench.set_abort(target, True)
            plan["abort"] = bench.cycle + rng.randint(200, 1500)
        if bench.cycle >= plan["reset"] and not bench.in_reset:
            bench.reset(rng.randint(1, 4))
            plan["reset"] = bench.cycle + rng.randint(3000, 8000)

    await bench.run(hook)
    finished = [job for job in jobs if job.result is not None]
    aborted = [job for job in finished if job.result["status"] == ST_ABORTED]
    assert len(aborted) >= 40, f"{len(aborted)} aborted"
    assert bench.abort_pulses["bp"] >= 3 and bench.scl_abort_pulses >= 3, bench.abort_pulses
    dut._log.info("%d finished, %d aborted, abort pulses %s, expiries %d", len(finished),
                  len(aborted), bench.abort_pulses, bench.expiries)
