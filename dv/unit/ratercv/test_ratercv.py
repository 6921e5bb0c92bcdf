# ---------------------------------------------------------------------------
# test_ratercv.py : rate recovery against the bit-exact model
# ---------------------------------------------------------------------------
import random

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

from ratercv_env import (RESP_DECERR, RESP_OKAY, RESP_SLVERR, AddressPool, Job,
                         RateRecoveryBench, k_for_mode, random_llrs)
from tmg_model import ratercv as model
from tmg_model.ratematch import buffer_positions

E_MAX = 8192
SHIFTS = range(model.SHIFT_MIN, model.SHIFT_MAX + 1)


def make_job(rng, pool, log2n, e, k, slot=None, link=False, low=-128, high=127, quant=0,
             target=model.TARGET_RESET):
    primary = random_llrs(rng, e, low, high)
    job = Job(slot=rng.randrange(8) if slot is None else slot, log2n=log2n, e=e, k=k,
              primary=primary, in_addr=pool.take(e), quant=quant, target=target)
    if link:
        job.linked = random_llrs(rng, e, low, high)
        job.link_addr = pool.take(e)
    return job


def random_job(rng, pool, link=None, quant=0, mode=None):
    log2n = rng.randint(5, 9)
    n = 1 << log2n
    mode = mode or rng.choice(["puncturing", "shortening", "repetition"])
    if mode == "repetition":
        e = rng.randint(n, min(E_MAX, 6 * n))
        k = rng.randint(1, n)
    elif mode == "puncturing":
        e = rng.randint(3, n - 1)
        k = k_for_mode(rng, mode, e, n)
    else:
        e = rng.randint(1, n - 1)
        k = k_for_mode(rng, mode, e, n)
    if link is None:
        link = rng.random() < 0.3
    job = make_job(rng, pool, log2n, e, k, link=link, quant=quant)
    if quant:
        # Narrow ranges of magnitude reach every shift with any M
        job.target = rng.randrange(32)
        scale = rng.choice([2, 8, 32, 128])
        job.primary = np.clip(job.primary * scale // 128, -128, 127)
        if link:
            job.linked = np.clip(job.linked * scale // 128, -128, 127)
    return job


# ---------------------------------------------------------------------------
# Every start offset mod 16 in every mode and every N
# ---------------------------------------------------------------------------
@cocotb.test()
@cocotb.parametrize(log2n=[5, 6, 7, 8, 9])
async def test_offsets(dut, log2n):
    rng = random.Random(100 + log2n)
    bench = RateRecoveryBench(dut, rng, rsp_stall=0.1, store_stall=0.1)
    await bench.start()
    pool = AddressPool(rng)
    n = 1 << log2n
    for residue in range(16):
        # puncturing starts at position N - E
        choices = [e for e in range(3, n) if (n - e) % 16 == residue]
        e = rng.choice(choices)
        job = make_job(rng, pool, log2n, e, k_for_mode(rng, "puncturing", e, n))
        assert job.mode == "puncturing"
        await bench.run_job(job)

        # shortening ends with a partial beat of E mod 16 LLRs
        choices = [e for e in range(1, n) if e % 16 == residue]
        e = rng.choice(choices)
        job = make_job(rng, pool, log2n, e, k_for_mode(rng, "shortening", e, n))
        assert job.mode == "shortening"
        await bench.run_job(job)

        # repetition wraps the circular buffer mid-beat when E mod 16 is not 0
        choices = [e for e in range(n, min(E_MAX, 3 * n + 16) + 1) if e % 16 == residue]
        e = rng.choice(choices)
        job = make_job(rng, pool, log2n, e, rng.randint(1, n))
        assert job.mode == "repetition"
        await bench.run_job(job)


# ---------------------------------------------------------------------------
# Puncturing and shortening boundary, and E around N
# ---------------------------------------------------------------------------
@cocotb.test()
async def test_mode_boundaries(dut):
    rng = random.Random(200)
    bench = RateRecoveryBench(dut, rng, rsp_stall=0.2, store_stall=0.2)
    await bench.start()
    pool = AddressPool(rng)
    for log2n in range(5, 10):
        n = 1 << log2n
        for e in sorted({16, n // 2, n - 16} - {0}):
            if e >= n:
                continue
            # 16K = 7E is puncturing, one more K is shortening
            k = 7 * e // 16
            job = make_job(rng, pool, log2n, e, k)
            assert 16 * k == 7 * e and job.mode == "puncturing"
            await bench.run_job(job)
            job = make_job(rng, pool, log2n, e, k + 1)
            assert job.mode == "shortening"
            await bench.run_job(job)
        for e in (n - 1, n, n + 1, 2 * n, 2 * n + 1):
            k = rng.randint(1, min(e, n))
            await bench.run_job(make_job(rng, pool, log2n, e, k))


# ---------------------------------------------------------------------------
# Repetition with large LLRs saturates every position
# ---------------------------------------------------------------------------
@cocotb.test()
async def test_repetition_saturation(dut):
    rng = random.Random(300)
    bench = RateRecoveryBench(dut, rng, rsp_stall=0.05, store_stall=0.05)
    await bench.start()
    pool = AddressPool(rng)

    # Constant full-scale input
    for value, expect in ((127, 31), (-128, -31), (32, 31), (-32, -31)):
        job = make_job(rng, pool, 5, E_MAX, 20)
        job.primary = np.full(E_MAX, value, dtype=np.int64)
        _, llr, _ = job.expected()
        assert llr == [expect] * 32
        await bench.run_job(job)

    # Large random values: every position saturates on the way, and the
    # result depends on the order of the adds
    for log2n in (5, 7, 9):
        job = make_job(rng, pool, log2n, E_MAX, 64)
        signs = np.array([rng.choice((-1, 1)) for _ in range(E_MAX)], dtype=np.int64)
        job.primary = signs * np.array([rng.randint(40, 128) for _ in range(E_MAX)])
        job.primary = np.clip(job.primary, -128, 127)
        await bench.run_job(job)

    # Linked buffers of opposite sign: the link wins by saturation
    job = make_job(rng, pool, 6, E_MAX, 30, link=True)
    job.primary = np.full(E_MAX, 100, dtype=np.int64)
    job.linked = np.full(E_MAX, -100, dtype=np.int64)
    _, llr, _ = job.expected()
    assert llr == [-31] * 64
    await bench.run_job(job)

    # Order-sensitive pattern: +31, +31, -31 saturates to 0, where the exact
    # sum would be +31
    pattern = np.array([31] * 32 + [31] * 32 + [-31] * 32, dtype=np.int64)
    job = make_job(rng, pool, 5, len(pattern), 10)
    job.primary = pattern
    _, llr, empty = job.expected()
    assert llr == [0] * 32 and empty
    await bench.run_job(job)


# ---------------------------------------------------------------------------
# Linked candidates
# ---------------------------------------------------------------------------
@cocotb.test()
async def test_linked(dut):
    rng = random.Random(400)
    bench = RateRecoveryBench(dut, rng, rsp_stall=0.2, store_stall=0.2, req_stall=0.3)
    await bench.start()
    pool = AddressPool(rng)
    for _ in range(30):
        await bench.run_job(random_job(rng, pool, link=True))


# ---------------------------------------------------------------------------
# Read errors
# ---------------------------------------------------------------------------
@cocotb.test()
async def test_read_errors(dut):
    rng = random.Random(500)
    bench = RateRecoveryBench(dut, rng, rsp_stall=0.2, store_stall=0.2)
    await bench.start()
    pool = AddressPool(rng)
    cases = [
        (RESP_SLVERR, None),
        (RESP_DECERR, None),
        (RESP_SLVERR, RESP_OKAY),
        (RESP_OKAY, RESP_SLVERR),
        (RESP_OKAY, RESP_DECERR),
        (RESP_DECERR, RESP_SLVERR),
        (RESP_SLVERR, RESP_DECERR),
    ]
    for primary_err, link_err in cases:
        for _ in range(2):
            job = random_job(rng, pool, link=link_err is not None)
            job.primary_err = primary_err
            job.link_err = RESP_OKAY if link_err is None else link_err
            await bench.run_job(job)
            # the next job starts from a clean accumulator
            await bench.run_job(random_job(rng, pool))


# ---------------------------------------------------------------------------
# Empty slots
# ---------------------------------------------------------------------------
def zero_sequence(rng, length):
    """Bytes added into one position in order that leave it at 0."""
    sequence = [0] * length
    patterns = ["zeros"]
    if length >= 2:
        patterns.append("cancel")
    if length >= 3:
        patterns.append("saturate")
    pattern = rng.choice(patterns)
    if pattern == "cancel":
        value = rng.choice([-1, 1]) * rng.randint(1, 127)
        sequence[:2] = [value, -value]
    elif pattern == "saturate":
        # +31, +31 saturates at +31, then -31 takes it back to 0
        sign = rng.choice([-1, 1])
        sequence[:3] = [sign * rng.randint(31, 127), sign * rng.randint(31, 127), -sign * 31]
    return sequence


def nonzero_sequence(rng, length):
    """Bytes added into one position in order that leave it nonzero."""
    sequence = [0] * length
    value = rng.choice([-1, 1]) * rng.randint(1, 127)
    if length >= 3 and rng.random() < 0.5:
        sequence[:3] = [value, -value, rng.choice([-1, 1]) * rng.randint(1, 127)]
    else:
        sequence[rng.randrange(length)] = value
    return sequence


def counted_job(rng, pool, log2n, e, k, nonzero, link=False):
    """A job whose slot has exactly `nonzero` nonzero LLRs at its received
    positions, built from per-position add sequences (primary buffer first,
    then the linked one, as the accumulator adds them)."""
    job = make_job(rng, pool, log2n, e, k, link=link)
    n = job.n
    positions = buffer_positions(k, e, n)
    sources = [job.primary] + ([job.linked] if link else [])
    adds = {}
    for source_index in range(len(sources)):
        for index, position in enumerate(positions):
            adds.setdefault(int(position), []).append((source_index, index))
    chosen = set(rng.sample(sorted(adds), nonzero))
    for position, slots in adds.items():
        if position in chosen:
            sequence = nonzero_sequence(rng, len(slots))
        else:
            sequence = zero_sequence(rng, len(slots))
        for (source_index, index), value in zip(slots, sequence):
            sources[source_index][index] = value
    for source in sources:
        assert source.min() >= -128 and source.max() <= 127
    assert job.received_nonzero() == nonzero, (job.received_nonzero(), nonzero)
    return job


@cocotb.test()
async def test_empty_slots(dut):
    """K - 1 and K nonzero received LLRs in every mode, with linked combining
    and sums that cancel, and at the puncturing-to-shortening boundary."""
    rng = random.Random(650)
    bench = RateRecoveryBench(dut, rng, rsp_stall=0.1, store_stall=0.1)
    await bench.start()
    pool = AddressPool(rng)
    cases = [
        # log2n, E, K, link, mode
        (7, 100, 36, False, "puncturing"),
        (9, 300, 56, True, "puncturing"),
        (6, 40, 36, False, "shortening"),
        (8, 200, 164, True, "shortening"),
        (9, 360, 164, False, "shortening"),
        (5, 64, 30, False, "repetition"),
        (6, 200, 56, True, "repetition"),
        (9, 864, 164, False, "repetition"),
        (8, 1000, 100, True, "repetition"),
        (9, 512, 164, True, "repetition"),
        # 16K = 7E is puncturing, one more K is shortening at the same E
        (7, 112, 49, False, "puncturing"),
        (7, 112, 50, False, "shortening"),
        (8, 224, 98, True, "puncturing"),
        (8, 224, 99, True, "shortening"),
        (9, 352, 154, False, "puncturing"),
        (9, 352, 155, False, "shortening"),
    ]
    for log2n, e, k, link, mode in cases:
        for nonzero, empty in ((k - 1, True), (k, False), (0, True), (min(e, 1 << log2n), False)):
            job = counted_job(rng, pool, log2n, e, k, nonzero, link=link)
            assert job.mode == mode, (log2n, e, k, job.mode)
            assert job.expected()[2] == empty
            await bench.run_job(job)

    # Shortened positions hold +31 and never count: zeros are empty
    job = make_job(rng, pool, 7, 100, 60)
    job.primary = np.zeros(100, dtype=np.int64)
    assert job.mode == "shortening" and job.expected()[2]
    await bench.run_job(job)

    # One nonzero LLR among zeros
    job = make_job(rng, pool, 9, 512, 100)
    job.primary = np.zeros(512, dtype=np.int64)
    job.primary[rng.randrange(512)] = -1
    assert job.expected()[2]
    await bench.run_job(job)

    # An empty job after a full one, and a full one after an empty one
    for primary in (None, np.zeros(600, dtype=np.int64), None):
        job = make_job(rng, pool, 9, 600, 100)
        if primary is not None:
            job.primary = primary
        await bench.run_job(job)


@cocotb.test()
async def test_all_zero(dut):
    """All-zero slots are empty in every mode."""
    rng = random.Random(600)
    bench = RateRecoveryBench(dut, rng, rsp_stall=0.1, store_stall=0.1)
    await bench.start()
    pool = AddressPool(rng)
    values = [rng.randint(-20, 20) for _ in range(64)]
    cases = [
        (7, 100, 20, np.zeros(100, dtype=np.int64)),
        (7, 100, 60, np.zeros(100, dtype=np.int64)),
        (6, 128, 30, np.array(values + [-v for v in values], dtype=np.int64)),
        (9, 8192, 164, np.zeros(8192, dtype=np.int64)),
    ]
    for log2n, e, k, primary in cases:
        job = make_job(rng, pool, log2n, e, k)
        job.primary = primary
        assert job.expected()[2]
        await bench.run_job(job)


# ---------------------------------------------------------------------------
# Random jobs with heavy stalls
# ---------------------------------------------------------------------------
@cocotb.test()
async def test_random_stalls(dut):
    rng = random.Random(700)
    bench = RateRecoveryBench(dut, rng, rsp_stall=0.5, store_stall=0.6, req_stall=0.5,
                              done_stall=0.5, max_latency=20)
    await bench.start()
    pool = AddressPool(rng)
    for _ in range(40):
        await bench.run_job(random_job(rng, pool))


# ---------------------------------------------------------------------------
# Back-to-back jobs without stalls
# ---------------------------------------------------------------------------
@cocotb.test()
async def test_throughput(dut):
    rng = random.Random(800)
    bench = RateRecoveryBench(dut, rng, max_latency=0)
    await bench.start()
    pool = AddressPool(rng)
    for log2n, e in ((9, 8192), (9, 512), (8, 256), (5, 1024)):
        job = make_job(rng, pool, log2n, e, 40)
        cycles = await bench.run_job(job)
        beats = e // 16
        # fetch, flush, de-interleaved drain, done; the drain takes two cycles
        # for some rows below N = 512
        rows = (1 << log2n) // 16
        bound = beats + 2 * rows + 24
        assert cycles <= bound, f"N={1 << log2n} E={e}: {cycles} cycles, bound {bound}"
        dut._log.info("N=%d E=%d: %d cycles from start to done", 1 << log2n, e, cycles)


# ---------------------------------------------------------------------------
# Reset in mid-traffic, then a start in the first cycle after it
# ---------------------------------------------------------------------------
async def check_reset_outputs(dut, cycles):
    for _ in range(cycles):
        await RisingEdge(dut.clk)
        for name in ("rr_start_ready", "rr_done_valid", "llr_rd_req_valid",
                     "llr_rd_rsp_ready", "st_wr_valid"):
            assert int(getattr(dut, name).value) == 0, f"{name} high in reset"


@cocotb.test()
@cocotb.parametrize(phase=["fetch", "drain", "done"])
async def test_reset_mid_job(dut, phase):
    rng = random.Random(900 + ["fetch", "drain", "done"].index(phase))
    bench = RateRecoveryBench(dut, rng, rsp_stall=0.3, store_stall=0.5, done_stall=0.0)
    await bench.start()
    pool = AddressPool(rng)
    for index in range(4):
        job = make_job(rng, pool, 9, 2000, 100, link=True, quant=index % 2,
                       target=rng.randrange(32))
        bench.rows.clear()
        await bench.issue(job)
        for _ in range(5000):
            await RisingEdge(dut.clk)
            if phase == "fetch" and bench.beats_taken > 20:
                break
            if phase == "drain" and len(bench.rows) > 3:
                break
            if phase == "done" and int(dut.rr_done_valid.value):
                break
        else:
            raise AssertionError(f"watchdog: phase {phase} not reached")
        dut.rr_done_ready.value = 0
        bench.done_stall = 1.0
        dut.rst_n.value = 0
        await check_reset_outputs(dut, 3)
        bench.done_stall = 0.0
        await bench.reset(1)
        # start offered in the first cycle after reset
        await bench.run_job(random_job(rng, pool, quant=rng.randrange(2)))


# ---------------------------------------------------------------------------
# Adaptive mode
# ---------------------------------------------------------------------------
def bytes_with_sum(rng, count, total, negative_full=False):
    """Signed bytes whose saturated magnitudes sum to exactly `total`."""
    assert 0 <= total <= 127 * count
    magnitudes = [total // count + (1 if index < total % count else 0) for index in range(count)]
    for _ in range(count):
        # move magnitude between two bytes, keeping the sum
        first, second = rng.randrange(count), rng.randrange(count)
        amount = rng.randint(0, min(magnitudes[first], 127 - magnitudes[second]))
        magnitudes[first] -= amount
        magnitudes[second] += amount
    values = []
    for magnitude in magnitudes:
        if magnitude == 127 and negative_full and rng.random() < 0.5:
            values.append(-128)
        else:
            values.append(rng.choice((-1, 1)) * magnitude)
    return np.array(values, dtype=np.int64)


def magnitude_sum(job):
    """S of the specification, from the bytes as the testbench places them."""
    sources = [job.primary] + ([job.linked] if job.linked is not None else [])
    return sum(int(np.abs(np.clip(source, -127, 127)).sum()) for source in sources)


def quant_job(rng, pool, log2n, e, k, target, total, link=False):
    """A job of the adaptive mode whose magnitude sum S is `total`."""
    job = make_job(rng, pool, log2n, e, k, link=link, quant=1, target=target)
    if link:
        first = rng.randint(max(0, total - 127 * e), min(total, 127 * e))
        job.primary = bytes_with_sum(rng, e, first, negative_full=True)
        job.linked = bytes_with_sum(rng, e, total - first, negative_full=True)
    else:
        job.primary = bytes_with_sum(rng, e, total, negative_full=True)
    assert magnitude_sum(job) == total
    return job


def shift_range(positions, target, shift, limit):
    """The magnitude sums that give `shift`, as (low, high) inclusive."""
    low = 0 if shift == model.SHIFT_MIN else (positions * target << (shift + 2)) // 4
    if shift == model.SHIFT_MAX:
        high = limit
    else:
        high = -(-(positions * target << (shift + 3)) // 4) - 1
    return low, min(high, limit)


MODE_CASES = [
    # mode, log2n, E, K
    ("repetition", 6, 200, 30),
    ("repetition", 9, 700, 100),
    ("puncturing", 7, 100, 30),
    ("puncturing", 9, 300, 120),
    ("shortening", 6, 40, 30),
    ("shortening", 8, 200, 150),
]


@cocotb.test()
async def test_quant_every_shift(dut):
    """Every shift in every rate-matching mode, with the sum at both ends of
    its range, ties of 4S = P M 2^(j + 2) included."""
    rng = random.Random(1000)
    bench = RateRecoveryBench(dut, rng, rsp_stall=0.1, store_stall=0.1)
    await bench.start()
    pool = AddressPool(rng)
    for mode, log2n, e, k in MODE_CASES:
        n = 1 << log2n
        positions = min(e, n)
        for link in (False, True):
            limit = 127 * e * (2 if link else 1)
            # the largest M that still reaches s = 4
            target = min(31, limit // (16 * positions))
            for shift in SHIFTS:
                low, high = shift_range(positions, target, shift, limit)
                assert low <= high, (mode, shift, low, high)
                for total in sorted({low, high, rng.randint(low, high)}):
                    job = quant_job(rng, pool, log2n, e, k, target, total, link=link)
                    assert job.mode == mode
                    assert job.expected_shift() == shift, (mode, shift, total)
                    await bench.run_job(job)


@cocotb.test()
async def test_quant_ties(dut):
    """4S exactly P M 2^(j + 2) gives s = j, one less gives j - 1."""
    rng = random.Random(1100)
    bench = RateRecoveryBench(dut, rng)
    await bench.start()
    pool = AddressPool(rng)
    for mode, log2n, e, k in MODE_CASES:
        positions = min(e, 1 << log2n)
        for shift in SHIFTS:
            if shift == model.SHIFT_MIN:
                continue
            # M a multiple of 4 makes P M 2^j an integer for j >= -2
            target = 4 * rng.randint(1, 7)
            while (positions * target << (shift + 2)) // 4 > 127 * e:
                target -= 4
            if target == 0:
                continue
            tie = (positions * target << (shift + 2)) // 4
            for total, want in ((tie, shift), (tie - 1, shift - 1)):
                job = quant_job(rng, pool, log2n, e, k, target, total)
                assert 4 * magnitude_sum(job) - (positions * target << (shift + 2)) == 4 * (total - tie)
                assert job.expected_shift() == want
                await bench.run_job(job)


@cocotb.test()
async def test_quant_saturation_order(dut):
    """The accumulator saturates at +-511 at every add, primary first."""
    rng = random.Random(1200)
    bench = RateRecoveryBench(dut, rng, rsp_stall=0.1)
    await bench.start()
    pool = AddressPool(rng)
    n = 32

    # Primary +127 four times at one position, linked +127 then -127 three
    # times: 508, 511 (saturated), 384, 257, 130. The exact sum would be 254.
    for target, position in ((1, 0), (0, 5), (2, 31), (31, 17)):
        job = make_job(rng, pool, 5, 4 * n, 20, link=True, quant=1, target=target)
        job.primary = np.zeros(4 * n, dtype=np.int64)
        job.linked = np.zeros(4 * n, dtype=np.int64)
        job.primary[position::n] = 127
        job.linked[position::n] = [127, -127, -127, -128]
        llr, _, shift = job.recover()
        codeword = int(np.flatnonzero(np.asarray(llr) != 0)[0])
        assert int(model.apply_gain(130, shift)) == llr[codeword]
        if shift > 0:
            assert int(model.apply_gain(254, shift)) != llr[codeword]
        await bench.run_job(job)

    # Full-scale bytes of both signs, with -128 read as -127, in every mode
    for mode, log2n, e, k in MODE_CASES:
        for fill in (127, -128, -127):
            job = make_job(rng, pool, log2n, e, k, link=rng.random() < 0.5, quant=1,
                           target=rng.randrange(32))
            job.primary = np.full(e, fill, dtype=np.int64)
            await bench.run_job(job)

    # Saturating walks: long repetition at the bound and back
    for log2n in (5, 6):
        e = E_MAX
        job = make_job(rng, pool, log2n, e, 10, link=True, quant=1, target=rng.randrange(32))
        half = e // 2
        job.primary = np.concatenate([np.full(half, 127), np.full(e - half, -128)])
        job.linked = random_llrs(rng, e)
        await bench.run_job(job)


@cocotb.test()
async def test_quant_empty_by_shift(dut):
    """Repetition sums that cancel to small values: K nonzero before the gain
    and fewer than K after it."""
    rng = random.Random(1300)
    bench = RateRecoveryBench(dut, rng, rsp_stall=0.1, store_stall=0.1)
    await bench.start()
    pool = AddressPool(rng)
    for log2n, link in ((5, False), (6, True), (9, False)):
        n = 1 << log2n
        e = 2 * n
        k = n // 2
        for survivors, empty in ((k - 1, True), (k, False)):
            job = make_job(rng, pool, log2n, e, k, link=link, quant=1, target=1)
            residues = [rng.randint(8, 40) for _ in range(survivors)]
            residues += [rng.randint(1, 7) for _ in range(n - survivors)]
            rng.shuffle(residues)
            signs = np.array([rng.choice((-1, 1)) for _ in range(n)])
            big = np.array([rng.randint(90, 127) for _ in range(n)])
            residue = signs * np.array(residues)
            job.primary = np.concatenate([signs * big, residue - signs * big])
            if link:
                job.linked = np.zeros(e, dtype=np.int64)
            before = np.zeros(n, dtype=np.int64)
            for source in (job.primary, job.linked if link else np.zeros(e, dtype=np.int64)):
                for index, value in enumerate(source):
                    before[index % n] = np.clip(before[index % n] + value, -511, 511)
            assert np.count_nonzero(before) == n >= k
            llr, model_empty, shift = job.recover()
            assert shift == 4 and bool(model_empty) == empty
            assert np.count_nonzero(llr) == survivors
            await bench.run_job(job)


@cocotb.test()
async def test_quant_target_zero(dut):
    """M = 0 gives s = 4 for every sum, zeros included."""
    rng = random.Random(1400)
    bench = RateRecoveryBench(dut, rng, rsp_stall=0.2, store_stall=0.2)
    await bench.start()
    pool = AddressPool(rng)
    for mode, log2n, e, k in MODE_CASES:
        for scale in (0, 4, 128):
            job = make_job(rng, pool, log2n, e, k, quant=1, target=0)
            job.primary = job.primary * scale // 128
            assert job.expected_shift() == 4
            await bench.run_job(job)


@cocotb.test()
async def test_quant_random(dut):
    """Random jobs, the mode mixed job by job, with stalls and read errors."""
    rng = random.Random(1500)
    bench = RateRecoveryBench(dut, rng, rsp_stall=0.4, store_stall=0.4, req_stall=0.3,
                              done_stall=0.3, max_latency=10)
    await bench.start()
    pool = AddressPool(rng)
    shifts = set()
    for _ in range(80):
        job = random_job(rng, pool, quant=rng.randrange(2))
        if rng.random() < 0.1:
            job.primary_err = rng.choice([RESP_SLVERR, RESP_DECERR])
        shifts.add((job.quant, job.expected_shift()))
        await bench.run_job(job)
    dut._log.info("modes and shifts seen: %s", sorted(shifts))


@cocotb.test()
async def test_quant_latency(dut):
    """Cycles from the last beat to the first store row, in both modes."""
    rng = random.Random(1600)
    bench = RateRecoveryBench(dut, rng, max_latency=0)
    await bench.start()
    pool = AddressPool(rng)
    gaps = {}
    for quant in (0, 1):
        for log2n, e in ((9, 8192), (9, 512), (8, 256), (5, 1024), (7, 100)):
            job = make_job(rng, pool, log2n, e, 40, quant=quant, target=rng.randrange(32))
            await bench.run_job(job)
            first_row = min(cycle for _, _, _, cycle in bench.rows)
            gaps[(quant, log2n, e)] = first_row - bench.last_beat_cycle
    dut._log.info("last beat to first row, cycles: %s", gaps)
    for log2n, e in ((9, 8192), (9, 512), (8, 256), (5, 1024), (7, 100)):
        # the shift choice overlaps the drain's address stages
        assert gaps[(1, log2n, e)] == gaps[(0, log2n, e)], gaps
