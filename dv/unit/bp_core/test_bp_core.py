# ---------------------------------------------------------------------------
# test_bp_core.py : BP core iterations against the model
# ---------------------------------------------------------------------------

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from unit_harness import Watchdog, reset, sample, seeded_random, start_clock, to_int

NMAX = 512
ROW_LLRS = 16
ROWS = NMAX // ROW_LLRS
CH_W = 6
CH_MAX = 31
LOG2N_MIN = 5
LOG2N_MAX = 9
STOP_LIMIT = 4


def iteration_budget(log2n):
    """2n (ceil(N/256) + 3) cycles."""
    passes = 2 if log2n == LOG2N_MAX else 1
    return 2 * log2n * (passes + 3)


def polar_transform(u):
    """x = u G_N with G_N the Kronecker power of [[1, 0], [1, 1]], no bit reversal."""
    x = list(u)
    h = 1
    while h < len(x):
        for i in range(len(x)):
            if not i & h:
                x[i] ^= x[i + h]
        h <<= 1
    return x


def bits_to_int(bits):
    return sum(int(bit) << position for position, bit in enumerate(bits))


def read_bits(signal, count):
    """The low count bits of a wide signal; an x or z among them is an error."""
    text = str(signal.value)
    bits = []
    for position in range(count):
        char = text[len(text) - 1 - position]
        if char not in "01":
            raise AssertionError(f"{signal._name}[{position}] is {char}")
        bits.append(int(char))
    return bits


def first_difference(got, want):
    for position, (a, b) in enumerate(zip(got, want)):
        if a != b:
            return position
    return None


class BpCoreBench:
    def __init__(self, dut, name):
        self.dut = dut
        self.rng = seeded_random(name)
        self.iterations_checked = 0
        self.worst_margin = {}

    async def start(self):
        dut = self.dut
        dut.start_pulse.value = 0
        dut.stop_pulse.value = 0
        dut.log2n.value = LOG2N_MAX
        dut.scale.value = 16
        dut.frozen.value = 0
        dut.ch_wr_valid.value = 0
        dut.ch_wr_row.value = 0
        dut.ch_wr_data.value = 0
        start_clock(dut)
        await reset(dut)

    async def step(self):
        """One clock; returns at the falling edge, where inputs change."""
        await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)

    async def load_channel(self, ch):
        """The job's N/16 rows, and at random the other rows with noise that must not matter."""
        dut = self.dut
        values = list(ch) + [self.rng.randint(-CH_MAX, CH_MAX) for _ in range(NMAX - len(ch))]
        rows = ROWS if self.rng.random() < 0.5 else len(ch) // ROW_LLRS
        for row in range(rows):
            word = 0
            for lane in range(ROW_LLRS):
                word |= (values[row * ROW_LLRS + lane] & ((1 << CH_W) - 1)) << (lane * CH_W)
            dut.ch_wr_valid.value = 1
            dut.ch_wr_row.value = row
            dut.ch_wr_data.value = word
            await self.step()
        dut.ch_wr_valid.value = 0
        dut.ch_wr_data.value = 0

    async def run(self, ch, frozen, log2n, scale, count, stop_at=None):
        """Starts a job and returns its count (u, x, cycle) samples, then stops it.

        stop_at stops the job that many cycles after the start instead.
        """
        dut = self.dut
        N = 1 << log2n
        await self.load_channel(ch)
        pad = [self.rng.random() < 0.5 for _ in range(NMAX - N)]
        dut.frozen.value = bits_to_int(list(frozen) + pad)
        dut.log2n.value = log2n
        dut.scale.value = scale
        dut.start_pulse.value = 1
        await self.step()
        dut.start_pulse.value = 0
        # Inputs that the core samples at the start may change afterwards
        dut.log2n.value = self.rng.randint(LOG2N_MIN, LOG2N_MAX)
        dut.scale.value = self.rng.randint(1, 16)

        samples = []
        elapsed = 0
        while len(samples) < count and (stop_at is None or elapsed < stop_at):
            await RisingEdge(dut.clk)
            await sample()
            elapsed += 1
            assert to_int(dut.busy) == 1, "busy low during a job"
            if to_int(dut.iter_valid):
                samples.append((read_bits(dut.iter_u, N), read_bits(dut.iter_x, N), elapsed))
            await FallingEdge(dut.clk)
        await self.stop()
        self.check_timing(log2n, [cycle for _, _, cycle in samples])
        return samples

    async def stop(self):
        dut = self.dut
        dut.stop_pulse.value = 1
        await self.step()
        dut.stop_pulse.value = 0
        for _ in range(STOP_LIMIT):
            await RisingEdge(dut.clk)
            await sample()
            if not to_int(dut.busy):
                break
        assert to_int(dut.busy) == 0, f"busy {STOP_LIMIT} cycles after stop_pulse"
        assert to_int(dut.iter_valid) == 0, "iter_valid after stop_pulse"
        await FallingEdge(dut.clk)

    def check_timing(self, log2n, cycles):
        """Cycles are counted in rising edges after the one that takes start_pulse."""
        budget = iteration_budget(log2n)
        previous = 0
        for number, cycle in enumerate(cycles, start=1):
            length = cycle - previous
            assert length <= budget, f"N = {1 << log2n}: iteration {number} took {length} cycles, budget {budget}"
            margin = self.worst_margin.get(log2n, budget)
            self.worst_margin[log2n] = min(margin, budget - length)
            previous = cycle

    def compare(self, samples, expected, label):
        assert len(samples) == len(expected), f"{label}: {len(samples)} iterations, expected {len(expected)}"
        for number, ((u, x, _), (want_u, want_x)) in enumerate(zip(samples, expected), start=1):
            position = first_difference(u, want_u)
            assert position is None, f"{label}: iteration {number} u[{position}] = {u[position]}"
            position = first_difference(x, want_x)
            assert position is None, f"{label}: iteration {number} x[{position}] = {x[position]}"
            self.iterations_checked += 1

    def random_job(self, log2n, kind):
        rng = self.rng
        N = 1 << log2n
        density = rng.choice([0.3, 0.5, 0.7, 0.9])
        frozen = [rng.random() < density for _ in range(N)]
        if kind == "uniform":
            ch = [rng.randint(-CH_MAX, CH_MAX) for _ in range(N)]
        elif kind == "extreme":
            ch = [rng.choice([-CH_MAX, -CH_MAX + 1, CH_MAX - 1, CH_MAX, 0]) for _ in range(N)]
        else:
            # Noisy codeword, which converges over several iterations
            u = [0 if f else rng.randint(0, 1) for f in frozen]
            x = polar_transform(u)
            sigma = rng.choice([4.0, 8.0, 12.0])
            ch = []
            for bit in x:
                value = round((-8 if bit else 8) + rng.gauss(0, sigma))
                ch.append(max(-CH_MAX, min(CH_MAX, value)))
        return ch, frozen

    def report(self):
        for log2n in sorted(self.worst_margin):
            budget = iteration_budget(log2n)
            self.dut._log.info(
                "N = %d: iteration %d cycles, budget %d", 1 << log2n, budget - self.worst_margin[log2n], budget
            )


def model_iterations(ch, frozen, log2n, scale, count):
    from tmg_model.bp import bp_core_iterations

    return bp_core_iterations(ch, frozen, log2n, scale, count)


@cocotb.test()
async def test_random_jobs(dut):
    """Random channels, frozen sets and scales at every N, every iteration against the model."""
    bench = BpCoreBench(dut, "test_random_jobs")
    await bench.start()
    watchdog = Watchdog(dut, 200000)
    scales = [16, 12, 8, 1]
    for log2n in range(LOG2N_MIN, LOG2N_MAX + 1):
        for number, kind in enumerate(["uniform", "codeword", "extreme", "codeword"]):
            scale = scales[number] if number < len(scales) else bench.rng.randint(1, 16)
            ch, frozen = bench.random_job(log2n, kind)
            count = bench.rng.randint(3, 8)
            expected = model_iterations(ch, frozen, log2n, scale, count)
            samples = await bench.run(ch, frozen, log2n, scale, count)
            bench.compare(samples, expected, f"N = {1 << log2n}, {kind}, scale {scale}")
        for _ in range(2):
            scale = bench.rng.randint(1, 16)
            ch, frozen = bench.random_job(log2n, bench.rng.choice(["uniform", "codeword"]))
            expected = model_iterations(ch, frozen, log2n, scale, 4)
            samples = await bench.run(ch, frozen, log2n, scale, 4)
            bench.compare(samples, expected, f"N = {1 << log2n}, scale {scale}")
    bench.report()
    assert bench.iterations_checked >= 5 * 6 * 4
    watchdog.stop()


@cocotb.test()
async def test_stop_and_restart(dut):
    """A job stopped in mid-iteration leaves nothing behind for the next one."""
    bench = BpCoreBench(dut, "test_stop_and_restart")
    await bench.start()
    watchdog = Watchdog(dut, 100000)
    rng = bench.rng
    for _ in range(8):
        log2n = rng.randint(LOG2N_MIN, LOG2N_MAX)
        ch, frozen = bench.random_job(log2n, "uniform")
        stop_at = rng.randint(1, 3 * iteration_budget(log2n))
        await bench.run(ch, frozen, log2n, rng.randint(1, 16), 100, stop_at=stop_at)

        log2n = rng.randint(LOG2N_MIN, LOG2N_MAX)
        scale = rng.randint(1, 16)
        ch, frozen = bench.random_job(log2n, "codeword")
        expected = model_iterations(ch, frozen, log2n, scale, 3)
        samples = await bench.run(ch, frozen, log2n, scale, 3)
        bench.compare(samples, expected, f"after a stop, N = {1 << log2n}, scale {scale}")
    assert bench.iterations_checked == 8 * 3
    watchdog.stop()


@cocotb.test()
async def test_noise_free_codewords(dut):
    """Strong consistent LLRs: every iteration decides the transmitted u and x.

    The expectation comes from the encoder alone. With every channel LLR of
    the codeword's sign and a scale of at least 8/16, no message of the
    first leftward sweep rounds to 0, so u and x are right from iteration 1.
    """
    bench = BpCoreBench(dut, "test_noise_free_codewords")
    await bench.start()
    watchdog = Watchdog(dut, 100000)
    rng = bench.rng
    checked = 0
    for log2n in range(LOG2N_MIN, LOG2N_MAX + 1):
        N = 1 << log2n
        for _ in range(2):
            frozen = [rng.random() < 0.6 for _ in range(N)]
            u = [0 if f else rng.randint(0, 1) for f in frozen]
            x = polar_transform(u)
            ch = [rng.randint(16, CH_MAX) * (-1 if bit else 1) for bit in x]
            samples = await bench.run(ch, frozen, log2n, rng.randint(8, 16), 3)
            for number, (got_u, got_x, _) in enumerate(samples, start=1):
                assert got_u == u, f"N = {N}: iteration {number} u differs at {first_difference(got_u, u)}"
                assert got_x == x, f"N = {N}: iteration {number} x differs at {first_difference(got_x, x)}"
                checked += 1
    assert checked == 5 * 2 * 3
    watchdog.stop()
