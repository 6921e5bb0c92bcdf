# ---------------------------------------------------------------------------
# test_codecon_uci.py : UCI frozen rows and PC positions
# ---------------------------------------------------------------------------

import random

import cocotb

from codecon_env import (CC_TARGET_BP, CC_TARGET_SCL0, CC_TARGET_SCL1, CC_TARGET_UCI, DECODE_TARGETS,
                         JOB_DCI, Bench, Request, check_build, uci_request)
from tmg_model import uci as uci_model

UCI_BUILD_LIMIT = 1000

# Build waits of the unit description's build order
DECODE_BUILD_CYCLES = 100
UCI_BUILD_CYCLES = 120
UCI_WAIT_BUILDS = 5
UCI_WAIT_CYCLES = UCI_BUILD_CYCLES + 4 * DECODE_BUILD_CYCLES
UCI_BP_AGED = 2
UCI_SCL_AGED = 4
UCI_BOUND_BUILDS = 1 + UCI_BP_AGED + UCI_SCL_AGED
UCI_BOUND_CYCLES = UCI_BUILD_CYCLES + (UCI_BP_AGED + UCI_SCL_AGED) * DECODE_BUILD_CYCLES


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
    assert set(contested) == {"sched", "uci"}, f"grants with both requesters waiting: {contested}"
    dut._log.info("%d grants, %d with both requesters waiting, %d of them to UCI",
                  len(bench.grants), len(contested), contested.count("uci"))
    assert len(contested) >= 10


@cocotb.test()
async def test_build_order(dut):
    """SCL0, SCL1 and BP requests arrive during a UCI build while a second UCI
    request waits: SCL builds go first, the engine that waited longer first,
    then two BP builds, then the aged UCI request, then the BP builds left."""
    bench = Bench(dut, watchdog_cycles=20000, scheduler=True)
    await bench.start()
    rng = random.Random(23)
    for trial, (first, second) in enumerate([(uci_request(1706, 8192, 10), uci_request(19, 400, 10)),
                                             (uci_request(500, 1024, 10), uci_request(1013, 3001, 10))]):
        start = bench.cycle + 1
        bench.request(first, start)
        while bench.open_build is None:
            await bench.step()
        bench.request(second, bench.cycle + 1)
        arrivals = {CC_TARGET_SCL1: bench.cycle + 2, CC_TARGET_SCL0: bench.cycle + 5,
                    CC_TARGET_BP: bench.cycle + 1}
        counts = {CC_TARGET_SCL0: 2, CC_TARGET_SCL1: 2, CC_TARGET_BP: 4}
        for target, count in counts.items():
            for _ in range(count):
                k = rng.randint(36, 164)
                log2n = rng.randint(max(6, k.bit_length()), 9)
                bench.request(Request(JOB_DCI, log2n, k, rng.randint(k, 1024), target=target),
                              arrivals[target])
        await bench.run_until_idle()
        builds = [build for build in bench.builds if build.accepted >= start]
        names = {CC_TARGET_SCL0: "scl0", CC_TARGET_SCL1: "scl1", CC_TARGET_BP: "bp",
                 CC_TARGET_UCI: "uci"}
        order = [names[build.request.target] for build in builds]
        expected = ["uci", "scl1", "scl0", "scl1", "scl0", "bp", "bp", "uci", "bp", "bp"]
        assert order == expected, f"trial {trial}: build order {order}"
        for build in builds:
            check_build(build)


@cocotb.test()
async def test_scl_after_aged_uci(dut):
    """A BP build runs, a UCI request has waited through two BP builds and a
    third BP request waits. SCL0 and then SCL1 (a job with BP off) raise
    requests: SCL1's build is taken right after the build in progress and
    SCL0's build, and the UCI build goes before the waiting BP build."""
    bench = Bench(dut, watchdog_cycles=20000, scheduler=True)
    await bench.start()
    rng = random.Random(29)
    names = {CC_TARGET_SCL0: "scl0", CC_TARGET_SCL1: "scl1", CC_TARGET_BP: "bp",
             CC_TARGET_UCI: "uci"}

    def decode(target):
        k = rng.randint(100, 164)
        return Request(JOB_DCI, 9, k, rng.randint(k, 1024), target=target)

    for trial in range(3):
        start = bench.cycle + 1
        bench.request(decode(CC_TARGET_SCL0), start)
        while bench.open_build is None:
            await bench.step()
        uci = uci_request(rng.randint(20, 1706), 8192, 10)
        bench.request(uci, bench.cycle + 1)
        bp_requests = [decode(CC_TARGET_BP) for _ in range(3)]
        for request in bp_requests:
            bench.request(request, bench.cycle + 1)
        while bench.open_build is None or bench.open_build.request is not bp_requests[1]:
            await bench.step()
        # the second BP build is in progress and the UCI request is aged
        scl0, scl1 = decode(CC_TARGET_SCL0), decode(CC_TARGET_SCL1)
        bench.request(scl0, bench.cycle + 1)
        bench.request(scl1, bench.cycle + 2)
        raised = bench.cycle + 2
        await bench.run_until_idle()
        builds = [build for build in bench.builds if build.accepted >= start]
        order = [names[build.request.target] for build in builds]
        assert order == ["scl0", "bp", "bp", "scl0", "scl1", "uci", "bp"], (
            f"trial {trial}: build order {order}")
        in_progress_end = builds[2].done
        other_end = builds[3].done
        assert builds[3].accepted == in_progress_end and builds[4].accepted == other_end, (
            f"trial {trial}: SCL1 taken at {builds[4].accepted}, raised at {raised}")
        assert builds[4].accepted - raised <= UCI_BUILD_CYCLES + DECODE_BUILD_CYCLES
        for build in builds:
            check_build(build)


@cocotb.test()
async def test_uci_wait_full_bound(dut):
    """An SCL0 build runs when a UCI request and three BP requests arrive.
    Two BP builds pass, then both SCL engines raise three requests each
    during the second BP build: four SCL builds pass, the UCI request goes
    before the fifth, and the waiting BP request goes last. The UCI request
    waits for exactly the bound of seven builds."""
    bench = Bench(dut, watchdog_cycles=20000, scheduler=True)
    await bench.start()
    rng = random.Random(43)
    names = {CC_TARGET_SCL0: "scl0", CC_TARGET_SCL1: "scl1", CC_TARGET_BP: "bp",
             CC_TARGET_UCI: "uci"}

    def decode(target):
        k = rng.randint(120, 164)
        return Request(JOB_DCI, 9, k, rng.randint(k, 1024), target=target)

    for trial in range(3):
        start = bench.cycle + 1
        bench.request(decode(CC_TARGET_SCL0), start)
        while bench.open_build is None:
            await bench.step()
        uci = uci_request(rng.randint(20, 1706), 8192, 10)
        bench.request(uci, bench.cycle + 1)
        bp_requests = [decode(CC_TARGET_BP) for _ in range(3)]
        for request in bp_requests:
            bench.request(request, bench.cycle + 1)
        while bench.open_build is None or bench.open_build.request is not bp_requests[1]:
            await bench.step()
        for _ in range(3):
            bench.request(decode(CC_TARGET_SCL0), bench.cycle + 1)
            bench.request(decode(CC_TARGET_SCL1), bench.cycle + 1)
        await bench.run_until_idle()
        builds = [build for build in bench.builds if build.accepted >= start]
        order = [names[build.request.target] for build in builds]
        assert order == ["scl0", "bp", "bp", "scl0", "scl1", "scl0", "scl1", "uci", "scl0", "scl1",
                         "bp"], f"trial {trial}: build order {order}"
        assert bench.uci_passed[-1] == (UCI_BP_AGED, UCI_SCL_AGED)
        assert bench.uci_waits[-1] <= UCI_BOUND_CYCLES, (
            f"trial {trial}: the UCI request waited {bench.uci_waits[-1]} cycles")
        dut._log.info("trial %d: UCI wait %d cycles", trial, bench.uci_waits[-1])
        for build in builds:
            check_build(build)


async def load_run(dut, spacing, uci_count, seed, scl_log2n=(9,)):
    """Both SCL engines raise a request every spacing cycles, or once their
    last build is done if that is later, and BP raises its next request as
    soon as the last one is taken, until the last of the UCI requests, which
    follow one another, is taken.
    SCL requests take N from scl_log2n. Returns the bench, the builds taken
    during each UCI wait and the shortest time between two SCL requests of
    one engine."""
    rng = random.Random(seed)
    bench = Bench(dut, watchdog_cycles=uci_count * 4000 + 4000, scheduler=True)
    await bench.start()
    last_raise = {CC_TARGET_SCL0: -spacing, CC_TARGET_SCL1: -spacing // 2}
    outstanding = {target: None for target in DECODE_TARGETS}
    uci_left = uci_count
    uci_next = 40
    passed = []
    uci_raised = None
    shortest = None

    def decode_request(target):
        # N = 512 with a large K gives the longest decode builds
        if target == CC_TARGET_BP:
            log2n = 9
        else:
            log2n = rng.choice(scl_log2n)
        k = rng.randint(120, 164) if log2n == 9 else rng.randint(36, min(164, (1 << log2n) - 8))
        return Request(JOB_DCI, log2n, k, rng.randint(k, 1024), target=target)

    while uci_left or bench.uci_current is not None or bench.open_build is not None:
        cycle = bench.cycle + 1
        loaded = uci_left or bench.uci_queue or bench.uci_current is not None
        done = {id(build) for build in bench.builds}
        for target in DECODE_TARGETS:
            request = outstanding[target]
            if request is not None:
                finished = any(build.request is request and id(build) in done
                               for build in bench.builds[-3:])
                taken = finished or (bench.open_build is not None
                                     and bench.open_build.request is request)
                if target == CC_TARGET_BP and taken:
                    outstanding[target] = None
                elif finished:
                    outstanding[target] = None
            if outstanding[target] is None and loaded:
                if target == CC_TARGET_BP or cycle >= last_raise[target] + spacing:
                    request = decode_request(target)
                    bench.request(request, cycle)
                    outstanding[target] = request
                    if target != CC_TARGET_BP:
                        gap = cycle - last_raise[target]
                        if last_raise[target] > 0 and (shortest is None or gap < shortest):
                            shortest = gap
                        last_raise[target] = cycle
        if uci_left and bench.uci_current is None and not bench.uci_queue and cycle >= uci_next:
            A = rng.choice([rng.randint(12, 19), rng.randint(20, 1706)])
            request = None
            while request is None:
                request = valid_request(A, rng.randint(A + 11, 8192), rng.randint(5, 10))
            bench.request(request, cycle)
            uci_raised = (request, len(bench.grants))
            uci_left -= 1
            uci_next = cycle + rng.randint(150, 400)
        await bench.step()
        if uci_raised and bench.open_build is not None and bench.open_build.request is uci_raised[0]:
            passed.append(len(bench.grants) - 1 - uci_raised[1])
            uci_raised = None
    await bench.run_until_idle()
    for build in bench.builds:
        check_build(build)
    assert len(bench.uci_waits) == uci_count and len(passed) == uci_count
    assert len(bench.uci_passed) == uci_count
    return bench, passed, shortest


@cocotb.test()
async def test_uci_wait_long_scl_jobs(dut):
    """Decode requests without a gap, SCL requests 800 cycles apart (D of at
    least 740): a UCI request waits at most five builds and U + 4T cycles, and
    its tables are done within one UCI build after that."""
    bench, passed, shortest = await load_run(dut, spacing=800, uci_count=12, seed=31)
    dut._log.info("UCI waits %s cycles, builds passed %s, BP and SCL builds passed %s, "
                  "shortest SCL spacing %d", bench.uci_waits, passed, bench.uci_passed, shortest)
    assert shortest >= 800
    # one SCL build an engine at most, so the SCL aging never fires
    assert bench.uci_over_scl == 0, f"{bench.uci_over_scl} UCI builds went before an SCL build"
    assert max(scl for _, scl in bench.uci_passed) <= 2
    assert max(passed) <= UCI_WAIT_BUILDS, f"a UCI request waited for {max(passed)} builds"
    assert max(bench.uci_waits) <= UCI_WAIT_CYCLES, (
        f"a UCI request waited {max(bench.uci_waits)} cycles")
    assert max(passed) >= 3, "the load never made a UCI request wait behind BP builds"
    for build in bench.builds:
        if build.is_uci:
            assert build.cycles <= UCI_BUILD_CYCLES, f"{build.request}: {build.cycles} cycles"


@cocotb.test()
async def test_uci_wait_short_scl_jobs(dut):
    """SCL requests 300 cycles apart (2T < D < 740): a UCI request waits at
    most for the build in progress, two BP and four SCL builds, U + 6T
    cycles."""
    bench, passed, shortest = await load_run(dut, spacing=300, uci_count=12, seed=37)
    dut._log.info("UCI waits %s cycles, builds passed %s, BP and SCL builds passed %s, "
                  "shortest SCL spacing %d", bench.uci_waits, passed, bench.uci_passed, shortest)
    assert 2 * DECODE_BUILD_CYCLES < shortest < 740
    assert max(bench.uci_waits) <= UCI_BOUND_CYCLES, (
        f"a UCI request waited {max(bench.uci_waits)} cycles")
    assert max(passed) < UCI_BOUND_BUILDS, f"a UCI request waited for {max(passed)} builds"
    for bp, scl in bench.uci_passed:
        assert bp <= UCI_BP_AGED and scl <= UCI_SCL_AGED, f"{bp} BP and {scl} SCL builds passed"


@cocotb.test()
async def test_uci_wait_scl_without_gap(dut):
    """Short SCL jobs (N = 64 and 128) on both engines, each raising its next
    request as soon as its build is done, so an SCL request waits at every
    free port cycle (D below 2T), with BP requests beside them: every UCI
    request is taken after at most two BP and four SCL builds besides the
    build in progress, within U + 6T cycles, and it goes before SCL builds."""
    bench, passed, shortest = await load_run(dut, spacing=0, uci_count=16, seed=41,
                                             scl_log2n=(6, 7))
    dut._log.info("UCI waits %s cycles, builds passed %s, BP and SCL builds passed %s, "
                  "shortest SCL spacing %d, %d UCI builds before an SCL build",
                  bench.uci_waits, passed, bench.uci_passed, shortest, bench.uci_over_scl)
    assert shortest < 2 * DECODE_BUILD_CYCLES, f"SCL requests {shortest} cycles apart"
    assert max(bench.uci_waits) <= UCI_BOUND_CYCLES, (
        f"a UCI request waited {max(bench.uci_waits)} cycles")
    assert max(passed) < UCI_BOUND_BUILDS, f"a UCI request waited for {max(passed)} builds"
    for bp, scl in bench.uci_passed:
        assert bp <= UCI_BP_AGED and scl <= UCI_SCL_AGED, f"{bp} BP and {scl} SCL builds passed"
    # The SCL load never leaves the port free, so every UCI request needs the aging
    assert bench.uci_over_scl == len(bench.uci_waits), (
        f"{bench.uci_over_scl} of {len(bench.uci_waits)} UCI builds went before an SCL build")
    assert all(scl == UCI_SCL_AGED for _, scl in bench.uci_passed)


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
