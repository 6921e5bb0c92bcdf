# ---------------------------------------------------------------------------
# test_sorter.py : path sorter against a Python reference
# ---------------------------------------------------------------------------

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from unit_harness import Watchdog, sample, seeded_random, start_clock, to_int

LANES = 16
OUTPUTS = 8
METRIC_W = 10
INDEX_W = 4
LATENCY = 2
METRIC_MAX = (1 << METRIC_W) - 1


def reference(metrics, mask, list_log2):
    """The min(L, valid lanes) smallest valid lanes by (metric, lane)."""
    lanes = sorted((metrics[lane], lane) for lane in range(LANES) if (mask >> lane) & 1)
    return lanes[: 1 << list_log2]


def pack(values, width):
    word = 0
    for position, value in enumerate(values):
        word |= value << (position * width)
    return word


class SorterBench:
    def __init__(self, dut, name):
        self.dut = dut
        self.rng = seeded_random(name)
        self.pending = []
        self.checked = 0

    async def start(self):
        dut = self.dut
        dut.in_valid.value = 0
        dut.in_metric.value = 0
        dut.in_mask.value = 0
        dut.in_list_log2.value = 0
        start_clock(dut)
        for _ in range(3):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    async def cycle(self, vector=None):
        """One cycle with a (metrics, mask, list_log2) vector or an idle slot."""
        dut = self.dut
        dut.in_valid.value = int(vector is not None)
        if vector is None:
            # Idle cycles carry noise, which must not reach the outputs
            vector = self.random_vector()
            self.pending.append(None)
        else:
            self.pending.append(vector)
        metrics, mask, list_log2 = vector
        dut.in_metric.value = pack(metrics, METRIC_W)
        dut.in_mask.value = mask
        dut.in_list_log2.value = list_log2
        await sample()
        if len(self.pending) > LATENCY:
            self.check(self.pending.pop(0))
        await FallingEdge(dut.clk)

    def check(self, vector):
        dut = self.dut
        valid = to_int(dut.out_valid)
        assert valid == int(vector is not None), f"out_valid {valid}"
        out_mask = to_int(dut.out_mask)
        if vector is None:
            assert out_mask == 0, "out_mask set without out_valid"
            return
        expected = reference(*vector)
        want_mask = (1 << len(expected)) - 1
        assert out_mask == want_mask, f"out_mask {out_mask:08b}, expected {want_mask:08b} for {vector}"
        index_word = to_int(dut.out_index)
        metric_word = to_int(dut.out_metric)
        for slot in range(OUTPUTS):
            index = (index_word >> (slot * INDEX_W)) & ((1 << INDEX_W) - 1)
            metric = (metric_word >> (slot * METRIC_W)) & METRIC_MAX
            want = expected[slot] if slot < len(expected) else (0, 0)
            assert (metric, index) == want, f"slot {slot}: ({metric}, {index}), expected {want} for {vector}"
        self.checked += 1

    async def stream(self, vectors, idle_rate=0.05):
        for vector in vectors:
            while self.rng.random() < idle_rate:
                await self.cycle(None)
            await self.cycle(vector)
        for _ in range(LATENCY + 1):
            await self.cycle(None)

    def random_vector(self, density=None, metric_range=METRIC_MAX):
        rng = self.rng
        if density is None:
            density = rng.choice([0.1, 0.3, 0.5, 0.8, 1.0])
        mask = sum(1 << lane for lane in range(LANES) if rng.random() < density)
        metrics = [rng.randint(0, metric_range) for _ in range(LANES)]
        return metrics, mask, rng.randrange(4)


@cocotb.test()
async def test_random_vectors(dut):
    """Random metrics, masks and list sizes, one vector a cycle with gaps."""
    bench = SorterBench(dut, "test_random_vectors")
    await bench.start()
    count = 20000
    watchdog = Watchdog(dut, 2 * count)
    vectors = []
    for number in range(count):
        metric_range = [METRIC_MAX, 15, 3][number % 3]
        vectors.append(bench.random_vector(metric_range=metric_range))
    await bench.stream(vectors)
    assert bench.checked == count
    watchdog.stop()


@cocotb.test()
async def test_adversarial_vectors(dut):
    """Ties, saturated metrics, one valid lane, no valid lane, every list size."""
    bench = SorterBench(dut, "test_adversarial_vectors")
    await bench.start()
    rng = bench.rng
    full = (1 << LANES) - 1
    vectors = []
    for list_log2 in range(4):
        for value in (0, 1, 511, METRIC_MAX - 1, METRIC_MAX):
            vectors.append(([value] * LANES, full, list_log2))
            vectors.append(([value] * LANES, rng.getrandbits(LANES), list_log2))
        for lane in range(LANES):
            vectors.append(([rng.randint(0, METRIC_MAX) for _ in range(LANES)], 1 << lane, list_log2))
            vectors.append(([METRIC_MAX] * LANES, 1 << lane, list_log2))
            vectors.append(([rng.randint(0, METRIC_MAX) for _ in range(LANES)], full ^ (1 << lane), list_log2))
        vectors.append(([rng.randint(0, METRIC_MAX) for _ in range(LANES)], 0, list_log2))
        vectors.append((list(range(LANES)), full, list_log2))
        vectors.append((list(range(LANES - 1, -1, -1)), full, list_log2))
        vectors.append(([METRIC_MAX - lane for lane in range(LANES)], full, list_log2))
        for _ in range(200):
            metrics = [rng.choice([0, METRIC_MAX]) for _ in range(LANES)]
            vectors.append((metrics, rng.getrandbits(LANES), list_log2))
            metrics = [rng.choice([METRIC_MAX - 1, METRIC_MAX]) for _ in range(LANES)]
            vectors.append((metrics, rng.getrandbits(LANES), list_log2))
        # Exactly L, L - 1 and L + 1 valid lanes
        for valid_lanes in (max(0, (1 << list_log2) - 1), 1 << list_log2, (1 << list_log2) + 1):
            for _ in range(50):
                chosen = rng.sample(range(LANES), valid_lanes)
                mask = sum(1 << lane for lane in chosen)
                vectors.append(([rng.randint(0, 7) for _ in range(LANES)], mask, list_log2))
    watchdog = Watchdog(dut, 2 * len(vectors) + 100)
    await bench.stream(vectors, idle_rate=0.0)
    dut._log.info("%d adversarial vectors", len(vectors))
    assert bench.checked == len(vectors)
    watchdog.stop()


@cocotb.test()
async def test_reset_in_stream(dut):
    """Reset with vectors in flight drops them, and a vector right after reset sorts."""
    bench = SorterBench(dut, "test_reset_in_stream")
    await bench.start()
    watchdog = Watchdog(dut, 2000)
    sent = dropped = 0
    for _ in range(30):
        for _ in range(bench.rng.randrange(1, 5)):
            await bench.cycle(bench.random_vector())
            sent += 1
        dropped += sum(vector is not None for vector in bench.pending)
        dut.rst_n.value = 0
        dut.in_valid.value = 1
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        bench.pending = [None] * LATENCY
        await bench.stream([bench.random_vector() for _ in range(3)], idle_rate=0.0)
        sent += 3
    assert dropped > 0
    assert bench.checked == sent - dropped
    watchdog.stop()
