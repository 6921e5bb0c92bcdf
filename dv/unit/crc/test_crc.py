# ---------------------------------------------------------------------------
# test_crc.py : CRC calculator and final check against py3gpp
# ---------------------------------------------------------------------------

import numpy as np
import cocotb
from cocotb.triggers import FallingEdge, RisingEdge
from py3gpp.nrCRCEncode import nrCRCEncode

from unit_harness import Watchdog, sample, seeded_random, start_clock, to_int

BEAT_W = 16
LEADING_ONES = 24
CHECK_LATENCY = 11
PAYLOAD_W = 140
POLYS = {"24C": (0, 24), "11": (1, 11), "6": (2, 6)}


def parity_bits(bits, poly, ones=False, rnti=0):
    """Parity bits p_0 first, from py3gpp, over the optional 24 leading ones."""
    block = ([1] * LEADING_ONES if ones else []) + list(bits)
    length = POLYS[poly][1]
    encoded = nrCRCEncode(np.array(block, dtype=int), poly, rnti)
    return [int(bit) for bit in encoded[-length:, 0]]


def to_word(bits):
    return sum(bit << position for position, bit in enumerate(bits))


async def start(dut):
    for name in ("calc_valid", "calc_start", "calc_ones", "calc_poly", "calc_data", "calc_count",
                 "calc_last", "check_valid", "check_payload", "check_length", "check_parity",
                 "check_rnti", "check_ones", "check_scramble"):
        getattr(dut, name).value = 0
    start_clock(dut)
    for _ in range(3):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


# ---------------------------------------------------------------------------
# Calculator
# ---------------------------------------------------------------------------


async def run_calc(dut, rng, messages, gap_rate):
    """Streams (bits, poly, ones) messages and checks each remainder."""
    expected = []
    results = []

    async def collect():
        while True:
            await RisingEdge(dut.clk)
            await sample()
            if to_int(dut.calc_out_valid):
                results.append(to_int(dut.calc_out_crc))

    collector = cocotb.start_soon(collect())
    for bits, poly, ones in messages:
        select, length = POLYS[poly]
        expected.append(to_word(parity_bits(bits, poly, ones)))
        beats = [bits[offset : offset + BEAT_W] for offset in range(0, len(bits), BEAT_W)]
        for number, beat in enumerate(beats):
            while rng.random() < gap_rate:
                dut.calc_valid.value = 0
                dut.calc_start.value = rng.getrandbits(1)
                dut.calc_data.value = rng.getrandbits(BEAT_W)
                await FallingEdge(dut.clk)
            dut.calc_valid.value = 1
            dut.calc_start.value = int(number == 0)
            dut.calc_ones.value = int(ones)
            dut.calc_poly.value = select if number == 0 else rng.randrange(3)
            # Bits past the count are noise, which must be ignored
            noise = rng.getrandbits(BEAT_W) & ~((1 << len(beat)) - 1)
            dut.calc_data.value = to_word(beat) | noise
            dut.calc_count.value = len(beat)
            dut.calc_last.value = int(number == len(beats) - 1)
            await FallingEdge(dut.clk)
    dut.calc_valid.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    collector.cancel()
    assert len(results) == len(expected), f"{len(results)} remainders for {len(expected)} messages"
    for number, (got, want) in enumerate(zip(results, expected)):
        bits, poly, ones = messages[number]
        assert got == want, f"message {number} ({poly}, {len(bits)} bits, ones {ones}): {got:06x}, expected {want:06x}"


@cocotb.test()
async def test_calc_random_lengths(dut):
    """Every polynomial, lengths 1 to 300 and up to 1706, with and without leading ones."""
    rng = seeded_random("test_calc_random_lengths")
    await start(dut)
    messages = []
    for poly in POLYS:
        for length in range(1, 301):
            messages.append(([rng.getrandbits(1) for _ in range(length)], poly, rng.random() < 0.5))
        for length in (1024, 1706, 999, 1001):
            messages.append(([rng.getrandbits(1) for _ in range(length)], poly, False))
        messages.append(([0] * 40, poly, False))
        messages.append(([1] * 40, poly, True))
    rng.shuffle(messages)
    beats = sum((len(bits) + BEAT_W - 1) // BEAT_W for bits, _, _ in messages)
    watchdog = Watchdog(dut, 2 * beats + 200)
    await run_calc(dut, rng, messages, gap_rate=0.1)
    watchdog.stop()


@cocotb.test()
async def test_calc_every_count(dut):
    """Every final beat count from 1 to 16, messages back to back without gaps."""
    rng = seeded_random("test_calc_every_count")
    await start(dut)
    messages = []
    for poly in POLYS:
        for whole in range(3):
            for count in range(1, BEAT_W + 1):
                for ones in (False, True):
                    length = whole * BEAT_W + count
                    messages.append(([rng.getrandbits(1) for _ in range(length)], poly, ones))
    watchdog = Watchdog(dut, 4 * len(messages) + 200)
    await run_calc(dut, rng, messages, gap_rate=0.0)
    watchdog.stop()


# ---------------------------------------------------------------------------
# Final check
# ---------------------------------------------------------------------------


class CheckBench:
    """Drives check requests with backpressure and matches the fixed-latency results."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.accepted = {}
        self.results = []
        self.monitor = cocotb.start_soon(self._monitor())

    async def _monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await sample()
            self.cycle += 1
            if to_int(dut.check_out_valid):
                self.results.append((self.cycle, to_int(dut.check_out_pass)))

    async def request(self, payload, parity, rnti, ones, scramble, want_pass, idle=0):
        dut = self.dut
        for _ in range(idle):
            await FallingEdge(dut.clk)
        dut.check_valid.value = 1
        dut.check_payload.value = to_word(payload)
        dut.check_length.value = len(payload)
        dut.check_parity.value = to_word(parity)
        dut.check_rnti.value = rnti
        dut.check_ones.value = int(ones)
        dut.check_scramble.value = int(scramble)
        while True:
            await sample()
            ready = to_int(dut.check_ready)
            await FallingEdge(dut.clk)
            if ready:
                break
        # The request cycle is the one before the accepting edge
        self.accepted[self.cycle - 1] = (want_pass, len(payload), ones, scramble)
        dut.check_valid.value = 0
        dut.check_payload.value = self.rng.getrandbits(PAYLOAD_W)

    async def finish(self):
        for _ in range(CHECK_LATENCY + 3):
            await FallingEdge(self.dut.clk)
        self.monitor.cancel()
        assert len(self.results) == len(self.accepted), f"{len(self.results)} results for {len(self.accepted)} requests"
        for (cycle, got), (taken, request) in zip(self.results, sorted(self.accepted.items())):
            want, length, ones, scramble = request
            assert cycle - taken == CHECK_LATENCY, f"result after {cycle - taken} cycles"
            assert got == int(want), (
                f"request at cycle {taken} (A = {length}, ones {ones}, scramble {scramble}): "
                f"pass {got}, expected {int(want)}"
            )


def corrupt(rng, payload, parity):
    """Flips one payload or parity bit."""
    payload = list(payload)
    parity = list(parity)
    position = rng.randrange(len(payload) + len(parity))
    if position < len(payload):
        payload[position] ^= 1
    else:
        parity[position - len(payload)] ^= 1
    return payload, parity


@cocotb.test()
async def test_check_dci_every_size(dut):
    """Every DCI size A = 12 to 140 with RNTI scrambling, passing and failing."""
    rng = seeded_random("test_check_dci_every_size")
    await start(dut)
    bench = CheckBench(dut, rng)
    watchdog = Watchdog(dut, 129 * 4 * 14 + 200)
    counts = {True: 0, False: 0}
    for length in range(12, PAYLOAD_W + 1):
        payload = [rng.getrandbits(1) for _ in range(length)]
        rnti = rng.getrandbits(16)
        parity = parity_bits(payload, "24C", ones=True, rnti=rnti)
        await bench.request(payload, parity, rnti, True, True, True, idle=rng.randrange(3))
        await bench.request(*corrupt(rng, payload, parity), rnti, True, True, False)
        wrong = rnti ^ (1 << rng.randrange(16))
        await bench.request(payload, parity, wrong, True, True, False)
        # Parity without leading ones must fail a check with them
        plain = parity_bits(payload, "24C", ones=False, rnti=rnti)
        await bench.request(payload, plain, rnti, True, True, plain == parity)
        counts[True] += 1
        counts[plain == parity] += 1
        counts[False] += 2
    await bench.finish()
    dut._log.info("%d requests, %d expected to pass", len(bench.accepted), counts[True])
    watchdog.stop()


@cocotb.test()
async def test_check_without_rnti(dut):
    """DCI sizes with leading ones and no scrambling, and RNTI 0 with scrambling."""
    rng = seeded_random("test_check_without_rnti")
    await start(dut)
    bench = CheckBench(dut, rng)
    watchdog = Watchdog(dut, 129 * 4 * 14 + 200)
    for length in range(12, PAYLOAD_W + 1):
        payload = [rng.getrandbits(1) for _ in range(length)]
        parity = parity_bits(payload, "24C", ones=True)
        rnti = rng.getrandbits(16) | 1
        await bench.request(payload, parity, rnti, True, False, True)
        await bench.request(payload, parity, 0, True, True, True)
        await bench.request(payload, parity, rnti, True, True, False)
        await bench.request(*corrupt(rng, payload, parity), rnti, True, False, False)
    await bench.finish()
    watchdog.stop()


@cocotb.test()
async def test_check_pbch(dut):
    """PBCH payloads of 32 bits, no leading ones and no RNTI."""
    rng = seeded_random("test_check_pbch")
    await start(dut)
    bench = CheckBench(dut, rng)
    watchdog = Watchdog(dut, 600 * 14 + 200)
    for _ in range(300):
        payload = [rng.getrandbits(1) for _ in range(32)]
        parity = parity_bits(payload, "24C")
        await bench.request(payload, parity, rng.getrandbits(16), False, False, True)
        await bench.request(*corrupt(rng, payload, parity), 0, False, False, False)
    await bench.finish()
    watchdog.stop()


@cocotb.test()
async def test_check_reset(dut):
    """Reset during a check gives no result, and a request right after reset is answered."""
    rng = seeded_random("test_check_reset")
    await start(dut)
    watchdog = Watchdog(dut, 3000)
    for trial in range(20):
        bench = CheckBench(dut, rng)
        payload = [rng.getrandbits(1) for _ in range(rng.randrange(12, PAYLOAD_W + 1))]
        rnti = rng.getrandbits(16)
        parity = parity_bits(payload, "24C", ones=True, rnti=rnti)
        await bench.request(payload, parity, rnti, True, True, True)
        for _ in range(1 + trial % (CHECK_LATENCY - 1)):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        dut.check_valid.value = 1
        await RisingEdge(dut.clk)
        await sample()
        assert to_int(dut.check_ready) == 0, "check_ready high in reset"
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        bench.monitor.cancel()
        bench = CheckBench(dut, rng)
        await bench.request(payload, parity, rnti, True, True, True)
        await bench.finish()
    watchdog.stop()
