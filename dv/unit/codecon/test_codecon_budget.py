# ---------------------------------------------------------------------------
# test_codecon_budget.py : request-to-done budget at N = 512
# ---------------------------------------------------------------------------

import cocotb

from codecon_env import JOB_DCI, Bench, Request, check_build

BUDGET_CYCLES = 100


@cocotb.test()
async def test_budget_n512_k164(dut):
    """Tables for N = 512, K = 164 within 100 cycles of the request."""
    bench = Bench(dut, watchdog_cycles=2000)
    await bench.start()
    for e in (432, 864):
        bench.request(Request(JOB_DCI, 9, 164, e), bench.cycle + 1)
    await bench.run_until_idle()
    assert len(bench.builds) == 2
    for build in bench.builds:
        check_build(build)
        dut._log.info("%s: %d cycles from request to done", build.request, build.cycles)
    worst = max(build.cycles for build in bench.builds)
    assert worst <= BUDGET_CYCLES, f"{worst} cycles, budget {BUDGET_CYCLES}"
