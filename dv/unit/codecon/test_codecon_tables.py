# ---------------------------------------------------------------------------
# test_codecon_tables.py : every ROM entry against py3gpp
# ---------------------------------------------------------------------------

import numpy as np
import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly
from py3gpp.helper import generate_5g_ranking, polar_precode_interleave
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrRateMatchPolar import subblock_interleaving

CLOCK_NS = 2
WATCHDOG_CYCLES = 400


class Reader:
    """Drives a ROM address at a falling edge and reads it one cycle later."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        Clock(dut.clk, CLOCK_NS, unit="ns").start()

    async def read(self, inputs, outputs):
        await FallingEdge(self.dut.clk)
        for name, value in inputs.items():
            getattr(self.dut, name).value = value
        await FallingEdge(self.dut.clk)
        self.cycle += 2
        assert self.cycle <= WATCHDOG_CYCLES, "cycle watchdog"
        await ReadOnly()
        return [int(getattr(self.dut, name).value) for name in outputs]


def lanes(word, count, width):
    return [(word >> (width * lane)) & ((1 << width) - 1) for lane in range(count)]


@cocotb.test()
async def test_reliability_sequence(dut):
    """1,024 sequence entries and the top row of each N."""
    reader = Reader(dut)
    frozen, _ = generate_5g_ranking(0, 1024, sort=False)
    sequence = [int(v) for v in frozen]
    checked = 0
    for row in range(64):
        data, _ = await reader.read({"seq_row": row, "seq_log2n": 9}, ["seq_data", "seq_top_row"])
        for lane, value in enumerate(lanes(data, 16, 10)):
            assert value == sequence[16 * row + lane], f"Q_{16 * row + lane} is {value}"
            checked += 1
    assert checked == 1024
    for log2n in range(5, 11):
        _, top = await reader.read({"seq_log2n": log2n}, ["seq_data", "seq_top_row"])
        rows = [r for r in range(64) if any(v < (1 << log2n) for v in sequence[16 * r:16 * r + 16])]
        assert top == max(rows), f"top row of N = {1 << log2n} is {top}"


@cocotb.test()
async def test_interleaver_pattern(dut):
    """164 pattern entries, in groups of 8, with the lane valid bits."""
    reader = Reader(dut)
    pattern = [int(v) for v in polar_precode_interleave(164)]
    seen = []
    for group in range(21):
        data, valid = await reader.read({"ilv_group": group}, ["ilv_data", "ilv_valid"])
        for lane, value in enumerate(lanes(data, 8, 8)):
            index = 8 * group + lane
            assert ((valid >> lane) & 1) == (index < 164), f"valid of entry {index}"
            if index < 164:
                assert value == pattern[index], f"pattern entry {index} is {value}"
                seen.append(value)
    assert seen == pattern


@cocotb.test()
async def test_subblock_inverse(dut):
    """32 entries of the inverse sub-block pattern."""
    reader = Reader(dut)
    pattern = [int(v) for v in subblock_interleaving(np.arange(32))]
    for block in range(32):
        (source,) = await reader.read({"subblock_block": block}, ["subblock_source"])
        assert pattern[source] == block, f"P({source}) is not {block}"


@cocotb.test()
async def test_crc_columns(dut):
    """140 CRC24C columns against py3gpp parity of unit payloads."""
    reader = Reader(dut)
    for value in range(140):
        unit = np.zeros(140, dtype=np.int64)
        unit[value] = 1
        parity = np.asarray(nrCRCEncode(unit, "24C")).ravel()[140:]
        expected = sum(int(bit) << t for t, bit in enumerate(parity))
        (column,) = await reader.read({"column_value": value}, ["column_data"])
        assert column == expected, f"column {value} is {column:06x}, py3gpp {expected:06x}"
