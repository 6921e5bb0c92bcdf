# ---------------------------------------------------------------------------
# test_top_occasion.py : occasion scan, decode groups and their corner cases
# ---------------------------------------------------------------------------
import os

import cocotb

from occasion import (TARGET_CYCLES, as_occasion, member, share_buffer, target_bp_list,
                      target_occasion, target_quant)
from tb.bp_setup import THRESHOLD_DB, bp_fields, chosen_registers
from tb.defs import D
from tb.env import TopTest, run
from tb.firmware import ABORT_BIT, ENABLE_BIT
from tb.probes import ReadWatch
from tmg_model.layout import (DESC_BYTES, RING_HP, RING_NP, ST_ABORTED, ST_ERR_DESC_SLVERR,
                              ST_ERR_RD_SLVERR, ST_ERR_RNTI)

SLVERR = 2


def predicted(job):
    return job.notes["predicted"]


def expect_roles(jobs, roles, what):
    """Model records against the roles the test built: 'L' leader or
    ungrouped, 'F' follower, 'S' follower decoded on its own."""
    for job, role in zip(jobs, roles):
        record = predicted(job)
        follower = role == "F"
        if bool(record.follower) != follower:
            raise AssertionError(f"{what}: {job.label} has FOLLOWER {record.follower}, the test "
                                 f"built it as {role}")


def descriptor_address(fw, job):
    return fw.rings[RING_HP].base + DESC_BYTES * job.notes["slot"]


async def scan_reading(env, fw, occasion):
    """Waits until the scan reads (a descriptor of the occasion's first four
    is read a second time, the scan reading each once besides its fetch)
    while the last descriptor has not been read."""
    head = [ReadWatch(env.monitor, descriptor_address(fw, job), DESC_BYTES)
            for job in occasion[:4]]
    last = ReadWatch(env.monitor, descriptor_address(fw, occasion[-1]), DESC_BYTES)
    await fw.publish(RING_HP)
    while not any(len(watch.ar_cycles) >= 2 for watch in head):
        await env.cycles(1)
    if last.ar_cycles:
        raise AssertionError("the scan had read the last descriptor already")
    return env.monitor.cycle


async def no_hang(fw, env, jobs, what):
    """A fresh occasion with a group on rings set up again completes."""
    base = jobs.dci(64, 216, rntis=[0x1111], tx_rnti=0x2222, label=f"{what}: leader")
    share_buffer(fw, [base])
    follower = member(jobs, base, [0x2222], label=f"{what}: follower")
    occasion = as_occasion([base, follower, jobs.dci(48, 108, label=f"{what}: alone")])
    await fw.submit_group(RING_HP, occasion)
    expect_roles(occasion, "LFL", what)
    await env.finish()


# ===========================================================================
# Groups
# ===========================================================================
class OccGrouping(TopTest):
    """Design review R2: candidates with equal CCE, aggregation level and size
    on one LLR buffer form a group that decodes with the union of RNTIs;
    the same CCEs on another buffer (another search space), a linked
    candidate, a rejected one, other BP settings and a candidate outside the
    occasion are never grouped. BP on and off."""

    max_cycles = 300_000

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        await fw.setup(hp_size=32, np_size=8, cq_size=16)
        await chosen_registers(fw)
        for bp_on in (False, True):
            fields = bp_fields() if bp_on else {}
            base = jobs.dci(64, 216, rntis=[0x1111], tx_rnti=0x2222, cce=4, agg=2,
                            es_n0_db=3.0, label="leader, RNTI 0x1111", **fields)
            share_buffer(fw, [base])
            sent_to = member(jobs, base, [0x3333, 0x2222], label="follower for 0x2222")
            other_list = member(jobs, base, [0x4444], label="follower for 0x4444")
            elsewhere = jobs.dci(64, 216, rntis=[0x2222], cce=4, agg=2, es_n0_db=3.0,
                                 label="same CCEs, another buffer", **fields)
            linked = member(jobs, base, [0x2222], label="linked", link=1)
            linked.linked = base.llr
            rejected = member(jobs, base, [0x2222], label="rejected", rnti_cnt=0)
            other_bp = member(jobs, base, [0x2222], label="other BP settings",
                              **bp_fields(bp_scale=9))
            occasion = as_occasion([base, sent_to, other_list, elsewhere, linked, rejected,
                                    other_bp])
            outside = member(jobs, base, [0x2222], label="outside the occasion")
            await fw.submit_group(RING_HP, occasion + [outside])
            expect_roles(occasion + [outside], "LFFLLLLL", f"BP {int(bp_on)}")
            if predicted(rejected).status != ST_ERR_RNTI:
                raise AssertionError("the rejected member is not rejected by the model")
            if not predicted(sent_to).found or predicted(base).found:
                raise AssertionError("the model does not report the DCI for 0x2222 to its "
                                     "follower only")
            await fw.wait_records(100_000)
        await env.finish()


class OccFiveRntis(TopTest):
    """A fifth distinct RNTI starts a new group with the same key, and later
    candidates of that key join the newest group."""

    max_cycles = 200_000

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        await fw.setup(hp_size=16, np_size=8, cq_size=16)
        base = jobs.dci(88, 432, rntis=[1, 2], tx_rnti=6, es_n0_db=2.0, label="RNTIs 1, 2")
        share_buffer(fw, [base])
        members = [base, member(jobs, base, [3]), member(jobs, base, [4, 1]),
                   member(jobs, base, [5]), member(jobs, base, [6, 2]), member(jobs, base, [6])]
        await fw.submit_group(RING_HP, as_occasion(members))
        expect_roles(members, "LFFLFF", "five RNTIs")
        if not predicted(members[4]).found or predicted(members[1]).found:
            raise AssertionError("the model does not find RNTI 6 in the second group only")
        await env.finish()


class OccStartRejected(TopTest):
    """Design review R6: an occasion-start descriptor that fails a field
    check, or whose read fails, completes with its error, and the rest of the
    occasion is processed ungrouped in ring order."""

    max_cycles = 200_000

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        await fw.setup(hp_size=16, np_size=8, cq_size=16)
        for fault in ("check", "read"):
            start = jobs.dci(64, 216, label=f"start, {fault} fails")
            if fault == "check":
                start.desc.rnti_cnt = 0
            else:
                start.error = ("descriptor", SLVERR, 0)
                start.noise_free = False
            base = jobs.dci(64, 216, rntis=[0x1111], tx_rnti=0x2222, es_n0_db=2.0)
            share_buffer(fw, [base])
            rest = [base, member(jobs, base, [0x2222]), member(jobs, base, [0x1111])]
            occasion = as_occasion([start] + rest)
            await fw.submit_group(RING_HP, occasion)
            expect_roles(occasion, "LLLL", f"start {fault} fails")
            expected = ST_ERR_RNTI if fault == "check" else ST_ERR_DESC_SLVERR
            if predicted(start).status != expected:
                raise AssertionError(f"start status {predicted(start).status:#x}")
            await fw.wait_records(100_000)
        await env.finish()


class OccLeaderError(TopTest):
    """Design review R12: the leader's descriptor fetch returns SLVERR in the
    last beat, which holds no key field, so the scan groups it; separately,
    the leader's LLR read returns SLVERR once. Its followers are decoded on their own with their
    own RNTIs and FOLLOWER 0, and the ring does not hang."""

    max_cycles = 300_000

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        await fw.setup(hp_size=16, np_size=8, cq_size=16)
        await chosen_registers(fw)
        for fault in ("descriptor", "llr"):
            start = jobs.dci(48, 108, label="start")
            base = jobs.dci(64, 216, rntis=[0x1111], tx_rnti=0x2222, es_n0_db=2.0,
                            label=f"leader, {fault} error", **bp_fields())
            share_buffer(fw, [base])
            followers = [member(jobs, base, [0x2222], label="follower for 0x2222"),
                         member(jobs, base, [0x5555], label="follower for 0x5555")]
            occasion = as_occasion([start, base] + followers)
            await fw.publish(RING_HP)
            await fw.wait_space(RING_HP, len(occasion))
            for job in occasion:
                fw.stage(RING_HP, job)
            if fault == "descriptor":
                # the last beat holds no key field, so only the fetch reads it
                fw.add_read_fault(descriptor_address(fw, base) + DESC_BYTES - 16, 16, SLVERR)
            else:
                fw.add_read_fault(base.desc.in_addr, 1, SLVERR, skip=0, count=1)
            await fw.publish(RING_HP)
            wanted = ST_ERR_DESC_SLVERR if fault == "descriptor" else ST_ERR_RD_SLVERR
            if predicted(base).status != wanted:
                raise AssertionError(f"leader status {predicted(base).status:#x}")
            expect_roles(occasion, "LLLL", f"leader {fault} error")
            if not predicted(followers[0]).found:
                raise AssertionError("the follower for 0x2222 is not decoded on its own")
            await fw.wait_records(100_000)
        await env.finish()


# ===========================================================================
# Occasions in sequence, abort and reset
# ===========================================================================
class OccBackToBack(TopTest):
    """Design review R13: occasion B is published while occasion A's leaders
    still wait for store slots; each follower keeps its own occasion's role
    and union. BP on."""

    max_cycles = 400_000
    read_latency = (4, 24)

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        await fw.setup(hp_size=48, np_size=8, cq_size=16)
        await chosen_registers(fw)
        occasions = []
        for name in ("A", "B"):
            members = []
            for index in range(5):
                base = jobs.dci(64 + 8 * index, 432, rntis=[0x1000 + index],
                                tx_rnti=0x2000 + index, es_n0_db=0.0,
                                label=f"{name}{index} leader", **bp_fields())
                share_buffer(fw, [base])
                members += [base, member(jobs, base, [0x2000 + index],
                                         label=f"{name}{index} follower")]
            occasions.append(as_occasion(members))
        # both published with nothing consumed in between
        for occasion in occasions:
            for job in occasion:
                fw.stage(RING_HP, job)
        await fw.publish(RING_HP)
        for occasion in occasions:
            expect_roles(occasion, "LF" * 5, "back to back")
        await env.finish()


class OccAbortMidScan(TopTest):
    """Design review R13: abort of the ring while the scan of a 30-candidate
    occasion reads; the fetched start completes with its result or ABORTED,
    the rest get no record, and the next occasion on the ring set up again
    is grouped from a fresh table."""

    max_cycles = 200_000
    read_latency = (8, 24)

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        await fw.setup(hp_size=64, np_size=8, cq_size=16)
        base = jobs.dci(64, 216, rntis=[0x1111], es_n0_db=1.0)
        share_buffer(fw, [base])
        occasion = as_occasion([base] + [member(jobs, base, [0x100 + n]) for n in range(29)])
        await fw.publish(RING_HP)
        for job in occasion:
            fw.stage(RING_HP, job)
        cycle = await scan_reading(env, fw, occasion)
        self.logger.info(f"abort at cycle {cycle}, with the scan reading")
        status, unfetched = await fw.abort(RING_HP)
        fw.resync_after_abort(RING_HP, unfetched)
        await fw.wait_records(50_000)
        await fw.resize_ring(RING_HP, 16)
        await fw.write_ctrl(ENABLE_BIT[RING_HP] | ENABLE_BIT[RING_NP])
        await no_hang(fw, env, jobs, "after the abort")


class OccAbortLeaderDone(TopTest):
    """Design review R14: the leader has decoded the DCI for its follower's
    RNTI, but its record waits behind a full completion ring when the ring is
    aborted. The leader keeps its result and the follower completes from
    it, never ABORTED. The wait exceeds both engines' watchdog limits, so the
    leader's result is in the reorder buffer by the specification."""

    max_cycles = 200_000

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        fw.consume_enabled = False
        await fw.setup(hp_size=16, np_size=8, cq_size=4)
        await chosen_registers(fw)
        await fw.submit(RING_HP, [jobs.dci(48, 108) for _ in range(3)])
        base = jobs.dci(64, 216, rntis=[0x1111], tx_rnti=0x2222, es_n0_db=3.0,
                        label="leader", **bp_fields())
        share_buffer(fw, [base])
        follower = member(jobs, base, [0x2222], label="follower for 0x2222")
        await fw.submit_group(RING_HP, as_occasion([base, follower]))
        if not predicted(follower).found:
            raise AssertionError("the model does not find the follower's DCI")
        await env.cycles(2 * 0x02000 + 4000)
        status = await fw.read_reg(D.REG_STATUS)
        if not status & (1 << D.STAT_CQ_FULL_BIT):
            raise AssertionError(f"STATUS {status:#x}: completion ring not full before the abort")
        await fw.write_ctrl(ABORT_BIT[RING_HP] | ENABLE_BIT[RING_NP], mirror=False)
        fw.consume_enabled = True
        status, unfetched = await fw.abort_wait(RING_HP)
        fw.resync_after_abort(RING_HP, unfetched)
        for job in (base, follower):
            record = env.scoreboard.matched_record(RING_HP, job.notes["seq"])
            if record is None or record.status == ST_ABORTED:
                raise AssertionError(f"{job.label}: {record}")
        await fw.resize_ring(RING_HP, 16)
        await fw.write_ctrl(ENABLE_BIT[RING_HP] | ENABLE_BIT[RING_NP])
        await no_hang(fw, env, jobs, "after the abort")


class OccLeaderUpset(TopTest):
    """Design review R8: a double-bit upset in the leader's store slot
    (ECC_INJECT) makes the leader retry from memory; the leader and its
    followers report the final outcome with RETRIED set."""

    max_cycles = 200_000

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        await fw.setup(hp_size=16, np_size=8, cq_size=16)
        await chosen_registers(fw)
        for bp_on in (True, False):
            fields = bp_fields() if bp_on else {}
            base = jobs.dci(64, 432, rntis=[0x1111], tx_rnti=0x2222, es_n0_db=1.0,
                            label="leader", **fields)
            share_buffer(fw, [base])
            members = as_occasion([base, member(jobs, base, [0x2222]),
                                   member(jobs, base, [0x3333, 0x1111])])
            inject = ((1 << D.EI_ARM_BIT) | (1 << D.EI_DOUBLE_BIT)
                      | (D.ECC_MEM_STORE << D.EI_MEM_LSB) | (3 << D.EI_BIT0_LSB)
                      | (40 << D.EI_BIT1_LSB))
            await fw.write_reg(D.REG_ECC_INJECT, inject, mirror=False)
            await fw.submit_group(RING_HP, members)
            expect_roles(members, "LFF", "upset")
            for job in members:
                entry = next(e for e in env.scoreboard.expected[RING_HP]
                             if e.seq == job.notes["seq"])
                entry.record.retried = 1
            await fw.wait_records(100_000)
            value = await fw.read_reg(D.REG_ECC_INJECT, error=0)
            if value & (1 << D.EI_ARM_BIT):
                raise AssertionError(f"ECC_INJECT {value:#x}: ARM not cleared by the write")
        await env.finish()


class OccAbortMidOccasion(TopTest):
    """Abort while the candidates of a grouped occasion are decoded, BP on:
    each accepted job completes with its result or ABORTED, each member
    follows its leader's record, and a new occasion completes after."""

    max_cycles = 300_000
    read_latency = (2, 16)

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        await fw.setup(hp_size=32, np_size=8, cq_size=16)
        await chosen_registers(fw)
        members = []
        for index in range(6):
            base = jobs.dci(64, 432, rntis=[0x1000 + index], tx_rnti=0x2000 + index,
                            es_n0_db=-1.0 + index, label=f"leader {index}", **bp_fields())
            share_buffer(fw, [base])
            members += [base, member(jobs, base, [0x2000 + index], label=f"follower {index}"),
                        jobs.noise(64, 216, THRESHOLD_DB[216], **bp_fields())]
        await fw.submit_group(RING_HP, as_occasion(members))
        while env.scoreboard.completed < 3:
            await env.cycles(1)
        self.logger.info(f"abort at cycle {env.monitor.cycle}, after 3 records")
        status, unfetched = await fw.abort(RING_HP)
        fw.resync_after_abort(RING_HP, unfetched)
        statuses = [record.status for _, record in env.scoreboard.matched[RING_HP]]
        self.logger.info(f"records after the abort: {[hex(s) for s in statuses]}")
        await fw.resize_ring(RING_HP, 16)
        await fw.write_ctrl(ENABLE_BIT[RING_HP] | ENABLE_BIT[RING_NP])
        await no_hang(fw, env, jobs, "after the abort")


class OccResetMidScan(TopTest):
    """Reset while the scan of a 30-candidate occasion reads, then an
    occasion with a group on rings set up again completes."""

    max_cycles = 200_000
    read_latency = (8, 24)

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        await fw.setup(hp_size=64, np_size=8, cq_size=16)
        base = jobs.dci(64, 216, rntis=[0x1111], es_n0_db=1.0)
        share_buffer(fw, [base])
        occasion = as_occasion([base] + [member(jobs, base, [0x100 + n]) for n in range(29)])
        await fw.publish(RING_HP)
        for job in occasion:
            fw.stage(RING_HP, job)
        cycle = await scan_reading(env, fw, occasion)
        self.logger.info(f"reset at cycle {cycle}, with the scan reading")
        fw.mode = "off"
        await env.cycles(20)
        await env.reset()
        env.scoreboard.clear_expectations()
        env.scoreboard.reset_state()
        fw.model.reset()
        fw.mode = "both"
        await fw.setup(hp_size=16, np_size=8, cq_size=16)
        await no_hang(fw, env, jobs, "after the reset")


# ===========================================================================
# Occasion target
# ===========================================================================
class OccasionTarget(TopTest):
    """The 48-candidate occasion of the requirements against 61,440 cycles,
    from the AR handshake of the start descriptor's read to the B handshake
    of the last record's phase write."""

    max_cycles = 400_000
    grouped = False
    read_latency = (4, 16)

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        await fw.setup(hp_size=64, np_size=8, cq_size=64)
        await chosen_registers(fw)
        bp_list = target_bp_list()
        quant = target_quant()
        occasion = target_occasion(fw, jobs, env.rng, self.grouped, bp_list=bp_list, quant=quant)
        if len(occasion) != 48:
            raise AssertionError(f"{len(occasion)} candidates in the occasion")
        await fw.publish(RING_HP)
        for job in occasion:
            fw.stage(RING_HP, job)
        start = ReadWatch(env.monitor, descriptor_address(fw, occasion[0]), DESC_BYTES)
        await fw.publish(RING_HP)
        groups = sum(1 for job in occasion if not predicted(job).follower)
        ue_found = sum(1 for job in occasion if predicted(job).found)
        await env.finish()
        cycles = env.scoreboard.last_phase_b_cycle - start.ar_cycle
        kind = "grouped" if self.grouped else "ungrouped"
        if bp_list:
            extra = [record.bp_extra for _, record in env.scoreboard.matched[RING_HP]
                     if not record.follower]
            noise = [predicted(job).bp_extra for job in occasion
                     if job.notes.get("noise") and not predicted(job).follower]
            kind += f", BP_LIST {bp_list}"
            self.logger.info(f"extra BP attempts {sum(extra)} in {len(extra)} decode groups, "
                             f"{sum(noise)} on {len(noise)} noise candidates")
        if quant:
            kind += ", QUANT 1"
            shifts = [record.q_shift for _, record in env.scoreboard.matched[RING_HP]]
            self.logger.info(f"Q_SHIFT of the records: "
                             f"{ {s: shifts.count(s) for s in sorted(set(shifts))} }")
        seed = os.environ.get("COCOTB_RANDOM_SEED", "?")
        engines = [record.engine for _, record in env.scoreboard.matched[RING_HP]]
        self.logger.info(f"{groups} decode groups, {ue_found} records found, BP resolved "
                         f"{engines.count(1)}, SCL0 {engines.count(2)}, SCL1 "
                         f"{engines.count(3)}")
        print(f"occasion cycles: {cycles} ({kind}, seed {seed})", flush=True)
        if self.grouped == (groups == len(occasion)):
            raise AssertionError(f"{groups} decode groups in the {kind} occasion")
        if cycles > TARGET_CYCLES:
            raise AssertionError(f"occasion took {cycles} cycles, target {TARGET_CYCLES}")


class OccasionTargetGrouped(OccasionTarget):
    grouped = True


@cocotb.test()
async def occ_grouping(dut):
    await run(OccGrouping)


@cocotb.test()
async def occ_five_rntis(dut):
    await run(OccFiveRntis)


@cocotb.test()
async def occ_start_rejected(dut):
    await run(OccStartRejected)


@cocotb.test()
async def occ_leader_error(dut):
    await run(OccLeaderError)


@cocotb.test()
async def occ_back_to_back(dut):
    await run(OccBackToBack)


@cocotb.test()
async def occ_abort_mid_scan(dut):
    await run(OccAbortMidScan)


@cocotb.test()
async def occ_abort_leader_done(dut):
    await run(OccAbortLeaderDone)


@cocotb.test()
async def occ_leader_upset(dut):
    await run(OccLeaderUpset)


@cocotb.test()
async def occ_reset_mid_scan(dut):
    await run(OccResetMidScan)


@cocotb.test()
async def occ_abort_mid_occasion(dut):
    await run(OccAbortMidOccasion)


@cocotb.test()
async def target_ungrouped(dut):
    await run(OccasionTarget)


@cocotb.test()
async def target_grouped(dut):
    await run(OccasionTargetGrouped)
