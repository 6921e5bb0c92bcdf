# ---------------------------------------------------------------------------
# test_bsched.py : scheduler against models of its neighbours
# ---------------------------------------------------------------------------

import random

import cocotb

from bsched_env import (ENG_BP, Q_SHIFT_MAX, Q_SHIFT_MIN, RING_HP, RING_NP, SCL_CODES, ST_ABORTED,
                        ST_ERR_ECC, ST_ERR_WATCHDOG, ST_NOT_FOUND, ST_OK, Bench, add_jobs, make_job,
                        statuses)


@cocotb.test()
async def test_clean_flow(dut):
    """Every job decodes; slots are reused and each ring dispatches in order."""
    bench = Bench(dut, seed=1, watchdog_cycles=60000)
    await bench.start()
    rng = random.Random(1)
    jobs = add_jobs(bench, rng, 120, weights={"ok": 80, "notfound": 20})
    await bench.run()
    assert len(bench.completed) == 120
    bench.check_dispatch_order()
    assert all(uses >= 5 for uses in bench.slot_uses), f"slot uses {bench.slot_uses}"
    assert statuses(jobs).keys() <= {ST_OK, ST_NOT_FOUND}
    assert all(job.result["engine"] in SCL_CODES for job in jobs)
    assert all(count >= 20 for count in bench.scl_commits.values()), bench.scl_commits
    dut._log.info("slot uses %s, SCL commits %s", bench.slot_uses, bench.scl_commits)


@cocotb.test()
async def test_priority_bound(dut):
    """A flood of high-priority jobs passes a waiting normal job at most 8 times."""
    bench = Bench(dut, seed=2, watchdog_cycles=120000, rr_ready_rate=1.0, rr_depth=2,
                  cc_ready_rate=1.0, job_rate=1.0, res_ready_rate=1.0)
    await bench.start()
    rng = random.Random(2)
    weights = {"ok": 100}
    jobs = []
    for number in range(200):
        ring = RING_NP if number % 10 == 3 else RING_HP
        job = make_job(rng, number, ring, weights)
        for step in job.passes:
            step.rr_cycles = 2
            step.scl_cycles = 30
        bench.add(job)
        jobs.append(job)
    await bench.run()
    assert len(bench.completed) == 200
    bench.check_dispatch_order()
    normal = [number for ring, number, _, _ in bench.commits if ring == RING_NP]
    assert len(normal) == 20
    assert bench.most_passes["scl"] == 8, f"most passes {bench.most_passes}, the bound was not reached"
    dut._log.info("most passes %s", bench.most_passes)


@cocotb.test()
async def test_read_errors_and_all_zero(dut):
    """Read errors and all-zero slots end jobs without an engine, also after a table request."""
    bench = Bench(dut, seed=3, watchdog_cycles=80000)
    await bench.start()
    rng = random.Random(3)
    jobs = add_jobs(bench, rng, 150, weights={"ok": 30, "slverr": 25, "decerr": 20, "zero": 25})
    for job in jobs:
        for step in job.passes:
            step.rr_cycles = rng.choice([150, 260, 400])
    await bench.run()
    counts = statuses(jobs)
    for status in (0x22, 0x23, ST_NOT_FOUND, ST_OK):
        assert counts.get(status, 0) >= 10, f"status {status:#x} seen {counts.get(status, 0)} times"
    cancelled = [job for job in jobs if job.committed and job.result["engine"] == 0]
    assert len(cancelled) >= 10, f"{len(cancelled)} jobs ended after their tables were requested"
    dut._log.info("statuses %s, %d cancelled commits", counts, len(cancelled))


@cocotb.test()
async def test_read_error_during_build(dut):
    """A read error that arrives while its tables are still being built."""
    bench = Bench(dut, seed=8, watchdog_cycles=80000, cc_ready_rate=1.0, cc_latencies=(150, 300),
                  job_rate=0.003)
    await bench.start()
    rng = random.Random(8)
    jobs = add_jobs(bench, rng, 60, weights={"ok": 40, "slverr": 30, "zero": 30})
    for job in jobs:
        for step in job.passes:
            step.rr_cycles = rng.choice([40, 70, 100])
            step.scl_cycles = 20
    await bench.run()
    early = [job for job in jobs if job.committed and job.result["engine"] == 0]
    assert len(early) >= 10, f"{len(early)} jobs ended while their tables were built"
    dut._log.info("%d jobs ended while their tables were built", len(early))


@cocotb.test()
async def test_ecc_retry(dut):
    """One retry after a store error, then ERR_ECC with RETRIED on the second."""
    bench = Bench(dut, seed=4, watchdog_cycles=80000)
    await bench.start()
    rng = random.Random(4)
    jobs = []
    for number in range(80):
        ring = RING_HP if number % 3 else RING_NP
        job = make_job(rng, number, ring, {"ok": 1})
        kind = number % 4
        job.passes[0].scl = "ecc"
        job.passes[1].scl = ("ok", "ecc", "notfound", "ok")[kind]
        job.passes[1].rr = ("ok", "ok", "ok", "slverr")[kind]
        bench.add(job)
        jobs.append(job)
    await bench.run()
    assert bench.retries == 80
    for job in jobs:
        assert job.result["retried"] == 1
        assert len(job.dispatches) == 2
    counts = statuses(jobs)
    assert counts.get(ST_ERR_ECC) == 20 and counts.get(0x22) == 20
    dut._log.info("statuses %s", counts)


@cocotb.test()
async def test_abort_with_result_waiting(dut):
    """Abort while the engine holds a finished result that the full output cannot take."""
    bench = Bench(dut, seed=9, watchdog_cycles=60000)
    await bench.start()
    rng = random.Random(9)
    raced = 0
    for trial in range(6):
        first = 100 * trial
        jobs = [make_job(rng, first + index, RING_HP, {"ok": 1}) for index in range(6)]
        for job in jobs:
            bench.add(job)
        bench.res_ready_rate = 0.0
        # a result still offered after a step found the output full
        while all(engine.result is None for engine in bench.scl_engines):
            await bench.step()
        holder = next(engine for engine in bench.scl_engines if engine.result is not None)
        waiting = holder.job
        for _ in range(rng.randint(1, 5)):
            await bench.step()
        bench.set_abort(RING_HP, True)
        for _ in range(rng.randint(2, 30)):
            await bench.step()
        bench.res_ready_rate = 1.0
        while any(job.ring == RING_HP for job in bench.outstanding.values()):
            await bench.step()
        bench.set_abort(RING_HP, False)
        await bench.run()
        assert waiting.result["status"] == ST_ABORTED and waiting.result["found"] == 0
        assert waiting.result["engine"] == holder.code
        raced += 1
    assert raced == 6


@cocotb.test()
async def test_abort_meets_first_store_error(dut):
    """Abort in the cycle in which an SCL engine offers a first store error:
    the result reports the abort from that engine, and the job is not retried."""
    bench = Bench(dut, seed=12, watchdog_cycles=60000)
    await bench.start()
    rng = random.Random(12)
    met = 0
    for trial in range(6):
        first = 100 * trial
        jobs = [make_job(rng, first + index, RING_HP, {"ok": 1}) for index in range(4)]
        for job in jobs:
            job.passes[0].scl = "ecc"
            job.passes[0].scl_cycles = rng.choice([15, 60])
            job.passes[1].scl = "ok"
            bench.add(job)

        # an engine whose first store error is offered at the next step
        def due():
            for engine in bench.scl_engines:
                job = engine.job
                if (job is not None and job.pass_index == 0 and engine.result is None
                        and engine.result_at == bench.cycle + 1):
                    return engine
            return None

        while due() is None:
            await bench.step()
        engine = due()
        target = engine.job
        bench.set_abort(RING_HP, True)
        while any(job.ring == RING_HP for job in bench.outstanding.values()):
            await bench.step()
        bench.set_abort(RING_HP, False)
        await bench.run()
        assert target.result["status"] == ST_ABORTED and target.result["engine"] == engine.code
        assert target.result["retried"] == 0 and len(target.dispatches) == 1
        met += 1
    assert met == 6


@cocotb.test()
async def test_abort_with_start_offered(dut):
    """Abort while a job's start is offered to busy rate recovery: the offer
    is taken, and the job reports ABORTED only after its done."""
    bench = Bench(dut, seed=10, watchdog_cycles=60000, rr_ready_rate=1.0, rr_depth=1)
    await bench.start()
    rng = random.Random(10)
    held = []
    for trial in range(6):
        first = 100 * trial
        jobs = [make_job(rng, first + index, RING_HP, {"ok": 1}) for index in range(4)]
        jobs += [make_job(rng, first + 10 + index, RING_NP, {"ok": 1}) for index in range(2)]
        for job in jobs:
            for step in job.passes:
                step.rr_cycles = rng.choice([150, 300])
            bench.add(job)

        # a high-priority start offered while rate recovery is busy
        def held_offer():
            if not int(dut.rr_start_valid.value) or not bench.rr_active:
                return None
            job = bench.job_by_addr(int(dut.rr_start_in_addr.value))
            busy_for = bench.rr_active[0][2] - bench.cycle
            return job if job.ring == RING_HP and not job.dispatches and busy_for > 40 else None

        while held_offer() is None:
            await bench.step()
        offered = held_offer()
        for _ in range(rng.randint(0, 20)):
            await bench.step()
        assert not offered.dispatches, "the offer was taken before the abort"
        bench.set_abort(RING_HP, True)
        while any(job.ring == RING_HP for job in bench.outstanding.values()):
            await bench.step()
        bench.set_abort(RING_HP, False)
        await bench.run()
        assert offered.result["status"] == ST_ABORTED and offered.result["engine"] == 0
        assert len(offered.dispatches) == 1 and offered.dispatches[0] > offered.abort_cycle
        assert offered.result_cycle > offered.rr_done_cycle > offered.dispatches[0]
        held.append(offered.result_cycle - offered.abort_cycle)
    assert len(held) == 6
    dut._log.info("cycles from abort to the offered job's result: %s", held)


@cocotb.test()
async def test_reset_under_traffic(dut):
    """Reset in mid-traffic with a job held on the bus, taken in the first cycle after it."""
    bench = Bench(dut, seed=7, watchdog_cycles=150000)
    await bench.start()
    rng = random.Random(7)
    first = add_jobs(bench, rng, 200)
    for trial in range(3):
        for _ in range(rng.randint(300, 900)):
            await bench.step()
        accepted = [job for job in first if job.accepted > bench.reset_end and job.result is None]
        bench.job_rate = 1.0
        while bench.offered_job is None:
            await bench.step()
        bench.reset(rng.randint(1, 4))
        while bench.reset_cycles_left or bench.in_reset:
            await bench.step()
        await bench.step()
        bench.job_rate = 0.7
        assert bench.reset_job is not None and bench.reset_job_delay == 0, (
            f"trial {trial}: the held job was not taken in the first cycle after reset")
        dut._log.info("trial %d: reset dropped %d accepted jobs", trial, len(accepted))
    second = add_jobs(bench, rng, 60, first=1000)
    await bench.run()
    assert all(job.result is not None for job in second)
    assert all(job.result is not None for job in first if job.accepted > bench.reset_end)


@cocotb.test()
async def test_q_shift(dut):
    """Every shift from -2 to +4 in each way a job can end: reported in OK and
    NOT_FOUND records (an empty slot and a retried job included), 0 in error
    and aborted records although rate recovery gave a shift."""
    bench = Bench(dut, seed=12, watchdog_cycles=200000, wdog_scl=400)
    await bench.start()
    rng = random.Random(12)
    kinds = ("ok", "notfound", "zero", "slverr", "retry_ok", "retry_ecc", "watchdog", "bp")
    shifts = range(Q_SHIFT_MIN, Q_SHIFT_MAX + 1)
    jobs = []
    for number in range(2 * len(kinds) * len(shifts)):
        ring = RING_HP if number % 3 else RING_NP
        job = make_job(rng, number, ring, {"ok": 1})
        job.quant = 1
        job.shift = shifts[number % len(shifts)]
        job.kind = kinds[(number // len(shifts)) % len(kinds)]
        first, second = job.passes
        if job.kind == "notfound":
            first.scl = "notfound"
        elif job.kind == "zero":
            first.rr = "zero"
        elif job.kind == "slverr":
            first.rr = "slverr"
        elif job.kind in ("retry_ok", "retry_ecc"):
            first.scl = "ecc"
            second.scl = "ok" if job.kind == "retry_ok" else "ecc"
        elif job.kind == "watchdog":
            first.scl = second.scl = "hang"
        elif job.kind == "bp":
            job.bp_en = 1
            job.stage = "bp"
            first.bp = "found"
            first.bp_iters = rng.randint(1, 63)
            first.bp_class = 1
        bench.add(job)
        jobs.append(job)
    await bench.run()

    expected_status = {"ok": ST_OK, "notfound": ST_NOT_FOUND, "zero": ST_NOT_FOUND,
                       "slverr": 0x22, "retry_ok": ST_OK, "retry_ecc": ST_ERR_ECC,
                       "watchdog": ST_ERR_WATCHDOG, "bp": ST_OK}
    seen = set()
    for job in jobs:
        status = job.result["status"]
        assert status == expected_status[job.kind], (
            f"job {job.number} ({job.kind}) ended with status {status:#x}")
        reported = job.shift & 0xF if status in (ST_OK, ST_NOT_FOUND) else 0
        assert job.result["q_shift"] == reported, (
            f"job {job.number} ({job.kind}, s = {job.shift}): Q_SHIFT {job.result['q_shift']:#x}, "
            f"expected {reported:#x}")
        assert (job.kind == "bp") == (job.result["engine"] == ENG_BP)
        seen.add((job.kind, job.shift))
    assert seen == {(kind, shift) for kind in kinds for shift in shifts}
    dut._log.info("statuses %s", statuses(jobs))


@cocotb.test()
async def test_q_shift_abort(dut):
    """Jobs of the adaptive mode aborted in every stage report Q_SHIFT 0, and
    the other ring keeps its shifts."""
    bench = Bench(dut, seed=13, watchdog_cycles=150000)
    await bench.start()
    rng = random.Random(13)
    jobs = add_jobs(bench, rng, 160, bp_share=0.4)
    for job in jobs:
        job.quant = 1
        job.shift = rng.choice([shift for shift in range(Q_SHIFT_MIN, Q_SHIFT_MAX + 1) if shift])

    def abort_now_and_then(bench):
        if bench.cycle % 1500 == 700:
            bench.set_abort(RING_NP, True)
        elif bench.cycle % 1500 == 760:
            bench.set_abort(RING_NP, False)

    await bench.run(abort_now_and_then)
    aborted = [job for job in jobs if job.result["status"] == ST_ABORTED]
    reported = [job for job in jobs if job.result["status"] in (ST_OK, ST_NOT_FOUND)]
    assert len(aborted) >= 10 and all(job.result["q_shift"] == 0 for job in aborted)
    assert len(reported) >= 50 and all(job.result["q_shift"] == job.shift & 0xF for job in reported)
    dut._log.info("statuses %s", statuses(jobs))
