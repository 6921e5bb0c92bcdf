# ---------------------------------------------------------------------------
# test_bp_engine.py : BP engine against the bit-exact model
# ---------------------------------------------------------------------------
from dataclasses import replace

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from bp_env import (JOB_DCI, JOB_PBCH, LOG2N_MAX, ST_ABORTED, ST_ERR_ECC, ST_NOT_FOUND,
                    BpBench, check_cut_short, check_job, coverage, crc_lanes, dci_job,
                    iteration_bound, pbch_job, random_dci_job, random_settings, slot_job)
from tmg_model import bp, bp_target, chains, channel, codecon, far_weak, ratercv
from tmg_model.construct import select_n
from unit_harness import Watchdog

# Cycle limits: 63 iterations at N = 512 take at most 5,670 cycles after the
# load, so each job gets a bound well above that.
CYCLES_PER_JOB = 8000


async def run_jobs(dut, bench, jobs):
    """Runs jobs one after the other and returns the number that mismatched."""
    failures = 0
    for job in jobs:
        await bench.run(job)
        if check_job(job, dut._log):
            failures += 1
    dut._log.info("classes %s", coverage(jobs))
    return failures


async def run_overlapped(dut, bench, jobs):
    """Writes each job's tables while the one before it decodes."""
    failures = 0
    pending = None
    for number, job in enumerate(jobs):
        await bench.write_tables(job.tables)
        if pending is not None:
            await pending
            if check_job(jobs[number - 1], dut._log):
                failures += 1
        await bench.offer(job)
        pending = cocotb.start_soon(bench.result(job))
    await pending
    if check_job(jobs[-1], dut._log):
        failures += 1
    return failures


def wrong_rnti_job(rng, settings, K=64, E=216, name=""):
    """A clean DCI whose RNTI list misses the one it was sent to: G passes at
    once and the CRC never does."""
    return dci_job(rng, K=K, E=E, settings=settings, wrong_rnti=True, name=name)


def find_job(rng, settings, wanted, snrs=(-3.0, -2.0, -1.0), A=40, E=216, batch=200):
    """A noisy DCI for which the model ends in class wanted."""
    K = A + 24
    tables = codecon.build_tables(JOB_DCI, 8, K, E)
    rnti = 0x4601
    for snr in snrs:
        payload = rng.integers(0, 2, (batch, A)).astype(np.uint8)
        bits = chains.dci_encode(payload, rnti, E)
        slots, _ = ratercv.recover(channel.llr_bytes(bits, snr, rng).astype(np.int64), K, 256)
        result = bp.bp_decode_batch(slots, tables, [rnti], settings=settings)
        hits = np.flatnonzero(result.cls == wanted)
        if hits.size:
            job = slot_job(rng, JOB_DCI, 8, K, E, slots[hits[0]], settings, rntis=[rnti],
                           name=f"{bp.CLASS_NAMES[wanted]} at {snr} dB")
            assert job.expected.cls == wanted
            return job
    raise AssertionError(f"no job of class {bp.CLASS_NAMES[wanted]} found")


# ---------------------------------------------------------------------------
# Noise-free and AWGN
# ---------------------------------------------------------------------------
@cocotb.test()
async def test_noise_free(dut):
    rng = np.random.default_rng(101)
    bench = BpBench(dut, rng)
    await bench.start()
    jobs = [random_dci_job(rng, random_settings(rng, stable=2, osc=2, noprog=4),
                           name=f"clean{number}") for number in range(8)]
    jobs += [pbch_job(rng, random_settings(rng), name=f"pbch{number}") for number in range(2)]
    watchdog = Watchdog(dut, CYCLES_PER_JOB * len(jobs))
    failures = await run_jobs(dut, bench, jobs)
    watchdog.stop()
    assert failures == 0, f"{failures} of {len(jobs)} jobs differ from the model"
    assert all(job.expected.found for job in jobs)
    assert bench.orphan_beats == 0


@cocotb.test()
@cocotb.parametrize(band=["low", "mid", "high"])
async def test_awgn(dut, band):
    """Random K, E and settings over an Es/N0 band."""
    low, high = {"low": (-2.0, 0.5), "mid": (0.5, 2.5), "high": (2.5, 5.0)}[band]
    rng = np.random.default_rng(110 + len(band))
    bench = BpBench(dut, rng)
    await bench.start()
    jobs = [random_dci_job(rng, random_settings(rng, iter_cap=int(rng.integers(1, 31))),
                           snr_db=float(rng.uniform(low, high)), name=f"{band}{number}")
            for number in range(10)]
    watchdog = Watchdog(dut, CYCLES_PER_JOB * len(jobs))
    failures = await run_jobs(dut, bench, jobs)
    watchdog.stop()
    assert failures == 0, f"{failures} of {len(jobs)} jobs differ from the model"


@cocotb.test()
async def test_target_settings(dut):
    """The settings of the BP target on DCIs at its Es/N0 points and on
    noise-only candidates."""
    rng = np.random.default_rng(115)
    bench = BpBench(dut, rng)
    await bench.start()
    settings = bp_target.SETTINGS
    jobs = []
    for E, snr in ((216, -0.25), (864, -6.68)):
        tables = bp_target.dci_tables(E)
        log2n = tables.n_log
        for number in range(4):
            jobs.append(dci_job(rng, K=64, E=E, settings=settings, snr_db=snr, rnti_count=1,
                                name=f"target E={E} {number}"))
        noise = bp_target.noise_slot(tables, E, snr, 2, rng)
        for number, row in enumerate(noise):
            jobs.append(slot_job(rng, JOB_DCI, log2n, 64, E, row, settings, rntis=[0x4601],
                                 name=f"noise E={E} {number}"))
    watchdog = Watchdog(dut, CYCLES_PER_JOB * len(jobs))
    failures = await run_jobs(dut, bench, jobs)
    watchdog.stop()
    assert failures == 0, f"{failures} of {len(jobs)} jobs differ from the model"


@cocotb.test()
async def test_overlap(dut):
    """Tables written while the previous job decodes, heavy stalls."""
    rng = np.random.default_rng(120)
    bench = BpBench(dut, rng, store_stall=0.5, result_stall=0.5)
    await bench.start()
    jobs = []
    for number in range(8):
        settings = random_settings(rng, iter_cap=int(rng.integers(1, 16)))
        if number % 4 == 3:
            jobs.append(pbch_job(rng, settings, snr_db=-9.0, name=f"pbch{number}"))
        else:
            jobs.append(random_dci_job(rng, settings, snr_db=float(rng.uniform(-2.0, 2.0)),
                                       name=f"dci{number}"))
    watchdog = Watchdog(dut, CYCLES_PER_JOB * len(jobs))
    failures = await run_overlapped(dut, bench, jobs)
    watchdog.stop()
    assert failures == 0, f"{failures} of {len(jobs)} jobs differ from the model"


@cocotb.test()
async def test_discard_next(dut):
    """Tables of a cancelled job are dropped from the next set: next_free
    returns, and the job whose tables are written after it decodes as the
    model says."""
    rng = np.random.default_rng(125)
    bench = BpBench(dut, rng)
    await bench.start()
    jobs = [random_dci_job(rng, random_settings(rng, iter_cap=10), snr_db=2.0,
                           name=f"dci{number}") for number in range(4)]
    dropped = [random_dci_job(rng, random_settings(rng), name=f"dropped{number}")
               for number in range(4)]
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
# Termination modes and classes
# ---------------------------------------------------------------------------
@cocotb.test()
@cocotb.parametrize(term=[0, 1, 2])
async def test_term_modes(dut, term):
    rng = np.random.default_rng(130 + term)
    bench = BpBench(dut, rng)
    await bench.start()
    settings = bp.BpSettings(term=term, iter_cap=20, scale=14, shift=0, stable=3, osc=2,
                             noprog=6)
    jobs = [random_dci_job(rng, settings, snr_db=float(rng.uniform(-2.0, 1.0)),
                           name=f"term{term} {number}") for number in range(6)]
    jobs.append(wrong_rnti_job(rng, settings, name=f"term{term} wrong RNTI"))
    watchdog = Watchdog(dut, CYCLES_PER_JOB * len(jobs))
    failures = await run_jobs(dut, bench, jobs)
    watchdog.stop()
    assert failures == 0, f"{failures} of {len(jobs)} jobs differ from the model"
    assert jobs[-1].expected.cls == bp.CLASS_CONVERGED
    assert (jobs[-1].expected.iters == 1) == (term == bp.TERM_G)


# ---------------------------------------------------------------------------
# CRC passes that count
# ---------------------------------------------------------------------------
def unchanged(iteration):
    return iteration.t > 1 and iteration.flips == 0


def uncounted(iteration):
    """A CRC pass without a second test: no G-matrix pass and a changed word."""
    return bool(iteration.crc_pass) and not iteration.g_pass and not unchanged(iteration)


SECOND_TEST_CASES = {
    # a CRC pass that does not count, and the pass goes on
    "uncounted_goes_on": lambda result: any(uncounted(it) for it in result.trace[:-1]),
    # the same, and the pass ends as a miss for SCL
    "uncounted_then_miss": lambda result: (any(uncounted(it) for it in result.trace)
                                           and result.cls != bp.CLASS_RESOLVED),
    # resolved on an unchanged word whose G-matrix test fails
    "resolved_unchanged": lambda result: (result.cls == bp.CLASS_RESOLVED
                                          and not result.trace[-1].g_pass),
    # resolved on a G-matrix pass of a changed word
    "resolved_g": lambda result: (result.cls == bp.CLASS_RESOLVED and result.trace[-1].g_pass
                                  and not unchanged(result.trace[-1])),
    # resolved on a word that passes both tests
    "resolved_both": lambda result: (result.cls == bp.CLASS_RESOLVED
                                     and result.trace[-1].g_pass
                                     and unchanged(result.trace[-1])),
    # a CRC pass of an unchanged word whose G-matrix test fails, and the pass
    # goes on because the mode needs G
    "unchanged_without_g": lambda result: any(it.crc_pass and unchanged(it) and not it.g_pass
                                              for it in result.trace[:-1]),
}


def search_job(rng, settings, case, K=48, E=120, snrs=(-3.0, -2.0, -1.0, 0.0), tries=100):
    """A noisy DCI of N = 128 whose model result fits the case."""
    wanted = SECOND_TEST_CASES[case]
    for snr in snrs:
        for _ in range(tries):
            job = dci_job(rng, K=K, E=E, settings=settings, snr_db=snr,
                          name=f"{case} at {snr} dB")
            if wanted(job.expected):
                return job
    raise AssertionError(f"no job for case {case} in mode {settings.term}")


def flipped_job(rng, settings, K=48, E=120, name=""):
    """A clean DCI with one LLR of full wrong sign: the first word passes the
    CRC while its G-matrix test fails."""
    for _ in range(200):
        job = dci_job(rng, K=K, E=E, settings=settings, name=name)
        llr6 = job.llr6.copy()
        position = int(rng.integers(0, job.N))
        llr6[position] = -llr6[position]
        job = slot_job(rng, JOB_DCI, job.log2n, K, E, llr6, settings, rntis=job.rntis,
                       name=f"{name} flip {position}")
        first = job.expected.trace[0]
        if first.crc_pass and not first.g_pass:
            return job
    raise AssertionError("no flipped word found whose first CRC passes without G")


def check_rule(job, term):
    """The rule on the engine's own trace: every beat but the last ends no
    pass, and a resolved pass ends on a CRC pass with a second test."""
    errors = []
    for beat in job.beats:
        crc = beat["crc_pass"] & crc_lanes(job)
        counted = crc != 0 and (beat["g_pass"] or (beat["t"] > 1 and beat["flips"] == 0))
        resolves = counted if term == bp.TERM_CRC else (counted and beat["g_pass"])
        last = beat is job.beats[-1]
        if resolves and not last:
            errors.append(f"iteration {beat['t']} passes the rule and the pass goes on")
        if last and job.result.get("found") and not resolves:
            errors.append(f"resolved at iteration {beat['t']} without the rule")
    return errors


@cocotb.test()
@cocotb.parametrize(term=[0, 1, 2])
async def test_second_test(dut, term):
    """A CRC pass counts only with a G-matrix pass or an unchanged word, in
    each termination mode: uncounted passes go on and end as misses, and each
    path of the rule resolves where the mode allows it."""
    rng = np.random.default_rng(240 + term)
    bench = BpBench(dut, rng)
    await bench.start()
    settings = bp.BpSettings(term=term, iter_cap=20, scale=12, shift=0, stable=0, osc=0,
                             noprog=0)
    cases = ["uncounted_goes_on", "resolved_g", "resolved_both"]
    if term == bp.TERM_CRC:
        cases += ["resolved_unchanged"]
    else:
        cases += ["unchanged_without_g", "uncounted_then_miss"]
    jobs = [search_job(rng, settings, case) for case in cases]
    if term == bp.TERM_CRC:
        jobs.append(search_job(rng, replace(settings, iter_cap=4), "uncounted_then_miss",
                               snrs=(-3.0, -2.0, -1.0), tries=200))

    # The first word passes the CRC alone: never counted, so a cap of 1 ends
    # the pass as a miss, and with more iterations it goes on
    flipped = flipped_job(rng, settings, name=f"term{term}")
    capped = flipped.again(settings=replace(settings, iter_cap=1), name=f"{flipped.name} cap 1")
    assert capped.expected.cls == bp.CLASS_UNCONVERGED and not capped.expected.found
    assert flipped.expected.iters > 1
    jobs += [flipped, capped]

    watchdog = Watchdog(dut, CYCLES_PER_JOB * len(jobs))
    failures = await run_jobs(dut, bench, jobs)
    watchdog.stop()
    for job in jobs:
        errors = check_rule(job, term)
        for error in errors:
            dut._log.error("%s: %s", job.name, error)
        failures += bool(errors)
    assert failures == 0, f"{failures} of {len(jobs)} jobs differ from the model or the rule"
    assert capped.result["status"] == ST_NOT_FOUND


@cocotb.test()
@cocotb.parametrize(case=["g_mode", "stable", "oscillation", "no_progress", "cap", "not_run"])
async def test_classes(dut, case):
    """Each termination class reached on purpose."""
    rng = np.random.default_rng(140 + len(case))
    bench = BpBench(dut, rng)
    await bench.start()
    if case == "g_mode":
        settings = bp.BpSettings(term=bp.TERM_G, iter_cap=30, scale=12, shift=1, stable=0,
                                 osc=0, noprog=0)
        jobs = [wrong_rnti_job(rng, settings, name="G mode wrong RNTI")]
        wanted, iters = bp.CLASS_CONVERGED, 1
    elif case == "stable":
        settings = bp.BpSettings(term=bp.TERM_CRC, iter_cap=30, scale=12, shift=1, stable=4,
                                 osc=0, noprog=0)
        jobs = [wrong_rnti_job(rng, settings, name="stable count")]
        wanted, iters = bp.CLASS_CONVERGED, 5
    elif case == "oscillation":
        settings = bp.BpSettings(term=bp.TERM_BOTH, iter_cap=40, scale=12, shift=1, stable=0,
                                 osc=2, noprog=0)
        jobs = [find_job(rng, settings, bp.CLASS_OSCILLATION)]
        wanted, iters = bp.CLASS_OSCILLATION, None
    elif case == "no_progress":
        settings = bp.BpSettings(term=bp.TERM_BOTH, iter_cap=30, scale=12, shift=1, stable=0,
                                 osc=0, noprog=3)
        jobs = [wrong_rnti_job(rng, settings, name="no progress"),
                find_job(rng, replace(settings, noprog=4), bp.CLASS_UNCONVERGED,
                         snrs=(-4.0, -3.0))]
        wanted, iters = bp.CLASS_UNCONVERGED, 5
    elif case == "cap":
        settings = bp.BpSettings(term=bp.TERM_BOTH, iter_cap=7, scale=12, shift=1, stable=0,
                                 osc=0, noprog=0)
        jobs = [wrong_rnti_job(rng, settings, K=100, E=600, name="cap 7"),
                wrong_rnti_job(rng, bp.BpSettings(term=bp.TERM_CRC, iter_cap=1, scale=16, shift=0,
                                                  stable=0, osc=0, noprog=0), name="cap 1")]
        wanted, iters = bp.CLASS_UNCONVERGED, 7
    else:
        # Every LLR in [-1, +1] and a shift of 2: the input is all zero
        settings = bp.BpSettings(term=bp.TERM_BOTH, iter_cap=10, scale=12, shift=2, stable=2,
                                 osc=2, noprog=4)
        weak = rng.integers(-1, 2, 512)
        weak[3] = -1
        jobs = [slot_job(rng, JOB_PBCH, 9, 56, chains.PBCH_E, weak, settings, name="weak PBCH"),
                slot_job(rng, JOB_PBCH, 9, 56, chains.PBCH_E, weak,
                         bp.BpSettings(term=bp.TERM_BOTH, iter_cap=3, scale=12, shift=1, stable=2,
                                       osc=2, noprog=4), name="weak PBCH shift 1")]
        wanted, iters = bp.CLASS_NOT_RUN, 0
    assert jobs[0].expected.cls == wanted, jobs[0].expected.cls
    if iters is not None:
        assert jobs[0].expected.iters == iters, jobs[0].expected.iters
    watchdog = Watchdog(dut, CYCLES_PER_JOB * len(jobs))
    failures = await run_jobs(dut, bench, jobs)
    watchdog.stop()
    assert failures == 0, f"{failures} of {len(jobs)} jobs differ from the model"
    if case == "not_run":
        assert jobs[0].result["status"] == ST_NOT_FOUND and not jobs[0].beats
        assert jobs[1].expected.cls != bp.CLASS_NOT_RUN


@cocotb.test()
async def test_watchdog(dut):
    """A small WDOG_BP ends a long job as class watchdog with the iterations
    completed; the next job with the full limit decodes normally."""
    rng = np.random.default_rng(150)
    bench = BpBench(dut, rng, store_stall=0.0)
    await bench.start()
    long_run = bp.BpSettings(term=bp.TERM_BOTH, iter_cap=63, scale=12, shift=1, stable=0, osc=0,
                             noprog=0)
    watchdog = Watchdog(dut, CYCLES_PER_JOB * 12)
    failures = 0
    for limit, K, E in [(0, 64, 216), (40, 64, 216), (300, 64, 216), (1000, 164, 864),
                        (2500, 56, 864)]:
        job = wrong_rnti_job(rng, long_run, K=K, E=E, name=f"wdog {limit}")
        assert job.expected.iters == 63
        pulses = bench.wdog_pulses
        await bench.write_tables(job.tables)
        await bench.offer(job, wdog=limit)
        await bench.result(job)
        if check_cut_short(job, dut._log, ST_NOT_FOUND, bp.CLASS_WATCHDOG):
            failures += 1
        assert bench.wdog_pulses == pulses + 1, "one wdog_pulse per expiry"
        waited = job.first_valid_cycle - job.accept_cycle
        assert waited >= limit, f"result {waited} cycles after acceptance, limit {limit}"
        assert waited <= limit + 64, f"result {waited} cycles after acceptance, limit {limit}"
        if limit >= 1000:
            assert job.result["iters"] > 0
        follow = random_dci_job(rng, random_settings(rng), snr_db=0.0, name=f"after wdog {limit}")
        await bench.run(follow)
        if check_job(follow, dut._log):
            failures += 1
        assert bench.wdog_pulses == pulses + 1
    watchdog.stop()
    assert failures == 0


# ---------------------------------------------------------------------------
# Input shift and scaling
# ---------------------------------------------------------------------------
@cocotb.test()
@cocotb.parametrize(shift=[0, 1, 2])
async def test_shift(dut, shift):
    rng = np.random.default_rng(160 + shift)
    bench = BpBench(dut, rng)
    await bench.start()
    jobs = [random_dci_job(rng, random_settings(rng, shift=shift, iter_cap=15),
                           snr_db=float(rng.uniform(-2.0, 3.0)), name=f"shift{shift} {number}")
            for number in range(6)]
    # Weak LLRs: a shift of 2 clears them, 0 and 1 keep them
    weak = rng.integers(-1, 2, 256)
    weak[0] = 1
    jobs.append(slot_job(rng, JOB_DCI, 8, 64, 216, weak, random_settings(rng, shift=shift),
                         rntis=[0x4601], name=f"weak shift{shift}"))
    watchdog = Watchdog(dut, CYCLES_PER_JOB * len(jobs))
    failures = await run_jobs(dut, bench, jobs)
    watchdog.stop()
    assert failures == 0, f"{failures} of {len(jobs)} jobs differ from the model"
    assert (jobs[-1].expected.cls == bp.CLASS_NOT_RUN) == (shift == 2)


@cocotb.test()
@cocotb.parametrize(scale=[1, 5, 8, 11, 14, 16])
async def test_scales(dut, scale):
    rng = np.random.default_rng(170 + scale)
    bench = BpBench(dut, rng)
    await bench.start()
    jobs = [random_dci_job(rng, random_settings(rng, scale=scale, iter_cap=12),
                           snr_db=float(rng.uniform(-1.0, 3.0)) if number else None,
                           name=f"scale{scale} {number}")
            for number in range(5)]
    watchdog = Watchdog(dut, CYCLES_PER_JOB * len(jobs))
    failures = await run_jobs(dut, bench, jobs)
    watchdog.stop()
    assert failures == 0, f"{failures} of {len(jobs)} jobs differ from the model"


# ---------------------------------------------------------------------------
# PBCH
# ---------------------------------------------------------------------------
@cocotb.test()
async def test_pbch(dut):
    """PBCH ignores the RNTI count and RNTIs, and checks CRC24C without scrambling."""
    rng = np.random.default_rng(180)
    bench = BpBench(dut, rng)
    await bench.start()
    jobs = []
    for number in range(6):
        snr = None if number < 2 else float(rng.uniform(-10.0, -6.0))
        settings = random_settings(rng, iter_cap=20)
        jobs.append(pbch_job(rng, settings, snr_db=snr, rnti_cnt=int(rng.integers(0, 5)),
                             name=f"pbch{number}"))
    watchdog = Watchdog(dut, CYCLES_PER_JOB * len(jobs))
    failures = await run_jobs(dut, bench, jobs)
    watchdog.stop()
    assert failures == 0, f"{failures} of {len(jobs)} jobs differ from the model"
    assert jobs[0].expected.found and jobs[1].expected.found


def zero_counted(job, attempts):
    """The first beat of the given attempts whose word is all-zero information
    bits that the CRC test would count (second test passed, and the G-matrix
    test too outside TERM CRC)."""
    info = [int(p) for p in job.tables.info_positions]
    term = job.settings.term
    for it in job.expected.trace:
        if it.attempt not in attempts or any(it.u[p] for p in info):
            continue
        second = it.g_pass or (it.t > 1 and it.flips == 0)
        if second and (term == bp.TERM_CRC or it.g_pass):
            return it
    return None


# source, slot seed, settings, attempts with the word, attempts without it
OPEN_LIST = dict(bp_list=3, amp=2, gate_flips=bp.FLIPS_MAX, gate_conv=1, gate_osc=1)
ZERO_WORD_CASES = {
    "weak K+8 shift0 crc": ("weak K+8", 1, dict(term=bp.TERM_CRC, shift=0), (0,), ()),
    "weak K+8 shift1 crc": ("weak K+8", 2, dict(term=bp.TERM_CRC, shift=1), (0,), ()),
    "weak one 2 shift2 both": ("weak K+8, one 2", 3, dict(term=bp.TERM_BOTH, shift=2), (0,), ()),
    "awgn -20 dB shift2 crc": ("awgn -20.00 dB", 4, dict(term=bp.TERM_CRC, shift=2), (0,), ()),
    "weak K+8 shift2 list": ("weak K+8", 11, dict(term=bp.TERM_CRC, shift=2, **OPEN_LIST),
                             (1, 2, 3), (0,)),
}


def zero_word_job(rng, name, tries=12):
    source, seed, fixed, having, lacking = ZERO_WORD_CASES[name]
    settings = replace(bp_target.SETTINGS, **fixed)
    data = far_weak.candidate_bytes("pbch", source, tries, np.random.default_rng(seed))
    slots, empty = ratercv.recover(data, chains.PBCH_PAYLOAD + 24, 512)
    for number in np.flatnonzero(~empty):
        job = slot_job(rng, JOB_PBCH, 9, chains.PBCH_PAYLOAD + 24, chains.PBCH_E,
                       slots[number], settings, name=f"{name} {number}")
        if zero_counted(job, having) is not None and zero_counted(job, lacking) is None:
            return job
    raise AssertionError(f"{name}: no slot with a counted all-zero word in {tries}")


@cocotb.test()
async def test_pbch_zero_word(dut):
    """Weak PBCH slots whose BP words include the all-zero word with its second
    test passed: that word never counts, so no job resolves as the zero MIB."""
    rng = np.random.default_rng(185)
    bench = BpBench(dut, rng)
    await bench.start()
    jobs = [zero_word_job(rng, name) for name in ZERO_WORD_CASES]
    for name, job in zip(ZERO_WORD_CASES, jobs):
        step = zero_counted(job, ZERO_WORD_CASES[name][3])
        assert step.crc_pass == 0, f"{job.name}: the all-zero word passed the CRC test"
        assert not job.expected.found, f"{job.name}: the model resolved the job"
    watchdog = Watchdog(dut, CYCLES_PER_JOB * 4 * len(jobs))
    failures = await run_jobs(dut, bench, jobs)
    watchdog.stop()
    assert failures == 0, f"{failures} of {len(jobs)} jobs differ from the model"


# ---------------------------------------------------------------------------
# Store errors, abort and reset
# ---------------------------------------------------------------------------
@cocotb.test()
async def test_ecc(dut):
    """An uncorrectable row ends the job with ERR_ECC; the same job with a
    corrected row decodes as the model says."""
    rng = np.random.default_rng(190)
    bench = BpBench(dut, rng)
    await bench.start()
    watchdog = Watchdog(dut, CYCLES_PER_JOB * 8)
    failures = 0
    for number in range(3):
        job = random_dci_job(rng, random_settings(rng, iter_cap=10), snr_db=1.0,
                             name=f"ecc{number}")
        rows = 1 << (job.log2n - 4)
        bench.uncorrectable = {(job.slot, int(rng.integers(0, rows)))}
        result = await bench.run(job)
        bench.uncorrectable = set()
        assert result["status"] == ST_ERR_ECC, result
        assert result["found"] == 0 and result["payload"] == 0, result
        assert len(job.beats) == result["iters"], "trace beats differ from res_iters"
        retry = job.again(name=f"ecc{number} retry")
        bench.corrected = {(job.slot, int(rng.integers(0, rows)))}
        await bench.run(retry)
        bench.corrected = set()
        if check_job(retry, dut._log):
            failures += 1
    watchdog.stop()
    assert failures == 0


@cocotb.test()
async def test_abort(dut):
    """Abort from the load to late iterations; the next job decodes normally."""
    rng = np.random.default_rng(200)
    bench = BpBench(dut, rng)
    await bench.start()
    long_run = bp.BpSettings(term=bp.TERM_BOTH, iter_cap=40, scale=12, shift=1, stable=0, osc=0,
                             noprog=0)
    watchdog = Watchdog(dut, CYCLES_PER_JOB * 20)
    failures = 0
    for delay in [0, 1, 3, 10, 30, 45, 100, 250, 700, 1500]:
        job = wrong_rnti_job(rng, long_run, K=164, E=864, name=f"abort{delay}")
        await bench.write_tables(job.tables)
        await bench.offer(job)
        for _ in range(delay):
            await RisingEdge(dut.clk)
        await bench.pulse_abort()
        result = await bench.result(job)
        if check_cut_short(job, dut._log, ST_ABORTED):
            failures += 1
        assert job.first_valid_cycle - job.accept_cycle <= delay + 16, (
            "the aborted job ended late")
        follow = random_dci_job(rng, random_settings(rng, iter_cap=10),
                                snr_db=float(rng.uniform(-1.0, 2.0)), name=f"after abort{delay}")
        await bench.run(follow)
        if check_job(follow, dut._log):
            failures += 1
    watchdog.stop()
    assert failures == 0


@cocotb.test()
async def test_reset(dut):
    """Reset in mid-iteration, ports quiet in reset, and a table write and job in
    the first cycle after it."""
    rng = np.random.default_rng(210)
    bench = BpBench(dut, rng)
    await bench.start()
    long_run = bp.BpSettings(term=bp.TERM_BOTH, iter_cap=30, scale=12, shift=1, stable=0, osc=0,
                             noprog=0)
    watchdog = Watchdog(dut, CYCLES_PER_JOB * 16)
    failures = 0
    for delay in [5, 20, 60, 137, 300, 801, 1500]:
        job = wrong_rnti_job(rng, long_run, K=int(rng.integers(36, 165)), E=864,
                             name=f"cut{delay}")
        task = cocotb.start_soon(bench.run(job))
        for _ in range(delay):
            await RisingEdge(dut.clk)
        task.cancel()
        quiet = await bench.reset_now()
        assert quiet, "a port offered or accepted a transfer in reset"
        follow = random_dci_job(rng, random_settings(rng, iter_cap=12),
                                snr_db=float(rng.uniform(-1.0, 2.0)), name=f"after cut{delay}")
        await bench.write_tables(follow.tables, at_once=True)
        await bench.offer(follow)
        await bench.result(follow)
        if check_job(follow, dut._log):
            failures += 1
    watchdog.stop()
    assert failures == 0


# ---------------------------------------------------------------------------
# Code sizes and iteration time
# ---------------------------------------------------------------------------
SHAPES = [(30, 32), (32, 32), (25, 32), (36, 64), (50, 100), (40, 128), (80, 200), (64, 216),
          (100, 256), (164, 432), (164, 864), (36, 864)]


@cocotb.test()
async def test_sizes(dut):
    """Every N from 32 to 512 (to 2^BP_LOG2N_MAX), noise-free and noisy."""
    rng = np.random.default_rng(220)
    bench = BpBench(dut, rng)
    await bench.start()
    jobs = []
    for K, E in [(K, E) for K, E in SHAPES if select_n(K, E, 9) <= 1 << LOG2N_MAX]:
        settings = random_settings(rng, iter_cap=12)
        jobs.append(dci_job(rng, K=K, E=E, settings=settings, name=f"K{K}E{E}"))
        jobs.append(dci_job(rng, K=K, E=E, settings=settings, snr_db=0.0, name=f"K{K}E{E}noisy"))
    watchdog = Watchdog(dut, CYCLES_PER_JOB * len(jobs))
    failures = await run_jobs(dut, bench, jobs)
    watchdog.stop()
    assert sorted({job.log2n for job in jobs}) == list(range(5, LOG2N_MAX + 1))
    assert failures == 0, f"{failures} of {len(jobs)} jobs differ from the model"


@cocotb.test()
async def test_iteration_time(dut):
    """Cycles between trace beats against 2n (ceil(N/256) + 3), for N = 32 to 512."""
    rng = np.random.default_rng(230)
    bench = BpBench(dut, rng, store_stall=0.0, result_stall=0.0)
    await bench.start()
    settings = bp.BpSettings(term=bp.TERM_BOTH, iter_cap=8, scale=12, shift=1, stable=0, osc=0,
                             noprog=0)
    watchdog = Watchdog(dut, CYCLES_PER_JOB * 6)
    worst = {}
    for K, E in [(30, 32), (36, 64), (40, 128), (64, 216), (164, 864)]:
        job = wrong_rnti_job(rng, settings, K=K, E=E, name=f"time K{K}E{E}")
        await bench.run(job)
        assert not check_job(job, dut._log)
        gaps = [b["cycle"] - a["cycle"] for a, b in zip(job.beats, job.beats[1:])]
        load = job.beats[0]["cycle"] - job.accept_cycle
        worst[job.N] = max(gaps)
        dut._log.info("BP iteration N=%d: %d cycles (bound %d), first beat %d cycles after "
                      "acceptance", job.N, max(gaps), iteration_bound(job.log2n), load)
    watchdog.stop()
    for N, cycles in worst.items():
        assert cycles <= iteration_bound(N.bit_length() - 1), (N, cycles)
