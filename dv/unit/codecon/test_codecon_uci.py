# ---------------------------------------------------------------------------
# test_codecon_uci.py : UCI frozen rows and PC positions
# ---------------------------------------------------------------------------

import random

import cocotb

from codecon_env import (DECODE_TARGETS, JOB_DCI, Bench, Request, check_build, uci_request)
from tmg_model import uci as uci_model

UCI_BUILD_LIMIT = 1000


def valid_request(A, E, log2n):
    job = uci_model.plan(A, E, log2n)
    return uci_request(A, E, log2n) if job.valid else None


def small_payload_requests():
    """A = 12 to 19 at every N, around the mode and n_PC_wm boundaries."""
    requests = []
    for A in range(12, 20):
        K_r = A + 6
        for log2n in range(5, 11):
            N = 1 << log2n
            edge = -(-16 * K_r // 7)
            for E in sorted({K_r + 3, edge - 1, edge, edge + 1, N - 1, N, N + 1, 3 * N // 4,
                             K_r + 189, K_r + 190, 2 * N + A, 8192}):
                request = valid_request(A, E, log2n)
                if request is not None:
                    requests.append(request)
    return requests


def large_payload_requests(rng):
    """A = 20 to 1,706 with one and two code blocks and every N that fits."""
    requests = []
    for A in sorted(set([20, 21, 25, 53, 100, 164, 200, 359, 360, 361, 500, 719, 720, 1000,
                         1012, 1013, 1014, 1500, 1705, 1706] + rng.sample(range(20, 1707), 20))):
        for log2n in range(5, 11):
            N = 1 << log2n
            for E in (A + 11, N - 3, N, N + 7, 7 * N // 16 + A, 1088, 2 * N + 1,
                      rng.randint(A + 11, 8192), 8192):
                request = valid_request(A, E, log2n)
                if request is not None:
                    requests.append(request)
    return requests


async def run(dut, requests, seed=1, gaps=None, decode=None):
    bench = Bench(dut, watchdog_cycles=len(requests) * UCI_BUILD_LIMIT + 2000)
    await bench.start()
    rng = random.Random(seed)
    cycle = 1
    for request in requests:
        bench.request(request, cycle)
        if gaps:
            cycle += rng.choice(gaps)
    for at_cycle, request in decode or []:
        bench.request(request, at_cycle)
    await bench.run_until_idle()
    total = len(requests) + len(decode or [])
    assert len(bench.builds) == total, f"{len(bench.builds)} of {total} builds"
    for build in bench.builds:
        check_build(build)
        assert build.cycles < UCI_BUILD_LIMIT, f"{build.request}: {build.cycles} cycles"
    return bench


@cocotb.test()
async def test_uci_small_payloads(dut):
    """A = 12 to 19: PC positions, n_PC_wm and the puncturing edge at every N."""
    requests = small_payload_requests()
    modes = {request.job.mode for request in requests}
    assert modes == {uci_model.REPETITION, uci_model.PUNCTURING, uci_model.SHORTENING}
    assert {request.job.n_pc_wm for request in requests} == {0, 1}
    await run(dut, requests)
    dut._log.info("%d small UCI builds match the model", len(requests))


@cocotb.test()
async def test_uci_mode_edge_with_pc_bits(dut):
    """16 K_r <= 7 E_r < 16 (K_r + n_PC): the mode follows K_r."""
    requests = []
    for A in range(12, 20):
        K_r = A + 6
        for E in range(-(-16 * K_r // 7), -(-16 * (K_r + 3) // 7)):
            for log2n in (6, 7):
                request = valid_request(A, E, log2n)
                if request is not None and E < request.n:
                    assert request.job.mode == uci_model.PUNCTURING
                    requests.append(request)
    assert requests
    await run(dut, requests)


@cocotb.test()
async def test_uci_large_payloads(dut):
    """A = 20 to 1,706, one and two code blocks, N = 32 to 1,024."""
    rng = random.Random(5)
    requests = large_payload_requests(rng)
    assert {request.job.C for request in requests} == {1, 2}
    assert {request.log2n for request in requests} == set(range(5, 11))
    await run(dut, requests)
    dut._log.info("%d large UCI builds match the model", len(requests))


@cocotb.test()
async def test_uci_cycles_n1024(dut):
    """Request-to-done cycles of N = 1,024 UCI builds, reported."""
    requests = [uci_request(1706, 8192, 10), uci_request(1013, 3001, 10),
                uci_request(12, 8192, 10), uci_request(500, 1024, 10), uci_request(19, 400, 10)]
    bench = await run(dut, requests)
    for build in bench.builds:
        dut._log.info("%s: %d cycles from request to done", build.request, build.cycles)


@cocotb.test()
async def test_uci_beside_scheduler(dut):
    """Both requesters at once: every build is right, and whenever both wait
    the decode build goes first."""
    rng = random.Random(9)
    uci_requests = []
    while len(uci_requests) < 60:
        A = rng.choice([rng.randint(12, 19), rng.randint(20, 1706)])
        request = valid_request(A, rng.randint(A, 8192), rng.randint(5, 10))
        if request is not None:
            uci_requests.append(request)
    decode = []
    cycle = 1
    for _ in range(60):
        k = rng.randint(36, 164)
        log2n = rng.randint(max(6, k.bit_length()), 9)
        e = rng.choice([rng.randint(k, 1 << log2n), rng.randint(1 << log2n, 8192)])
        decode.append((cycle, Request(JOB_DCI, log2n, k, e, target=rng.choice(DECODE_TARGETS))))
        cycle += rng.choice([0, 0, 1, 30, 90])
    bench = await run(dut, uci_requests, seed=4, gaps=[0, 0, 1, 40, 120], decode=decode)
    contested = [source for source, both in bench.grants if both]
    assert contested and set(contested) == {"sched"}, (
        f"grants with both requesters waiting: {contested}")
    dut._log.info("%d grants, %d with both requesters waiting", len(bench.grants), len(contested))
    assert len(contested) >= 10


@cocotb.test()
async def test_decode_before_uci(dut):
    """A UCI request waits while decode requests keep arriving, and a decode
    request waits for the build in progress only, UCI builds of N = 1,024
    included. The UCI build runs once no decode request is left."""
    rng = random.Random(17)
    bench = Bench(dut, watchdog_cycles=40000)
    await bench.start()
    uci = [uci_request(1706, 8192, 10), uci_request(19, 400, 10), uci_request(500, 1024, 10)]
    for trial, first in enumerate(uci):
        start = bench.cycle + 1
        # a UCI build in progress when the decode requests arrive
        bench.request(first, start)
        while bench.open_build is None:
            await bench.step()
        second = uci[(trial + 1) % len(uci)]
        bench.request(second, bench.cycle + 1)
        cycle = bench.cycle + rng.randint(1, 8)
        decode_count = 12
        for index in range(decode_count):
            k = rng.randint(36, 164)
            log2n = rng.randint(max(6, k.bit_length()), 9)
            target = DECODE_TARGETS[index % len(DECODE_TARGETS)]
            bench.request(Request(JOB_DCI, log2n, k, rng.randint(k, 1024), target=target), cycle)
            cycle += rng.choice([0, 1, 5])
        await bench.run_until_idle()
        builds = [build for build in bench.builds if build.accepted >= start]
        order = ["uci" if build.is_uci else "decode" for build in builds]
        assert order == ["uci"] + ["decode"] * decode_count + ["uci"], (
            f"trial {trial}: build order {order}")
        for build in builds:
            check_build(build)
    longest_uci = max(build.cycles for build in bench.builds if build.is_uci)
    longest_wait = max(bench.decode_waits)
    dut._log.info("longest decode wait %d cycles, longest UCI build %d cycles",
                  longest_wait, longest_uci)
    assert longest_wait <= longest_uci + 1, (
        f"a decode request waited {longest_wait} cycles, longer than one build")


@cocotb.test()
async def test_uci_reset_mid_build(dut):
    """Reset during a UCI build, then a UCI request from the first cycle after it."""
    rng = random.Random(13)
    bench = Bench(dut, watchdog_cycles=40 * UCI_BUILD_LIMIT)
    await bench.start()
    for trial in range(10):
        first = uci_request(1706, 8192, 10) if trial % 2 else uci_request(19, 400, 10)
        bench.request(first, bench.cycle + 1)
        while bench.open_build is None:
            await bench.step()
        for _ in range(rng.randint(1, 80)):
            if bench.open_build is None:
                break
            await bench.step()
        if bench.open_build is None:
            check_build(bench.builds[-1])
        bench.assert_reset(rng.randint(1, 4))
        second = valid_request(12 + trial, 100 + 13 * trial, 7 + trial % 4)
        bench.request(second, bench.cycle + 1)
        await bench.run_until_idle()
        assert bench.builds[-1].request is second, f"trial {trial}: no build after the reset"
        check_build(bench.builds[-1])
