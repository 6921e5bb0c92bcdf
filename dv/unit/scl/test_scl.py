# ---------------------------------------------------------------------------
# test_scl.py : SCL engine against the bit-exact model
# ---------------------------------------------------------------------------
import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from cocotb.types import LogicArray

from scl_env import (LIST_MAX, LIST_SIZES, PBCH_FITS, ST_ABORTED, ST_ERR_ECC, ST_NOT_FOUND, ST_OK,
                     SclBench, check_job, code_fits, coverage, dci_job, dead_at_end, decodes_sent,
                     ends_dead, find_jobs, kill_job, kill_leaves, noise_job, pbch_job,
                     random_dci_job, scrambled_leaves)
from tmg_model import scl_fixed
from unit_harness import Watchdog

# Cycle limits: one job at N = 512 and L = 8 takes about 1,000 cycles after its
# tables and rows are in, so each test gets a generous bound per job.
CYCLES_PER_JOB = 4000
LATENCY_TARGET = 1200


async def run_jobs(dut, bench, jobs):
    """Runs jobs one after the other and returns the number that mismatched."""
    failures = 0
    for job in jobs:
        await bench.run(job)
        if check_job(job, dut._log):
            failures += 1
    dut._log.info("coverage %s", coverage(jobs))
    return failures


async def run_overlapped(dut, bench, jobs):
    """Writes each job's tables while the one before it decodes."""
    failures = 0
    pending = None
    for job in jobs:
        await bench.write_tables(job.tables)
        if pending is not None:
            await pending
            if check_job(jobs[jobs.index(job) - 1], dut._log):
                failures += 1
        await bench.offer(job)
        pending = cocotb.start_soon(bench.result(job))
    await pending
    if check_job(jobs[-1], dut._log):
        failures += 1
    return failures


# ---------------------------------------------------------------------------
# List size 1: DCI and PBCH, noise-free and noisy, N = 32 to 512
# ---------------------------------------------------------------------------
@cocotb.test()
@cocotb.parametrize(kind=["dci", "pbch"], noisy=[False, True])
async def test_list1(dut, kind, noisy):
    rng = np.random.default_rng(11 + 2 * int(noisy) + (kind == "pbch"))
    bench = SclBench(dut, rng)
    await bench.start()
    jobs = []
    for number in range(12 if kind == "dci" else 6):
        snr = None
        if noisy:
            # PBCH repeats its 512 bits in 864, so it needs far more noise
            snr = float(rng.uniform(-14.0, -11.0)) if kind == "pbch" else float(rng.uniform(-3.0, 1.0))
        if kind == "pbch":
            jobs.append(pbch_job(rng, 1, snr_db=snr, name=f"pbch{number}"))
        else:
            jobs.append(random_dci_job(rng, 1, snr_db=snr, name=f"dci{number}"))
    watchdog = Watchdog(dut, CYCLES_PER_JOB * len(jobs))
    failures = await run_jobs(dut, bench, jobs)
    watchdog.stop()
    assert failures == 0, f"{failures} of {len(jobs)} jobs differ from the model"
    if noisy:
        counts = coverage(jobs)
        assert counts["not_found"] and counts["found"] and counts["kill"], counts


@cocotb.test()
async def test_list1_sizes(dut):
    """Every N from 32 to 512, including a root leaf at N = 32."""
    rng = np.random.default_rng(12)
    bench = SclBench(dut, rng)
    await bench.start()
    shapes = [(30, 32), (32, 32), (31, 32), (25, 32), (36, 64), (50, 100), (40, 128),
              (80, 200), (100, 256), (164, 432), (164, 864), (36, 864)]
    shapes = [(k, e) for k, e in shapes if code_fits(k, e)]
    jobs = [dci_job(rng, K=k, E=e, list_size=1, name=f"K{k}E{e}") for k, e in shapes]
    jobs += [dci_job(rng, K=k, E=e, list_size=1, snr_db=-1.0, name=f"K{k}E{e}noisy")
             for k, e in shapes]
    watchdog = Watchdog(dut, CYCLES_PER_JOB * len(jobs))
    failures = await run_jobs(dut, bench, jobs)
    watchdog.stop()
    assert [job.log2n for job in jobs[:5]] == [5, 5, 5, 5, 6]
    assert failures == 0, f"{failures} of {len(jobs)} jobs differ from the model"


# ---------------------------------------------------------------------------
# List sizes 2, 4 and 8
# ---------------------------------------------------------------------------
@cocotb.test()
@cocotb.parametrize(list_size=[2, 4, 8], noisy=[False, True])
async def test_list(dut, list_size, noisy):
    rng = np.random.default_rng(20 + list_size + int(noisy))
    bench = SclBench(dut, rng)
    await bench.start()
    jobs = []
    for number in range(10):
        snr = float(rng.uniform(-4.0, 0.0)) if noisy else None
        if number % 5 == 4 and PBCH_FITS:
            jobs.append(pbch_job(rng, list_size, snr_db=snr, name=f"pbch{number}"))
        else:
            jobs.append(random_dci_job(rng, list_size, snr_db=snr, name=f"dci{number}"))
    watchdog = Watchdog(dut, CYCLES_PER_JOB * len(jobs))
    failures = await run_jobs(dut, bench, jobs)
    watchdog.stop()
    assert failures == 0, f"{failures} of {len(jobs)} jobs differ from the model"
    counts = coverage(jobs)
    assert counts["kill"] and counts["sort"], counts
    if noisy and list_size > 2:
        assert counts["not_found"], counts


@cocotb.test()
async def test_overlap(dut):
    """Tables written during the previous decode, list sizes mixed."""
    rng = np.random.default_rng(30)
    bench = SclBench(dut, rng, store_stall=0.5, result_stall=0.5)
    await bench.start()
    jobs = []
    for number in range(12):
        list_size = int(rng.choice(LIST_SIZES))
        snr = float(rng.uniform(-3.0, 1.0)) if number % 2 else None
        if number % 4 == 3 and PBCH_FITS:
            jobs.append(pbch_job(rng, list_size, snr_db=snr, name=f"pbch{number}"))
        else:
            jobs.append(random_dci_job(rng, list_size, snr_db=snr, name=f"dci{number}"))
    watchdog = Watchdog(dut, CYCLES_PER_JOB * len(jobs))
    failures = await run_overlapped(dut, bench, jobs)
    watchdog.stop()
    assert failures == 0, f"{failures} of {len(jobs)} jobs differ from the model"


@cocotb.test()
async def test_discard_next(dut):
    """Tables of a cancelled job are dropped from the next set: next_free
    returns, and the job whose tables are written after it decodes as the
    model says, whatever the dropped tables held."""
    rng = np.random.default_rng(35)
    bench = SclBench(dut, rng)
    await bench.start()
    jobs = [random_dci_job(rng, int(rng.choice(LIST_SIZES)), snr_db=None, name=f"dci{number}")
            for number in range(6)]
    dropped = [random_dci_job(rng, LIST_MAX, snr_db=None, name=f"dropped{number}")
               for number in range(6)]
    watchdog = Watchdog(dut, CYCLES_PER_JOB * len(jobs) * 2)
    failures = 0
    for job, cancelled in zip(jobs, dropped):
        await bench.write_tables(cancelled.tables)
        await ReadOnly()
        assert dut.next_free.value == 0, "next set free after its tables were written"
        await FallingEdge(dut.clk)
        dut.next_discard_pulse.value = 1
        await FallingEdge(dut.clk)
        dut.next_discard_pulse.value = 0
        await ReadOnly()
        assert dut.next_free.value == 1, "next set still full after the discard"
        await bench.run(job)
        if check_job(job, dut._log):
            failures += 1
    watchdog.stop()
    assert failures == 0, f"{failures} of {len(jobs)} jobs differ from the model"


# ---------------------------------------------------------------------------
# Every path killed at the first CRC bit
# ---------------------------------------------------------------------------
@cocotb.test()
@cocotb.parametrize(list_size=[1, 2, 4, 8])
async def test_kill_first_crc(dut, list_size):
    rng = np.random.default_rng(40 + list_size)
    bench = SclBench(dut, rng)
    await bench.start()
    job = kill_job(list_size)
    assert job.expected.early_stop and not job.expected.found
    watchdog = Watchdog(dut, CYCLES_PER_JOB)
    await bench.run(job)
    watchdog.stop()
    errors = check_job(job, dut._log)
    assert not errors, errors
    assert job.events[-1][0] == "kill" and job.events[-1][1]
    assert all(path[4] == 0 for path in job.events[-1][1]), job.events[-1]


# ---------------------------------------------------------------------------
# Dead marks
# ---------------------------------------------------------------------------
# K = 64 and E = 108 put the 16 RNTI-scrambled parity bits of a DCI in
# several leaves with splits between them.
SPREAD_K = 64
SPREAD_E = 108
# The leaves left after the last alive path dies would take hundreds of
# cycles, and a list without an alive path is reported within a few cycles.
EMPTY_END_CYCLES = 16


async def run_checked(dut, bench, jobs):
    watchdog = Watchdog(dut, CYCLES_PER_JOB * len(jobs))
    failures = await run_jobs(dut, bench, jobs)
    watchdog.stop()
    assert failures == 0, f"{failures} of {len(jobs)} jobs differ from the model"


def sent_word_seen(job):
    """The engine's own result against the word that was sent."""
    payload = sum(int(bit) << i for i, bit in enumerate(job.sent_payload))
    return (job.result["status"] == ST_OK and job.result["found"] == 1
            and job.result["payload"] == payload
            and job.result["rnti_index"] == (job.sent_index or 0))


def dead_seen(job):
    """Dead paths in the engine's list at its last event."""
    return bin(job.events[-1][2]).count("1") if job.events else 0


def mostly_dead(job):
    """Dead paths hold more than half of the list, or one of two slots."""
    dead = dead_at_end(job)
    return dead >= 1 if job.list_size == 2 else 2 * dead > job.list_size


def sent_dci(list_size, name):
    return lambda r: dci_job(r, K=SPREAD_K, E=SPREAD_E, list_size=list_size,
                             snr_db=float(r.uniform(-4.0, 0.0)), rnti_count=4, name=name)


@cocotb.test()
@cocotb.parametrize(list_size=[1, 2, 4, 8])
async def test_dead_fill_end(dut, list_size):
    """Noise candidates whose list fills with dead paths and whose last
    alive path dies at a later check: not found at once."""
    rng = np.random.default_rng(80 + list_size)
    bench = SclBench(dut, rng, store_stall=0.0, result_stall=0.0)
    await bench.start()

    def fills_then_ends(job):
        trace = job.expected.trace
        if not (job.expected.early_stop and trace and trace[-1].kind == "kill"
                and trace[-1].alive_paths == 0 and len(trace[-1].paths) == list_size):
            return False
        return list_size == 1 or any(0 < event.alive_paths < len(event.paths)
                                     for event in trace[:-1])

    jobs = find_jobs(lambda r: noise_job(r, SPREAD_K, SPREAD_E, list_size,
                                         name=f"noise L={list_size}"),
                     fills_then_ends, 3, 800 + 100 * list_size)
    await run_checked(dut, bench, jobs)
    for job in jobs:
        last_leaf = scl_fixed.plan_leaves(job.tables.frozen)[-1]
        assert job.expected.trace[-1].leaf != last_leaf, job.name
        assert job.result["status"] == ST_NOT_FOUND, (job.name, job.result)
        assert dead_seen(job) == list_size, (job.name, job.events[-1])
        delay = job.result_cycle - job.check_cycles[-1]
        dut._log.info("%s: result %d cycles after the check that killed the last alive path",
                      job.name, delay)
        assert delay <= EMPTY_END_CYCLES, (job.name, delay)


@cocotb.test()
@cocotb.parametrize(list_size=[2, 4, 8])
async def test_dead_majority(dut, list_size):
    """Sent DCIs in noise reported from a list in which dead paths hold most
    of the slots at the end, one of them with a dead path of smaller metric
    than the reported one."""
    rng = np.random.default_rng(90 + list_size)
    bench = SclBench(dut, rng)
    await bench.start()

    def reported_among_dead(job):
        return decodes_sent(job) and mostly_dead(job)

    def dead_path_better(job):
        paths = job.expected.trace[-1].paths
        alive = [path.metric for path in paths if not path.dead]
        dead = [path.metric for path in paths if path.dead]
        return reported_among_dead(job) and min(dead) < min(alive)

    make = sent_dci(list_size, f"among dead L={list_size}")
    jobs = find_jobs(make, reported_among_dead, 2, 1000 + 100 * list_size)
    jobs += find_jobs(make, dead_path_better, 1, 1000 + 100 * list_size)
    await run_checked(dut, bench, jobs)
    for job in jobs:
        assert sent_word_seen(job), (job.name, job.result)
        assert dead_seen(job) == dead_at_end(job), (job.name, job.events[-1])


@cocotb.test()
@cocotb.parametrize(list_size=[2, 4, 8])
async def test_dead_push_out(dut, list_size):
    """Sent DCIs in noise whose last alive path is pushed out of the list by
    dead paths with smaller metrics: the job ends at that sort, not found."""
    rng = np.random.default_rng(95 + list_size)
    bench = SclBench(dut, rng, store_stall=0.0, result_stall=0.0)
    await bench.start()

    def pushed_out(job):
        trace = job.expected.trace
        return (job.sent_payload is not None and job.expected.early_stop
                and len(trace) >= 2 and trace[-1].kind == "sort"
                and trace[-1].alive_paths == 0 and trace[-2].alive_paths > 0)

    jobs = find_jobs(sent_dci(list_size, f"pushed out L={list_size}"),
                     pushed_out, 2, 1200 + 100 * list_size)
    await run_checked(dut, bench, jobs)
    for job in jobs:
        assert job.result["status"] == ST_NOT_FOUND, (job.name, job.result)
        assert job.events[-1][0] == "sort" and dead_seen(job) == len(job.events[-1][1]), (
            job.name, job.events[-1])


@cocotb.test()
@cocotb.parametrize(list_size=[2, 4, 8])
async def test_kills_several_leaves(dut, list_size):
    """K = 64, E = 108, four RNTIs: kills at more than one leaf, on noise
    candidates and on sent DCIs in noise."""
    rng = np.random.default_rng(100 + list_size)
    bench = SclBench(dut, rng)
    await bench.start()

    def several(job):
        return len(kill_leaves(job)) >= 2

    noise = find_jobs(lambda r: noise_job(r, SPREAD_K, SPREAD_E, list_size,
                                          name=f"noise L={list_size}"),
                      several, 2, 1400 + 100 * list_size)
    sent = find_jobs(sent_dci(list_size, f"sent L={list_size}"), several, 2,
                     1800 + 100 * list_size)
    jobs = noise + sent
    assert len(scrambled_leaves(jobs[0].tables)) >= 2, scrambled_leaves(jobs[0].tables)
    await run_checked(dut, bench, jobs)


@cocotb.test()
@cocotb.parametrize(list_size=[1, 2, 4, 8])
async def test_pbch_dead(dut, list_size):
    """PBCH in noise: sent words decoded beside dead paths (from L = 2 on)
    and a list whose last alive path dies."""
    rng = np.random.default_rng(110 + list_size)
    bench = SclBench(dut, rng)
    await bench.start()

    def make(r):
        return pbch_job(r, list_size, snr_db=float(r.uniform(-14.0, -9.0)),
                        name=f"pbch L={list_size}")

    def sent_beside_dead(job):
        if list_size == 1:
            return decodes_sent(job)
        return decodes_sent(job) and dead_at_end(job) > 0

    sent = find_jobs(make, sent_beside_dead, 2, 2400 + 100 * list_size)
    ended = find_jobs(make, lambda job: job.expected.early_stop and ends_dead(job), 1,
                      2800 + 100 * list_size)
    jobs = sent + ended
    await run_checked(dut, bench, jobs)
    for job in sent:
        assert sent_word_seen(job), (job.name, job.result)
        assert job.result["rnti_index"] == 0, (job.name, job.result)
    assert jobs[-1].result["status"] == ST_NOT_FOUND, jobs[-1].result


# ---------------------------------------------------------------------------
# Store errors and abort
# ---------------------------------------------------------------------------
@cocotb.test()
async def test_ecc(dut):
    rng = np.random.default_rng(50)
    bench = SclBench(dut, rng)
    await bench.start()
    watchdog = Watchdog(dut, CYCLES_PER_JOB * 8)
    failures = 0
    for number in range(3):
        job = random_dci_job(rng, min(4, LIST_MAX), name=f"ecc{number}")
        rows = 1 << (job.log2n - 4)
        bench.uncorrectable = {(job.slot, int(rng.integers(0, rows)))}
        result = await bench.run(job)
        assert result["status"] == ST_ERR_ECC, result
        assert result["found"] == 0 and result["payload"] == 0 and result["metric"] == 0
        bench.uncorrectable = set()
        # the same job again, now with a corrected row, decodes normally
        bench.corrected = {(job.slot, int(rng.integers(0, rows)))}
        job.events = []
        await bench.run(job)
        bench.corrected = set()
        if check_job(job, dut._log):
            failures += 1
    watchdog.stop()
    assert failures == 0


@cocotb.test()
async def test_abort(dut):
    rng = np.random.default_rng(60)
    bench = SclBench(dut, rng)
    await bench.start()
    watchdog = Watchdog(dut, CYCLES_PER_JOB * 12)
    failures = 0
    for delay in [0, 1, 3, 10, 40, 150, 400, 700, 900]:
        job = random_dci_job(rng, 8, K=164, E=864, name=f"abort{delay}")
        await bench.write_tables(job.tables)
        await bench.offer(job)
        for _ in range(delay):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.abort_pulse.value = 1
        await FallingEdge(dut.clk)
        dut.abort_pulse.value = 0
        result = await bench.result(job)
        # A job that already finished keeps its result
        if result["status"] != ST_ABORTED:
            assert delay >= 400, result
            if check_job(job, dut._log):
                failures += 1
        else:
            assert result["found"] == 0 and result["payload"] == 0 and result["metric"] == 0
        follow = random_dci_job(rng, 2, name=f"after{delay}")
        await bench.run(follow)
        if check_job(follow, dut._log):
            failures += 1
    watchdog.stop()
    assert failures == 0


@cocotb.test()
async def test_recheck_mismatch(dut):
    """A decided payload bit upset after the list ends fails the final
    recheck, which reports not found and pulses the internal error."""
    rng = np.random.default_rng(65)
    bench = SclBench(dut, rng)
    await bench.start()
    watchdog = Watchdog(dut, CYCLES_PER_JOB * 4)
    for list_size in (1, LIST_MAX):
        job = random_dci_job(rng, list_size, name=f"upset L={list_size}")
        assert job.expected.found
        tables = job.tables
        entry = int(np.flatnonzero(~tables.is_crc & (tables.index == 0))[0])
        errors_before = bench.internal_errors
        await bench.write_tables(job.tables)
        await bench.offer(job)
        while True:
            await FallingEdge(dut.clk)
            if str(dut.u_final.state_reg.value) == "010":
                break
        # Bits past K were never written and may be unknown, so the flip is
        # made on the text of the value
        bits = list(str(dut.u_final.bits_reg.value))
        place = len(bits) - 1 - entry
        assert bits[place] in "01", bits[place]
        bits[place] = "1" if bits[place] == "0" else "0"
        dut.u_final.bits_reg.value = LogicArray("".join(bits))
        result = await bench.result(job)
        assert result["status"] == ST_NOT_FOUND and result["found"] == 0, result
        assert result["payload"] == 0 and result["metric"] == 0, result
        assert bench.internal_errors == errors_before + 1
        follow = random_dci_job(rng, list_size, name=f"after upset L={list_size}")
        await bench.run(follow)
        assert not check_job(follow, dut._log)
        assert bench.internal_errors == errors_before + 1
    watchdog.stop()


@cocotb.test()
async def test_reset(dut):
    """Reset in mid-job, ports quiet in reset, and a table write and job in
    the first cycle after it."""
    rng = np.random.default_rng(67)
    bench = SclBench(dut, rng)
    await bench.start()
    watchdog = Watchdog(dut, CYCLES_PER_JOB * 16)
    failures = 0
    for delay in [5, 60, 150, 300, 500, 800, 1100]:
        job = random_dci_job(rng, 8, K=164, E=int(rng.integers(300, 900)), name=f"cut{delay}")
        task = cocotb.start_soon(bench.run(job))
        for _ in range(delay):
            await RisingEdge(dut.clk)
        task.cancel()
        quiet = await bench.reset_now()
        assert quiet, "a port offered or accepted a transfer in reset"
        follow = random_dci_job(rng, int(rng.choice([1, 8])), name=f"after cut{delay}")
        await bench.write_tables(follow.tables, at_once=True)
        await bench.offer(follow)
        await bench.result(follow)
        if check_job(follow, dut._log):
            failures += 1
    watchdog.stop()
    assert failures == 0


# ---------------------------------------------------------------------------
# Latency for N = 512, K = 164, L = 8
# ---------------------------------------------------------------------------
@cocotb.test()
async def test_latency(dut):
    rng = np.random.default_rng(70)
    bench = SclBench(dut, rng, store_stall=0.0, result_stall=0.0)
    await bench.start()
    watchdog = Watchdog(dut, CYCLES_PER_JOB * 6)
    worst = 0
    for number in range(4):
        snr = None if number < 2 else 1.0
        job = dci_job(rng, K=164, E=864, list_size=8, snr_db=snr, name=f"latency{number}")
        assert job.log2n == 9
        await bench.run(job)
        assert not check_job(job, dut._log)
        # The job is offered only once its slot is full, so the count starts
        # after the last LLR was stored.
        cycles = bench.result_cycle - bench.accept_cycle
        dut._log.info("latency %s: %d cycles from the job offer to the result, %d from "
                      "the last store row", job.name, cycles,
                      bench.result_cycle - bench.last_row_cycle)
        worst = max(worst, cycles)
    watchdog.stop()
    dut._log.info("SCL latency N=512 K=164 L=8: %d cycles from the job offer (target %d)",
                  worst, LATENCY_TARGET)
    assert worst <= LATENCY_TARGET
