# ---------------------------------------------------------------------------
# test_ram.py : RAM wrappers against a dictionary model
# ---------------------------------------------------------------------------

import os

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from unit_harness import Watchdog, sample, seeded_random, start_clock, to_int

CYCLES = 6000


def parameters(dut):
    depth = int(os.environ["RAM_DEPTH"])
    width = int(os.environ["RAM_WIDTH"])
    return depth, width


def is_one_port(dut):
    return hasattr(dut, "ce")


# ---------------------------------------------------------------------------
# Implementation
# ---------------------------------------------------------------------------


@cocotb.test()
async def test_form(dut):
    """The wrapper built the form that the run names, with the right column count."""
    form = os.environ["RAM_FORM"]
    columns = int(os.environ.get("RAM_COLUMNS", "0"))
    block = getattr(dut, form, None)
    assert block is not None, f"generate block {form} not built"
    for other in ("g_registers", "g_fakeram_256x128", "g_fakeram7_64x256", "g_fakeregfile_128x64"):
        if other != form:
            assert getattr(dut, other, None) is None, f"unexpected block {other}"
    if columns:
        for column in range(columns):
            assert block.g_column[column].u_macro is not None, f"macro column {column} missing"
        try:
            extra = block.g_column[columns]
        except (IndexError, KeyError, AttributeError):
            extra = None
        assert extra is None, f"more than {columns} macro columns"


# ---------------------------------------------------------------------------
# Random traffic
# ---------------------------------------------------------------------------


async def drive_one_port(dut, rng, depth, width):
    memory = {}
    expected = None
    reads = 0
    for cycle in range(CYCLES):
        await FallingEdge(dut.clk)
        if expected is not None:
            assert to_int(dut.rdata) == expected, f"cycle {cycle}: rdata {to_int(dut.rdata):x}, expected {expected:x}"
        enable = rng.random() < 0.8
        write = rng.random() < 0.5 or len(memory) < depth // 4
        address = rng.randrange(depth)
        data = rng.getrandbits(width)
        dut.ce.value = int(enable)
        dut.we.value = int(write)
        dut.addr.value = address
        dut.wdata.value = data
        await RisingEdge(dut.clk)
        if enable and write:
            memory[address] = data
        elif enable:
            # An unwritten word has no defined value, so it is not compared
            expected = memory.get(address)
            reads += expected is not None
    dut.ce.value = 0
    return reads


async def drive_two_port(dut, rng, depth, width):
    memory = {}
    expected = None
    reads = 0
    collisions = 0
    for cycle in range(CYCLES):
        await FallingEdge(dut.clk)
        if expected is not None:
            assert to_int(dut.rdata) == expected, f"cycle {cycle}: rdata {to_int(dut.rdata):x}, expected {expected:x}"
        read = rng.random() < 0.7
        write = rng.random() < 0.6
        write_address = rng.randrange(depth)
        read_address = rng.randrange(depth)
        if rng.random() < 0.15:
            read_address = write_address
        data = rng.getrandbits(width)
        dut.re.value = int(read)
        dut.raddr.value = read_address
        dut.we.value = int(write)
        dut.waddr.value = write_address
        dut.wdata.value = data
        await RisingEdge(dut.clk)
        if read:
            # A read of the word being written returns the old word
            expected = memory.get(read_address)
            reads += expected is not None
            collisions += write and read_address == write_address and expected is not None
        if write:
            memory[write_address] = data
    dut.re.value = 0
    dut.we.value = 0
    return reads, collisions


@cocotb.test()
async def test_random_access(dut):
    """Random reads and writes, read data checked every cycle it is held."""
    rng = seeded_random("test_random_access")
    depth, width = parameters(dut)
    start_clock(dut)
    watchdog = Watchdog(dut, CYCLES + 100)
    if is_one_port(dut):
        dut.ce.value = 0
        dut.we.value = 0
        reads = await drive_one_port(dut, rng, depth, width)
        dut._log.info("%d reads compared", reads)
        assert reads > CYCLES // 10
    else:
        dut.re.value = 0
        dut.we.value = 0
        reads, collisions = await drive_two_port(dut, rng, depth, width)
        dut._log.info("%d reads compared, %d of them on the word being written", reads, collisions)
        assert reads > CYCLES // 10
        assert collisions > 50
    watchdog.stop()


@cocotb.test()
async def test_fill_and_read_back(dut):
    """Every address written with its own pattern, then read back in order."""
    rng = seeded_random("test_fill_and_read_back")
    depth, width = parameters(dut)
    start_clock(dut)
    watchdog = Watchdog(dut, 4 * depth + 100)
    words = [rng.getrandbits(width) for _ in range(depth)]
    words[0] = (1 << width) - 1
    words[-1] = 0
    one_port = is_one_port(dut)

    for address, word in enumerate(words):
        await FallingEdge(dut.clk)
        if one_port:
            dut.ce.value = 1
            dut.we.value = 1
            dut.addr.value = address
        else:
            dut.re.value = 0
            dut.we.value = 1
            dut.waddr.value = address
        dut.wdata.value = word

    for address in range(depth + 1):
        await FallingEdge(dut.clk)
        if address > 0:
            assert to_int(dut.rdata) == words[address - 1], f"address {address - 1}"
        if address == depth:
            break
        if one_port:
            dut.ce.value = 1
            dut.we.value = 0
            dut.addr.value = address
        else:
            dut.we.value = 0
            dut.re.value = 1
            dut.raddr.value = address

    if one_port:
        dut.ce.value = 0
    else:
        dut.re.value = 0
    await RisingEdge(dut.clk)
    await sample()
    assert to_int(dut.rdata) == words[-1], "read data did not hold"
    watchdog.stop()
