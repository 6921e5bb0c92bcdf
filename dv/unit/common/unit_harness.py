# ---------------------------------------------------------------------------
# unit_harness.py : clock, reset and watchdog for unit testbenches
# ---------------------------------------------------------------------------

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

CLOCK_PERIOD_PS = 2034


class Watchdog:
    """Fails the running test when it lasts more than a number of cycles."""

    def __init__(self, dut, limit):
        self.dut = dut
        self.limit = limit
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        for _ in range(self.limit):
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"watchdog: test still running after {self.limit} cycles")

    def stop(self):
        self.task.cancel()


def seeded_random(name):
    """One generator per test, from the run seed and the test name."""
    seed = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
    return random.Random(f"{seed}:{name}")


def start_clock(dut):
    """Starts low, so the first rising edge comes after the inputs are set."""
    if hasattr(dut, "rst_n"):
        dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps").start(start_high=False))


async def reset(dut, cycles=4):
    """Reset for a number of rising edges, released at the falling edge after."""
    dut.rst_n.value = 0
    for _ in range(cycles):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


async def sample():
    """Waits until the values of this cycle have settled."""
    await ReadOnly()


def to_int(signal):
    """Integer value of a signal, with an error on X or Z."""
    value = signal.value
    if not value.is_resolvable:
        raise AssertionError(f"{signal._name} is unknown: {value}")
    return int(value)
