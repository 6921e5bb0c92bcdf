# ---------------------------------------------------------------------------
# test_scl_short_reset.py : one-cycle resets of the SCL engine
# ---------------------------------------------------------------------------
import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from scl_env import SclBench, check_job, ends_dead, find_jobs, noise_job, random_dci_job
from unit_harness import Watchdog, to_int

CYCLES_PER_JOB = 4000
STATE_LOAD = 1
NOISE_K = 64
NOISE_E = 108


async def reset_one_cycle(dut, bench):
    """Drives rst_n low for exactly one rising edge, from the current falling
    edge, and returns whether every port was quiet at that edge."""
    dut.rst_n.value = 0
    dut.tbl_valid.value = 0
    dut.job_valid.value = 0
    dut.res_ready.value = 0
    dut.abort_pulse.value = 0
    dut.next_discard_pulse.value = 0
    bench.current = None
    await RisingEdge(dut.clk)
    await ReadOnly()
    quiet = all(signal.value == 0 for signal in (dut.job_ready, dut.next_free, dut.res_valid,
                                                 dut.ld_req_valid, dut.busy))
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    return quiet


@cocotb.test()
async def test_reset_at_load_end(dut):
    """A one-cycle reset in the cycle that completes a job's channel load,
    then two jobs, each decoded as the model says."""
    rng = np.random.default_rng(68)
    bench = SclBench(dut, rng)
    await bench.start()
    watchdog = Watchdog(dut, CYCLES_PER_JOB * 8)
    failures = 0
    for number in range(2):
        job = random_dci_job(rng, 8, K=164, E=864, name=f"cut at load end {number}")
        task = cocotb.start_soon(bench.run(job))

        # The engine's own state is read, because the end of the load is not
        # seen at the ports in the cycle in which it happens.
        while True:
            await FallingEdge(dut.clk)
            if int(dut.state_reg.value) == STATE_LOAD and dut.load_done.value == 1:
                break
        task.cancel()
        assert await reset_one_cycle(dut, bench), "a port offered or accepted a transfer in reset"

        for follow_number in range(2):
            follow = random_dci_job(rng, 8, name=f"after cut {number}.{follow_number}")
            await bench.write_tables(follow.tables, at_once=True)
            await bench.offer(follow)
            await bench.result(follow)
            if check_job(follow, dut._log):
                failures += 1
    watchdog.stop()
    assert failures == 0, f"{failures} of 4 jobs after a reset differ from the model"


@cocotb.test()
async def test_reset_after_paths_died(dut):
    """Noise candidates that end with every path dead, each followed by a
    one-cycle reset of the idle engine and a job decoded as the model says."""
    rng = np.random.default_rng(69)
    bench = SclBench(dut, rng)
    await bench.start()
    watchdog = Watchdog(dut, CYCLES_PER_JOB * 8)
    jobs = find_jobs(lambda r: noise_job(r, NOISE_K, NOISE_E, 8, name="noise L=8"),
                     lambda job: job.expected.early_stop and ends_dead(job), 3, 900)
    failures = 0
    for job in jobs:
        await bench.run(job)
        if check_job(job, dut._log):
            failures += 1

        # The dead marks stay in the list until the next start
        await FallingEdge(dut.clk)
        assert to_int(dut.u_list.slot_dead) != 0, f"{job.name}: no dead mark before the reset"
        assert await reset_one_cycle(dut, bench), "a port offered or accepted a transfer in reset"

        follow = random_dci_job(rng, 8, name=f"after {job.name}")
        await bench.run(follow)
        if check_job(follow, dut._log):
            failures += 1
    watchdog.stop()
    assert failures == 0, f"{failures} of {2 * len(jobs)} jobs differ from the model"
