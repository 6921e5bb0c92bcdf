# ---------------------------------------------------------------------------
# test_bp_term.py : termination rules of the first BP iteration
# ---------------------------------------------------------------------------
import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

TERM_CRC = 1
BPC_RESOLVED = 1


async def setup(dut):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    for name in ("start", "in_valid", "in_g_pass", "in_crc_pass", "in_flips", "in_repeat",
                 "in_iter"):
        getattr(dut, name).value = 0
    dut.enable.value = 1
    dut.term.value = TERM_CRC
    dut.iter_cap.value = 20
    dut.stable_limit.value = 2
    dut.osc_limit.value = 2
    dut.noprog_limit.value = 5
    dut.rst_n.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)
    dut.start.value = 1
    await FallingEdge(dut.clk)
    dut.start.value = 0


async def beat(dut, iteration, flips, g_pass, crc_pass):
    """One checker beat; returns (decide, class) as seen after it."""
    dut.in_valid.value = 1
    dut.in_iter.value = iteration
    dut.in_flips.value = flips
    dut.in_g_pass.value = g_pass
    dut.in_crc_pass.value = crc_pass
    await RisingEdge(dut.clk)
    await ReadOnly()
    result = int(dut.decide.value), int(dut.decide_class.value)
    await FallingEdge(dut.clk)
    dut.in_valid.value = 0
    return result


@cocotb.test()
async def test_first_word_never_unchanged(dut):
    """The first iteration has no previous word, so a CRC pass there without
    the G-matrix test does not resolve, even with a flip count of 0. The
    engine's checker reports K flips at the first iteration, so only the
    termination unit alone can be given this beat."""
    await setup(dut)
    decide, _ = await beat(dut, 1, 0, 0, 0b0001)
    assert decide == 0, "a first-iteration CRC pass without the G-matrix test resolved"

    # The same word at the second iteration is unchanged, so its CRC counts
    decide, decide_class = await beat(dut, 2, 0, 0, 0b0001)
    assert decide == 1 and decide_class == BPC_RESOLVED, "an unchanged word's CRC pass did not resolve"


@cocotb.test()
async def test_first_word_with_g_pass(dut):
    """A first-iteration CRC pass with the G-matrix test resolves."""
    await setup(dut)
    decide, decide_class = await beat(dut, 1, 36, 1, 0b0100)
    assert decide == 1 and decide_class == BPC_RESOLVED
