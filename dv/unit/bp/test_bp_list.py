# ---------------------------------------------------------------------------
# test_bp_list.py : BP list mode against the bit-exact model
# ---------------------------------------------------------------------------
from dataclasses import replace

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from bp_env import (JOB_DCI, LOG2N_MAX, ST_ABORTED, ST_ERR_ECC, ST_NOT_FOUND, BpBench,
                    check_cut_short, check_job, dci_job, iteration_bound, slot_job)
from tmg_model import bp, chains, channel, codecon, ratercv
from tmg_model.construct import PUNCTURING, REPETITION, SHORTENING, rate_matching_mode, select_n
from unit_harness import Watchdog, to_int

# Four attempts of up to 63 iterations at N = 512 with their loads
CYCLES_PER_JOB = 4 * 8000

# Every gate open: any miss of an attempt below BP_LIST takes the next one
OPEN_GATE = {"gate_conv": 1, "gate_osc": 1, "gate_flips": 1023}

# (K, E) shapes of every N from 32 to 512 in each rate-matching mode
# (N = 32 has no punctured DCI: K of 25 or more needs 16 K <= 7 E with E < 32)
SHAPES = [(25, 28), (25, 32),
          (25, 60), (30, 56), (36, 72),
          (40, 100), (50, 100), (36, 130),
          (64, 216), (100, 200), (64, 270),
          (164, 432), (164, 300), (64, 864)]


def list_settings(rng, **fixed):
    values = {
        "term": int(rng.integers(0, 3)),
        "iter_cap": int(rng.integers(2, 9)),
        "scale": int(rng.integers(8, 17)),
        "shift": int(rng.integers(0, 3)),
        "stable": int(rng.integers(0, 4)),
        "osc": int(rng.integers(0, 3)),
        "noprog": int(rng.integers(0, 5)),
        "bp_list": 3,
        "amp": int(rng.integers(1, 32)),
        "seed": int(rng.integers(0, 1 << 16)),
    }
    values.update(OPEN_GATE)
    values.update(fixed)
    return bp.BpSettings(**values)


def mode_name(K, E):
    N = select_n(K, E, 9)
    return {PUNCTURING: "punctured", SHORTENING: "shortened",
            REPETITION: "repeated"}[rate_matching_mode(K, E, N)]


class ChannelProbe:
    """Snapshots the core's channel bank at every core start, so each
    attempt's perturbed and shifted input is compared with the model's."""

    def __init__(self, dut, bench):
        self.dut = dut
        self.bench = bench
        self.loads = []
        self.starts = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if dut.rst_n.value == 1 and dut.core_start_reg.value == 1:
                self.loads.append((to_int(dut.attempt_reg), dut.u_core.channel_reg.value))
                self.starts.append((to_int(dut.attempt_reg), self.bench.cycle))

    def take(self):
        loads, self.loads, self.starts = self.loads, [], []
        return loads

    def stop(self):
        self.task.cancel()


def unpack_channel(value, N):
    """Positions 0 to N - 1 of the bank; those at and past N are never written."""
    word = int(str(value)[-6 * N:], 2)
    out = []
    for i in range(N):
        raw = (word >> (6 * i)) & 0x3F
        out.append(raw - 64 if raw & 0x20 else raw)
    return np.array(out, dtype=np.int64)


def check_loads(job, loads, log):
    """Each attempt's channel bank against the model's shifted attempt input."""
    errors = []
    ran = [a.attempt for a in job.expected.attempts]
    seen = [attempt for attempt, _ in loads]
    if seen != ran:
        errors.append(f"core started for attempts {seen}, the model ran {ran}")
    for attempt, value in loads:
        want = bp.bp_shift(bp.attempt_input(job.llr6, job.tables, job.settings, attempt),
                           job.settings.shift)
        got = unpack_channel(value, job.N)
        bad = np.flatnonzero(got != want)
        if bad.size:
            i = int(bad[0])
            errors.append(f"attempt {attempt} position {i}: channel {got[i]}, model {want[i]} "
                          f"({bad.size} positions differ)")
    if errors:
        log.error("%s: %s", job.name, "; ".join(errors[:4]))
    return errors


async def run_checked(dut, bench, probe, jobs):
    failures = 0
    for job in jobs:
        probe.take()
        await bench.run(job)
        errors = check_job(job, dut._log) + check_loads(job, probe.take(), dut._log)
        if errors:
            failures += 1
    return failures


def noisy_slot(rng, K, E, snr_db):
    """A DCI codeword of RNTI 0x4601 through the channel and rate recovery."""
    payload = rng.integers(0, 2, K - 24, dtype=np.uint8)
    bits = chains.dci_encode(payload[None, :], 0x4601, E)[0]
    N = select_n(K, E, 9)
    llr = channel.llr_bytes(bits, snr_db, rng).astype(np.int64)
    return ratercv.recover(llr, K, N)[0], N


def search(rng, settings, accept, K=64, E=216, snrs=(-3.0, -2.0, -1.0, 0.0, 1.0), batch=200,
           name=""):
    """A noisy DCI whose model attempts satisfy accept(attempts), a list of
    bp.BpAttempt. The batch model screens the candidates and the scalar model
    confirms the one taken."""
    N = select_n(K, E, 9)
    log2n = N.bit_length() - 1
    tables = codecon.build_tables(JOB_DCI, log2n, K, E)
    for snr in snrs:
        payload = rng.integers(0, 2, (batch, K - 24)).astype(np.uint8)
        bits = chains.dci_encode(payload, 0x4601, E)
        slots, _ = ratercv.recover(channel.llr_bytes(bits, snr, rng).astype(np.int64), K, N)
        result = bp.bp_decode_batch(slots, tables, [0x4601], settings=settings)
        runs = [[] for _ in range(batch)]
        for attempt, jobs, cls, iters, flips in result.attempts:
            for index, job in enumerate(jobs):
                runs[job].append(bp.BpAttempt(attempt, int(cls[index]), int(iters[index]),
                                              int(flips[index])))
        for index in range(batch):
            if accept(runs[index]):
                job = slot_job(rng, JOB_DCI, log2n, K, E, slots[index], settings,
                               rntis=[0x4601], name=f"{name} at {snr} dB")
                assert accept(job.expected.attempts), f"{name}: batch and scalar models differ"
                return job
    raise AssertionError(f"no job found for {name}")


# ---------------------------------------------------------------------------
# Perturbed loads
# ---------------------------------------------------------------------------
@cocotb.test()
async def test_perturbed_loads(dut):
    """Every N from 32 to 512 in each rate-matching mode, random seeds and
    amplitudes, every gate open: the channel bank of each attempt, every trace
    beat and the result against the model."""
    rng = np.random.default_rng(301)
    bench = BpBench(dut, rng)
    await bench.start()
    probe = ChannelProbe(dut, bench)
    jobs = []
    for K, E in SHAPES:
        if select_n(K, E, 9) > 1 << LOG2N_MAX:
            continue
        for snr in (-2.0, 1.0):
            job = dci_job(rng, K=K, E=E, settings=list_settings(rng), snr_db=snr,
                          name=f"{mode_name(K, E)} {snr} dB")
            jobs.append(job)
    watchdog = Watchdog(dut, CYCLES_PER_JOB * len(jobs))
    failures = await run_checked(dut, bench, probe, jobs)
    watchdog.stop()
    probe.stop()
    modes = {(job.N, mode_name(job.K, job.E)) for job in jobs}
    dut._log.info("extra attempts %s", sorted(job.expected.extra for job in jobs))
    assert failures == 0, f"{failures} of {len(jobs)} jobs differ from the model"
    assert sorted({job.log2n for job in jobs}) == list(range(5, LOG2N_MAX + 1))
    assert {mode for _, mode in modes} == {"punctured", "shortened", "repeated"}
    assert any(job.expected.extra == 3 for job in jobs), "no job ran every attempt"


@cocotb.test()
async def test_fixed_untouched(dut):
    """Amplitude 31 on punctured and shortened codes: the fixed positions of
    every extra attempt hold their stored values, and the others move."""
    rng = np.random.default_rng(302)
    bench = BpBench(dut, rng)
    await bench.start()
    probe = ChannelProbe(dut, bench)
    failures = 0
    checked = 0
    shapes = [(40, 100), (64, 216), (100, 200), (164, 300), (25, 28), (36, 56)]
    watchdog = Watchdog(dut, CYCLES_PER_JOB * len(shapes))
    for K, E in shapes:
        if select_n(K, E, 9) > 1 << LOG2N_MAX:
            continue
        settings = list_settings(rng, amp=31, shift=0, iter_cap=2, stable=0, osc=0, noprog=0)
        job = dci_job(rng, K=K, E=E, settings=settings, snr_db=-3.0,
                      name=f"fixed {mode_name(K, E)}")
        probe.take()
        await bench.run(job)
        loads = probe.take()
        if check_job(job, dut._log) or check_loads(job, loads, dut._log):
            failures += 1
        fixed = bp.fixed_positions(job.N, job.E, job.K)
        assert fixed.any(), f"{job.name}: no fixed position"
        for attempt, value in loads:
            got = unpack_channel(value, job.N)
            assert np.array_equal(got[fixed], job.llr6[fixed]), \
                f"{job.name}: a fixed position changed in attempt {attempt}"
            if attempt:
                assert (got[~fixed] != job.llr6[~fixed]).any(), \
                    f"{job.name}: attempt {attempt} left every free position unchanged"
                checked += 1
    watchdog.stop()
    probe.stop()
    assert failures == 0
    assert checked >= 3


# ---------------------------------------------------------------------------
# Gate
# ---------------------------------------------------------------------------
def gate_cases(rng):
    """(name, job, expected extra) for each gate decision, jobs found by the
    model with the rule of their class on and off."""
    base = dict(term=bp.TERM_BOTH, iter_cap=20, scale=12, shift=1, stable=2, osc=2, noprog=4,
                bp_list=1, amp=12, seed=int(rng.integers(0, 1 << 16)))
    cases = []
    for cls, field_name in ((bp.CLASS_CONVERGED, "gate_conv"),
                            (bp.CLASS_OSCILLATION, "gate_osc")):
        closed = bp.BpSettings(**base, gate_conv=0, gate_osc=0, gate_flips=0)
        job = search(rng, closed, lambda runs, c=cls: runs[0].cls == c,
                     name=bp.CLASS_NAMES[cls])
        cases.append((f"{bp.CLASS_NAMES[cls]} {field_name} off", job, 0))
        cases.append((f"{bp.CLASS_NAMES[cls]} {field_name} on",
                      job.again(replace(closed, **{field_name: 1})), 1))
    closed = bp.BpSettings(**base, gate_conv=0, gate_osc=0, gate_flips=0)
    job = search(rng, closed, lambda runs: (runs[0].cls == bp.CLASS_UNCONVERGED and
                                            runs[0].min_flips > 0), name="unconverged")
    flips = job.expected.attempts[0].min_flips
    for name, limit, extra in (("at", flips, 1), ("below", flips + 1, 1),
                               ("above", flips - 1, 0)):
        cases.append((f"unconverged, smallest flips {flips} {name} FLIPS {limit}",
                      job.again(replace(closed, gate_flips=limit)), extra))
    return cases


@cocotb.test()
async def test_gate(dut):
    """Converged with CONV on and off, oscillation with OSC on and off,
    unconverged with its smallest flip count at, below and above FLIPS."""
    rng = np.random.default_rng(303)
    bench = BpBench(dut, rng)
    await bench.start()
    probe = ChannelProbe(dut, bench)
    cases = gate_cases(rng)
    watchdog = Watchdog(dut, CYCLES_PER_JOB * len(cases))
    failures = 0
    for name, job, extra in cases:
        job.name = name
        assert job.expected.extra == extra, f"{name}: the model runs {job.expected.extra} extra"
        failures += await run_checked(dut, bench, probe, [job])
        assert job.result["extra"] == extra, f"{name}: {job.result['extra']} extra attempts"
    watchdog.stop()
    probe.stop()
    assert failures == 0


# ---------------------------------------------------------------------------
# Watchdog, store error, abort
# ---------------------------------------------------------------------------
def long_second_attempt(rng):
    """A job whose second attempt runs at least 6 iterations more than its
    first."""
    settings = bp.BpSettings(term=bp.TERM_BOTH, iter_cap=40, scale=12, shift=1, stable=2, osc=2,
                             noprog=0, bp_list=2, amp=20, seed=int(rng.integers(0, 1 << 16)),
                             **OPEN_GATE)
    return search(rng, settings, lambda runs: (len(runs) >= 2 and
                                               runs[1].iters >= runs[0].iters + 6),
                  snrs=(-4.0, -3.0, -2.0, -1.0, 0.0), name="long second attempt")


@cocotb.test()
async def test_watchdog_later_attempt(dut):
    """The watchdog restarts at each reload: a limit that the first attempt
    meets expires in the second, with the first attempt's beats and class
    watchdog, and the next job decodes normally."""
    rng = np.random.default_rng(304)
    bench = BpBench(dut, rng, store_stall=0.0)
    await bench.start()
    job = long_second_attempt(rng)
    period = iteration_bound(job.log2n)
    first = job.expected.attempts[0].iters
    second = job.expected.attempts[1].iters
    # The load and three iterations more than the first attempt took
    limit = job.N // 16 + 40 + (first + 3) * period
    assert limit < job.N // 16 + second * period, "limit does not separate the attempts"
    watchdog = Watchdog(dut, CYCLES_PER_JOB * 2)
    pulses = bench.wdog_pulses
    await bench.write_tables(job.tables)
    await bench.offer(job, wdog=limit)
    await bench.result(job)
    errors = check_cut_short(job, dut._log, ST_NOT_FOUND, bp.CLASS_WATCHDOG, extra=1)
    assert not errors, errors
    assert bench.wdog_pulses == pulses + 1
    assert job.result["iters"] > 0
    waited = job.first_valid_cycle - job.accept_cycle
    assert waited >= limit + first * period, "the watchdog did not restart at the reload"
    follow = job.again(name="after watchdog")
    await bench.run(follow)
    watchdog.stop()
    assert not check_job(follow, dut._log)


@cocotb.test()
async def test_reload_error(dut):
    """An uncorrectable row on the reload of attempt 1 returns ERR_ECC with
    res_extra 1 after attempt 0's beats; the retry offered with job_attempt 1
    runs from attempt 1 as the model does."""
    rng = np.random.default_rng(305)
    bench = BpBench(dut, rng)
    await bench.start()
    probe = ChannelProbe(dut, bench)
    settings = list_settings(rng, iter_cap=6)
    job = search(rng, settings, lambda runs: len(runs) >= 3, name="two extra attempts")
    row = int(rng.integers(0, job.N // 16))
    watchdog = Watchdog(dut, CYCLES_PER_JOB * 3)
    bench.fail_reads(job.slot, row, {1})
    probe.take()
    await bench.run(job)
    errors = check_cut_short(job, dut._log, ST_ERR_ECC, bp.CLASS_NOT_RUN, extra=1)
    assert not errors, errors
    assert job.result["iters"] == 0
    assert len(job.beats) == job.expected.attempts[0].iters
    bench.fail_reads(job.slot, row, set())
    retry = job.again(name="retry at attempt 1", first_attempt=1)
    assert retry.expected.attempts[0].attempt == 1
    failures = await run_checked(dut, bench, probe, [retry])
    # A weak slot that attempt 0 finds all zero still runs from attempt 1
    weak = rng.integers(-1, 2, 256)
    weak[0] = 1
    quiet = slot_job(rng, JOB_DCI, 8, 64, 216, weak, list_settings(rng, shift=2),
                     rntis=[0x4601], name="weak from attempt 0")
    assert quiet.expected.cls == bp.CLASS_NOT_RUN
    failures += await run_checked(dut, bench, probe, [quiet,
                                                      quiet.again(first_attempt=2,
                                                                  name="weak from attempt 2")])
    watchdog.stop()
    probe.stop()
    assert failures == 0


@cocotb.test()
async def test_abort_later_attempt(dut):
    """An abort during the reload or the iterations of attempts 1 and 2
    returns ABORTED within 16 cycles with that attempt; the next job decodes
    normally."""
    rng = np.random.default_rng(306)
    bench = BpBench(dut, rng)
    await bench.start()
    settings = list_settings(rng, iter_cap=8)
    job = search(rng, settings, lambda runs: len(runs) == 4 and runs[2].iters >= 4,
                 name="three extra attempts")
    watchdog = Watchdog(dut, CYCLES_PER_JOB * 8)
    failures = 0
    for attempt, beats in ((1, 0), (1, 2), (2, 0), (2, 3)):
        cut = job.again(name=f"abort in attempt {attempt} after {beats} beats")
        await bench.write_tables(cut.tables)
        await bench.offer(cut)
        task = cocotb.start_soon(bench.result(cut))
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if to_int(dut.attempt_reg) == attempt and \
                    sum(1 for b in cut.beats if b["attempt"] == attempt) >= beats:
                break
        await bench.pulse_abort()
        aborted_at = bench.cycle
        await task
        errors = check_cut_short(cut, dut._log, ST_ABORTED, bp.CLASS_NOT_RUN, extra=attempt)
        if errors:
            failures += 1
        assert cut.first_valid_cycle - aborted_at <= 16
        follow = job.again(name=f"after abort {attempt}")
        await bench.run(follow)
        if check_job(follow, dut._log):
            failures += 1
    watchdog.stop()
    assert failures == 0


@cocotb.test()
async def test_reload_time(dut):
    """Cycles from the last beat of an attempt to the core start of the next,
    with no store stall, for N = 32 to 512: the reload time of an attempt."""
    rng = np.random.default_rng(308)
    bench = BpBench(dut, rng, store_stall=0.0, result_stall=0.0)
    await bench.start()
    probe = ChannelProbe(dut, bench)
    failures = 0
    times = {}
    shapes = [(K, E) for K, E in ((25, 32), (36, 72), (36, 130), (64, 270), (64, 864))
              if select_n(K, E, 9) <= 1 << LOG2N_MAX]
    watchdog = Watchdog(dut, CYCLES_PER_JOB * len(shapes))
    for K, E in shapes:
        settings = list_settings(rng, iter_cap=2, stable=0, osc=0, noprog=0)
        job = dci_job(rng, K=K, E=E, settings=settings, snr_db=-4.0, name=f"reload K{K}E{E}")
        probe.take()
        await bench.run(job)
        starts = dict(probe.starts)
        if check_job(job, dut._log):
            failures += 1
        for attempt in range(1, job.expected.extra + 1):
            last = max(b["cycle"] for b in job.beats if b["attempt"] == attempt - 1)
            times.setdefault(job.N, []).append(starts[attempt] - last)
    watchdog.stop()
    probe.stop()
    for N, seen in sorted(times.items()):
        dut._log.info("BP reload N=%d: %d to %d cycles from the last beat to the core start "
                      "(%d rows)", N, min(seen), max(seen), N // 16)
    assert failures == 0
    assert sorted(times) == [1 << n for n in range(5, LOG2N_MAX + 1)]


# ---------------------------------------------------------------------------
# BP_LIST = 0
# ---------------------------------------------------------------------------
@cocotb.test()
async def test_list_zero(dut):
    """BP_LIST 0 with random amplitudes, seeds and open gates is the single
    pass: the model's result with BP_LIST 0 and attempt 0 beats only."""
    rng = np.random.default_rng(307)
    bench = BpBench(dut, rng)
    await bench.start()
    probe = ChannelProbe(dut, bench)
    jobs = []
    for number in range(8):
        K = int(rng.integers(36, 100))
        E = int(rng.integers(K + 8, 3 * K + 100))
        if select_n(K, E, 9) > 1 << LOG2N_MAX:
            continue
        settings = list_settings(rng, bp_list=0, iter_cap=int(rng.integers(4, 20)))
        jobs.append(dci_job(rng, K=K, E=E, settings=settings, snr_db=float(rng.uniform(-3, 2)),
                            name=f"list 0 #{number}"))
    watchdog = Watchdog(dut, CYCLES_PER_JOB * len(jobs))
    failures = await run_checked(dut, bench, probe, jobs)
    watchdog.stop()
    probe.stop()
    assert failures == 0
    for job in jobs:
        single = bp.bp_decode(job.llr6, job.tables, job.rntis,
                              settings=replace(job.settings, amp=0, seed=0, gate_conv=0,
                                               gate_osc=0, gate_flips=0))
        assert (single.cls, single.iters, single.found) == \
            (job.expected.cls, job.expected.iters, job.expected.found)
        assert job.result["extra"] == 0
        assert all(beat["attempt"] == 0 for beat in job.beats)
    assert any(not job.expected.found for job in jobs), "no miss among the jobs"
