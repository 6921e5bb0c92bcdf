# ---------------------------------------------------------------------------
# test_codecon.py : code construction against the model and py3gpp
# ---------------------------------------------------------------------------

import random

import cocotb

from codecon_env import (BUILD_LIMIT, CC_TARGET_SCL1, DECODE_TARGETS, JOB_DCI, JOB_PBCH, Bench,
                         Request, check_build, rate_matching_mode)

DCI_K = range(36, 165)


def ceil_div(a, b):
    return -(-a // b)


def dci_requests():
    """Several E for every DCI K: repetition, puncturing, shortening, boundary."""
    requests = []
    for k in DCI_K:
        smallest = max(64, 1 << (k - 1).bit_length())
        rotation = [smallest, 128, 256, 512]
        n_rep = max(smallest, rotation[k % 4])
        requests.append(Request(JOB_DCI, n_rep.bit_length() - 1, k, n_rep + (k * 7) % 97))

        # puncturing needs 16K <= 7E < 7N
        e_punct = ceil_div(16 * k, 7) + (k % 23)
        n_punct = max(512 if k % 2 else 256, 1 << e_punct.bit_length())
        n_punct = min(n_punct, 512)
        if e_punct < n_punct:
            requests.append(Request(JOB_DCI, n_punct.bit_length() - 1, k, e_punct))

        # shortening: K <= E with 16K > 7E
        e_short = k + (ceil_div(16 * k, 7) - 1 - k) * ((k % 5) + 1) // 6
        n_short = 512 if k % 3 else max(smallest, 1 << e_short.bit_length())
        n_short = min(n_short, 512)
        if e_short < n_short:
            requests.append(Request(JOB_DCI, n_short.bit_length() - 1, k, e_short))

        # E exactly at 16K = 7E is puncturing
        if k % 7 == 0:
            e_edge = 16 * k // 7
            n_edge = 512 if e_edge < 512 else None
            if n_edge:
                requests.append(Request(JOB_DCI, 9, k, e_edge))
                requests.append(Request(JOB_DCI, 9, k, e_edge - 1))
    return requests


async def run_builds(dut, requests, gaps=None, seed=1):
    bench = Bench(dut, watchdog_cycles=len(requests) * (BUILD_LIMIT + 20) + 200)
    await bench.start()
    rng = random.Random(seed)
    cycle = 1
    for request in requests:
        bench.request(request, cycle)
        if gaps:
            cycle += rng.choice(gaps)
    await bench.run_until_idle()
    assert len(bench.builds) == len(requests), f"{len(bench.builds)} of {len(requests)} builds"
    for build in bench.builds:
        check_build(build)
    return bench


@cocotb.test()
async def test_dci_every_k(dut):
    """Every DCI K from 36 to 164 under each rate-matching mode."""
    requests = dci_requests()
    modes = {rate_matching_mode(request) for request in requests}
    assert modes == {"repetition", "puncturing", "shortening"}
    await run_builds(dut, requests)
    dut._log.info("%d DCI builds match the model and py3gpp", len(requests))


@cocotb.test()
async def test_pbch(dut):
    """PBCH (K = 56, no leading ones) at its usual code and in each mode."""
    requests = [
        Request(JOB_PBCH, 9, 56, 864),
        Request(JOB_PBCH, 9, 56, 512),
        Request(JOB_PBCH, 9, 56, 200),
        Request(JOB_PBCH, 8, 56, 128),
        Request(JOB_PBCH, 7, 56, 108),
        Request(JOB_PBCH, 6, 56, 64),
        Request(JOB_PBCH, 6, 56, 56),
    ]
    await run_builds(dut, requests)


@cocotb.test()
async def test_small_codes(dut):
    """N = 32 and 64 with the K that fit them, in every mode."""
    requests = []
    for k in range(25, 33):
        requests.append(Request(JOB_DCI, 5, k, 32 + 3 * k))
        requests.append(Request(JOB_DCI, 5, k, k))
        if 16 * k <= 7 * 31:
            requests.append(Request(JOB_DCI, 5, k, 31))
    for k in (25, 28, 33, 36, 40, 48, 56, 64):
        requests.append(Request(JOB_DCI, 6, k, 64))
        requests.append(Request(JOB_DCI, 6, k, max(k, 63 - k // 4)))
    await run_builds(dut, requests)


@cocotb.test()
async def test_n512_cycles(dut):
    """Request-to-done cycles at N = 512, reported for K = 164."""
    requests = [Request(JOB_DCI, 9, 164, e) for e in (300, 375, 432, 512, 864, 8192)]
    requests += [Request(JOB_DCI, 9, k, 864) for k in (36, 64, 100, 140)]
    requests.append(Request(JOB_PBCH, 9, 56, 864))
    bench = await run_builds(dut, requests)
    for build in bench.builds:
        dut._log.info("%s: %d cycles from request to done", build.request, build.cycles)
        assert build.cycles < BUILD_LIMIT


@cocotb.test()
async def test_targets(dut):
    """The same codes built for SCL0, BP and SCL1 in turn: each build goes out
    with its own target and the three table sets are equal."""
    rng = random.Random(5)
    codes = [Request(JOB_DCI, 9, 164, 432), Request(JOB_PBCH, 9, 56, 864),
             Request(JOB_DCI, 5, 30, 31), Request(JOB_DCI, 8, 64, 216)]
    codes += [Request(JOB_DCI, 7, k, rng.randint(k, 300)) for k in rng.sample(range(36, 129), 4)]
    requests = [Request(code.job_type, code.log2n, code.k, code.e, target=target)
                for code in codes for target in (CC_TARGET_SCL1,) + DECODE_TARGETS]
    bench = await run_builds(dut, requests)
    assert [build.request.target for build in bench.builds] == [r.target for r in requests]
    for index in range(0, len(bench.builds), 4):
        group = bench.builds[index:index + 4]
        for build in group[1:]:
            assert (build.frozen, build.info, build.constant) == (
                group[0].frozen, group[0].info, group[0].constant), (
                f"{build.request}: tables differ from target {group[0].request.target}")
    dut._log.info("%d codes built for targets SCL1, SCL0, BP and SCL1", len(codes))


@cocotb.test()
async def test_random_back_to_back(dut):
    """Random codes with random gaps, including a request in the done cycle."""
    rng = random.Random(7)
    requests = []
    for _ in range(150):
        job_type = rng.choice([JOB_DCI, JOB_DCI, JOB_DCI, JOB_PBCH])
        log2n = rng.randint(6, 9)
        k = 56 if job_type == JOB_PBCH else rng.randint(36, min(164, 1 << log2n))
        e = rng.choice([rng.randint(k, 1 << log2n), rng.randint(1 << log2n, 8192),
                        rng.randint(k, 2 * k)])
        requests.append(Request(job_type, log2n, k, e, target=rng.choice(DECODE_TARGETS)))
    await run_builds(dut, requests, gaps=[0, 0, 0, 1, 5, 60, 190, 230], seed=3)


@cocotb.test()
async def test_reset_mid_build(dut):
    """Reset during a build, then a request held from the first cycle after it."""
    rng = random.Random(11)
    bench = Bench(dut, watchdog_cycles=8000)
    await bench.start()
    for trial in range(12):
        first = Request(JOB_DCI, 9, rng.randint(36, 164), rng.randint(300, 900))
        bench.request(first, bench.cycle + 1)
        while bench.open_build is None:
            await bench.step()
        for _ in range(rng.randint(1, 210)):
            if bench.open_build is None:
                break
            await bench.step()
        if bench.open_build is None:
            assert bench.builds[-1].request is first
            check_build(bench.builds[-1])
        bench.assert_reset(rng.randint(1, 4))
        second = Request(JOB_DCI, rng.randint(6, 9), 40 + trial, 200 + 17 * trial)
        bench.request(second, bench.cycle + 1)
        await bench.run_until_idle()
        assert bench.builds[-1].request is second, f"trial {trial}: no build after the reset"
        check_build(bench.builds[-1])
