# ---------------------------------------------------------------------------
# test_bsched_bp.py : scheduler with the BP pass and the SCL watchdog
# ---------------------------------------------------------------------------

import random

import cocotb
from cocotb.triggers import ClockCycles

from bsched_env import (BPC_NOT_RUN, BPC_RESOLVED, BPC_WATCHDOG, ENG_BP, ENG_NONE, RING_HP,
                        RING_NP, SCL_CODES, ST_ABORTED, ST_ERR_ECC, ST_ERR_WATCHDOG, ST_NOT_FOUND,
                        ST_OK, Bench, add_jobs, make_job, statuses)


def bp_jobs(bench, rng, count, first=0, np_every=3, bp_weights=None, weights=None):
    jobs = []
    for number in range(first, first + count):
        ring = RING_NP if number % np_every == 0 else RING_HP
        job = make_job(rng, number, ring, weights or {"ok": 70, "notfound": 30}, bp_share=1.0,
                       bp_weights=bp_weights)
        bench.add(job)
        jobs.append(job)
    return jobs


@cocotb.test()
async def test_bp_found(dut):
    """BP resolves every job: ENGINE BP, class resolved, metric 0, SCL never used."""
    bench = Bench(dut, seed=11, watchdog_cycles=60000)
    await bench.start()
    rng = random.Random(11)
    jobs = bp_jobs(bench, rng, 100, bp_weights={"found": 1})
    await bench.run()
    assert len(bench.completed) == 100
    bench.check_dispatch_order()
    for job in jobs:
        result = job.result
        assert result["status"] == ST_OK and result["found"] == 1 and result["engine"] == ENG_BP
        assert result["bp_class"] == BPC_RESOLVED and result["metric"] == 0
        assert result["bp_iters"] == job.passes[0].bp_iters and result["payload"] == job.passes[0].payload
        assert job.bp_starts == 1 and job.scl_starts == 0
    assert all(target == "bp" for *_, target in bench.commits)


@cocotb.test()
async def test_bp_miss_to_scl(dut):
    """Every BP class of a miss goes on to SCL in the same slot and is reported with it."""
    bench = Bench(dut, seed=12, watchdog_cycles=80000)
    await bench.start()
    rng = random.Random(12)
    jobs = bp_jobs(bench, rng, 120, bp_weights={"miss": 1})
    await bench.run()
    assert len(bench.completed) == 120
    classes = set()
    for job in jobs:
        result = job.result
        assert result["engine"] in SCL_CODES and result["status"] in (ST_OK, ST_NOT_FOUND)
        assert result["bp_class"] == job.passes[0].bp_class
        assert result["bp_iters"] == job.passes[0].bp_iters
        assert len(job.dispatches) == 1 and job.bp_starts == 1 and job.scl_starts == 1
        classes.add(result["bp_class"])
    assert classes == {BPC_NOT_RUN, 2, 3, 4, BPC_WATCHDOG}, f"classes seen {classes}"
    assert bench.misses == 120


@cocotb.test()
async def test_bp_ecc_retry(dut):
    """A BP store error is retried from memory and goes back to BP; a second one
    ends the job with ERR_ECC, and so does a later SCL store error."""
    bench = Bench(dut, seed=13, watchdog_cycles=80000)
    await bench.start()
    rng = random.Random(13)
    jobs = bp_jobs(bench, rng, 80, weights={"ok": 1})
    for job in jobs:
        kind = job.number % 4
        job.passes[0].bp = "ecc"
        job.passes[1].bp = ("found", "ecc", "miss", "miss")[kind]
        job.passes[1].scl = ("ok", "ok", "ok", "ecc")[kind]
    await bench.run()
    assert bench.retries == 80
    for job in jobs:
        kind = job.number % 4
        result = job.result
        assert result["retried"] == 1 and len(job.dispatches) == 2 and job.bp_starts == 2
        expected = ((ST_OK, "bp"), (ST_ERR_ECC, "bp"), (ST_OK, "scl"), (ST_ERR_ECC, "scl"))[kind]
        engine = "bp" if result["engine"] == ENG_BP else "scl" if result["engine"] in SCL_CODES else "none"
        assert (result["status"], engine) == expected, f"job {job.number}: {result}"
        if kind == 1:
            assert result["bp_class"] == BPC_NOT_RUN and result["bp_iters"] == 0


@cocotb.test()
async def test_scl_watchdog_retry(dut):
    """An SCL expiry is retried once from memory, and the retry decodes."""
    bench = Bench(dut, seed=14, watchdog_cycles=80000, wdog_scl=150)
    await bench.start()
    rng = random.Random(14)
    jobs = add_jobs(bench, rng, 60, weights={"ok": 1}, bp_share=0.5, bp_weights={"miss": 1})
    for job in jobs:
        job.passes[0].scl = "hang"
        job.passes[1].scl_cycles = rng.choice([5, 60, 140])
    await bench.run()
    assert bench.expiries == 60 and bench.retries == 60
    for job in jobs:
        assert job.result["status"] == ST_OK and job.result["retried"] == 1
        assert job.result["engine"] in SCL_CODES and job.scl_starts == 2 and len(job.dispatches) == 2
        assert job.bp_starts == job.bp_en, "a retry after an SCL expiry went back to BP"


@cocotb.test()
async def test_scl_double_expiry(dut):
    """A second expiry ends the job with ERR_WATCHDOG; a result one cycle inside
    the limit is kept and one cycle past it expires."""
    bench = Bench(dut, seed=15, watchdog_cycles=80000, wdog_scl=100)
    await bench.start()
    rng = random.Random(15)
    jobs = add_jobs(bench, rng, 60, weights={"ok": 1}, bp_share=0.5, bp_weights={"miss": 1})
    for job in jobs:
        kind = job.number % 3
        job.passes[0].scl = "hang"
        job.passes[1].scl = "hang"
        if kind:
            # the result is valid wdog + 1 cycles after the start at the earliest
            job.passes[0].scl = "ok"
            job.passes[0].scl_cycles = 101 if kind == 1 else 102
    await bench.run()
    for job in jobs:
        kind = job.number % 3
        result = job.result
        if kind == 1:
            assert result["status"] == ST_OK and result["retried"] == 0, f"job {job.number}: {result}"
        else:
            assert result["status"] == ST_ERR_WATCHDOG and result["retried"] == 1, (
                f"job {job.number}: {result}")
            assert result["engine"] in SCL_CODES and result["found"] == 0
    assert bench.expiries == 20 * 2 + 20 * 2


@cocotb.test()
async def test_watchdog_limit_zero(dut):
    """A limit of 0 expires every SCL job at once."""
    bench = Bench(dut, seed=16, watchdog_cycles=40000, wdog_scl=0)
    await bench.start()
    rng = random.Random(16)
    jobs = add_jobs(bench, rng, 30, weights={"ok": 1})
    await bench.run()
    assert statuses(jobs) == {ST_ERR_WATCHDOG: 30}
    assert bench.expiries == 60


@cocotb.test()
async def test_ecc_then_expiry(dut):
    """One retry per job, whatever caused it: a store error then an expiry ends
    with ERR_WATCHDOG, an expiry then a store error with ERR_ECC."""
    bench = Bench(dut, seed=17, watchdog_cycles=80000, wdog_scl=120)
    await bench.start()
    rng = random.Random(17)
    jobs = bp_jobs(bench, rng, 60, weights={"ok": 1}, bp_weights={"miss": 1})
    for job in jobs:
        kind = job.number % 3
        if kind == 0:
            job.passes[0].bp = "ecc"
            job.passes[1].scl = "hang"
        elif kind == 1:
            job.passes[0].scl = "ecc"
            job.passes[1].scl = "hang"
        else:
            job.passes[0].scl = "hang"
            job.passes[1].scl = "ecc"
        # every result that is not a hang comes well inside the limit
        for step in job.passes:
            step.scl_cycles = 20
    await bench.run()
    for job in jobs:
        kind = job.number % 3
        result = job.result
        assert result["retried"] == 1 and len(job.dispatches) == 2
        assert result["status"] == (ST_ERR_WATCHDOG, ST_ERR_WATCHDOG, ST_ERR_ECC)[kind], (
            f"job {job.number}: {result}")
        assert result["engine"] in SCL_CODES
        assert result["bp_class"] == job.passes[1 if kind == 0 else 0].bp_class


@cocotb.test()
async def test_bp_scl_concurrency(dut):
    """BP and SCL hold different jobs at once."""
    bench = Bench(dut, seed=18, watchdog_cycles=120000, rr_depth=2, rr_ready_rate=1.0,
                  cc_latencies=(4, 10), res_ready_rate=1.0)
    await bench.start()
    rng = random.Random(18)
    jobs = bp_jobs(bench, rng, 120, bp_weights={"miss": 70, "found": 30})
    for job in jobs:
        for step in job.passes:
            step.rr_cycles = 10
            step.bp_cycles = 80
            step.scl_cycles = 80
    await bench.run()
    assert len(bench.completed) == 120
    assert bench.both_busy > 2000, f"both engines busy for {bench.both_busy} cycles"
    dut._log.info("both engines busy for %d cycles", bench.both_busy)


@cocotb.test()
async def test_priority_bound_bp(dut):
    """A flood of high-priority jobs passes a waiting normal job at most 8 times
    at the BP commit, and at the SCL commit after BP misses."""
    bench = Bench(dut, seed=19, watchdog_cycles=200000, rr_ready_rate=1.0, rr_depth=2,
                  cc_ready_rate=1.0, job_rate=1.0, res_ready_rate=1.0, cc_latencies=(2,))
    await bench.start()
    rng = random.Random(19)
    jobs = []
    for number in range(240):
        ring = RING_NP if number % 10 == 3 else RING_HP
        job = make_job(rng, number, ring, {"ok": 100}, bp_share=1.0,
                       bp_weights={"miss": 1} if number >= 120 else {"found": 1})
        # BP misses feed SCL faster than it decodes, so its queue stays full
        for step in job.passes:
            step.rr_cycles = 2
            step.bp_cycles = 30 if number < 120 else 3
            step.scl_cycles = 60
        bench.add(job)
        jobs.append(job)
    await bench.run()
    assert len(bench.completed) == 240
    bench.check_dispatch_order()
    assert bench.most_passes["bp"] == 8, f"most passes {bench.most_passes}"
    assert bench.most_passes["scl"] == 8, f"most passes {bench.most_passes}"
    dut._log.info("most passes %s", bench.most_passes)


@cocotb.test()
async def test_abort_bp(dut):
    """Abort with one job in BP and others waiting for SCL after a BP miss."""
    bench = Bench(dut, seed=20, watchdog_cycles=120000, res_ready_rate=1.0)
    await bench.start()
    rng = random.Random(20)
    in_bp = []
    after_miss = []
    for trial in range(8):
        first = 100 * trial
        ring = RING_HP if trial % 2 == 0 else RING_NP
        count = 6 if ring == RING_HP else 4
        jobs = [make_job(rng, first + index, ring, {"ok": 1}, bp_share=1.0,
                         bp_weights={"miss": 1}) for index in range(count)]
        for job in jobs:
            for step in job.passes:
                step.rr_cycles = 5
                step.bp_cycles = 60
                step.scl_cycles = 1500
            bench.add(job)

        # a job in BP while another waits for SCL after its miss, queued or
        # committed to an SCL engine that runs another job
        def waits_for_scl(job):
            if job.stage != "scl" or job.scl_starts or job.natural is not None:
                return False
            holders = [engine for engine in bench.scl_engines if engine.committed_job is job]
            return job.in_queue or (holders and holders[0].job is not None)

        def ready():
            return bench.bp.job in jobs and any(waits_for_scl(job) for job in jobs)
        while not ready():
            await bench.step()
        for _ in range(rng.randint(0, 5)):
            await bench.step()
        bench.set_abort(ring, True)
        while any(job.ring == ring for job in bench.outstanding.values()):
            await bench.step()
        bench.set_abort(ring, False)
        await bench.run()
        for job in jobs:
            result = job.result
            if result["status"] != ST_ABORTED:
                continue
            if result["engine"] == ENG_BP:
                in_bp.append(job)
                assert result["bp_class"] == BPC_NOT_RUN and result["bp_iters"] == 0
            elif result["engine"] == ENG_NONE and job.bp_class != BPC_NOT_RUN:
                after_miss.append(job)
                assert result["bp_class"] == job.passes[0].bp_class
    assert len(in_bp) >= 6 and len(after_miss) >= 6, f"{len(in_bp)} in BP, {len(after_miss)} after a miss"
    assert bench.abort_pulses["bp"] >= 6
    dut._log.info("%d aborted in BP, %d after a miss, %d BP abort pulses", len(in_bp),
                  len(after_miss), bench.abort_pulses["bp"])


@cocotb.test()
async def test_abort_with_bp_result_waiting(dut):
    """Abort while BP holds a resolved result that the full output cannot take."""
    bench = Bench(dut, seed=23, watchdog_cycles=60000)
    await bench.start()
    rng = random.Random(23)
    for trial in range(6):
        first = 100 * trial
        jobs = [make_job(rng, first + index, RING_HP, {"ok": 1}, bp_share=1.0,
                         bp_weights={"found": 1}) for index in range(6)]
        for job in jobs:
            bench.add(job)
        bench.res_ready_rate = 0.0
        # a result still offered after a step found the output full
        while bench.bp.result is None:
            await bench.step()
        waiting = bench.bp.job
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
        result = waiting.result
        assert result["status"] == ST_ABORTED and result["found"] == 0 and result["payload"] == 0
        assert result["engine"] == ENG_BP and result["bp_class"] == BPC_NOT_RUN


@cocotb.test()
async def test_bp_list_fields(dut):
    """BP list mode: BP_LIST and E go out with every BP job, a first dispatch
    starts at attempt 0, a store error at attempt a resumes at a, and
    BP_EXTRA follows the finished BP pass through an SCL retry, and is 0 for
    jobs without BP and after a second store error."""
    bench = Bench(dut, seed=19, watchdog_cycles=120000)
    await bench.start()
    rng = random.Random(19)
    cases = []
    for number in range(160):
        case = number % 5
        job = make_job(rng, number, RING_HP if number % 3 else RING_NP, {"ok": 1},
                       bp_share=0.0 if case == 4 else 1.0, bp_weights={"found": 1})
        job.bp_list = 3 if case != 0 else rng.randint(1, 3)
        first, second = job.passes
        if case == 0:
            # store error at attempt a, then resolved on the retry
            first.bp, first.bp_extra = "ecc", rng.randint(1, job.bp_list)
            second.bp, second.bp_extra = "found", job.bp_list
        elif case == 1:
            # miss after extra attempts, then an SCL store error and a retry
            first.bp, first.bp_extra, first.bp_class = "miss", rng.randint(1, 3), BPC_WATCHDOG
            first.scl = "ecc"
            second.scl = "ok"
        elif case == 2:
            # two store errors in BP
            first.bp, first.bp_extra = "ecc", rng.randint(0, 3)
            second.bp, second.bp_extra = "ecc", rng.randint(0, 3)
        elif case == 3:
            first.bp, first.bp_extra = "found", rng.randint(0, 3)
        bench.add(job)
        cases.append((case, job))
    await bench.run()
    assert len(bench.completed) == 160
    for case, job in cases:
        result, first = job.result, job.passes[0]
        if case == 0:
            assert result["status"] == ST_OK and result["engine"] == ENG_BP and job.bp_starts == 2
            assert job.bp_resume == first.bp_extra and result["bp_extra"] == job.bp_list
        elif case == 1:
            assert result["status"] == ST_OK and result["engine"] in SCL_CODES
            assert result["retried"] == 1 and result["bp_extra"] == first.bp_extra
            assert job.bp_starts == 1 and job.scl_starts == 2
        elif case == 2:
            assert result["status"] == ST_ERR_ECC and result["bp_extra"] == 0
        elif case == 3:
            assert result["bp_extra"] == first.bp_extra
        else:
            assert result["bp_extra"] == 0 and job.bp_starts == 0


# ---------------------------------------------------------------------------
# SCL limit written during a job
# ---------------------------------------------------------------------------
LIMIT_HIGH = 400
LIMIT_LARGEST = (1 << 20) - 1


class LimitWrites:
    """WDOG_SCL as the test drives it, by the first cycle of each value."""

    def __init__(self, bench):
        self.bench = bench
        self.writes = [(0, bench.wdog_scl)]

    def write(self, value):
        # seen by the scheduler from the next cycle on
        self.bench.wdog_scl = value
        self.writes.append((self.bench.cycle + 1, value))

    def at(self, cycle):
        value = self.writes[0][1]
        for first, written in self.writes:
            if first <= cycle:
                value = written
        return value

    def expected_pulse(self, accepted, last):
        """Pulse cycle of a job taken in cycle `accepted`: one cycle after the
        first compare of its count with the limit of the same cycle that finds
        the count at or above it."""
        for cycle in range(accepted + 1, last + 1):
            if cycle - accepted - 1 >= self.at(cycle):
                return cycle + 1
        return None


def pulses_of(bench, job):
    return [(cycle, name) for cycle, name, expired in bench.expiry_log if expired is job]


async def scl_pass_start(bench, job, pass_index, limit_cycles):
    """Steps until an SCL engine takes the given pass of the job."""
    start = bench.cycle
    while True:
        engines = [engine for engine in bench.scl_engines
                   if engine.job is job and job.pass_index == pass_index]
        if engines:
            return engines[0]
        assert bench.cycle - start < limit_cycles, f"job {job.number} pass {pass_index} not started"
        await bench.step()


async def limit_pass(bench, limits, job, pass_index, plan, after):
    """Runs one hanging SCL pass under a limit plan: the base limit from
    before the start, a write of `value` seen in the first cycle whose count
    is `count`, and for a dip the base again one cycle later. After the
    pulse the limit goes to `after` for the next pass."""
    name, base, count, value = plan
    limits.write(base)
    engine = await scl_pass_start(bench, job, pass_index, 2000)
    accepted = engine.accepted_at
    while bench.cycle - accepted < count:
        await bench.step()
    limits.write(value)
    await bench.step()
    if name == "dip":
        limits.write(base)
    last = accepted + max(base, value) + 4
    while not pulses_of(bench, job)[pass_index:] and bench.cycle <= last:
        await bench.step()
    seen = pulses_of(bench, job)
    assert len(seen) == pass_index + 1, (
        f"{name}: job {job.number} pass {pass_index} pulses {seen}, none by cycle {last}")
    pulse, engine_name = seen[pass_index]
    expected = limits.expected_pulse(accepted, pulse)
    assert engine_name == engine.name and pulse == expected, (
        f"{name}: job {job.number} pass {pass_index} on {engine_name}, taken in cycle {accepted}, "
        f"limit {base} then {value} from count {count}: pulse in cycle {pulse}, expected {expected}")
    limits.write(after)


@cocotb.test()
async def test_scl_limit_written(dut):
    """WDOG_SCL written while an SCL job runs is compared as it stands: lowered
    below the count (to 0, 1, a quarter, a third, the count less one) or to
    the count, the job expires at once; lowered to a count not yet reached,
    or raised, it expires when the count gets there; a one-cycle dip below
    the count expires it, and a write in the cycle of the pulse changes
    nothing. Each job expires twice and ends with ERR_WATCHDOG."""
    bench = Bench(dut, seed=24, watchdog_cycles=60000, wdog_scl=LIMIT_HIGH, res_ready_rate=1.0,
                  cc_latencies=(2, 8, 30))
    await bench.start()
    rng = random.Random(24)
    limits = LimitWrites(bench)
    plans = []
    for _ in range(2):
        count = rng.randint(24, 90)
        plans += [
            ("zero", LIMIT_HIGH, count, 0),
            ("one", LIMIT_HIGH, count, 1),
            ("quarter", LIMIT_HIGH, count, count // 4),
            ("third", LIMIT_HIGH, count, count // 3),
            ("count_less_one", LIMIT_HIGH, count, count - 1),
            ("count", LIMIT_HIGH, count, count),
            ("count_plus_one", LIMIT_HIGH, count, count + 1),
            ("ahead", LIMIT_HIGH, count, count + rng.randint(20, 80)),
            ("raised", 100, count, 100 + rng.randint(1, 150)),
            ("dip", LIMIT_HIGH, count, count // 2),
            ("pulse_lowered", 60, 61, 1),
            ("pulse_raised", 60, 61, 200),
        ]
    rng.shuffle(plans)
    expected_expiries = bench.expiries
    for number in range(len(plans) // 2):
        job = make_job(rng, number, RING_HP if number % 3 else RING_NP, {"ok": 1})
        for step in job.passes:
            step.scl = "hang"
            step.rr_cycles = 10
        first, second = plans[2 * number], plans[2 * number + 1]
        limits.write(first[1])
        bench.add(job)
        await limit_pass(bench, limits, job, 0, first, second[1])
        await limit_pass(bench, limits, job, 1, second, LIMIT_HIGH)
        await bench.run()
        expected_expiries += 2
        result = job.result
        assert result["status"] == ST_ERR_WATCHDOG and result["retried"] == 1, (
            f"job {job.number}: {result}")
        assert result["engine"] in SCL_CODES and job.scl_starts == 2
    assert bench.expiries == expected_expiries


@cocotb.test()
async def test_scl_limit_written_both_busy(dut):
    """WDOG_SCL lowered between the counts of the jobs that both SCL engines
    run expires the older job at once and the younger one when its count
    reaches the new limit."""
    bench = Bench(dut, seed=25, watchdog_cycles=80000, wdog_scl=LIMIT_HIGH, res_ready_rate=1.0,
                  cc_latencies=(2, 8), rr_ready_rate=1.0, rr_depth=2, next_free_rate=1.0)
    await bench.start()
    rng = random.Random(25)
    limits = LimitWrites(bench)
    split = 0
    for trial in range(8):
        limits.write(LIMIT_HIGH)
        pair = [make_job(rng, 2 * trial + index, RING_HP, {"ok": 1}) for index in range(2)]
        for job in pair:
            job.passes[0].scl = "hang"
            job.passes[0].rr_cycles = rng.choice([2, 10, 30])
            bench.add(job)

        # both jobs running, one in each engine
        starts = {}
        while len(starts) < 2:
            assert not any(pulses_of(bench, job) for job in pair), f"trial {trial}: expired early"
            await bench.step()
            for engine in bench.scl_engines:
                if engine.job in pair:
                    starts[engine.job.number] = (engine.name, engine.accepted_at)
        older, younger = sorted(accepted for _, accepted in starts.values())
        wait = rng.randint(5, 40)
        while bench.cycle - younger < wait:
            await bench.step()
        count_older, count_younger = bench.cycle - older, bench.cycle - younger
        if count_older - count_younger >= 2:
            value = rng.randint(count_younger + 1, count_older - 1)
            split += 1
        else:
            value = max(count_younger - 1, 0)
        limits.write(value)
        while not all(pulses_of(bench, job) for job in pair):
            assert bench.cycle <= older + LIMIT_HIGH + 4, f"trial {trial}: a pulse is missing"
            await bench.step()
        limits.write(LIMIT_HIGH)
        for job in pair:
            name, accepted = starts[job.number]
            (pulse, pulse_engine), = pulses_of(bench, job)
            expected = limits.expected_pulse(accepted, pulse)
            assert pulse_engine == name and pulse == expected, (
                f"trial {trial}: job {job.number} on {name} taken in cycle {accepted}, limit "
                f"{value} from cycle {limits.writes[-2][0]}: pulse on {pulse_engine} in cycle "
                f"{pulse}, expected {expected}")
        await bench.run()
        for job in pair:
            assert job.result["status"] == ST_OK and job.result["retried"] == 1, (
                f"job {job.number}: {job.result}")
    assert split >= 4, f"the limit fell between the two counts in {split} trials"


@cocotb.test()
async def test_scl_limit_largest(dut):
    """The largest WDOG_SCL expires a hanging SCL job in the cycle after the
    engine's count reaches it, at the top of the count's range."""
    bench = Bench(dut, seed=26, watchdog_cycles=LIMIT_LARGEST + 20000, wdog_scl=LIMIT_LARGEST,
                  res_ready_rate=1.0, cc_latencies=(2, 8))
    await bench.start()
    rng = random.Random(26)
    limits = LimitWrites(bench)
    job = make_job(rng, 0, RING_HP, {"ok": 1})
    job.passes[0].scl = "hang"
    job.passes[0].rr_cycles = 10
    job.passes[1].scl_cycles = 40
    bench.add(job)
    engine = await scl_pass_start(bench, job, 0, 2000)
    accepted = engine.accepted_at

    # Nothing else moves while the job hangs, so the bench skips most of the
    # count with its inputs held. ClockCycles ends on a rising edge, so the
    # bench's count moves by one less before its next step.
    skip = LIMIT_LARGEST - 40
    await ClockCycles(dut.clk, skip)
    bench.cycle += skip - 1
    await bench.step()
    assert not pulses_of(bench, job) and engine.job is job
    while not pulses_of(bench, job) and bench.cycle <= accepted + LIMIT_LARGEST + 4:
        await bench.step()
    (pulse, name), = pulses_of(bench, job)
    assert name == engine.name and pulse == limits.expected_pulse(accepted, pulse), (
        f"{name} taken in cycle {accepted}: pulse in cycle {pulse}")
    assert pulse == accepted + LIMIT_LARGEST + 2
    await bench.run()
    assert job.result["status"] == ST_OK and job.result["retried"] == 1
