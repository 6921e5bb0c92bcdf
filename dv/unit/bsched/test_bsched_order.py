# ---------------------------------------------------------------------------
# test_bsched_order.py : table build order of the scheduler
# ---------------------------------------------------------------------------

import random

import cocotb

from bsched_env import RING_HP, RING_NP, Bench, make_job


def order_jobs(bench, rng, first):
    """A BP job, then two BP-off jobs, one for each SCL engine."""
    jobs = []
    for offset, bp_en in enumerate((1, 0, 0)):
        job = make_job(rng, first + offset, RING_HP, {"ok": 1}, bp_share=float(bp_en),
                       bp_weights={"found": 1})
        job.bp_en = bp_en
        job.stage = "bp" if bp_en else "scl"
        for step in job.passes:
            step.rr_cycles = 3
            step.scl_cycles = 300
            step.bp_cycles = 300
        bench.add(job)
        jobs.append(job)
    return jobs


@cocotb.test()
async def test_scl_tables_first(dut):
    """A BP job's build request waits while the unit is held by another build
    (a UCI build in the full block). Two BP-off jobs are then committed to
    SCL0 and SCL1. When the unit is free, SCL0's build is taken, then SCL1's,
    and the BP build last, so the second SCL job waits only for the build in
    progress and the other engine's SCL build."""
    bench = Bench(dut, seed=41, watchdog_cycles=20000, rr_ready_rate=1.0, rr_depth=2,
                  cc_ready_rate=1.0, cc_latencies=(40,), next_free_rate=1.0,
                  job_ready_rate=1.0, job_rate=1.0)
    await bench.start()
    rng = random.Random(41)
    for trial in range(4):
        bp_job, scl_first, scl_second = order_jobs(bench, rng, 3 * trial)
        bench.cc_hold_until = bench.cycle + 60
        await bench.run()
        assert bp_job.commit_cycle < scl_first.commit_cycle < scl_second.commit_cycle < bench.cc_hold_until, (
            f"trial {trial}: commits {bp_job.commit_cycle}, {scl_first.commit_cycle}, "
            f"{scl_second.commit_cycle} not all within the hold")
        built = sorted((bp_job, scl_first, scl_second), key=lambda job: job.cc_cycle)
        assert built == [scl_first, scl_second, bp_job], (
            f"trial {trial}: tables built for jobs {[job.number for job in built]}")
        # the unit takes a request the cycle it is free, one 40-cycle build apart
        assert scl_first.cc_cycle == bench.cc_hold_until
        assert scl_second.cc_cycle <= scl_first.cc_cycle + 40 + 1
        assert {scl_first.runs[0], scl_second.runs[0]} == {"scl0", "scl1"}
        assert bp_job.runs[0] == "bp"
    assert len(bench.completed) == 12


@cocotb.test()
async def test_scl_waits_random(dut):
    """Random BP and BP-off traffic with the unit held now and then: every SCL
    request waits for at most the other engine's SCL build once offered, and
    never for a BP build (checked at every build by the bench)."""
    bench = Bench(dut, seed=42, watchdog_cycles=400000, cc_ready_rate=0.7,
                  cc_latencies=(5, 30, 90), job_rate=0.6)
    await bench.start()
    rng = random.Random(42)
    jobs = []
    for number in range(300):
        ring = RING_HP if rng.random() < 0.7 else RING_NP
        job = make_job(rng, number, ring, {"ok": 80, "notfound": 10, "ecc": 10}, bp_share=0.5)
        for step in job.passes:
            step.scl_cycles = rng.choice([20, 80, 200])
        bench.add(job)
        jobs.append(job)

    def hook(bench):
        if bench.cycle >= bench.cc_hold_until and rng.random() < 0.01:
            bench.cc_hold_until = bench.cycle + rng.randint(20, 120)

    await bench.run(hook)
    assert len(bench.completed) == 300
    scl_fires = sum(name != "bp" for _, name in bench.cc_fires)
    dut._log.info("%d builds, %d of them SCL, %d waits seen", len(bench.cc_fires), scl_fires,
                  bench.cc_waits)
    assert scl_fires >= 200 and bench.cc_waits >= 50
