# ---------------------------------------------------------------------------
# test_top_occasion_ca.py : carrier-aggregation occasion on two SCL engines
# ---------------------------------------------------------------------------
import os

import cocotb

from engines import BOTH, ONLY, SCL0, engine_summary, set_scl_enable
from occasion import TARGET_CYCLES, target_bp_list, target_occasion, target_quant
from tb.bp_setup import chosen_registers
from tb.engine_probes import EngineProbe
from tb.env import TopTest, run
from tb.probes import ReadWatch
from test_top_occasion import descriptor_address
from tmg_model.layout import DESC_BYTES, ENGINE_BP, ENGINE_SCL, ENGINE_SCL1, RING_HP

CELLS = 2
CANDIDATES = 48


class CaOccasion(TopTest):
    """Two 48-candidate occasions back to back in the high-priority ring,
    one for each of two cells, across aggregation levels 1 to 16 and two DCI
    sizes with two DCIs present in each, L = 8, BP on for the first cell and
    off for the second. All 96 records must be written within 61,440 cycles,
    from the AR handshake of the first start descriptor's read to the B
    handshake of the last record's phase write. The share of those cycles in
    which all eight store slots are held is reported."""

    max_cycles = 700_000
    read_latency = (4, 16)
    bp_on = (True, False)
    scl_enable = BOTH
    kind = "target"
    target = True

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        await fw.setup(hp_size=128, np_size=8, cq_size=128)
        await chosen_registers(fw)
        if self.scl_enable != BOTH:
            await set_scl_enable(fw, self.scl_enable)
        probe = EngineProbe(env.dut, env.monitor)
        # the list mode, when the run asks for it, on the first cell only
        bp_list = target_bp_list() if self.target else 0
        quant = target_quant() if self.target else 0
        cells = [target_occasion(fw, jobs, env.rng, False, bp_on=flag,
                                 bp_list=bp_list if index == 0 else 0, quant=quant)
                 for index, flag in enumerate(self.bp_on)]
        if [len(cell) for cell in cells] != [CANDIDATES] * CELLS:
            raise AssertionError(f"occasions of {[len(cell) for cell in cells]} candidates")
        await fw.publish(RING_HP)
        for cell in cells:
            for job in cell:
                fw.stage(RING_HP, job)
        start = ReadWatch(env.monitor, descriptor_address(fw, cells[0][0]), DESC_BYTES)
        await fw.publish(RING_HP)
        await env.finish()

        first = start.ar_cycle
        last = env.scoreboard.last_phase_b_cycle
        cycles = last - first
        records = [record for _, record in env.scoreboard.matched[RING_HP]]
        if len(records) != CELLS * CANDIDATES:
            raise AssertionError(f"{len(records)} records for {CELLS * CANDIDATES} candidates")
        found = sum(record.found for record in records)
        full, most = probe.slot_occupancy(first, last)
        seed = os.environ.get("COCOTB_RANDOM_SEED", "?")
        kind = self.kind
        if bp_list:
            kind += f", BP_LIST {bp_list} on the first cell"
            self.logger.info(f"extra BP attempts {sum(record.bp_extra for record in records)}")
        if quant:
            kind += ", QUANT 1 on both cells"
            shifts = [record.q_shift for record in records]
            self.logger.info(f"Q_SHIFT of the records: "
                             f"{ {s: shifts.count(s) for s in sorted(set(shifts))} }")
        self.logger.info(f"records found {found}, BP resolved "
                         f"{sum(r.engine == ENGINE_BP for r in records)}, SCL0 "
                         f"{sum(r.engine == ENGINE_SCL for r in records)}, SCL1 "
                         f"{sum(r.engine == ENGINE_SCL1 for r in records)}; "
                         f"{engine_summary(env, probe)}")
        print(f"CA occasion cycles: {cycles} ({kind}, seed {seed}); all 8 store slots held "
              f"in {full} cycles ({100.0 * full / cycles:.1f} %), at most {most} held",
              flush=True)
        if self.target and cycles > TARGET_CYCLES:
            raise AssertionError(f"the two occasions took {cycles} cycles, target "
                                 f"{TARGET_CYCLES}")


class CaOccasionScl1Disabled(CaOccasion):
    """The same load with SCL1 disabled, reported without a target."""

    scl_enable = ONLY[SCL0]
    kind = "SCL1 disabled"
    target = False


class CaOccasionBpBoth(CaOccasion):
    """The same load with BP on for both cells, reported without a target."""

    bp_on = (True, True)
    kind = "BP on for both cells"
    target = False


@cocotb.test()
async def target_ca(dut):
    await run(CaOccasion)


@cocotb.test()
async def ca_scl1_disabled(dut):
    await run(CaOccasionScl1Disabled)


@cocotb.test()
async def ca_bp_both(dut):
    await run(CaOccasionBpBoth)
