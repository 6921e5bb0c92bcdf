# ---------------------------------------------------------------------------
# test_err.py : error unit tests against the cycle model
# ---------------------------------------------------------------------------

import cocotb
from cocotb.triggers import Timer, FallingEdge, RisingEdge

from err_model import (
    CLEARS, COUNTERS, FIRST_VALID, INJECT_ARM, INJECT_BIT0_LSB, INJECT_BIT1_LSB, INJECT_DOUBLE,
    INJECT_MEM_LSB, INJECT_PERSIST, MEM_CACHE, MEM_STORE, SATURATED, ErrModel, first_word, quiet,
    ALL_SOURCES, ENGINE_BP, ENGINE_SCL0, ENGINE_SCL1, SOURCE_BP, SOURCE_CMD_UCI, SOURCE_SCL0,
    SOURCE_SCL1, SOURCES, STORE_ENGINES,
)
from unit_harness import Watchdog, seeded_random, start_clock, to_int

STORE_SYNDROME_BITS = 8
CACHE_SYNDROME_BITS = 9
STORE_ADDR_BITS = 8
CACHE_ENTRY_BITS = 6
INJECT_WRITABLE = 0x00FFFF37
CHECKED = COUNTERS + ("ecc_first", "event_pulse")
ARM_OUTPUTS = ("store_inject_arm", "cache_inject_arm")


# ---------------------------------------------------------------------------
# Bench
# ---------------------------------------------------------------------------
class ErrBench:
    """Drives one cycle at a time from the falling edge and compares every
    output with the model at the next falling edge. The ECC_INJECT register
    is kept here as the register file keeps it: a write wins, otherwise
    inject_clear_pulse drops ARM at the next edge."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.model = ErrModel()
        self.inject = 0
        self.cycle = 0
        self.history = []
        self.clear_pulses = 0

    async def begin(self, reset_cycles=4):
        dut = self.dut
        self.drive(quiet())
        dut.ecc_inject.value = 0
        dut.store_inject_taken_pulse.value = 0
        dut.cache_inject_taken_pulse.value = 0
        start_clock(dut)
        await self.reset(reset_cycles)

    async def reset(self, cycles=4, inputs=None):
        """Reset for `cycles` edges with `inputs` driven throughout."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        self.drive(inputs or quiet())
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            self.model.clock(quiet(), in_reset=True)
            await FallingEdge(dut.clk)
            self.check("in reset")
            for name in ARM_OUTPUTS + ("inject_clear_pulse",):
                assert to_int(getattr(dut, name)) == 0, f"{name} high in reset"
        dut.rst_n.value = 1
        self.inject = 0
        dut.ecc_inject.value = 0
        self.drive(quiet())

    def drive(self, inputs):
        for name, value in inputs.items():
            getattr(self.dut, name).value = value

    async def step(self, inputs=None, inject_write=None, store_taken=0, cache_taken=0):
        """One cycle: inputs from this falling edge, checks at the next."""
        dut = self.dut
        inputs = inputs or quiet()
        self.drive(inputs)
        dut.store_inject_taken_pulse.value = store_taken
        dut.cache_inject_taken_pulse.value = cache_taken
        self.history = (self.history + [(self.cycle, inputs)])[-6:]
        # the register file samples the clear pulse at the edge that ends this cycle
        await Timer(1, "ps")
        clear_seen = to_int(dut.inject_clear_pulse)
        self.clear_pulses += clear_seen
        await RisingEdge(dut.clk)
        if inject_write is not None:
            self.inject = inject_write & INJECT_WRITABLE
        elif clear_seen:
            self.inject &= ~INJECT_ARM
        dut.ecc_inject.value = self.inject
        self.model.clock(inputs)
        self.cycle += 1
        await FallingEdge(dut.clk)
        self.check()

    def check(self, where=""):
        expected = self.model.outputs()
        for name in CHECKED:
            got = to_int(getattr(self.dut, name))
            if got != expected[name]:
                recent = "; ".join(f"cycle {cycle}: " + ", ".join(
                    f"{key}={value:#x}" for key, value in inputs.items() if value)
                    for cycle, inputs in self.history)
                raise AssertionError(f"cycle {self.cycle} {where}: {name} = {got:#x}, expected "
                                     f"{expected[name]:#x}; inputs of recent cycles: {recent}")

    # Stimulus
    def store_event(self, inputs, uncorrectable, engine=None):
        inputs["store_ecc_valid"] = 1
        inputs["store_ecc_uncorrectable"] = int(uncorrectable)
        inputs["store_ecc_engine"] = self.rng.choice(STORE_ENGINES) if engine is None else engine
        inputs["store_ecc_addr"] = self.rng.getrandbits(STORE_ADDR_BITS)
        inputs["store_ecc_syndrome"] = self.rng.randrange(1, 1 << STORE_SYNDROME_BITS)
        return inputs

    def cache_event(self, inputs, uncorrectable):
        inputs["cache_ecc_valid"] = 1
        inputs["cache_ecc_uncorrectable"] = int(uncorrectable)
        inputs["cache_ecc_entry"] = self.rng.randrange(48)
        inputs["cache_ecc_syndrome"] = self.rng.randrange(1, 1 << CACHE_SYNDROME_BITS)
        return inputs

    def random_inputs(self, rate):
        rng = self.rng
        inputs = quiet()
        if rng.random() < rate:
            self.store_event(inputs, rng.random() < 0.4)
        else:
            # fields of an idle port are don't-care
            inputs["store_ecc_addr"] = rng.getrandbits(STORE_ADDR_BITS)
            inputs["store_ecc_syndrome"] = rng.getrandbits(STORE_SYNDROME_BITS)
            inputs["store_ecc_uncorrectable"] = rng.getrandbits(1)
            inputs["store_ecc_engine"] = rng.getrandbits(2)
        if rng.random() < rate:
            self.cache_event(inputs, rng.random() < 0.5)
        else:
            inputs["cache_ecc_entry"] = rng.getrandbits(CACHE_ENTRY_BITS)
            inputs["cache_ecc_syndrome"] = rng.getrandbits(CACHE_SYNDROME_BITS)
            inputs["cache_ecc_uncorrectable"] = rng.getrandbits(1)
        if rng.random() < rate:
            inputs["internal_err_pulse"] = rng.randrange(1, ALL_SOURCES + 1)
        if rng.random() < rate:
            inputs["wdog_pulse"] = rng.randrange(1, ALL_SOURCES + 1)
        for name in list(CLEARS.values()) + ["clear_first_pulse"]:
            if rng.random() < rate / 3:
                inputs[name] = 1
        return inputs


async def start(dut, name, limit):
    bench = ErrBench(dut, seeded_random(name))
    watchdog = Watchdog(dut, limit)
    await bench.begin()
    return bench, watchdog


# ---------------------------------------------------------------------------
# Reset
# ---------------------------------------------------------------------------
@cocotb.test()
async def test_reset_state(dut):
    """Every output is 0 from the second reset edge on, with events driven
    throughout the reset, and none of them is counted after it."""
    bench, watchdog = await start(dut, "reset_state", 2000)
    inputs = bench.store_event(quiet(), True)
    bench.cache_event(inputs, False)
    inputs.update(internal_err_pulse=ALL_SOURCES, wdog_pulse=ALL_SOURCES)
    await bench.reset(6, inputs)
    for _ in range(4):
        await bench.step()
    for name in ARM_OUTPUTS:
        assert to_int(getattr(dut, name)) == 0, f"{name} armed after reset"
    watchdog.stop()


# ---------------------------------------------------------------------------
# Counts
# ---------------------------------------------------------------------------
@cocotb.test()
async def test_simultaneous_events(dut):
    """Every combination of store and cache results, and of the four
    internal and watchdog sources (SCL0, BP, follower recheck or UCI, SCL1),
    counted in one cycle."""
    bench, watchdog = await start(dut, "simultaneous", 4000)
    for store in (None, False, True):
        for cache in (None, False, True):
            inputs = quiet()
            if store is not None:
                bench.store_event(inputs, store)
            if cache is not None:
                bench.cache_event(inputs, cache)
            await bench.step(inputs)
            await bench.step(dict(quiet(), clear_first_pulse=1))
    for sources in range(ALL_SOURCES + 1):
        await bench.step(dict(quiet(), internal_err_pulse=sources,
                              wdog_pulse=ALL_SOURCES - sources))
        await bench.step()
    for _ in range(20):
        inputs = bench.store_event(quiet(), bench.rng.random() < 0.5)
        bench.cache_event(inputs, bench.rng.random() < 0.5)
        inputs.update(internal_err_pulse=ALL_SOURCES, wdog_pulse=ALL_SOURCES)
        await bench.step(inputs)
    await bench.step()
    await bench.step()
    counts = {name: to_int(getattr(dut, name)) for name in COUNTERS}
    assert counts["internal_err_count"] >= 80 and counts["wdog_count"] >= 80, counts
    watchdog.stop()


@cocotb.test()
async def test_clear_against_event(dut):
    """An event in the cycle of the clear pulse (the access cycle of the
    write) or in the cycle before it (the setup cycle) is counted after the
    clear, an event two cycles before it is cleared. The same for ECC_FIRST
    and its clear."""
    bench, watchdog = await start(dut, "clear_event", 4000)
    events = {
        "ecc_corr_count": (lambda inputs: bench.store_event(inputs, False), 1),
        "ecc_uncorr_count": (lambda inputs: bench.cache_event(inputs, True), 1),
        "internal_err_count": (lambda inputs: inputs.update(internal_err_pulse=0b101), 2),
        "wdog_count": (lambda inputs: inputs.update(wdog_pulse=0b011), 2),
    }
    for name, (add_event, increment) in events.items():
        clear = CLEARS[name]
        for offset in (-2, -1, 0, 1):
            for _ in range(3):
                inputs = quiet()
                add_event(inputs)
                await bench.step(inputs)
            for cycle in (-2, -1, 0, 1):
                inputs = quiet()
                if cycle == offset:
                    add_event(inputs)
                if cycle == 0:
                    inputs[clear] = 1
                await bench.step(inputs)
            await bench.step()
            await bench.step()
            expected = increment if offset >= -1 else 0
            got = to_int(getattr(dut, name))
            assert got == expected, f"{name}: event at offset {offset} from the clear, count {got}"

    # ECC_FIRST: a clear with a new error in those cycles captures the new one
    for offset in (-2, -1, 0, 1):
        await bench.step(bench.store_event(quiet(), True))
        await bench.step()
        await bench.step()
        assert to_int(dut.ecc_first) & FIRST_VALID
        inputs = {}
        for cycle in (-2, -1, 0, 1):
            inputs = quiet()
            if cycle == offset:
                bench.cache_event(inputs, False)
                captured = first_word(False, MEM_CACHE, inputs["cache_ecc_syndrome"],
                                      inputs["cache_ecc_entry"])
            if cycle == 0:
                inputs["clear_first_pulse"] = 1
            await bench.step(inputs)
        await bench.step()
        await bench.step()
        got = to_int(dut.ecc_first)
        expected = 0 if offset < -1 else captured
        assert got == expected, f"error at offset {offset} from the clear: ECC_FIRST {got:#x}"
        await bench.step(dict(quiet(), clear_first_pulse=1))
    watchdog.stop()


@cocotb.test()
async def test_first_capture(dut):
    """The first error is captured with its fields and held while later
    errors are only counted; the store wins over the cache in one cycle."""
    bench, watchdog = await start(dut, "first_capture", 6000)
    rng = bench.rng
    for trial in range(40):
        inputs = quiet()
        kind = trial % 4
        if kind in (0, 2):
            bench.store_event(inputs, rng.random() < 0.5)
        if kind in (1, 2):
            bench.cache_event(inputs, rng.random() < 0.5)
        if kind == 3:
            inputs.update(internal_err_pulse=rng.randrange(1, ALL_SOURCES + 1),
                          wdog_pulse=rng.randrange(1, ALL_SOURCES + 1))
        await bench.step(inputs)
        if kind == 2:
            expected = first_word(inputs["store_ecc_uncorrectable"], MEM_STORE,
                                  inputs["store_ecc_syndrome"], inputs["store_ecc_addr"],
                                  inputs["store_ecc_engine"])
            await bench.step()
            assert to_int(dut.ecc_first) == expected, "cache error captured before the store's"

        # later errors are held off
        for _ in range(rng.randrange(1, 6)):
            await bench.step(bench.random_inputs(0.5) | {"clear_first_pulse": 0})
        await bench.step()
        await bench.step(dict(quiet(), clear_first_pulse=1))
        await bench.step()
        await bench.step()
        assert to_int(dut.ecc_first) == 0, "ECC_FIRST not cleared"
    watchdog.stop()


@cocotb.test()
async def test_engine_field(dut):
    """ECC_FIRST.ENGINE holds the loading engine of a store error (1 BP,
    2 SCL0, 3 SCL1) and 0 for a cache error, whatever the store's engine
    input shows then. Both SCL engines' internal errors and watchdog
    expiries in one cycle count two each."""
    bench, watchdog = await start(dut, "engine_field", 6000)
    rng = bench.rng
    for trial in range(24):
        engine = STORE_ENGINES[trial % len(STORE_ENGINES)]
        uncorrectable = bool(trial & 4)
        inputs = bench.store_event(quiet(), uncorrectable, engine)
        if trial % 2:
            bench.cache_event(inputs, rng.random() < 0.5)
        await bench.step(inputs)
        await bench.step()
        expected = first_word(uncorrectable, MEM_STORE, inputs["store_ecc_syndrome"],
                              inputs["store_ecc_addr"], engine)
        assert to_int(dut.ecc_first) == expected, (
            f"store error of engine {engine}: ECC_FIRST {to_int(dut.ecc_first):#010x}, "
            f"expected {expected:#010x}")
        await bench.step(dict(quiet(), clear_first_pulse=1))
        await bench.step()

        # a cache error alone, with a nonzero engine on the idle store port
        inputs = bench.cache_event(quiet(), rng.random() < 0.5)
        inputs["store_ecc_engine"] = engine
        await bench.step(inputs)
        await bench.step()
        assert (to_int(dut.ecc_first) >> 12) & 0x3 == 0, "cache error names an engine"
        await bench.step(dict(quiet(), clear_first_pulse=1))
        await bench.step()

    # SCL0 and SCL1 together, and with the other sources
    both_scl = (1 << SOURCE_SCL0) | (1 << SOURCE_SCL1)
    for name, field in (("internal_err_count", "internal_err_pulse"),
                        ("wdog_count", "wdog_pulse")):
        for sources, count in ((both_scl, 2), (both_scl | (1 << SOURCE_BP), 3),
                               (ALL_SOURCES, SOURCES), (1 << SOURCE_SCL1, 1),
                               (both_scl | (1 << SOURCE_CMD_UCI), 3)):
            before = to_int(getattr(dut, name))
            await bench.step(dict(quiet(), **{field: sources}))
            await bench.step()
            after = to_int(getattr(dut, name))
            assert after - before == count, (
                f"{field} {sources:04b}: {name} rose by {after - before}, expected {count}")
    watchdog.stop()


@cocotb.test()
async def test_saturation(dut):
    """Each count stops at 0xFFFFFFFF and still raises its interrupt cause.

    Reaching 2^32 events takes too long in simulation, so the count register
    is found by its value after a few distinct counts and given a value
    close to saturation with a deposit. The increments, the saturation and
    the clear that follow are the design's own."""
    bench, watchdog = await start(dut, "saturation", 4000)
    distinct = {"ecc_corr_count": 1, "ecc_uncorr_count": 2, "internal_err_count": 3,
                "wdog_count": 5}
    await bench.step(bench.store_event(quiet(), False))
    await bench.step(bench.store_event(bench.cache_event(quiet(), True), True))
    await bench.step(dict(quiet(), internal_err_pulse=7, wdog_pulse=7))
    await bench.step(dict(quiet(), wdog_pulse=3))
    await bench.step()
    await bench.step()
    for name, value in distinct.items():
        assert to_int(getattr(dut, name)) == value, f"{name} before the deposit"

    registers = {}
    for handle in dut:
        if not handle._name.endswith("_reg") or handle._name in COUNTERS:
            continue
        try:
            if len(handle) != 32 or not handle.value.is_resolvable:
                continue
        except TypeError:
            continue
        value = int(handle.value)
        for name, count in distinct.items():
            if value == count:
                registers.setdefault(name, []).append(handle)
    for name in distinct:
        found = registers.get(name, [])
        assert len(found) == 1, f"{name}: {len(found)} state registers hold its count"

    for name, handle in ((name, found[0]) for name, found in registers.items()):
        start_value = SATURATED - 4
        handle.value = start_value
        bench.model.counts[name] = start_value
        await bench.step()
        adders = {
            "ecc_corr_count": lambda: bench.cache_event(bench.store_event(quiet(), False), False),
            "ecc_uncorr_count": lambda: bench.cache_event(bench.store_event(quiet(), True), True),
            "internal_err_count": lambda: dict(quiet(), internal_err_pulse=7),
            "wdog_count": lambda: dict(quiet(), wdog_pulse=7),
        }
        for _ in range(5):
            await bench.step(adders[name]())
        await bench.step()
        await bench.step()
        assert to_int(getattr(dut, name)) == SATURATED, f"{name} did not saturate"
        await bench.step(dict(adders[name](), **{CLEARS[name]: 1}))
        await bench.step()
        await bench.step()
        assert 0 < to_int(getattr(dut, name)) <= 3, f"{name} after a clear at saturation"
        await bench.step(dict(quiet(), **{CLEARS[name]: 1}))
        await bench.step()
    watchdog.stop()


@cocotb.test()
async def test_random_cycles(dut):
    """Random events and clears at three rates, with resets in between."""
    bench, watchdog = await start(dut, "random_cycles", 40000)
    rng = bench.rng
    seen = {"irq": 0, "captures": 0}
    for rate in (0.05, 0.3, 0.8):
        for _ in range(8000):
            await bench.step(bench.random_inputs(rate))
            seen["irq"] += bin(to_int(dut.event_pulse)).count("1")
        if rng.random() < 0.7:
            await bench.reset(rng.randrange(1, 4), bench.random_inputs(0.8))
    assert seen["irq"] > 1000, f"only {seen['irq']} interrupt causes raised"
    watchdog.stop()


# ---------------------------------------------------------------------------
# Injection
# ---------------------------------------------------------------------------
def inject_value(memory, bit0, bit1, double=False, persist=False, arm=True):
    return ((INJECT_ARM if arm else 0) | (INJECT_DOUBLE if double else 0)
            | (INJECT_PERSIST if persist else 0) | (memory << INJECT_MEM_LSB)
            | (bit0 << INJECT_BIT0_LSB) | (bit1 << INJECT_BIT1_LSB))


async def arm_latency(bench, value, limit=3):
    """Writes ECC_INJECT and returns the cycles until an arm output rises."""
    await bench.step(inject_write=value)
    for cycle in range(limit):
        if to_int(bench.dut.store_inject_arm) or to_int(bench.dut.cache_inject_arm):
            return cycle
        await bench.step()
    return None


@cocotb.test()
async def test_injection(dut):
    """ARM selects the memory of MEM, once mode disarms right after the
    first taken write and pulses inject_clear_pulse once, persist mode stays
    armed and never pulses, MEM values 2 and 3 arm nothing."""
    bench, watchdog = await start(dut, "injection", 6000)
    rng = bench.rng
    latencies = set()
    late = []
    for trial in range(24):
        memory = trial % 2
        arm_name, taken = (("store_inject_arm", "store_taken") if memory == MEM_STORE
                           else ("cache_inject_arm", "cache_taken"))
        other = "cache_inject_arm" if memory == MEM_STORE else "store_inject_arm"
        bit0 = rng.randrange(104 if memory == MEM_STORE else 256)
        bit1 = rng.randrange(104 if memory == MEM_STORE else 256)
        double = bool(trial & 2)
        persist = bool(trial & 4)
        latency = await arm_latency(bench, inject_value(memory, bit0, bit1, double, persist))
        assert latency is not None, f"trial {trial}: {arm_name} never rose"
        latencies.add(latency)
        assert to_int(getattr(dut, arm_name)) == 1 and to_int(getattr(dut, other)) == 0
        assert to_int(dut.inject_bit0) == bit0 and to_int(dut.inject_bit1) == bit1
        assert to_int(dut.inject_double) == int(double)

        # armed until a write takes it
        for _ in range(rng.randrange(0, 5)):
            await bench.step()
            assert to_int(getattr(dut, arm_name)) == 1, "disarmed without a write"
        pulses = bench.clear_pulses
        writes = 3 if persist else 1
        for index in range(writes):
            await bench.step(**{taken: 1})
            if persist:
                assert to_int(getattr(dut, arm_name)) == 1, "persist mode disarmed"
            elif to_int(getattr(dut, arm_name)):
                late.append(trial)
        for cycle in range(6):
            await bench.step()
            if not persist and cycle:
                assert to_int(getattr(dut, arm_name)) == 0, "rearmed without a write"
            if not persist and not cycle and to_int(getattr(dut, arm_name)):
                late.append(trial)
        if persist:
            assert bench.clear_pulses == pulses, "inject_clear_pulse in persist mode"
            assert bench.inject & INJECT_ARM
            await bench.step(inject_write=bench.inject & ~INJECT_ARM)
            for _ in range(3):
                await bench.step()
            assert to_int(getattr(dut, arm_name)) == 0, "armed after ARM was written 0"
        else:
            assert bench.clear_pulses == pulses + 1, (
                f"{bench.clear_pulses - pulses} inject_clear_pulse for one taken write")
            assert not bench.inject & INJECT_ARM

    # reserved MEM values and ARM 0 arm nothing
    for value in (inject_value(2, 1, 2), inject_value(3, 1, 2, True, True),
                  inject_value(MEM_STORE, 7, 9, True, True, arm=False),
                  inject_value(MEM_CACHE, 7, 9, arm=False)):
        assert await arm_latency(bench, value, 4) is None, f"ECC_INJECT {value:#x} armed a memory"
    assert latencies <= {0, 1}, f"arm rose {sorted(latencies)} cycles after the register"
    dut._log.info(f"arm outputs rise {sorted(latencies)} cycles after the ECC_INJECT register")

    # checked last, so that every other rule above has run
    assert not late, (
        f"once mode, trials {late}: the arm output stays high in the cycle after the taken "
        "write, so a write in that cycle would be injected a second time")
    watchdog.stop()
