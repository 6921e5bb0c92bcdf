# ---------------------------------------------------------------------------
# test_top_decode.py : DCI and PBCH at list size 1, phase poller
# ---------------------------------------------------------------------------
import cocotb

from tb.env import TopTest, run
from tmg_model.layout import RING_HP, RING_NP

DCI_SHAPES = [(36, 108), (48, 216), (64, 216), (64, 432), (88, 864), (124, 432), (164, 864),
              (60, 1728)]


# ===========================================================================
# Noise-free frames
# ===========================================================================
class NoiseFreeDecode(TopTest):
    """Every frame sent to an RNTI of its list must be found with the payload
    and RNTI that were sent; one frame goes to an RNTI outside its list."""

    max_cycles = 120_000

    async def scenario(self):
        fw, jobs = self.fw, self.jobs
        await fw.setup(hp_size=16, np_size=8, cq_size=32)

        candidates = []
        for index, (K, E) in enumerate(DCI_SHAPES):
            rntis = [jobs.rnti() for _ in range(1 + index % 4)]
            candidates.append(jobs.dci(K, E, rntis=rntis, tx_rnti=rntis[index % len(rntis)]))
        candidates.append(jobs.dci(64, 216, rntis=[0x3333], tx_rnti=0x4444,
                                   label="DCI sent to another RNTI"))
        candidates.append(jobs.dci(64, 216, rntis=[0x1111, 0x2222, 0x3333, 0x4444],
                                   tx_rnti=0x4444))
        pbch = [jobs.pbch() for _ in range(3)]

        await fw.submit(RING_NP, pbch)
        await fw.submit(RING_HP, candidates)
        await self.env.finish()


# ===========================================================================
# AWGN frames
# ===========================================================================
class AwgnDecode(TopTest):
    """Frames over AWGN from well below to above the decoding threshold."""

    max_cycles = 160_000

    async def scenario(self):
        fw, jobs = self.fw, self.jobs
        await fw.setup(hp_size=16, np_size=8, cq_size=16)
        for es_n0_db in (-4.0, -1.0, 1.0, 3.0):
            candidates = [jobs.dci(K, E, es_n0_db=es_n0_db) for K, E in DCI_SHAPES[::2]]
            await fw.submit(RING_HP, candidates)
            await fw.submit(RING_NP, [jobs.pbch(es_n0_db=es_n0_db - 4.0)])
        await self.env.finish()


# ===========================================================================
# Poller against the phase write
# ===========================================================================
class PhasePoller(TopTest):
    """A poller reading every cycle never sees the new phase before the body
    (design review S2). Slow write responses keep the window open."""

    max_cycles = 80_000
    write_latency = (12, 30)

    async def scenario(self):
        fw, jobs = self.fw, self.jobs
        fw.mode = "poll"
        fw.poll_interval = 1
        await fw.setup(hp_size=16, np_size=8, cq_size=4)
        await fw.submit(RING_HP, [jobs.dci(64, 216) for _ in range(6)])
        await fw.submit(RING_NP, [jobs.pbch() for _ in range(3)])
        await self.env.finish()
        if not self.env.scoreboard.poll_windows:
            raise AssertionError("the poller never read a slot between body and phase write")


@cocotb.test()
async def noise_free_decode(dut):
    await run(NoiseFreeDecode)


@cocotb.test()
async def awgn_decode(dut):
    await run(AwgnDecode)


@cocotb.test()
async def phase_poller(dut):
    await run(PhasePoller)
