# ---------------------------------------------------------------------------
# test_top_errors.py : field checks, full completion ring, record write error
# ---------------------------------------------------------------------------
import cocotb
from cocotbext.axi.constants import AxiResp

from tb.defs import D
from tb.env import TopTest, run
from tmg_model.layout import (RING_HP, RING_NP, TERM_RESERVED, TYPE_DCI, TYPE_PBCH, TYPE_UCI,
                              Descriptor)

SLVERR = int(AxiResp.SLVERR)


def dci_desc(**fields):
    desc = Descriptor(type=TYPE_DCI, K=64, E=216, log2n=8, list_log2=0, rnti_cnt=1,
                      rntis=[0x1234, 0, 0, 0])
    for name, value in fields.items():
        setattr(desc, name, value)
    return desc


def pbch_desc(**fields):
    desc = Descriptor(type=TYPE_PBCH, K=56, E=864, log2n=9, list_log2=0)
    for name, value in fields.items():
        setattr(desc, name, value)
    return desc


def uci_desc(**fields):
    desc = Descriptor(type=TYPE_UCI, K=40, E=200, log2n=8)
    for name, value in fields.items():
        setattr(desc, name, value)
    return desc


# Each entry fails the named check; a second fault in the same descriptor
# sits later in the check order, so the first one must win.
HP_FIELD_CASES = [
    ("type 0", dci_desc(type=0)),
    ("type 7 with a bad N", dci_desc(type=7, log2n=3)),
    ("type 15", dci_desc(type=15)),
    ("PBCH on HP", pbch_desc()),
    ("UCI on HP", uci_desc(out_addr=0x100)),
    ("log2 N 4", dci_desc(log2n=4, K=400)),
    ("log2 N 10", dci_desc(log2n=10)),
    ("K 35 with E 0", dci_desc(K=35, E=0)),
    ("K 165", dci_desc(K=165, E=864, log2n=9)),
    ("E 0 with K over N", dci_desc(E=0, log2n=6, K=100)),
    ("E 8193", dci_desc(E=8193)),
    ("K over N and over E", dci_desc(log2n=6, K=100, E=80)),
    ("K over E", dci_desc(K=64, E=60)),
    ("occasion count 0", dci_desc(occ_start=1, occ_cnt=0, rnti_cnt=0)),
    ("occasion count 49", dci_desc(occ_start=1, occ_cnt=49)),
    ("RNTI count 0 with TERM 3", dci_desc(rnti_cnt=0, term=TERM_RESERVED)),
    ("RNTI count 5", dci_desc(rnti_cnt=5)),
    ("TERM 3 with BP iteration 0", dci_desc(term=TERM_RESERVED, bp_en=1, bp_iter=0)),
    ("BP iteration 0", dci_desc(bp_en=1, bp_iter=0)),
    ("BP scale 0", dci_desc(bp_en=1, bp_iter=4, bp_scale=0)),
    ("BP scale 17", dci_desc(bp_en=1, bp_iter=4, bp_scale=17)),
]
NP_FIELD_CASES = [
    ("DCI on NP", dci_desc()),
    ("type 9 on NP", pbch_desc(type=9)),
    ("PBCH log2 N 10", pbch_desc(log2n=10)),
    ("PBCH K 55", pbch_desc(K=55)),
    ("PBCH E 0", pbch_desc(E=0)),
    ("PBCH K over E", pbch_desc(E=50, log2n=6)),
    ("PBCH TERM 3", pbch_desc(term=TERM_RESERVED)),
    ("PBCH BP scale 20", pbch_desc(bp_en=1, bp_iter=3, bp_scale=20)),
    ("PBCH linked", pbch_desc(link=1, link_addr=0x40)),
    ("UCI log2 N 11", uci_desc(log2n=11, out_addr=0x100)),
    ("UCI A 11", uci_desc(K=11, out_addr=0x100)),
    ("UCI A 1707", uci_desc(K=1707, out_addr=0x100)),
    ("UCI E 9000", uci_desc(E=9000, out_addr=0x100)),
    ("UCI code block", uci_desc(K=19, E=20, log2n=5, out_addr=0x100)),
    ("UCI linked", uci_desc(link=1, out_addr=0x100)),
    ("UCI output unaligned", uci_desc(out_addr=0x104)),
    # a UCI descriptor that passes every check is encoded (top_uci)
]


# ===========================================================================
# Field checks
# ===========================================================================
class FieldChecks(TopTest):
    """Every status code of the field checks, their order, and the
    occasion whose candidates are not all visible."""

    max_cycles = 120_000

    async def scenario(self):
        fw, jobs = self.fw, self.jobs
        await fw.setup(hp_size=32, np_size=32, cq_size=64)
        hp = [jobs.raw(desc, llr_length=max(desc.E, 1) if desc.E <= 8192 else 64, label=name)
              for name, desc in HP_FIELD_CASES]
        hp.insert(6, jobs.dci(64, 216, label="good DCI between faults"))
        normal = [jobs.raw(desc, llr_length=16, label=name) for name, desc in NP_FIELD_CASES]
        normal.insert(3, jobs.pbch(label="good PBCH between faults"))
        normal.append(jobs.pbch(label="PBCH with stray fields", rnti_cnt=7, occ_start=1,
                                occ_cnt=0))
        await fw.submit(RING_HP, hp)
        await fw.submit(RING_NP, normal)
        await fw.wait_records()

        # an occasion of 5 with 3 descriptors visible, the rest ungrouped
        occasion = [jobs.dci(64, 216, occ_start=1, occ_cnt=5, label="occasion start, 3 of 5")]
        occasion[0].noise_free = False
        occasion += [jobs.dci(64, 216, label="occasion member") for _ in range(2)]
        await fw.submit_group(RING_HP, occasion)
        await fw.wait_records()

        # a complete occasion of 4
        occasion = [jobs.dci(64, 216, occ_start=1, occ_cnt=4, label="occasion start, 4 of 4")]
        occasion += [jobs.dci(48, 216, rntis=[0x10 + i], label="occasion member")
                     for i in range(3)]
        await fw.submit_group(RING_HP, occasion)
        await self.env.finish()

        statuses = {record.status for _, record in self.env.scoreboard.matched[RING_HP]}
        statuses |= {record.status for _, record in self.env.scoreboard.matched[RING_NP]}
        missing = set(range(D.ST_ERR_TYPE, D.ST_ERR_OCC_VISIBLE + 1)) - statuses
        if missing:
            raise AssertionError(f"status codes never produced: {sorted(hex(m) for m in missing)}")


# ===========================================================================
# Completion ring
# ===========================================================================
class CompletionRingFull(TopTest):
    """With firmware not consuming, the block fills the completion ring up to
    one free slot and waits; nothing is lost when firmware catches up."""

    max_cycles = 150_000
    backpressure = 0.1

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        fw.consume_enabled = False
        await fw.setup(hp_size=16, np_size=8, cq_size=4)
        await fw.submit(RING_HP, [jobs.dci(64, 216) for _ in range(7)])
        await fw.submit(RING_NP, [jobs.pbch() for _ in range(3)])

        start = env.monitor.cycle
        while True:
            status = await fw.read_reg(D.REG_STATUS)
            if status & (1 << D.STAT_CQ_FULL_BIT):
                break
            if env.monitor.cycle - start > 60_000:
                raise AssertionError("STATUS.CQ_FULL never set")
            await env.cycles(32)
        await env.cycles(2000)
        if env.scoreboard.completed != fw.cq_size - 1:
            raise AssertionError(f"{env.scoreboard.completed} records in a ring of {fw.cq_size}")
        fw.poll_records()
        fw.consume_enabled = True
        await fw.wait_records()
        env.coverage.sample_cq_full()
        await env.finish()


class CompletionWriteError(TopTest):
    """A record write that answers SLVERR halts both rings and sets FATAL;
    nothing is written until reset, and reset clears both bits."""

    max_cycles = 60_000

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        await fw.setup(hp_size=16, np_size=8, cq_size=8,
                       irq_enable=(1 << D.IRQ_RECORD_BIT) | (1 << D.IRQ_FATAL_BIT))
        slot = fw.layout.cq_base + 32 * 2
        env.memory.errors.add(slot, 32, SLVERR, reads=False, writes=True)
        env.scoreboard.write_error_expected = True
        await fw.submit(RING_HP, [jobs.dci(64, 216) for _ in range(4)])
        await fw.submit(RING_NP, [jobs.pbch()])

        start = env.monitor.cycle
        while not env.scoreboard.halted:
            if env.monitor.cycle - start > 30_000:
                raise AssertionError("the record write into the error slot never came")
            await env.cycles(8)
        await env.cycles(3000)
        if env.scoreboard.completed != 2:
            raise AssertionError(f"{env.scoreboard.completed} records before the failing slot")
        status = await fw.read_reg(D.REG_STATUS)
        fatal = (1 << D.STAT_FATAL_BIT) | (1 << D.STAT_HALTED_BIT)
        if status & fatal != fatal:
            raise AssertionError(f"STATUS {status:#x} after a completion write error")
        seen = fw.irq_status_seen | await fw.read_reg(D.REG_IRQ_STATUS)
        if not seen & (1 << D.IRQ_FATAL_BIT):
            raise AssertionError("IRQ_STATUS.FATAL not set")
        fw.mode = "off"
        env.scoreboard.clear_expectations()
        await env.reset()
        env.scoreboard.halted = False
        await env.cycles(4)
        status = await fw.apb.read(D.REG_STATUS)
        if status:
            raise AssertionError(f"STATUS {status:#x} after reset")


@cocotb.test()
async def field_checks(dut):
    await run(FieldChecks)


@cocotb.test()
async def completion_ring_full(dut):
    await run(CompletionRingFull)


@cocotb.test()
async def completion_write_error(dut):
    await run(CompletionWriteError)
