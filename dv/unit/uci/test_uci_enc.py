# ---------------------------------------------------------------------------
# test_uci_enc.py : UCI encoder against the bit-exact model
# ---------------------------------------------------------------------------

import random

import cocotb
from cocotb.triggers import RisingEdge

from tb.defs import D
from tmg_model import uci as model
from uci_env import RESP_DECERR, RESP_OKAY, RESP_SLVERR, WRITE_STATUS, UciBench, UciJob

PAYLOAD_BASE = 0x12_3450_0000
OUTPUT_BASE = 0x0A_0000_0000
OUTPUT_STRIDE = 0x1000
LARGEST = (1706, 8192, 10)
LONGEST = (1706, 16383, 10)
# Cycle bounds of the interface specification, no bus stalls
LARGEST_BOUND = 600
LONGEST_BOUND = 900
WDOG_UCI_RESET = 0x10000
WDOG_SLACK = 8
ABORT_SAMPLE_CYCLES = 2


class Factory:
    """Jobs with random payloads at unaligned payload addresses."""

    def __init__(self, rng):
        self.rng = rng
        self.count = 0

    def job(self, A, E, log2n, offset=None, read_err=RESP_OKAY, write_err=RESP_OKAY,
            label=""):
        rng = self.rng
        plan = model.plan(A, E, log2n)
        assert plan.valid, f"A={A} E={E} N={plan.N} fails the code-block rule"
        payload = bytearray(rng.getrandbits(8) for _ in range(plan.in_bytes))
        offset = rng.randrange(16) if offset is None else offset
        self.count += 1
        return UciJob(A=A, E=E, log2n=log2n, payload=bytes(payload),
                      in_addr=PAYLOAD_BASE + 0x4000 * self.count + offset,
                      out_addr=OUTPUT_BASE + OUTPUT_STRIDE * self.count,
                      rob=self.count % D.ROB_NP_DEPTH, index=self.count % 1024,
                      read_err=read_err, write_err=write_err, label=label)

    def random_job(self, A=None, log2n=None, mode=None, **fields):
        rng = self.rng
        for _ in range(10_000):
            a = A if A is not None else rng.choice([rng.randint(12, 19), rng.randint(20, 1706)])
            n = log2n if log2n is not None else rng.randint(5, 10)
            N = 1 << n
            low = a + 6
            E = rng.choice([rng.randint(low, max(low, 2 * N)), rng.randint(max(low, N), 8192),
                            rng.randint(low, 8192)])
            plan = model.plan(a, E, n)
            if plan.valid and (mode is None or plan.mode == mode):
                return self.job(a, E, n, **fields)
        raise AssertionError(f"no valid job for A={A} N={log2n} {mode}")


async def bench_for(dut, seed, **stalls):
    bench = UciBench(dut, random.Random(seed), **stalls)
    await bench.start()
    return bench


async def run_jobs(bench, jobs, statuses=None):
    for job in jobs:
        bench.submit(job)
    await bench.run_until_idle()
    for job in jobs:
        bench.check(job, statuses)


# ===========================================================================
# Coverage of the code space
# ===========================================================================
@cocotb.test()
async def test_small_payloads(dut):
    """A = 12 to 19 (CRC6, PC bits) at every N and in every mode."""
    bench = await bench_for(dut, 1)
    factory = Factory(random.Random(1))
    jobs = []
    for A in range(12, 20):
        K_r = A + 6
        for log2n in range(5, 11):
            N = 1 << log2n
            edge = -(-16 * K_r // 7)
            for E in sorted({K_r + 3, edge - 1, edge, N - 1, N + 5, K_r + 190, 8192}):
                if model.plan(A, E, log2n).valid and factory.rng.random() < 0.5:
                    jobs.append(factory.job(A, E, log2n))
    plans = [job.plan for job in jobs]
    assert {plan.mode for plan in plans} == {model.REPETITION, model.PUNCTURING,
                                             model.SHORTENING}
    assert {plan.n_pc_wm for plan in plans} == {0, 1}
    await run_jobs(bench, jobs)
    dut._log.info("%d small-payload jobs match the model", len(jobs))


@cocotb.test()
async def test_every_n_and_mode(dut):
    """N = 32 to 1,024, each with puncturing, shortening and repetition."""
    bench = await bench_for(dut, 2)
    factory = Factory(random.Random(2))
    jobs = []
    for log2n in range(5, 11):
        for mode in (model.PUNCTURING, model.SHORTENING, model.REPETITION):
            # N = 32 cannot puncture: 16 K_r <= 7 E < 224 needs K_r <= 13
            if log2n == 5 and mode == model.PUNCTURING:
                continue
            for _ in range(2):
                jobs.append(factory.random_job(log2n=log2n, mode=mode))
    await run_jobs(bench, jobs)


@cocotb.test()
async def test_two_code_blocks(dut):
    """C = 2 at its thresholds, with the filler bit for odd A and odd E."""
    bench = await bench_for(dut, 3)
    factory = Factory(random.Random(3))
    cases = [(360, 1088, 10), (361, 1088, 10), (359, 1088, 9), (360, 1087, 9), (1012, 3000, 10),
             (1013, 3001, 10), (1013, 2058, 10), (1706, 8192, 10), (1705, 3455, 10),
             (500, 1200, 9), (721, 1500, 10)]
    jobs = [factory.job(A, E, log2n) for A, E, log2n in cases]
    assert {job.plan.C for job in jobs} == {1, 2}
    assert any(job.plan.filler for job in jobs)
    await run_jobs(bench, jobs)


@cocotb.test()
async def test_payload_sizes(dut):
    """A across 12 to 1,706, payload at every byte offset."""
    bench = await bench_for(dut, 4)
    factory = Factory(random.Random(4))
    sizes = [12, 13, 19, 20, 21, 63, 64, 65, 127, 128, 129, 255, 256, 1000, 1705, 1706]
    sizes += factory.rng.sample(range(22, 1700), 8)
    jobs = [factory.random_job(A=A, offset=index % 16) for index, A in enumerate(sizes)]
    await run_jobs(bench, jobs)


@cocotb.test()
async def test_output_tails(dut):
    """E ending at every point of the last beat: strobes and the last byte."""
    bench = await bench_for(dut, 5)
    factory = Factory(random.Random(5))
    jobs = []
    for tail in (1, 2, 7, 8, 9, 15, 16, 17, 63, 64, 65, 120, 121, 127, 128):
        E = 512 + tail
        jobs.append(factory.job(40 + tail, E, 9))
    jobs.append(factory.job(12, 21, 5))
    jobs.append(factory.job(1013, 2051, 10))
    await run_jobs(bench, jobs)


# ===========================================================================
# Flow control
# ===========================================================================
@cocotb.test()
async def test_backpressure(dut):
    """Random jobs with stalls on every channel and slow responses."""
    bench = await bench_for(dut, 6, read_stall=0.5, rsp_stall=0.6, write_stall=0.5,
                            data_stall=0.6, result_stall=0.7, read_latency=(1, 30),
                            write_latency=(1, 40))
    factory = Factory(random.Random(6))
    jobs = [factory.random_job() for _ in range(16)]
    await run_jobs(bench, jobs)


@cocotb.test()
async def test_back_to_back(dut):
    """Jobs queued without gaps and results taken at once."""
    bench = await bench_for(dut, 7)
    factory = Factory(random.Random(7))
    jobs = [factory.random_job() for _ in range(24)]
    await run_jobs(bench, jobs)


@cocotb.test()
async def test_shared_code_construction(dut):
    """Decode table builds for other engines compete for code construction.
    Decode builds go first, and the scheduler asks for at most one build for
    each engine's next-job buffer before that engine starts its job, so the
    decode requests come with gaps (a mean of 100 cycles after each grant)."""
    bench = await bench_for(dut, 15, data_stall=0.2, rsp_stall=0.2)
    bench.decode_rate = 0.01
    factory = Factory(random.Random(15))
    jobs = [factory.random_job() for _ in range(16)] + [factory.job(*LARGEST)]
    await run_jobs(bench, jobs)
    bench.decode_rate = 0.0
    dut._log.info("%d decode builds granted beside %d UCI jobs", bench.decode_grants, len(jobs))
    assert bench.decode_grants >= len(jobs)


# ===========================================================================
# Errors
# ===========================================================================
@cocotb.test()
async def test_read_errors(dut):
    """SLVERR and DECERR on the payload read, between good jobs."""
    bench = await bench_for(dut, 8, rsp_stall=0.3)
    factory = Factory(random.Random(8))
    jobs = []
    for response in (RESP_SLVERR, RESP_DECERR, RESP_SLVERR, RESP_DECERR):
        jobs.append(factory.random_job(read_err=response))
        jobs.append(factory.random_job())
    jobs.append(factory.job(1706, 8192, 10, read_err=RESP_DECERR))
    jobs.append(factory.job(12, 30, 5))
    await run_jobs(bench, jobs)


@cocotb.test()
async def test_write_errors(dut):
    """SLVERR and DECERR on the output write, between good jobs."""
    bench = await bench_for(dut, 9, data_stall=0.3, write_latency=(1, 20))
    factory = Factory(random.Random(9))
    jobs = []
    for response in (RESP_SLVERR, RESP_DECERR, RESP_DECERR, RESP_SLVERR):
        jobs.append(factory.random_job(write_err=response))
        jobs.append(factory.random_job())
    jobs.append(factory.job(1013, 3001, 10, write_err=RESP_SLVERR))
    jobs.append(factory.job(19, 400, 9))
    await run_jobs(bench, jobs)


@cocotb.test()
async def test_watchdog(dut):
    """Limits of 0, 1 and a fraction of the largest job expire; a normal job follows."""
    bench = await bench_for(dut, 10)
    factory = Factory(random.Random(10))
    bench.wdog_limit = WDOG_UCI_RESET
    probe = factory.job(*LARGEST)
    await run_jobs(bench, [probe])
    assert not bench.wdog_pulses, "watchdog pulse on a normal job"
    length = probe.result_cycle - probe.accepted

    for limit in (0, 1, length // 3, 2 * length // 3):
        bench.wdog_limit = limit
        await RisingEdge(dut.clk)
        await RisingEdge(dut.clk)
        job = factory.job(*LARGEST)
        pulses = len(bench.wdog_pulses)
        await run_jobs(bench, [job], statuses=[D.ST_ERR_WATCHDOG])
        assert len(bench.wdog_pulses) == pulses + 1, (
            f"limit {limit}: {len(bench.wdog_pulses) - pulses} watchdog pulses")
        expiry = bench.wdog_pulses[-1] - job.accepted
        assert limit <= expiry <= limit + WDOG_SLACK, (
            f"limit {limit}: expired {expiry} cycles after acceptance")
        dut._log.info("limit %d: pulse %d cycles after acceptance, result after %d", limit,
                      expiry, job.result_cycle - job.accepted)

    bench.wdog_limit = WDOG_UCI_RESET
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    pulses = len(bench.wdog_pulses)
    await run_jobs(bench, [factory.job(*LARGEST), factory.random_job()])
    assert len(bench.wdog_pulses) == pulses, "watchdog pulse on a normal job"


# ===========================================================================
# Abort and reset
# ===========================================================================
async def probe_length(bench, factory, job):
    """Cycles from acceptance to result of a job like the ones to be cut short."""
    await run_jobs(bench, [job])
    return job.result_cycle - job.accepted


@cocotb.test()
async def test_abort_mid_job(dut):
    """abort_np at random points of a job: ABORTED, then a normal job."""
    bench = await bench_for(dut, 11, data_stall=0.2, rsp_stall=0.2)
    factory = Factory(random.Random(11))
    rng = random.Random(111)
    aborted = 0
    for trial in range(12):
        shape = LARGEST if trial % 2 else (rng.randint(12, 400), 1000, 10)
        length = await probe_length(bench, factory, factory.job(*shape))
        job = factory.job(*shape)
        bench.submit(job)
        while job.accepted < 0:
            await RisingEdge(dut.clk)
        for _ in range(rng.randrange(max(1, length - 4))):
            await RisingEdge(dut.clk)
        bench.abort = 1
        raised = bench.cycle
        for _ in range(5000):
            if job.result is not None:
                break
            await RisingEdge(dut.clk)
        assert job.result is not None, f"trial {trial}: no result within 5,000 cycles of abort"
        bench.abort = 0
        await bench.run_until_idle()
        # a result offered before the abort was seen keeps its status
        early = 0 <= job.offered <= raised + ABORT_SAMPLE_CYCLES
        status = bench.check(job, statuses=[D.ST_ABORTED, D.ST_OK] if early else [D.ST_ABORTED])
        aborted += status == D.ST_ABORTED
        dut._log.info("trial %d: abort %d cycles after acceptance (job of %d), %s after %d",
                      trial, raised - job.accepted, length,
                      "ABORTED" if status == D.ST_ABORTED else "OK",
                      job.result_cycle - job.accepted)
        await run_jobs(bench, [factory.random_job()])
    assert aborted >= 6, f"only {aborted} of 12 jobs aborted"


@cocotb.test()
async def test_job_during_abort(dut):
    """A job offered while abort_np is high completes ABORTED."""
    bench = await bench_for(dut, 12)
    factory = Factory(random.Random(12))
    bench.abort = 1
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    jobs = [factory.random_job(), factory.job(*LARGEST)]
    for job in jobs:
        bench.submit(job)
    for _ in range(20_000):
        if all(job.result is not None for job in jobs):
            break
        await RisingEdge(dut.clk)
    bench.abort = 0
    await bench.run_until_idle()
    for job in jobs:
        bench.check(job, statuses=[D.ST_ABORTED])
    await run_jobs(bench, [factory.random_job()])


@cocotb.test()
async def test_reset_mid_job(dut):
    """Reset at random points of a job, then a normal job from the first cycle after it."""
    bench = await bench_for(dut, 13, write_stall=0.2)
    factory = Factory(random.Random(13))
    rng = random.Random(131)
    for trial in range(8):
        shape = LARGEST if trial % 2 else (rng.randint(12, 400), 1000, 10)
        length = await probe_length(bench, factory, factory.job(*shape))
        job = factory.job(*shape)
        bench.submit(job)
        while job.accepted < 0:
            await RisingEdge(dut.clk)
        for _ in range(rng.randrange(max(1, length))):
            await RisingEdge(dut.clk)
        await bench.reset(rng.randint(1, 4))
        following = factory.random_job()
        await run_jobs(bench, [following])


# ===========================================================================
# Largest job
# ===========================================================================
@cocotb.test()
async def test_largest_job_cycles(dut):
    """A = 1,706, N = 1,024, two code blocks, E = 8,192 and E = 16,383, without stalls."""
    bench = await bench_for(dut, 14, read_latency=(1, 1), write_latency=(1, 1))
    factory = Factory(random.Random(14))
    for shape, bound in ((LARGEST, LARGEST_BOUND), (LONGEST, LONGEST_BOUND)):
        job = factory.job(*shape, offset=0)
        assert job.plan.C == 2
        await run_jobs(bench, [job])
        cycles = job.result_cycle - job.accepted
        dut._log.info("largest job (A = %d, E = %d, N = 1024, C = 2): %d cycles from job "
                      "accepted to result", shape[0], shape[1], cycles)
        assert cycles <= bound, f"{cycles} cycles for E = {shape[1]}, bound {bound}"
        # The watchdog's reset value must cover the longest legal job
        assert cycles < WDOG_UCI_RESET, f"{cycles} cycles, past the watchdog reset value"


# ===========================================================================
# Stop against waiting requests
# ===========================================================================
STOP_SHAPE = (1000, 8000, 10)
STOP_BURSTS = 8
REQUEST_HOLD = 4
STOP_READ_LATENCY = (6, 6)
STOP_WRITE_LATENCY = (12, 12)
STOP_RESULT_LIMIT = 5000


class StopSweep:
    """Jobs of A = 1,000, E = 8,000, N = 1,024 (63 output beats in eight bursts)
    stopped at swept cycles, each followed by a normal job. Every request waits
    REQUEST_HOLD cycles for the DMA. A probe job gives the stop-free timing, so
    a trial can tell which requests its stop met."""

    def __init__(self, dut, bench, factory):
        self.dut = dut
        self.bench = bench
        self.factory = factory
        self.met = set()
        self.read_offer = 0
        self.read_end = 0
        self.write_offers = []
        self.write_ends = []

    async def probe(self):
        bench = self.bench
        job = self.factory.job(*STOP_SHAPE, offset=0)
        reads, writes = len(bench.read_offers), len(bench.write_offers)
        await run_jobs(bench, [job])
        read_offers = [cycle - job.accepted for cycle in bench.read_offers[reads:]]
        assert len(read_offers) == 1, f"probe: {len(read_offers)} payload reads"
        self.read_offer = read_offers[0]
        self.read_end = bench.read_ends[-1] - job.accepted
        self.write_offers = [cycle - job.accepted for cycle in bench.write_offers[writes:]]
        self.write_ends = [request.end_cycle - job.accepted for request in bench.writes_of(job)]
        assert len(self.write_offers) == STOP_BURSTS, f"probe: {len(self.write_offers)} bursts"
        self.dut._log.info("probe: read offered at +%d, done at +%d, bursts offered at %s",
                           self.read_offer, self.read_end, self.write_offers)

    async def trial(self, kind, point, write_err=RESP_SLVERR):
        """One stopped job. kind is abort (abort_np from `point` cycles after
        acceptance), watchdog (limit `point`) or write_error (burst 1 answered
        with write_err `point` cycles after its last beat)."""
        bench = self.bench
        dut = self.dut
        if kind == "write_error":
            job = self.factory.job(*STOP_SHAPE, offset=0, write_err=write_err)
            job.error_burst = 1
            bench.write_latency = (point, point)
            status = WRITE_STATUS[write_err]
        else:
            job = self.factory.job(*STOP_SHAPE, offset=0)
            if kind == "abort":
                job.abort_after = point
                status = D.ST_ABORTED
            else:
                bench.wdog_limit = point
                status = D.ST_ERR_WATCHDOG
        reads, writes = len(bench.read_offers), len(bench.write_offers)
        pulses = len(bench.wdog_pulses)
        bench.submit(job)
        for _ in range(STOP_RESULT_LIMIT):
            if job.result is not None:
                break
            await RisingEdge(dut.clk)
        assert job.result is not None, (
            f"{kind} at {point}: no result within {STOP_RESULT_LIMIT} cycles")
        bench.abort_at = None
        bench.wdog_limit = WDOG_UCI_RESET
        bench.write_latency = STOP_WRITE_LATENCY
        await bench.run_until_idle()
        bench.check(job, statuses=[status])

        # Last cycle, from acceptance, in which a new request may be offered
        if kind == "abort":
            last = point
        elif kind == "watchdog":
            assert len(bench.wdog_pulses) == pulses + 1, f"watchdog at {point}: no single pulse"
            last = bench.wdog_pulses[-1] - 1 - job.accepted
        else:
            last = bench.writes_of(job)[job.error_burst].response_cycle - job.accepted
        read_offers = [cycle - job.accepted for cycle in bench.read_offers[reads:]]
        write_offers = [cycle - job.accepted for cycle in bench.write_offers[writes:]]
        late = [offer for offer in read_offers + write_offers if offer > last]
        assert not late, f"{kind} at {point}: requests offered at {late}, stop at +{last}"
        assert read_offers == [self.read_offer] * (self.read_offer <= last), (
            f"{kind} at {point}: read offers {read_offers} differ from the probe")
        assert write_offers == [offer for offer in self.write_offers if offer <= last], (
            f"{kind} at {point}: write offers {write_offers} differ from the probe")

        # What the stop met, from the probe's timing
        met = set()
        requests = [("read", self.read_offer, self.read_end)]
        requests += [("write", offer, end) for offer, end in zip(self.write_offers,
                                                                self.write_ends)]
        for side, offer, end in requests:
            if offer == last + 1:
                met.add(f"{kind} meets {side} raise")
            elif offer <= last < offer + REQUEST_HOLD:
                met.add(f"{kind} meets {side} waiting")
            elif offer + REQUEST_HOLD <= last < end:
                met.add(f"{kind} meets {side} owing")
        self.met |= met
        dut._log.info("%s at %d: stop at +%d, %s, %s", kind, point, last,
                      f"{job.result_cycle - job.accepted} cycles to the result",
                      ", ".join(sorted(met)) or "no request met")
        await run_jobs(bench, [self.factory.random_job()])


@cocotb.test()
async def test_stop_meets_write_request(dut):
    """Abort, watchdog expiry and write error in the cycle that raises an output
    burst request, while it waits for the DMA and while it owes beats."""
    bench = await bench_for(dut, 16, read_latency=STOP_READ_LATENCY,
                            write_latency=STOP_WRITE_LATENCY)
    bench.read_hold = REQUEST_HOLD
    bench.write_hold = REQUEST_HOLD
    bench.wdog_limit = WDOG_UCI_RESET
    sweep = StopSweep(dut, bench, Factory(random.Random(16)))
    await sweep.probe()
    window = range(-4, REQUEST_HOLD + 3)
    for burst in (1, STOP_BURSTS - 1):
        for shift in window:
            await sweep.trial("abort", sweep.write_offers[burst] + shift)
    for shift in range(-14, REQUEST_HOLD + 3):
        await sweep.trial("watchdog", sweep.write_offers[1] + shift)
    for number, shift in enumerate(window):
        latency = sweep.write_offers[2] + shift - sweep.write_ends[1]
        await sweep.trial("write_error", latency, (RESP_SLVERR, RESP_DECERR)[number % 2])
    for kind in ("abort", "watchdog", "write_error"):
        for case in ("raise", "waiting", "owing"):
            assert f"{kind} meets write {case}" in sweep.met, f"no {kind} met a write {case}"


@cocotb.test()
async def test_stop_meets_read_request(dut):
    """Abort and watchdog expiry in the cycle that raises the payload read, while
    it waits for the DMA and while its beats arrive."""
    bench = await bench_for(dut, 17, read_latency=STOP_READ_LATENCY,
                            write_latency=STOP_WRITE_LATENCY)
    bench.read_hold = REQUEST_HOLD
    bench.write_hold = REQUEST_HOLD
    bench.wdog_limit = WDOG_UCI_RESET
    sweep = StopSweep(dut, bench, Factory(random.Random(17)))
    await sweep.probe()
    for point in range(1, sweep.read_end + 3):
        await sweep.trial("abort", point)
    for limit in range(0, sweep.read_end + 2):
        await sweep.trial("watchdog", limit)
    for kind in ("abort", "watchdog"):
        for case in ("raise", "waiting", "owing"):
            assert f"{kind} meets read {case}" in sweep.met, f"no {kind} met the read {case}"
