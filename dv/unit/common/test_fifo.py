# ---------------------------------------------------------------------------
# test_fifo.py : FIFO against a cycle model of its ports
# ---------------------------------------------------------------------------

import os

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from unit_harness import Watchdog, sample, seeded_random, start_clock, to_int


class FifoModel:
    """Port behaviour: every output is a function of the words held."""

    def __init__(self, depth):
        self.depth = depth
        self.words = []
        # Outputs are known only after the first reset edge
        self.known = False
        self.open = False

    def reset(self):
        self.words = []
        self.known = True
        self.open = False

    def expected(self):
        level = len(self.words)
        return {
            "s_ready": int(self.open and level != self.depth),
            "m_valid": int(level != 0),
            "full": int(level == self.depth),
            "empty": int(level == 0),
            "level": level,
        }

    def clock(self, push, data, pop):
        if pop:
            self.words.pop(0)
        if push:
            self.words.append(data)
        # s_ready rises one cycle after reset
        self.open = True


class FifoBench:
    def __init__(self, dut, name):
        self.dut = dut
        self.depth = int(os.environ["FIFO_DEPTH"])
        self.width = int(os.environ["FIFO_WIDTH"])
        self.rng = seeded_random(name)
        self.model = FifoModel(self.depth)
        self.pushes = 0
        self.pops = 0
        self.stalled_pushes = 0
        self.next_word = None

    async def start(self):
        self.dut.s_valid.value = 0
        self.dut.s_data.value = 0
        self.dut.m_ready.value = 0
        start_clock(self.dut)
        for _ in range(3):
            await self.cycle(False, False, in_reset=True)

    async def cycle(self, offer, take, in_reset=False):
        """One clock cycle. offer: present a word. take: m_ready."""
        dut = self.dut
        await FallingEdge(dut.clk)
        if offer and self.next_word is None:
            self.next_word = self.rng.getrandbits(self.width)
        # A word on offer is held until it is taken
        valid = self.next_word is not None
        dut.s_valid.value = int(valid)
        dut.s_data.value = self.next_word if valid else self.rng.getrandbits(self.width)
        dut.m_ready.value = int(take)
        dut.rst_n.value = int(not in_reset)
        await sample()

        push = pop = False
        if not in_reset:
            expected = self.model.expected()
            for name, value in expected.items():
                got = to_int(getattr(dut, name))
                assert got == value, f"{name} is {got}, expected {value} (level {len(self.model.words)})"
            if expected["m_valid"]:
                got = to_int(dut.m_data)
                assert got == self.model.words[0], f"m_data {got:x}, expected {self.model.words[0]:x}"
            push = valid and expected["s_ready"]
            pop = take and expected["m_valid"]
        elif self.model.known and not self.model.open:
            assert to_int(dut.s_ready) == 0, "s_ready high in reset"
            assert to_int(dut.m_valid) == 0, "m_valid high in reset"

        await RisingEdge(dut.clk)
        if in_reset:
            self.model.reset()
            self.next_word = None
            return push, pop
        self.stalled_pushes += valid and not push
        self.model.clock(push, self.next_word, pop)
        if push:
            self.pushes += 1
            self.next_word = None
        self.pops += pop
        return push, pop


@cocotb.test()
async def test_form(dut):
    """The FIFO built the storage that the run names."""
    form = os.environ["FIFO_FORM"]
    block = getattr(dut, form, None)
    assert block is not None, f"generate block {form} not built"
    other = "g_ram" if form == "g_registers" else "g_registers"
    assert getattr(dut, other, None) is None, f"unexpected block {other}"
    ram_form = os.environ.get("FIFO_RAM_FORM")
    if ram_form:
        assert getattr(block.u_ram, ram_form, None) is not None, f"RAM block {ram_form} not built"


@cocotb.test()
async def test_random_traffic(dut):
    """Bursty sources and sinks at several rates, every output checked every cycle."""
    bench = FifoBench(dut, "test_random_traffic")
    await bench.start()
    cycles = 12000
    watchdog = Watchdog(dut, cycles + 200)
    rates = [(0.9, 0.3), (0.3, 0.9), (0.6, 0.6), (1.0, 1.0), (1.0, 0.5), (0.5, 1.0)]
    for block in range(cycles // 500):
        offer_rate, take_rate = rates[block % len(rates)]
        for _ in range(500):
            await bench.cycle(bench.rng.random() < offer_rate, bench.rng.random() < take_rate)
    dut._log.info("%d pushes, %d pops, %d stalled offers", bench.pushes, bench.pops, bench.stalled_pushes)
    assert bench.pushes > cycles // 3 and bench.pops > cycles // 3
    assert bench.stalled_pushes > 0
    watchdog.stop()


@cocotb.test()
async def test_fill_drain_throughput(dut):
    """Fill to full, drain to empty, then one word every cycle with both sides open."""
    bench = FifoBench(dut, "test_fill_drain_throughput")
    await bench.start()
    depth = bench.depth
    watchdog = Watchdog(dut, 12 * depth + 600)
    await bench.cycle(False, False)
    for _ in range(depth + 3):
        await bench.cycle(True, False)
    assert len(bench.model.words) == depth
    for _ in range(depth + 3):
        await bench.cycle(False, True)
    assert not bench.model.words
    moved = 0
    for _ in range(4 * depth + 200):
        push, pop = await bench.cycle(True, True)
        moved += pop
    # A FIFO of one word cannot push while full, so it moves every other cycle
    minimum = (4 * depth + 200) // 2 if depth == 1 else 4 * depth + 200 - 3
    assert moved >= minimum, f"{moved} words moved"
    for _ in range(3):
        await bench.cycle(False, True)
    watchdog.stop()


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Reset with words held, then an offer in the first cycle after reset."""
    bench = FifoBench(dut, "test_reset_in_traffic")
    await bench.start()
    watchdog = Watchdog(dut, 12 * (7 * bench.depth + 30))
    for trial in range(12):
        for _ in range(bench.rng.randrange(1, 3 * bench.depth + 4)):
            await bench.cycle(bench.rng.random() < 0.8, bench.rng.random() < 0.4)
        for _ in range(1 + trial % 3):
            await bench.cycle(bench.rng.random() < 0.8, bench.rng.random() < 0.5, in_reset=True)
        for _ in range(2 * bench.depth + 6):
            await bench.cycle(True, bench.rng.random() < 0.5)
        for _ in range(2 * bench.depth + 6):
            await bench.cycle(False, True)
        assert not bench.model.words
    watchdog.stop()
