# ---------------------------------------------------------------------------
# test_top_persist.py : persistent error injection in the store and cache
# ---------------------------------------------------------------------------
import cocotb

from occasion import as_occasion, member, share_buffer
from secded_code import column
from tb import error_regs
from tb.bp_setup import THRESHOLD_DB, bp_fields
from tb.defs import D
from tb.env import run
from test_top_cache import (CACHE_CHECK_BITS, CACHE_DATA_BITS, CACHE_DEPTH, IRQ_ECC_CORR,
                            IRQ_ECC_UNCORR, IRQ_INTERNAL, CacheTest, cache_column)
from test_top_cache import first_fields as cache_first
from test_top_cache import inject_value as cache_inject
from test_top_ecc import PERSIST, WHERE_MASK, EccTest
from test_top_ecc import first_fields as store_first
from test_top_ecc import inject_value as store_inject
from tmg_model.layout import ENGINE_BP, RING_HP, RING_NP

STORE_DATA_BITS = 96
ROW_LLRS = 16
STORE_ROW_MASK = 0x1F
IRQ_ECC = IRQ_ECC_CORR | IRQ_ECC_UNCORR | IRQ_INTERNAL
LEADER_RNTI = 0x1111
SENT_RNTI = 0x2222
OTHER_RNTI = 0x3333


# ===========================================================================
# Channel LLR store
# ===========================================================================
class StorePersistent(EccTest):
    """A single flipped bit on every store write while ARM and PERSIST are
    set: each job's record is the model's, ECC_CORR counts one event for
    every row of every engine load, ECC_FIRST keeps the first, and ARM stays
    set. After ECC_INJECT is written 0, jobs count nothing."""

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        self.start_model()
        await fw.setup(hp_size=8, np_size=4, cq_size=16)
        bit = env.rng.randrange(STORE_DATA_BITS)
        value = store_inject(bit, persist=True)
        await self.arm(value)

        batch = [(RING_HP, jobs.dci(64, 216)), (RING_NP, jobs.pbch()),
                 (RING_HP, jobs.dci(140, 432, list_log2=2)), (RING_HP, jobs.dci(40, 108)),
                 (RING_HP, jobs.dci(64, 216, label="DCI with BP", **bp_fields())),
                 (RING_HP, jobs.dci(64, 216, es_n0_db=THRESHOLD_DB[216], list_log2=3,
                                    label="DCI with BP at the threshold", **bp_fields())),
                 (RING_HP, jobs.noise(64, 216, THRESHOLD_DB[216], list_log2=3,
                                      label="noise with BP", **bp_fields()))]
        held = None
        both_loaders = 0
        for ring, job in batch:
            entry = await self.run_job(ring, job)
            rows = (1 << job.desc.log2n) // ROW_LLRS
            loads = self.engine_loads(job.desc, entry.record)
            self.corr += rows * loads
            both_loaders += loads == 2
            what = f"{job.label}, {rows} rows loaded {loads} times"
            first = await self.expect_counts(what, store_first(False, column(bit)), held)
            if held is None and first & STORE_ROW_MASK >= rows:
                raise AssertionError(f"{what}: ECC_FIRST row {first & STORE_ROW_MASK}")
            held = first & WHERE_MASK
            armed = await fw.read_reg(D.REG_ECC_INJECT)
            if armed != value:
                raise AssertionError(f"{what}: ECC_INJECT {armed:#010x}, written {value:#010x}")
            self.logger.info(f"{what}: ECC_CORR {self.corr}")
        if not both_loaders:
            raise AssertionError("no job was loaded by both engines")
        seen = await self.irq_seen(IRQ_ECC)
        if seen != IRQ_ECC_CORR:
            raise AssertionError(f"IRQ_STATUS causes {seen:#x} after corrected store errors")

        # injection off
        await self.arm(0)
        await self.run_job(RING_HP, jobs.dci(64, 216))
        await self.run_job(RING_NP, jobs.pbch())
        await self.expect_counts("after ECC_INJECT written 0", store_first(False, column(bit)),
                                 held)
        await env.finish()

    @staticmethod
    def engine_loads(desc, record):
        """Loads of the job's slot: SCL alone without BP, BP alone when it
        resolves, BP and then SCL after a miss. A pass whose shifted input is
        all zero has loaded the slot too, although it reports class not run."""
        if not desc.bp_en:
            return 1
        return 1 if record.engine == ENGINE_BP else 2


# ===========================================================================
# Outcome cache
# ===========================================================================
class CachePersistentTest(CacheTest):
    """Occasions of one leader and two followers on one buffer, observed at
    the ports only; the entry a group takes is not known, so ECC_FIRST.WHERE
    is only checked to name an entry."""

    def start_model(self):
        self.model = error_regs.install(self.fw)
        self.corr = 0
        self.uncorr = 0
        self.where = None

    def occasion(self, label):
        """The leader looks for LEADER_RNTI, the followers for SENT_RNTI, to
        which the noise-free DCI is sent, so only the followers report it."""
        jobs = self.jobs
        leader = jobs.dci(164, 432, rntis=[LEADER_RNTI], tx_rnti=SENT_RNTI,
                          label=f"{label}: leader")
        share_buffer(self.fw, [leader])
        followers = [member(jobs, leader, [SENT_RNTI], label=f"{label}: follower 1"),
                     member(jobs, leader, [OTHER_RNTI, SENT_RNTI], label=f"{label}: follower 2")]
        return as_occasion([leader] + followers)

    async def run_occasion(self, label, decoded_alone=False):
        occasion = self.occasion(label)
        await self.fw.submit_group(RING_HP, occasion)
        for follower in occasion[1:]:
            if decoded_alone:
                self.decode_alone(follower)
            elif not self.expected(follower).record.follower:
                raise AssertionError(f"{follower.label}: the model does not copy the outcome")
        await self.fw.wait_records(60_000)
        return len(occasion) - 1

    async def expect_counts(self, what, first=None):
        fw = self.fw
        for address, wanted, name in ((D.REG_ECC_CORR, self.corr, "ECC_CORR"),
                                      (D.REG_ECC_UNCORR, self.uncorr, "ECC_UNCORR")):
            seen = await fw.read_reg(address)
            if seen != wanted:
                raise AssertionError(f"{what}: {name} {seen}, expected {wanted}")
            self.model.expect_count(address, seen)
        value = await fw.read_reg(D.REG_ECC_FIRST)
        self.logger.info(f"{what}: ECC_CORR {self.corr}, ECC_UNCORR {self.uncorr}, "
                         f"ECC_FIRST {value:#010x}")
        if first is None:
            if value:
                raise AssertionError(f"{what}: ECC_FIRST {value:#010x} with no error")
            return
        where = value & WHERE_MASK
        if value & ~WHERE_MASK != first or where >= CACHE_DEPTH:
            raise AssertionError(f"{what}: ECC_FIRST {value:#010x}, expected {first:#010x} "
                                 f"with an entry below {CACHE_DEPTH}")
        if self.where is not None and where != self.where:
            raise AssertionError(f"{what}: ECC_FIRST entry {where}, held {self.where}")
        self.where = where
        self.model.expect_first(value)

    async def expect_armed(self, value):
        armed = await self.fw.read_reg(D.REG_ECC_INJECT)
        if armed != value:
            raise AssertionError(f"ECC_INJECT {armed:#010x} in PERSIST mode, written "
                                 f"{value:#010x}")

    async def causes(self):
        return (self.fw.irq_status_seen | await self.fw.read_reg(D.REG_IRQ_STATUS)) & IRQ_ECC


class CacheCorrectedPersistent(CachePersistentTest):
    """A single flipped bit on every cache write: every follower copies its
    leader's outcome and counts one corrected read. Written 0, the
    injection stops and the counts hold."""

    async def scenario(self):
        fw, env = self.fw, self.env
        self.start_model()
        await fw.setup(hp_size=16, np_size=4, cq_size=16)
        bit = env.rng.randrange(CACHE_DATA_BITS)
        value = cache_inject(bit) | PERSIST
        await fw.write_reg(D.REG_ECC_INJECT, value)
        first = cache_first(False, cache_column(bit))

        for index in range(2):
            self.corr += await self.run_occasion(f"flip of bit {bit}, occasion {index}")
            await self.expect_counts(f"occasion {index}", first)
            await self.expect_armed(value)
        seen = await self.causes()
        if seen != IRQ_ECC_CORR:
            raise AssertionError(f"IRQ_STATUS causes {seen:#x} after corrected cache errors")

        await fw.write_reg(D.REG_ECC_INJECT, 0)
        await self.run_occasion("after ECC_INJECT written 0")
        await self.expect_counts("after ECC_INJECT written 0", first)
        await env.finish()


class CacheUncorrectablePersistent(CachePersistentTest):
    """Two flipped bits on every cache write: every follower is decoded as a
    job of its own with FOLLOWER 0 and counts one uncorrectable read, and no
    recheck mismatch is counted. Written 0, followers copy again."""

    async def scenario(self):
        fw, env = self.fw, self.env
        self.start_model()
        await fw.setup(hp_size=16, np_size=4, cq_size=16)
        bit0, bit1 = env.rng.sample(range(CACHE_DATA_BITS + CACHE_CHECK_BITS), 2)
        value = cache_inject(bit0, bit1, double=True) | PERSIST
        await fw.write_reg(D.REG_ECC_INJECT, value)
        first = cache_first(True, cache_column(bit0) ^ cache_column(bit1))

        for index in range(2):
            self.uncorr += await self.run_occasion(f"flip of bits {bit0} and {bit1}, "
                                                   f"occasion {index}", decoded_alone=True)
            await self.expect_counts(f"occasion {index}", first)
            await self.expect_armed(value)
        seen = await self.causes()
        if seen != IRQ_ECC_UNCORR:
            raise AssertionError(f"IRQ_STATUS causes {seen:#x} after uncorrectable cache errors")

        await fw.write_reg(D.REG_ECC_INJECT, 0)
        await self.run_occasion("after ECC_INJECT written 0")
        await self.expect_counts("after ECC_INJECT written 0", first)
        await env.finish()


@cocotb.test()
async def store_persistent(dut):
    await run(StorePersistent)


@cocotb.test()
async def cache_corrected_persistent(dut):
    await run(CacheCorrectedPersistent)


@cocotb.test()
async def cache_uncorrectable_persistent(dut):
    await run(CacheUncorrectablePersistent)
