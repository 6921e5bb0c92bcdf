# ---------------------------------------------------------------------------
# test_top_blank.py : blanked occasions with all LLRs zero
# ---------------------------------------------------------------------------
import cocotb

from tb.env import TopTest, run
from tmg_model.layout import RING_HP, RING_NP


# ===========================================================================
# Blanked occasion
# ===========================================================================
class BlankedPbch(TopTest):
    """All-zero LLRs complete as not found without an engine (design review S5)."""

    max_cycles = 40_000

    async def scenario(self):
        fw, jobs = self.fw, self.jobs
        await fw.setup(hp_size=8, np_size=8, cq_size=8)
        blank_dci = jobs.dci(64, 216, label="blank DCI")
        blank_dci.llr = bytes(len(blank_dci.llr))
        blank_dci.noise_free = False
        await fw.submit(RING_NP, [jobs.blank_pbch(), jobs.pbch(), jobs.blank_pbch()])
        await fw.submit(RING_HP, [blank_dci])
        await self.env.finish()
        for entry, record in self.env.scoreboard.matched[RING_NP][::2]:
            if record.found or record.engine:
                raise AssertionError("blanked PBCH reported as found or run on an engine")


@cocotb.test()
async def blanked_pbch(dut):
    await run(BlankedPbch)
