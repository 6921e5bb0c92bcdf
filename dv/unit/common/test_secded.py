# ---------------------------------------------------------------------------
# test_secded.py : SECDED encoder and decoder against the code definition
# ---------------------------------------------------------------------------

import itertools

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

import secded_code as code
from unit_harness import Watchdog, sample, seeded_random, start_clock, to_int

LATENCY = 2


class DecoderBench:
    """Streams codewords into the decoder and checks every output in order."""

    def __init__(self, dut, name):
        self.dut = dut
        self.rng = seeded_random(name)
        self.pending = []
        self.checked = 0
        self.counts = {"clean": 0, "corrected": 0, "uncorrectable": 0}

    async def start(self):
        dut = self.dut
        dut.in_valid.value = 0
        dut.in_data.value = 0
        dut.in_check.value = 0
        dut.enc_data.value = 0
        start_clock(dut)
        for _ in range(3):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    async def cycle(self, word=None):
        """One cycle, with a (data, check) word or an idle slot."""
        dut = self.dut
        dut.in_valid.value = int(word is not None)
        if word is not None:
            dut.in_data.value = word[0]
            dut.in_check.value = word[1]
        else:
            dut.in_data.value = self.rng.getrandbits(code.DATA_W)
            dut.in_check.value = self.rng.getrandbits(code.CHECK_W)
        self.pending.append(word)
        await sample()
        if len(self.pending) > LATENCY:
            self._check_output(self.pending.pop(0))
        await FallingEdge(dut.clk)

    def _check_output(self, word):
        dut = self.dut
        valid = to_int(dut.out_valid)
        assert valid == int(word is not None), f"out_valid {valid}"
        corrected = to_int(dut.out_corrected)
        uncorrectable = to_int(dut.out_uncorrectable)
        if word is None:
            assert corrected == 0 and uncorrectable == 0, "flag without out_valid"
            return
        data, want_corrected, want_uncorrectable, syndrome = code.decode(*word)
        got = (to_int(dut.out_data), corrected, uncorrectable, to_int(dut.out_syndrome))
        want = (data, want_corrected, want_uncorrectable, syndrome)
        assert got == want, f"word {word[0]:024x}/{word[1]:02x}: got {got}, expected {want}"
        self.checked += 1
        kind = "corrected" if corrected else "uncorrectable" if uncorrectable else "clean"
        self.counts[kind] += 1

    async def stream(self, words, idle_rate=0.1):
        for word in words:
            while self.rng.random() < idle_rate:
                await self.cycle(None)
            await self.cycle(word)
        for _ in range(LATENCY + 1):
            await self.cycle(None)

    def random_word(self):
        data = self.rng.getrandbits(code.DATA_W)
        return data, code.encode(data)


@cocotb.test()
async def test_encoder(dut):
    """Encoder check bits for walking ones, walking zeros and random words."""
    rng = seeded_random("test_encoder")
    start_clock(dut)
    dut.in_valid.value = 0
    words = [1 << position for position in range(code.DATA_W)]
    words += [((1 << code.DATA_W) - 1) ^ (1 << position) for position in range(code.DATA_W)]
    words += [0, (1 << code.DATA_W) - 1]
    words += [rng.getrandbits(code.DATA_W) for _ in range(2000)]
    for data in words:
        dut.enc_data.value = data
        await sample()
        got = to_int(dut.enc_check)
        assert got == code.encode(data), f"data {data:024x}: check {got:02x}, expected {code.encode(data):02x}"
        await FallingEdge(dut.clk)


@cocotb.test()
async def test_clean_words(dut):
    """Words without error pass unchanged with both flags low."""
    bench = DecoderBench(dut, "test_clean_words")
    await bench.start()
    watchdog = Watchdog(dut, 4000)
    words = [bench.random_word() for _ in range(2000)]
    words += [(0, 0), ((1 << code.DATA_W) - 1, code.encode((1 << code.DATA_W) - 1))]
    await bench.stream(words)
    assert bench.counts["clean"] == len(words)
    watchdog.stop()


@cocotb.test()
async def test_single_errors(dut):
    """Every one of the 104 bit positions in error, over 20 random words each."""
    bench = DecoderBench(dut, "test_single_errors")
    await bench.start()
    watchdog = Watchdog(dut, 4000)
    words = []
    for position in range(code.CODE_W):
        for _ in range(20):
            words.append(code.flip(*bench.random_word(), position))
    bench.rng.shuffle(words)
    await bench.stream(words)
    assert bench.counts["corrected"] == len(words)
    watchdog.stop()


@cocotb.test()
async def test_double_errors(dut):
    """Every pair of the 104 bit positions in error, each on its own random word."""
    bench = DecoderBench(dut, "test_double_errors")
    await bench.start()
    watchdog = Watchdog(dut, 8000)
    words = []
    for first, second in itertools.combinations(range(code.CODE_W), 2):
        data, check = code.flip(*bench.random_word(), first)
        words.append(code.flip(data, check, second))
    assert len(words) == code.CODE_W * (code.CODE_W - 1) // 2
    bench.rng.shuffle(words)
    await bench.stream(words, idle_rate=0.02)
    assert bench.counts["uncorrectable"] == len(words)
    watchdog.stop()


@cocotb.test()
async def test_triple_errors(dut):
    """Random three-bit errors decode exactly as the code definition says."""
    bench = DecoderBench(dut, "test_triple_errors")
    await bench.start()
    watchdog = Watchdog(dut, 4000)
    words = []
    for _ in range(2000):
        word = bench.random_word()
        for position in bench.rng.sample(range(code.CODE_W), 3):
            word = code.flip(*word, position)
        words.append(word)
    await bench.stream(words)
    dut._log.info("three-bit errors: %s", bench.counts)
    assert bench.counts["clean"] == 0
    watchdog.stop()


@cocotb.test()
async def test_reset_in_stream(dut):
    """Reset with words in the pipeline drops them, and a word right after reset passes."""
    bench = DecoderBench(dut, "test_reset_in_stream")
    await bench.start()
    watchdog = Watchdog(dut, 2000)
    sent = 0
    dropped = 0
    for _ in range(20):
        for _ in range(bench.rng.randrange(1, 6)):
            await bench.cycle(code.flip(*bench.random_word(), bench.rng.randrange(code.CODE_W)))
            sent += 1
        # Words still in the pipeline are lost at the reset edge, and a word
        # offered during reset is ignored
        dropped += sum(word is not None for word in bench.pending)
        dut.rst_n.value = 0
        dut.in_valid.value = 1
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        bench.pending = [None] * LATENCY
        await bench.stream([bench.random_word() for _ in range(4)], idle_rate=0.0)
        sent += 4
    assert dropped > 0
    assert bench.checked == sent - dropped, f"{bench.checked} checked, {sent} sent, {dropped} dropped"
    watchdog.stop()
