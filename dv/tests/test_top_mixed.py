# ---------------------------------------------------------------------------
# test_top_mixed.py : PBCH jobs and DCI occasions in flight together
# ---------------------------------------------------------------------------
import cocotb

from tb.env import TopTest, run
from tmg_model.layout import RING_HP, RING_NP


# ===========================================================================
# PBCH and DCI together
# ===========================================================================
class PbchDciInFlight(TopTest):
    """PBCH jobs on the normal ring and occasions of DCI candidates, linked
    ones among them, in flight together with random AXI delays."""

    max_cycles = 250_000
    backpressure = 0.3
    read_latency = (2, 30)
    write_latency = (0, 8)

    async def scenario(self):
        fw, jobs = self.fw, self.jobs
        fw.mode = "irq"
        await fw.setup(hp_size=16, np_size=8, cq_size=12)
        for step in range(3):
            await fw.submit(RING_NP, [jobs.pbch(), jobs.pbch(es_n0_db=-3.0 + step)])
            occasion = [jobs.dci(64, 216, occ_start=1, occ_cnt=6, label="occasion start"),
                        jobs.dci(48, 108, es_n0_db=1.0),
                        jobs.dci(64, 432, link=True, es_n0_db=-2.0, label="linked candidate"),
                        jobs.dci(88, 864, es_n0_db=1.0),
                        jobs.dci(124, 432),
                        jobs.dci(164, 864, es_n0_db=1.0)]
            await fw.submit_group(RING_HP, occasion)
        await self.env.finish()


@cocotb.test()
async def pbch_dci_in_flight(dut):
    await run(PbchDciInFlight)
