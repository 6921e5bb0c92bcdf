# ---------------------------------------------------------------------------
# test_top_code.py : code lengths, rate-matching modes and list sizes
# ---------------------------------------------------------------------------
import cocotb
import numpy as np

from tb.env import TopTest, run
from tmg_model import ratercv
from tmg_model.construct import PUNCTURING, REPETITION, SHORTENING, rate_matching_mode
from tmg_model.layout import RING_HP, RING_NP, TYPE_DCI, Descriptor
from tmg_model.ratematch import buffer_positions

# (log2 N, K, E) of DCI candidates, one or two per mode and length
DCI_CODES = [
    (6, 40, 50), (6, 48, 96), (6, 36, 64),
    (7, 36, 100), (7, 36, 90), (7, 80, 120), (7, 64, 200),
    (8, 56, 180), (8, 140, 200), (8, 100, 300),
    (9, 100, 400), (9, 164, 300), (9, 164, 1000),
]
PBCH_CODES = [(7, 100), (8, 200), (9, 864)]

# 16K = 7E, with the neighbour one bit shorter on the shortening side
BOUNDARY_CODES = [(7, 42, 96), (8, 63, 144), (8, 70, 160), (8, 84, 192), (9, 112, 256),
                  (9, 140, 320), (9, 161, 368)]


# ===========================================================================
# Lengths and modes
# ===========================================================================
class CodeLengths(TopTest):
    """N = 64 to 512 with puncturing, shortening and repetition, noise-free
    and over AWGN; N = 32 is refused because every decode K exceeds it."""

    max_cycles = 200_000

    async def scenario(self):
        fw, jobs = self.fw, self.jobs
        await fw.setup(hp_size=32, np_size=8, cq_size=32)
        modes = set()
        candidates = []
        for log2n, K, E in DCI_CODES:
            modes.add((log2n, rate_matching_mode(K, E, 1 << log2n)))
            candidates.append(jobs.dci(K, E, log2n=log2n))
            candidates.append(jobs.dci(K, E, log2n=log2n, es_n0_db=1.0))
        candidates.append(jobs.raw(Descriptor(type=TYPE_DCI, K=36, E=100, log2n=5, rnti_cnt=1,
                                              rntis=[7, 0, 0, 0]), llr_length=100,
                                   label="DCI at N = 32"))
        pbch = [jobs.pbch(E=E, log2n=log2n) for log2n, E in PBCH_CODES]
        pbch += [jobs.pbch(E=E, log2n=log2n, es_n0_db=-2.0) for log2n, E in PBCH_CODES]
        for log2n in (6, 7, 8, 9):
            wanted = {REPETITION, SHORTENING} | ({PUNCTURING} if log2n > 6 else set())
            if {mode for n, mode in modes if n == log2n} != wanted:
                raise AssertionError(f"stimulus misses a mode at N = {1 << log2n}")

        await fw.submit(RING_NP, pbch, publish=False)
        await fw.submit(RING_HP, candidates)
        await fw.publish(RING_NP)
        await self.env.finish()


# ===========================================================================
# Puncturing-to-shortening boundary
# ===========================================================================
class PuncturingBoundary(TopTest):
    """E exactly at 16K = 7E is puncturing, one bit less is shortening."""

    max_cycles = 120_000

    async def scenario(self):
        fw, jobs = self.fw, self.jobs
        await fw.setup(hp_size=32, np_size=8, cq_size=16)
        candidates = []
        for log2n, K, E in BOUNDARY_CODES:
            N = 1 << log2n
            if rate_matching_mode(K, E, N) != PUNCTURING or \
                    rate_matching_mode(K, E - 1, N) != SHORTENING:
                raise AssertionError(f"K {K} E {E} is not on the boundary")
            candidates.append(jobs.dci(K, E, log2n=log2n))
            candidates.append(jobs.dci(K, E - 1, log2n=log2n))
            candidates.append(jobs.dci(K, E, log2n=log2n, es_n0_db=2.0))
        await fw.submit(RING_HP, candidates)
        await fw.submit(RING_NP, [jobs.pbch(E=128, log2n=8), jobs.pbch(E=127, log2n=8)])
        await self.env.finish()


# ===========================================================================
# Repetition into saturation
# ===========================================================================
def saturating_bytes(bits, rng, kind):
    """Bytes whose repeated sums drive every accumulated LLR into the limit."""
    bits = np.asarray(bits)
    sign = 1 - 2 * bits.astype(np.int64)
    if kind == "extreme":
        return np.where(bits == 0, 127, -128).astype(np.int8).tobytes()
    if kind == "moderate":
        return (20 * sign).astype(np.int8).tobytes()
    # strong but noisy: a few sign errors that saturation has to absorb
    values = sign * rng.integers(12, 128, bits.size)
    flips = rng.random(bits.size) < 0.05
    values = np.where(flips, -values // 4, values)
    return np.clip(values, -128, 127).astype(np.int8).tobytes()


def saturates_everywhere(llr, K, N):
    """True when every circular-buffer position overflows 6 bits at some add."""
    values = ratercv.saturate(np.frombuffer(llr, dtype=np.int8))
    positions = buffer_positions(K, values.size, N)
    accumulator = np.zeros(N, dtype=np.int64)
    clipped = np.zeros(N, dtype=bool)
    for start in range(0, values.size, N):
        where = positions[start:start + N]
        total = accumulator[where] + values[start:start + N]
        clipped[where] |= np.abs(total) > ratercv.CHANNEL_MAX
        accumulator[where] = ratercv.saturate(total)
    return bool(clipped.all())


class RepetitionSaturation(TopTest):
    """E = 8192 repeats every bit 16 to 128 times, and every accumulated LLR
    overflows the 6-bit range at least once."""

    max_cycles = 200_000

    async def scenario(self):
        fw, jobs = self.fw, self.jobs
        await fw.setup(hp_size=16, np_size=8, cq_size=16)
        rng = np.random.default_rng(self.env.rng.getrandbits(32))
        candidates = []
        for log2n, K in ((6, 40), (7, 64), (8, 100), (9, 164)):
            for kind in ("moderate", "extreme", "noisy"):
                job = jobs.dci(K, 8192, log2n=log2n, label=f"DCI K{K} E8192 N{1 << log2n} {kind}")
                job.llr = saturating_bytes(self._bits(job), rng, kind)
                job.noise_free = kind != "noisy"
                candidates.append(self._checked(job))
        pbch = jobs.pbch(E=8192, log2n=9)
        pbch.llr = saturating_bytes(self._bits(pbch), rng, "noisy")
        pbch.noise_free = False
        await fw.submit(RING_HP, candidates)
        await fw.submit(RING_NP, [self._checked(pbch)])
        await self.env.finish()

    @staticmethod
    def _bits(job):
        return (np.frombuffer(job.llr, dtype=np.int8) < 0).astype(np.uint8)

    @staticmethod
    def _checked(job):
        desc = job.desc
        if not saturates_everywhere(job.llr, desc.K, desc.N):
            raise AssertionError(f"{job.label}: not every accumulated LLR saturates")
        return job


# ===========================================================================
# List sizes
# ===========================================================================
class ListSizes(TopTest):
    """L = 1, 2, 4 and 8 on clean, noisy and noise-only candidates; the
    noise-only ones end early when distributed CRC kills every path."""

    max_cycles = 200_000

    async def scenario(self):
        fw, jobs = self.fw, self.jobs
        await fw.setup(hp_size=32, np_size=8, cq_size=32)
        candidates = []
        for list_log2 in range(4):
            candidates.append(jobs.dci(64, 216, list_log2=list_log2))
            candidates.append(jobs.dci(100, 432, list_log2=list_log2, es_n0_db=-1.0))
            candidates.append(jobs.dci(164, 864, list_log2=list_log2, es_n0_db=0.0))
            for K, E in ((48, 216), (124, 432)):
                noise = jobs.dci(K, E, list_log2=list_log2, label=f"noise only L{1 << list_log2}")
                noise.llr = jobs.rng.integers(-40, 41, E).astype(np.int8).tobytes()
                noise.noise_free = False
                candidates.append(noise)
        pbch = [jobs.pbch(list_log2=list_log2, es_n0_db=-3.0) for list_log2 in range(4)]
        await fw.submit(RING_NP, pbch)
        await fw.submit(RING_HP, candidates)
        await self.env.finish()


@cocotb.test()
async def code_lengths(dut):
    await run(CodeLengths)


@cocotb.test()
async def puncturing_boundary(dut):
    await run(PuncturingBoundary)


@cocotb.test()
async def repetition_saturation(dut):
    await run(RepetitionSaturation)


@cocotb.test()
async def list_sizes(dut):
    await run(ListSizes)
