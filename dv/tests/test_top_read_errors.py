# ---------------------------------------------------------------------------
# test_top_read_errors.py : SLVERR and DECERR on descriptor and LLR reads
# ---------------------------------------------------------------------------
import cocotb
from cocotbext.axi.constants import AxiResp

from tb.env import TopTest, run
from tmg_model.layout import RING_HP, RING_NP

SLVERR = int(AxiResp.SLVERR)
DECERR = int(AxiResp.DECERR)


# ===========================================================================
# Read errors
# ===========================================================================
class ReadErrors(TopTest):
    """SLVERR and DECERR on descriptor, LLR and linked-buffer reads; each
    ends its own job only, and the ring goes on."""

    max_cycles = 60_000
    backpressure = 0.2

    async def scenario(self):
        fw, jobs = self.fw, self.jobs
        await fw.setup(hp_size=16, np_size=8, cq_size=32)
        hp = []
        for index, (target, response, beat) in enumerate((
                ("llr", SLVERR, 0), ("llr", DECERR, -1), ("llr", SLVERR, 5),
                ("descriptor", SLVERR, 0), ("descriptor", DECERR, 0),
                ("link", DECERR, 2), ("link", SLVERR, -1))):
            job = jobs.dci(64, 432, link=target == "link", label=f"{target} read {response}")
            job.error = (target, response, beat)
            job.noise_free = False
            hp += [job, jobs.dci(64, 216, label="good DCI after an error")]
        normal = []
        for target, response, beat in (("llr", DECERR, 10), ("descriptor", SLVERR, 0)):
            job = jobs.pbch(label=f"PBCH {target} read {response}")
            job.error = (target, response, beat)
            job.noise_free = False
            normal += [job, jobs.pbch()]
        await fw.submit(RING_NP, normal)
        await fw.submit(RING_HP, hp)
        await self.env.finish()


@cocotb.test()
async def read_errors(dut):
    await run(ReadErrors)
