# ---------------------------------------------------------------------------
# test_regs.py : register file tests
# ---------------------------------------------------------------------------

import random

import cocotb
from cocotb.triggers import FallingEdge, Timer
from cocotbext.apb import ApbHost, Apb4Bus

from front_env import Apb, Watchdog, after_edge, cycles, read, reset, start_clock
from front_spec import (
    BP_GATE_CONV, BP_GATE_FLIPS, BP_GATE_OSC, CLEAR_PULSES, CTRL_HP_ABORT, CTRL_HP_EN, CTRL_NP_ABORT, CTRL_NP_EN, ECC_FIRST_VALID,
    ECC_INJECT_ARM, ID_VALUE, REGISTERS, RING_REGS, addr,
)

SEED = 11
SCL_EN_SCL0 = 0x1
SCL_EN_SCL1 = 0x2

# Inputs that the register file shows in its read-only registers
STATE_INPUTS = ("hp_busy", "np_busy", "hp_drained", "np_drained", "halted", "fatal", "cq_full",
                "hp_aborting", "np_aborting")
COUNT_INPUTS = {"ECC_CORR": "ecc_corr_count", "ECC_UNCORR": "ecc_uncorr_count",
                "ECC_FIRST": "ecc_first", "INTERNAL_ERR": "internal_err_count",
                "WDOG_EXP": "wdog_count"}
INDEX_INPUTS = {"HP_CI": "hp_ci", "NP_CI": "np_ci", "CQ_PI": "cq_pi"}
MAPPED = {value[0] for value in REGISTERS.values()}


def quiet_inputs(dut):
    for name in STATE_INPUTS:
        getattr(dut, name).value = 0
    for name in list(COUNT_INPUTS.values()) + list(INDEX_INPUTS.values()):
        getattr(dut, name).value = 0
    dut.event_pulse.value = 0
    dut.inject_clear_pulse.value = 0


async def start(dut, budget):
    await start_clock(dut)
    quiet_inputs(dut)
    watchdog = Watchdog(dut, budget)
    apb = Apb(dut)
    await reset(dut)
    return apb, watchdog


class RegisterModel:
    """Expected contents of the read-write registers."""

    def __init__(self):
        self.values = {name: value[2] for name, value in REGISTERS.items() if value[1] == "RW"}

    def write(self, name, data, strb=0xF):
        mask = REGISTERS[name][3]
        byte_mask = sum(0xFF << (8 * lane) for lane in range(4) if (strb >> lane) & 1)
        old = self.values[name]
        self.values[name] = ((old & ~byte_mask) | (data & byte_mask)) & mask
        # SCL_EN never holds two zeros: such a write leaves SCL0 enabled
        if name == "SCL_EN" and self.values[name] == 0:
            self.values[name] = SCL_EN_SCL0


# ---------------------------------------------------------------------------
# Reset
# ---------------------------------------------------------------------------
@cocotb.test()
async def test_reset_values(dut):
    """PREADY and irq stay low in reset; every register reads its reset value
    through the cocotbext-apb master."""
    await start_clock(dut)
    quiet_inputs(dut)
    watchdog = Watchdog(dut, 2000)
    dut.s_apb_psel.value = 0
    dut.s_apb_penable.value = 0
    dut.rst_n.value = 0
    await after_edge(dut)
    for _ in range(6):
        await FallingEdge(dut.clk)
        assert read(dut.s_apb_pready) == 0, "PREADY high in reset"
        assert read(dut.irq) == 0, "irq high in reset"
    await after_edge(dut)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    host = ApbHost(Apb4Bus.from_prefix(dut, "s_apb"), dut.clk)
    host.return_int = True
    for name, (address, access, value, _) in REGISTERS.items():
        got = await host.read(address)
        assert got == value, f"{name} resets to {got:#x}, expected {value:#x}"
    watchdog.check()


@cocotb.test()
async def test_access_first_cycle_after_reset(dut):
    """A transfer whose setup phase is the first cycle after reset completes
    with no wait state and the reset values, for a read and a write."""
    await start_clock(dut)
    quiet_inputs(dut)
    watchdog = Watchdog(dut, 500)
    apb = Apb(dut)
    for write in (False, True):
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        await cycles(dut, 4)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        if write:
            _, error, waits = await apb.transfer(addr("WDOG_BP"), True, 0x12345, setup_now=True)
            assert (error, waits) == (0, 0), f"write after reset: error {error}, waits {waits}"
            assert await apb.read(addr("WDOG_BP")) == 0x12345
        else:
            value, error, waits = await apb.transfer(addr("BP_NOPROG"), False, setup_now=True)
            assert (value, error, waits) == (5, 0, 0), f"read after reset gave {value, error, waits}"

    # A transfer that is held in reset waits, then completes after it
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.s_apb_psel.value = 1
    dut.s_apb_penable.value = 0
    dut.s_apb_pwrite.value = 0
    dut.s_apb_paddr.value = addr("ID")
    await after_edge(dut)
    dut.s_apb_penable.value = 1
    for _ in range(3):
        await FallingEdge(dut.clk)
        assert read(dut.s_apb_pready) == 0, "transfer accepted in reset"
        await after_edge(dut)
    # Still in reset until the edge that samples rst_n high
    await FallingEdge(dut.clk)
    assert read(dut.s_apb_pready) == 0
    dut.rst_n.value = 1
    await after_edge(dut)
    await FallingEdge(dut.clk)
    assert read(dut.s_apb_pready) == 1
    assert read(dut.s_apb_prdata) == ID_VALUE
    await after_edge(dut)
    dut.s_apb_psel.value = 0
    dut.s_apb_penable.value = 0
    watchdog.check()


# ---------------------------------------------------------------------------
# Access types
# ---------------------------------------------------------------------------
@cocotb.test()
async def test_access_types(dut):
    """RW registers keep their writable bits only, RO registers ignore writes
    without an error and show their inputs, abort bits read 0."""
    apb, watchdog = await start(dut, 20000)
    rng = random.Random(SEED)
    model = RegisterModel()

    for _ in range(3):
        for name, (address, access, _, mask) in REGISTERS.items():
            if access != "RW" or name in ("CTRL",):
                continue
            data = rng.getrandbits(32)
            if name.endswith("_SIZE"):
                data = rng.randint(2, 1024)
            elif name.endswith("_PI") or name == "CQ_CI":
                size = model.values[name[:2] + "_SIZE"]
                data = rng.randrange(size) if size else 0
                if not size:
                    continue
            await apb.write(address, data)
            model.write(name, data)
        for name, value in model.values.items():
            got = await apb.read(addr(name))
            assert got == value, f"{name} reads {got:#x}, expected {value:#x}"

    # Read-only registers
    for name, signal in {**COUNT_INPUTS, **INDEX_INPUTS}.items():
        value = rng.getrandbits(32 if name in COUNT_INPUTS else 10)
        getattr(dut, signal).value = value
        await apb.write(addr(name), rng.getrandbits(32))
        got = await apb.read(addr(name))
        assert got == value, f"{name} reads {got:#x}, expected input {value:#x}"
    await apb.write(addr("ID"), 0)
    assert await apb.read(addr("ID")) == ID_VALUE

    # STATUS bits follow their inputs
    for bit, name in enumerate(("hp_busy", "np_busy", "hp_drained", "np_drained", "halted",
                                "fatal", "cq_full", "hp_aborting", "np_aborting")):
        quiet_inputs(dut)
        getattr(dut, name).value = 1
        assert await apb.read(addr("STATUS")) == 1 << bit, f"STATUS bit of {name}"
    quiet_inputs(dut)

    # CTRL: enables are RW, abort bits W1S and read 0
    await apb.write(addr("CTRL"), 0xFFFFFFFF & ~(CTRL_HP_ABORT | CTRL_NP_ABORT))
    assert await apb.read(addr("CTRL")) == CTRL_HP_EN | CTRL_NP_EN
    await apb.write(addr("CTRL"), 0)
    assert await apb.read(addr("CTRL")) == 0
    watchdog.check()


@cocotb.test()
async def test_byte_strobes(dut):
    """Each byte strobe writes its own byte; a write with no strobe changes
    nothing and raises no error."""
    apb, watchdog = await start(dut, 20000)
    rng = random.Random(SEED + 1)
    model = RegisterModel()
    names = ["IRQ_ENABLE", "SCL_EN", "HP_BASE_LO", "HP_BASE_HI", "NP_BASE_LO", "CQ_BASE_LO", "BP_SHIFT",
             "BP_STABLE", "BP_OSC", "BP_NOPROG", "WDOG_BP", "WDOG_SCL", "WDOG_UCI", "ECC_INJECT",
             "BP_AMP", "BP_SEED", "BP_GATE", "QUANT_M"]
    for _ in range(60):
        name = rng.choice(names)
        data = rng.getrandbits(32)
        strb = rng.getrandbits(4)
        await apb.write(addr(name), data, strb)
        model.write(name, data, strb)
        got = await apb.read(addr(name))
        assert got == model.values[name], (
            f"{name} after strobe {strb:04b}: {got:#x}, expected {model.values[name]:#x}")

    # Size and index writes with strobes are checked on the merged value
    await apb.write(addr("HP_SIZE"), 0x0000_0300)
    await apb.write(addr("HP_SIZE"), 0x0000_0010, strb=0x1)
    assert await apb.read(addr("HP_SIZE")) == 0x310
    await apb.write(addr("HP_SIZE"), 0x0000_0500, strb=0x2, error=True)
    assert await apb.read(addr("HP_SIZE")) == 0x310
    await apb.write(addr("HP_PI"), 0x0000_0200, strb=0x2)
    await apb.write(addr("HP_PI"), 0x0000_0042, strb=0x1)
    assert await apb.read(addr("HP_PI")) == 0x242
    await apb.write(addr("HP_SIZE"), 0, strb=0)
    assert await apb.read(addr("HP_PI")) == 0x242, "a write without strobes restarted the ring"
    await apb.write(addr("CTRL"), CTRL_HP_EN, strb=0x2)
    assert await apb.read(addr("CTRL")) == 0
    watchdog.check()


# ---------------------------------------------------------------------------
# SCL engine enables
# ---------------------------------------------------------------------------
@cocotb.test()
async def test_scl_enable(dut):
    """SCL_EN is written with PSTRB[0] only, a write that would clear both
    bits leaves SCL0 enabled, reserved bits read 0, and the scl_enable port
    follows the register from the cycle after the write."""
    apb, watchdog = await start(dut, 20000)
    address = addr("SCL_EN")

    async def check(expected, what):
        got = await apb.read(address)
        assert got == expected, f"{what}: SCL_EN reads {got:#x}, expected {expected:#x}"
        assert read(dut.scl_enable) == expected, (
            f"{what}: scl_enable port {read(dut.scl_enable):#x}, expected {expected:#x}")

    await check(0x3, "reset")
    cases = (
        (0x2, 0x1, 0x2, "SCL1 only"),
        (0x0, 0x1, 0x1, "both cleared from SCL1 only"),
        (0x3, 0x1, 0x3, "both enabled"),
        (0x0, 0x1, 0x1, "both cleared from both enabled"),
        (0x0, 0xF, 0x1, "both cleared, every strobe"),
        (0x2, 0xF, 0x2, "SCL1 only, every strobe"),
        (0x1, 0x1, 0x1, "SCL0 only"),
        (0x3, 0xE, 0x1, "no PSTRB[0]"),
        (0x0, 0xE, 0x1, "zero without PSTRB[0] from SCL0 only"),
        (0x0, 0x0, 0x1, "zero without strobes"),
        (0xFFFFFFFC, 0xF, 0x1, "reserved bits only"),
        (0xFFFFFFFE, 0x1, 0x2, "reserved bits and SCL1"),
        (0x3, 0x1, 0x3, "both enabled again"),
        (0x0, 0xE, 0x3, "zero without PSTRB[0] from both enabled"),
        (0x0, 0x0, 0x3, "zero without strobes from both enabled"),
    )
    for data, strb, expected, what in cases:
        await apb.write(address, data, strb)
        await check(expected, what)

    # The port changes at the end of the access phase
    await apb.write(address, 0x3)
    await write_with_pulse(dut, address, 0x2, 0x1)
    assert read(dut.scl_enable) == 0x2, "scl_enable did not follow the write at once"

    # Random writes against the testbench's own rule
    rng = random.Random(SEED + 5)
    model = RegisterModel()
    model.values["SCL_EN"] = 0x2
    seen = set()
    for _ in range(80):
        data = rng.choice([0, 1, 2, 3, rng.getrandbits(32)])
        strb = rng.getrandbits(4)
        await apb.write(address, data, strb)
        model.write("SCL_EN", data, strb)
        seen.add(model.values["SCL_EN"])
        await check(model.values["SCL_EN"], f"write {data:#x} with strobes {strb:04b}")
    assert seen == {1, 2, 3}, f"values reached {sorted(seen)}"

    # Reset restores both engines, and a write in the first cycle after it
    # is taken
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await cycles(dut, 3)
    assert read(dut.scl_enable) == 0x3, "scl_enable not 0x3 in reset"
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    _, error, waits = await apb.transfer(address, True, 0x0, setup_now=True)
    assert (error, waits) == (0, 0), f"write after reset: error {error}, waits {waits}"
    await check(0x1, "zero written in the first cycle after reset")
    watchdog.check()


# ---------------------------------------------------------------------------
# BP list-mode registers
# ---------------------------------------------------------------------------
def list_mode_ports(dut):
    gate = read(dut.bp_gate_flips) | read(dut.bp_gate_conv) << 16 | read(dut.bp_gate_osc) << 17
    return {"BP_AMP": read(dut.bp_amp), "BP_SEED": read(dut.bp_seed), "BP_GATE": gate}


@cocotb.test()
async def test_list_mode_registers(dut):
    """BP_AMP, BP_SEED and BP_GATE reset to their specified values, take
    each byte under its own strobe, read 0 in unused bits, and drive the
    engine's settings from the end of the write's access phase."""
    apb, watchdog = await start(dut, 30000)
    rng = random.Random(SEED + 9)
    model = RegisterModel()
    names = ("BP_AMP", "BP_SEED", "BP_GATE")
    assert list_mode_ports(dut) == {name: model.values[name] for name in names}, (
        f"ports after reset {list_mode_ports(dut)}")

    # The gate flags sit in byte 2, away from the flip threshold
    directed = (
        ("BP_GATE", 0xFFFFFFFF, 0x4), ("BP_GATE", 0x0, 0x3), ("BP_GATE", 0x0, 0x4),
        ("BP_GATE", BP_GATE_CONV, 0xF), ("BP_GATE", BP_GATE_OSC | 0x155, 0xF),
        ("BP_GATE", 0x3FF, 0x2), ("BP_SEED", 0xFFFF_1234, 0x1), ("BP_SEED", 0xABCD_9876, 0xE),
        ("BP_AMP", 0xFFFF_FFE3, 0xF), ("BP_AMP", 0x1F, 0x0), ("BP_AMP", 0x1F, 0xE),
    )
    writes = list(directed) + [(rng.choice(names), rng.getrandbits(32), rng.getrandbits(4))
                               for _ in range(60)]
    for name, data, strb in writes:
        await write_with_pulse(dut, addr(name), data, strb)
        model.write(name, data, strb)
        assert list_mode_ports(dut)[name] == model.values[name], (
            f"{name} port after {data:#x} with strobes {strb:04b}: "
            f"{list_mode_ports(dut)[name]:#x}, expected {model.values[name]:#x}")
        got = await apb.read(addr(name))
        assert got == model.values[name], (
            f"{name} reads {got:#x} after {data:#x} with strobes {strb:04b}, "
            f"expected {model.values[name]:#x}")
    assert model.values["BP_GATE"] & ~(BP_GATE_FLIPS | BP_GATE_CONV | BP_GATE_OSC) == 0

    # Reset restores every field
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await cycles(dut, 3)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    expected = {name: REGISTERS[name][2] for name in names}
    assert list_mode_ports(dut) == expected, f"ports after the second reset {list_mode_ports(dut)}"
    for name in names:
        assert await apb.read(addr(name)) == expected[name]
    watchdog.check()


# ---------------------------------------------------------------------------
# Adaptive quantization target
# ---------------------------------------------------------------------------
@cocotb.test()
async def test_quant_m(dut):
    """QUANT_M resets to the register map's value, takes M under PSTRB[0]
    only, reads 0 above bit 4, drives quant_m from the end of the write's
    access phase, and holds through writes to other registers."""
    apb, watchdog = await start(dut, 20000)
    rng = random.Random(SEED + 10)
    model = RegisterModel()
    address = addr("QUANT_M")

    async def check(what):
        expected = model.values["QUANT_M"]
        assert read(dut.quant_m) == expected, (
            f"{what}: quant_m port {read(dut.quant_m):#x}, expected {expected:#x}")
        got = await apb.read(address)
        assert got == expected, f"{what}: QUANT_M reads {got:#x}, expected {expected:#x}"

    await check("reset")
    directed = ((0xFFFF_FFFF, 0xF), (0x0, 0x1), (0x1F, 0xE), (0x0000_0117, 0x1),
                (0xFFFF_FFE0, 0x1), (0x1F, 0x0), (0x1F, 0x1), (0x0, 0xE))
    writes = list(directed) + [(rng.getrandbits(32), rng.getrandbits(4)) for _ in range(40)]
    for data, strb in writes:
        await write_with_pulse(dut, address, data, strb)
        model.write("QUANT_M", data, strb)
        assert read(dut.quant_m) == model.values["QUANT_M"], (
            f"quant_m did not follow the write of {data:#x} with strobes {strb:04b} at once")
        await check(f"write {data:#x} with strobes {strb:04b}")
    await apb.write(address, 0x0C)
    model.write("QUANT_M", 0x0C)
    for name in ("BP_AMP", "BP_GATE", "WDOG_SCL"):
        await apb.write(addr(name), 0xFFFF_FFFF)
        await apb.write(address + 4, 0xFFFF_FFFF, error=True)
        await check(f"write to {name}")

    # Reset restores M, and a write in the first cycle after it is taken
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await cycles(dut, 3)
    model = RegisterModel()
    assert read(dut.quant_m) == model.values["QUANT_M"], "quant_m not at its reset value in reset"
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    _, error, waits = await apb.transfer(address, True, 0x3, setup_now=True)
    assert (error, waits) == (0, 0), f"write after reset: error {error}, waits {waits}"
    model.write("QUANT_M", 0x3)
    await check("written in the first cycle after reset")
    watchdog.check()


# ---------------------------------------------------------------------------
# Errors
# ---------------------------------------------------------------------------
@cocotb.test()
async def test_pslverr(dut):
    """Every PSLVERR case of the interface, and the write it refuses."""
    apb, watchdog = await start(dut, 40000)
    rng = random.Random(SEED + 2)

    # Unmapped addresses read 0, unaligned addresses fail
    unmapped = [a for a in range(0, 0x1000, 4) if a not in MAPPED]
    for address in rng.sample(unmapped, 40) + [0xFFC, 0x018, 0x034, 0x0B8]:
        assert await apb.read(address, error=True) == 0
        await apb.write(address, 0xFFFFFFFF, error=True)
    for address in (0x001, 0x002, 0x003, 0x005, 0x02E, 0x0AF):
        await apb.read(address, error=True)
        await apb.write(address, 0xFFFFFFFF, error=True)
    assert await apb.read(addr("CTRL")) == 0

    # SIZE outside 2 to 1024
    for ring in ("HP", "NP", "CQ"):
        base_lo, base_hi, size, pi, _ = RING_REGS[ring]
        for bad in (0, 1, 1025, 2047, 0x10000, 0xFFFFFFFF):
            await apb.write(addr(size), bad, error=True)
        for good in (2, 1024, 37):
            await apb.write(addr(size), good)
            assert await apb.read(addr(size)) == good

        # PI (CQ_CI) not below SIZE
        index = pi if ring != "CQ" else "CQ_CI"
        await apb.write(addr(index), 37, error=True)
        await apb.write(addr(index), 0x400, error=True)
        await apb.write(addr(index), 36)
        assert await apb.read(addr(index)) == 36

    # Ring registers of an enabled ring
    for ring, enable in (("HP", CTRL_HP_EN), ("NP", CTRL_NP_EN)):
        base_lo, base_hi, size, pi, _ = RING_REGS[ring]
        await apb.write(addr("CTRL"), enable)
        for name in (base_lo, base_hi, size):
            before = await apb.read(addr(name))
            await apb.write(addr(name), 0x40 if name != size else 8, error=True)
            assert await apb.read(addr(name)) == before
        await apb.write(addr(pi), 3)
        for name in ("CQ_BASE_LO", "CQ_BASE_HI", "CQ_SIZE"):
            await apb.write(addr(name), 0x40 if name != "CQ_SIZE" else 8, error=True)
        await apb.write(addr("CQ_CI"), 5)
        await apb.write(addr("CTRL"), 0)
        await apb.write(addr(size), 8)
        assert await apb.read(addr(pi)) == 0, "SIZE write did not restart PI"

    # Aborting rings and busy rings
    for signal, names in (("hp_aborting", RING_REGS["HP"][:3] + RING_REGS["CQ"][:3]),
                          ("np_aborting", RING_REGS["NP"][:3] + RING_REGS["CQ"][:3]),
                          ("hp_busy", RING_REGS["CQ"][:3]), ("np_busy", RING_REGS["CQ"][:3])):
        getattr(dut, signal).value = 1
        for name in names:
            await apb.write(addr(name), 0x40 if "SIZE" not in name else 8, error=True)
        getattr(dut, signal).value = 0

    # Setup writes of an idle ring are taken
    for name in RING_REGS["CQ"][:3]:
        await apb.write(addr(name), 0x40 if "SIZE" not in name else 8)
    assert await apb.read(addr("CQ_CI")) == 0
    watchdog.check()


# ---------------------------------------------------------------------------
# Interrupt
# ---------------------------------------------------------------------------
@cocotb.test()
async def test_w1c_against_event(dut):
    """A W1C write and a new event on the same bit in the same cycle leave
    the bit set; other bits written with 1 clear."""
    apb, watchdog = await start(dut, 5000)
    for bit in range(8):
        dut.event_pulse.value = 0xFF
        await after_edge(dut)
        dut.event_pulse.value = 0
        assert await apb.read(addr("IRQ_STATUS")) == 0xFF

        # Setup phase, then the access phase with the event in the same cycle
        await after_edge(dut)
        dut.s_apb_psel.value = 1
        dut.s_apb_penable.value = 0
        dut.s_apb_pwrite.value = 1
        dut.s_apb_paddr.value = addr("IRQ_STATUS")
        dut.s_apb_pwdata.value = 0xFF
        dut.s_apb_pstrb.value = 0xF
        await after_edge(dut)
        dut.s_apb_penable.value = 1
        dut.event_pulse.value = 1 << bit
        await FallingEdge(dut.clk)
        assert read(dut.s_apb_pready) == 1 and read(dut.s_apb_pslverr) == 0
        await after_edge(dut)
        dut.event_pulse.value = 0
        dut.s_apb_psel.value = 0
        dut.s_apb_penable.value = 0
        got = await apb.read(addr("IRQ_STATUS"))
        assert got == 1 << bit, f"event on bit {bit} with W1C: IRQ_STATUS {got:#04x}"
        await apb.write(addr("IRQ_STATUS"), 1 << bit)
        assert await apb.read(addr("IRQ_STATUS")) == 0
    watchdog.check()


@cocotb.test()
async def test_irq_level(dut):
    """irq is the registered OR of the enabled pending causes."""
    apb, watchdog = await start(dut, 5000)
    rng = random.Random(SEED + 3)
    await apb.write(addr("IRQ_ENABLE"), 0x0A)
    for _ in range(40):
        events = rng.getrandbits(8) & rng.getrandbits(8)
        await after_edge(dut)
        dut.event_pulse.value = events
        await after_edge(dut)
        dut.event_pulse.value = 0
        await FallingEdge(dut.clk)
        pending = await apb.read(addr("IRQ_STATUS"))
        enable = await apb.read(addr("IRQ_ENABLE"))
        await FallingEdge(dut.clk)
        assert read(dut.irq) == int(bool(pending & enable)), (
            f"irq {read(dut.irq)} with pending {pending:#x} and enable {enable:#x}")
        if rng.random() < 0.5:
            await apb.write(addr("IRQ_STATUS"), rng.getrandbits(8))
        if rng.random() < 0.3:
            await apb.write(addr("IRQ_ENABLE"), rng.getrandbits(8))

    # The level follows one cycle after the pending bit
    await apb.write(addr("IRQ_STATUS"), 0xFF)
    await apb.write(addr("IRQ_ENABLE"), 0x01)
    await cycles(dut, 2)
    await FallingEdge(dut.clk)
    assert read(dut.irq) == 0
    await after_edge(dut)
    dut.event_pulse.value = 1
    await after_edge(dut)
    dut.event_pulse.value = 0
    await FallingEdge(dut.clk)
    assert read(dut.irq) == 0, "irq rose in the same cycle as the pending bit"
    await FallingEdge(dut.clk)
    assert read(dut.irq) == 1, "irq did not rise one cycle after the pending bit"
    watchdog.check()


# ---------------------------------------------------------------------------
# Ring control
# ---------------------------------------------------------------------------
@cocotb.test()
async def test_ring_control(dut):
    """Set-up pulses, abort pulses and enables as the command processor sees
    them."""
    apb, watchdog = await start(dut, 10000)
    pulses = {"hp_setup_pulse": 0, "np_setup_pulse": 0, "cq_setup_pulse": 0,
              "hp_abort_pulse": 0, "np_abort_pulse": 0}

    async def count_pulses():
        while True:
            await FallingEdge(dut.clk)
            for name in pulses:
                pulses[name] += read(getattr(dut, name))

    cocotb.start_soon(count_pulses())

    await apb.write(addr("HP_SIZE"), 16)
    await apb.write(addr("HP_PI"), 5)
    await apb.write(addr("HP_BASE_LO"), 0x1234_5678)
    assert await apb.read(addr("HP_BASE_LO")) == 0x1234_5640
    assert await apb.read(addr("HP_PI")) == 0
    await apb.write(addr("HP_BASE_HI"), 0xABCD)
    assert await apb.read(addr("HP_BASE_HI")) == 0xCD
    assert read(dut.hp_base) == 0xCD_1234_5640
    await apb.write(addr("CQ_BASE_LO"), 0xFFFF_FFFF)
    await FallingEdge(dut.clk)
    assert read(dut.cq_base) == 0xFFFF_FFE0
    await apb.write(addr("NP_SIZE"), 4)
    await cycles(dut, 2)
    assert pulses["hp_setup_pulse"] == 3 and pulses["np_setup_pulse"] == 1
    assert pulses["cq_setup_pulse"] == 1

    # Abort clears the enable in the same write and pulses once
    await apb.write(addr("CTRL"), CTRL_HP_EN | CTRL_NP_EN)
    await FallingEdge(dut.clk)
    assert read(dut.hp_enable) == 1 and read(dut.np_enable) == 1
    await apb.write(addr("CTRL"), CTRL_HP_EN | CTRL_NP_EN | CTRL_HP_ABORT)
    await FallingEdge(dut.clk)
    assert read(dut.hp_enable) == 0 and read(dut.np_enable) == 1
    assert pulses["hp_abort_pulse"] == 1 and pulses["np_abort_pulse"] == 0
    assert await apb.read(addr("CTRL")) == CTRL_NP_EN

    # While aborting, the enable bit ignores writes
    dut.hp_aborting.value = 1
    await apb.write(addr("CTRL"), CTRL_HP_EN | CTRL_NP_EN)
    assert await apb.read(addr("CTRL")) == CTRL_NP_EN
    dut.hp_aborting.value = 0
    await apb.write(addr("CTRL"), CTRL_HP_EN | CTRL_NP_EN | CTRL_NP_ABORT)
    assert await apb.read(addr("CTRL")) == CTRL_HP_EN
    assert pulses["np_abort_pulse"] == 1
    watchdog.check()


# ---------------------------------------------------------------------------
# Error unit registers
# ---------------------------------------------------------------------------
async def write_with_pulse(dut, address, data, strb, pulse=None):
    """One APB write with `pulse` driven high in its access phase.

    Inputs change at falling edges, so the edge that samples them never
    meets them changing."""
    await FallingEdge(dut.clk)
    dut.s_apb_psel.value = 1
    dut.s_apb_penable.value = 0
    dut.s_apb_pwrite.value = 1
    dut.s_apb_paddr.value = address
    dut.s_apb_pwdata.value = data
    dut.s_apb_pstrb.value = strb
    await FallingEdge(dut.clk)
    dut.s_apb_penable.value = 1
    if pulse is not None:
        getattr(dut, pulse).value = 1
    await Timer(1, "ps")
    assert read(dut.s_apb_pready) == 1 and read(dut.s_apb_pslverr) == 0
    await FallingEdge(dut.clk)
    if pulse is not None:
        getattr(dut, pulse).value = 0
    dut.s_apb_psel.value = 0
    dut.s_apb_penable.value = 0
    dut.s_apb_pstrb.value = 0


@cocotb.test()
async def test_clear_pulses(dut):
    """A write with any strobe to a WC register sends its own clear pulse
    once; a write without strobes, a read, a refused access and a write to
    another register send none. ECC_FIRST clears only on a 1 in bit 31."""
    apb, watchdog = await start(dut, 20000)
    rng = random.Random(SEED + 4)
    pulses = {name: [] for name in CLEAR_PULSES.values()}
    access = []
    cycle = [0]

    async def monitor():
        while True:
            await FallingEdge(dut.clk)
            cycle[0] += 1
            if read(dut.s_apb_psel) and read(dut.s_apb_penable):
                access.append(cycle[0])
            for name in pulses:
                if read(getattr(dut, name)):
                    pulses[name].append(cycle[0])

    cocotb.start_soon(monitor())

    def take():
        seen = {name: list(cycles) for name, cycles in pulses.items() if cycles}
        for cycles in pulses.values():
            cycles.clear()
        return seen

    offsets = set()
    for _ in range(6):
        for name, pulse in CLEAR_PULSES.items():
            data = rng.getrandbits(32)
            strb = rng.randrange(1, 16)
            if name == "ECC_FIRST":
                data |= ECC_FIRST_VALID
                strb |= 0x8
            access.clear()
            await apb.write(addr(name), data, strb)
            await cycles(dut, 2)
            seen = take()
            assert list(seen) == [pulse] and len(seen[pulse]) == 1, (
                f"write {data:#010x} strobes {strb:04b} to {name}: pulses {seen}")
            offsets.add(seen[pulse][0] - access[-1])

    quiet = [(addr(name), rng.getrandbits(32), 0) for name in CLEAR_PULSES]
    quiet += [(addr("ECC_FIRST"), 0x7FFFFFFF, 0xF), (addr("ECC_FIRST"), 0xFFFFFFFF, 0x7),
              (addr("ECC_INJECT"), 0xFFFFFFFF, 0xF), (addr("IRQ_STATUS"), 0xFF, 0xF),
              (addr("WDOG_SCL"), 0x100, 0xF)]
    for address, data, strb in quiet:
        await apb.write(address, data, strb)
        await cycles(dut, 2)
        assert not take(), (
            f"write {data:#010x} strobes {strb:04b} to {address:#05x} cleared a count")
    for name in CLEAR_PULSES:
        await apb.read(addr(name))
        for offset in (1, 2, 3):
            await apb.write(addr(name) + offset, 0xFFFFFFFF, error=True)
        await cycles(dut, 2)
        assert not take(), f"a read or a refused write of {name} cleared it"
    assert offsets == {0}, f"clear pulses {sorted(offsets)} cycles after the access phase"
    await apb.write(addr("ECC_INJECT"), 0)
    watchdog.check()


async def check_inject(dut, apb, expected, what):
    got = await apb.read(addr("ECC_INJECT"))
    assert got == expected, f"{what}: ECC_INJECT reads {got:#010x}, expected {expected:#010x}"
    assert read(dut.ecc_inject) == expected, f"{what}: ecc_inject port {read(dut.ecc_inject):#x}"


async def pulse_alone(dut):
    await after_edge(dut)
    dut.inject_clear_pulse.value = 1
    await after_edge(dut)
    dut.inject_clear_pulse.value = 0


@cocotb.test()
async def test_inject_arm_clear(dut):
    """inject_clear_pulse clears ECC_INJECT.ARM alone and keeps the other
    fields, also in the access phase of a write that does not strobe byte 0
    or that goes to another register."""
    apb, watchdog = await start(dut, 10000)
    writable = REGISTERS["ECC_INJECT"][3]
    address = addr("ECC_INJECT")

    await apb.write(address, 0xFFFFFFFF)
    await check_inject(dut, apb, writable, "all ones written")
    await pulse_alone(dut)
    await check_inject(dut, apb, writable & ~ECC_INJECT_ARM, "pulse alone")
    await pulse_alone(dut)
    await check_inject(dut, apb, writable & ~ECC_INJECT_ARM, "pulse with ARM already 0")

    cases = (
        (0x00FF_FF37, 0x0012_3437, 0x2, 0x00FF_3436, "write of byte 1 only"),
        (0x00FF_FF37, 0x0056_7837, 0xE, 0x0056_7836, "write of bytes 1 to 3"),
        (0x0056_7837, 0x0000_0001, 0x0, 0x0056_7836, "write without strobes"),
    )
    for before, data, strb, expected, what in cases:
        await apb.write(address, before)
        await write_with_pulse(dut, address, data, strb, "inject_clear_pulse")
        await check_inject(dut, apb, expected, what)

    await apb.write(address, 0x0001_0211)
    await write_with_pulse(dut, addr("WDOG_SCL"), 0x300, 0xF, "inject_clear_pulse")
    await check_inject(dut, apb, 0x0001_0210, "pulse during a write to another register")
    await apb.write(address, 0)
    watchdog.check()


@cocotb.test()
async def test_inject_write_wins(dut):
    """A write that strobes byte 0 of ECC_INJECT in the cycle of
    inject_clear_pulse sets ARM as written."""
    apb, watchdog = await start(dut, 10000)
    address = addr("ECC_INJECT")
    for data, expected, what in ((0x00AB_CD35, 0x00AB_CD35, "ARM written 1"),
                                 (0x00AB_CD34, 0x00AB_CD34, "ARM written 0"),
                                 (0x0000_0001, 0x00FF_FF01, "ARM written 1, byte 0 only")):
        await apb.write(address, 0x00FF_FF37)
        strb = 0x1 if "byte 0 only" in what else 0xF
        await write_with_pulse(dut, address, data, strb, "inject_clear_pulse")
        await check_inject(dut, apb, expected, what)
    await apb.write(address, 0)
    watchdog.check()
