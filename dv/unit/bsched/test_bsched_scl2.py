# ---------------------------------------------------------------------------
# test_bsched_scl2.py : scheduler with two SCL engines
# ---------------------------------------------------------------------------

import random

import cocotb

from bsched_env import (ENG_SCL, ENG_SCL1, KIND_EARLIER, KIND_IDLE, KIND_ONLY, KIND_TIE, RING_HP,
                        RING_NP, SCL_CODES, ST_ABORTED, ST_ERR_ECC, ST_ERR_WATCHDOG, ST_OK, Bench,
                        add_jobs, make_job, statuses)


def scl_jobs(bench, rng, count, first=0, np_every=0, weights=None, bp_share=0.0, bp_weights=None):
    jobs = []
    for number in range(first, first + count):
        ring = RING_NP if np_every and number % np_every == 0 else RING_HP
        job = make_job(rng, number, ring, weights or {"ok": 1}, bp_share, bp_weights)
        bench.add(job)
        jobs.append(job)
    return jobs


@cocotb.test()
async def test_choice_rule(dut):
    """Every case of the engine choice: one engine able, an idle engine over a
    busy one, the earlier start, and a tie with both idle or both started in
    the same cycle."""
    bench = Bench(dut, seed=31, watchdog_cycles=400000, rr_ready_rate=1.0, rr_depth=2,
                  cc_latencies=(2, 6), next_free_rate=0.97, start_together=True,
                  job_ready_rate=0.1, job_rate=0.0)
    await bench.start()
    rng = random.Random(31)
    jobs = scl_jobs(bench, rng, 400, np_every=5)
    for job in jobs:
        for step in job.passes:
            step.rr_cycles = rng.choice([2, 10, 40])
            step.scl_cycles = rng.choice([100, 200, 400])

    # groups of 1 to 6 jobs, spaced so that the engines fill one by one, and
    # each group starts with both engines idle
    group = {"left": 0, "taken": 0}

    def hook(bench):
        taken = sum(job.accepted >= 0 for job in jobs)
        group["left"] -= taken - group["taken"]
        group["taken"] = taken
        if group["left"] <= 0 and not bench.outstanding and bench.offered_job is None:
            group["left"] = rng.randint(1, 6)
        bench.job_rate = 0.02 if group["left"] > 0 else 0.0

    await bench.run(hook)
    assert len(bench.completed) == 400
    bench.check_dispatch_order()
    kinds = bench.kinds
    dut._log.info("commit kinds %s, SCL commits %s, both SCL busy %d cycles", kinds,
                  bench.scl_commits, bench.both_scl_busy)
    for kind in (KIND_ONLY, KIND_IDLE, KIND_EARLIER, KIND_TIE):
        assert kinds.get(kind, 0) >= 10, f"kind {kind} seen {kinds.get(kind, 0)} times"
    assert kinds.get("tie_busy", 0) >= 1, f"no tie between two running engines: {kinds}"
    assert {job.result["engine"] for job in jobs} == set(SCL_CODES)


@cocotb.test()
async def test_disable_mid_traffic(dut):
    """An engine disabled with a job committed to it runs that job and takes no
    more; the other engine carries the load, and nothing is lost."""
    bench = Bench(dut, seed=32, watchdog_cycles=300000, rr_ready_rate=1.0, rr_depth=2,
                  cc_latencies=(2, 30), job_rate=0.8)
    await bench.start()
    rng = random.Random(32)
    jobs = scl_jobs(bench, rng, 360, np_every=4, weights={"ok": 80, "notfound": 10, "ecc": 10})
    for job in jobs:
        for step in job.passes:
            step.scl_cycles = rng.choice([40, 150, 300])
    held = []
    for phase, (engine, enable) in enumerate(((bench.scl1, 1), (bench.scl0, 2))):
        # wait for a job committed to the engine, then disable the engine
        while not (engine.committed and engine.committed_job.natural is None):
            await bench.step()
        committed = engine.committed_job
        bench.scl_enable = enable
        disabled_at = bench.cycle
        commits_before = bench.scl_commits[engine.name]
        for _ in range(4000):
            await bench.step()
        assert bench.scl_commits[engine.name] == commits_before, f"{engine.name} took a commit"
        assert committed.runs and committed.runs[-1] == engine.name, (
            f"job {committed.number} committed to {engine.name} ran on {committed.runs}")
        held.append((engine.name, committed.number, disabled_at))
        bench.scl_enable = 3
        for _ in range(rng.randint(500, 2000)):
            await bench.step()
    await bench.run()
    assert len(bench.completed) == 360
    assert len(held) == 2
    dut._log.info("disabled with a committed job: %s, SCL commits %s", held, bench.scl_commits)


@cocotb.test()
async def test_one_engine_enabled(dut):
    """With one engine enabled every SCL job runs there, for either engine."""
    bench = Bench(dut, seed=33, watchdog_cycles=200000, scl_enable=1)
    await bench.start()
    rng = random.Random(33)
    for enable, name, code in ((1, "scl0", ENG_SCL), (2, "scl1", ENG_SCL1)):
        bench.scl_enable = enable
        jobs = add_jobs(bench, rng, 80, bp_share=0.5, first=100 * enable)
        await bench.run()
        runs = {run for job in jobs for run in job.runs if run != "bp"}
        assert runs == {name}, f"enable {enable}: SCL runs on {runs}"
        assert {job.result["engine"] for job in jobs} <= {0, 1, code}
    assert len(bench.completed) == 160
    assert bench.kinds.keys() <= {KIND_ONLY}, bench.kinds


@cocotb.test()
async def test_watchdog_each_engine(dut):
    """Each engine's watchdog expires its own job at the limit, and the retry
    goes to whichever engine the rule picks."""
    bench = Bench(dut, seed=35, watchdog_cycles=200000, wdog_scl=150, rr_ready_rate=1.0,
                  rr_depth=2)
    await bench.start()
    rng = random.Random(35)
    jobs = scl_jobs(bench, rng, 120, np_every=3, bp_share=0.4, bp_weights={"miss": 1})
    for job in jobs:
        kind = job.number % 4
        job.passes[0].scl = "hang" if kind < 3 else "ok"
        job.passes[0].scl_cycles = rng.choice([10, 100])
        job.passes[1].scl = "hang" if kind == 2 else "ok"
        job.passes[1].scl_cycles = rng.choice([10, 60, 140])
    await bench.run()
    assert len(bench.completed) == 120
    for job in jobs:
        kind = job.number % 4
        result = job.result
        assert result["engine"] == {"scl0": ENG_SCL, "scl1": ENG_SCL1}[job.runs[-1]]
        if kind == 2:
            assert result["status"] == ST_ERR_WATCHDOG and result["retried"] == 1
        elif kind < 2:
            assert result["status"] == ST_OK and result["retried"] == 1
    moved = [job for job in jobs if job.number % 4 < 3 and job.runs[-2] != job.runs[-1]]
    stayed = [job for job in jobs if job.number % 4 < 3 and job.runs[-2] == job.runs[-1]]
    dut._log.info("expiries %s, retries moved %d, stayed %d", bench.engine_expiries, len(moved),
                  len(stayed))
    assert min(bench.engine_expiries.values()) >= 20, bench.engine_expiries
    assert len(moved) >= 5 and len(stayed) >= 5


@cocotb.test()
async def test_ecc_each_engine(dut):
    """An uncorrectable load on either engine is retried once, on either
    engine, and a second one ends the job with ERR_ECC from the engine that
    loaded it."""
    bench = Bench(dut, seed=36, watchdog_cycles=200000, rr_ready_rate=1.0, rr_depth=2)
    await bench.start()
    rng = random.Random(36)
    jobs = scl_jobs(bench, rng, 120, np_every=3)
    for job in jobs:
        job.passes[0].scl = "ecc"
        job.passes[0].scl_cycles = rng.choice([3, 40, 200])
        job.passes[1].scl = "ecc" if job.number % 2 else "ok"
        job.passes[1].scl_cycles = rng.choice([3, 40, 200])
    await bench.run()
    for job in jobs:
        result = job.result
        assert result["retried"] == 1 and len(job.runs) == 2
        assert result["status"] == (ST_ERR_ECC if job.number % 2 else ST_OK)
        assert result["engine"] == {"scl0": ENG_SCL, "scl1": ENG_SCL1}[job.runs[1]]
    first = {name: sum(job.runs[0] == name for job in jobs) for name in ("scl0", "scl1")}
    last = {name: sum(job.runs[1] == name for job in jobs) for name in ("scl0", "scl1")}
    dut._log.info("first loads %s, second loads %s", first, last)
    assert min(first.values()) >= 20 and min(last.values()) >= 20


@cocotb.test()
async def test_abort_both_busy(dut):
    """Abort while both SCL engines run jobs of the ring and hold committed
    next jobs: both engines abandon their jobs, and the next sets are
    discarded."""
    bench = Bench(dut, seed=37, watchdog_cycles=300000, rr_ready_rate=1.0, rr_depth=2,
                  cc_latencies=(2, 10), next_free_rate=1.0, res_ready_rate=1.0)
    await bench.start()
    rng = random.Random(37)
    trials = []
    for trial in range(8):
        ring = RING_HP if trial % 2 == 0 else RING_NP
        count = 8 if ring == RING_HP else 4
        jobs = [make_job(rng, 100 * trial + index, ring, {"ok": 1}) for index in range(count)]
        for job in jobs:
            for step in job.passes:
                step.rr_cycles = 5
                step.scl_cycles = 2000
            bench.add(job)

        def ready():
            running = all(engine.job in jobs for engine in bench.scl_engines)
            return running and any(engine.committed for engine in bench.scl_engines)
        while not ready():
            await bench.step()
        pulses = dict(bench.abort_pulses)
        discards = sum(bench.discards.values())
        bench.set_abort(ring, True)
        while any(job.ring == ring for job in bench.outstanding.values()):
            await bench.step()
        bench.set_abort(ring, False)
        await bench.run()
        for name in ("scl0", "scl1"):
            assert bench.abort_pulses[name] == pulses[name] + 1, f"{name} abort pulses {bench.abort_pulses}"
        aborted = [job for job in jobs if job.result["status"] == ST_ABORTED]
        in_scl = {job.result["engine"] for job in aborted if job.result["engine"] in SCL_CODES}
        assert in_scl == set(SCL_CODES), f"trial {trial}: aborted in {in_scl}"
        trials.append(sum(bench.discards.values()) - discards)
    dut._log.info("next sets discarded per trial: %s", trials)
    assert sum(trials) >= 4


@cocotb.test()
async def test_priority_bound_two_engines(dut):
    """A flood of high-priority jobs passes a waiting normal job at most 8 times,
    counting the commits of both SCL engines."""
    bench = Bench(dut, seed=38, watchdog_cycles=200000, rr_ready_rate=1.0, rr_depth=2,
                  cc_ready_rate=1.0, job_rate=1.0, res_ready_rate=1.0, cc_latencies=(2,))
    await bench.start()
    rng = random.Random(38)
    jobs = []
    for number in range(240):
        ring = RING_NP if number % 10 == 3 else RING_HP
        job = make_job(rng, number, ring, {"ok": 1})
        for step in job.passes:
            step.rr_cycles = 2
            step.scl_cycles = 40
        bench.add(job)
        jobs.append(job)
    await bench.run()
    assert len(bench.completed) == 240
    bench.check_dispatch_order()
    normal = {engine for ring, _, _, engine in bench.commits if ring == RING_NP}
    assert normal == {"scl0", "scl1"}, f"normal jobs went to {normal}"
    assert bench.most_passes["scl"] == 8, f"most passes {bench.most_passes}"
    dut._log.info("most passes %s, SCL commits %s", bench.most_passes, bench.scl_commits)


@cocotb.test()
async def test_bp_off_commit_at_dispatch(dut):
    """A job with BP off is committed at dispatch when an SCL next set is free,
    so its tables are built while its LLRs are fetched."""
    bench = Bench(dut, seed=39, watchdog_cycles=200000, rr_ready_rate=1.0, rr_depth=2,
                  cc_ready_rate=1.0, cc_latencies=(20, 60), next_free_rate=1.0, job_rate=0.004)
    await bench.start()
    rng = random.Random(39)
    jobs = scl_jobs(bench, rng, 60, np_every=3)
    for job in jobs:
        for step in job.passes:
            step.rr_cycles = rng.choice([150, 260])
            step.scl_cycles = rng.choice([30, 120])
    await bench.run()
    # a job dispatched while both next sets held commits waits for one
    free = [job for job in jobs if not job.scl_full_at_dispatch]
    late = [job.number for job in free if job.commit_cycle - job.dispatches[0] > 2]
    assert not late, f"jobs committed late after dispatch: {late}"
    overlapped = [job for job in free if job.cc_cycle < job.rr_done_cycle]
    assert len(free) >= 40 and len(overlapped) == len(free), (
        f"{len(free) - len(overlapped)} of {len(free)} table builds after the fetch")
    assert statuses(jobs) == {ST_OK: 60}
