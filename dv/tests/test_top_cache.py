# ---------------------------------------------------------------------------
# test_top_cache.py : outcome cache upsets and the follower recheck
# ---------------------------------------------------------------------------
import cocotb

from occasion import as_occasion, member, share_buffer
from tb import error_regs
from tb.defs import D
from tb.engine_probes import CacheWatch
from tb.env import TopTest, run
from tmg_model.layout import RING_HP, RING_NP, Record

ARM = 1 << D.EI_ARM_BIT
DOUBLE = 1 << D.EI_DOUBLE_BIT
FIRST_VALID = 1 << D.EF_VALID_BIT
FIRST_UNCORR = 1 << D.EF_UNCORR_BIT
CACHE_DEPTH = 48
CACHE_DATA_BITS = 247
CACHE_CHECK_BITS = 9
WHERE_MASK = (1 << D.EF_WHERE_W) - 1
IRQ_ECC_CORR = 1 << D.IRQ_ECC_CORR_BIT
IRQ_ECC_UNCORR = 1 << D.IRQ_ECC_UNCORR_BIT
IRQ_INTERNAL = 1 << D.IRQ_INTERNAL_BIT
IRQ_RECORD = 1 << D.IRQ_RECORD_BIT

# payload bits of a K = 164 outcome, away from both ends of the entry
TRIPLE_UPSET = (120, 130, 140)


# ===========================================================================
# Cache code
# ===========================================================================
def _weight(value):
    return bin(value).count("1")


# Data columns are the odd-weight 9-bit values of weight 3 and up, by weight
# and then by value; check bit r has the column 2^r.
DATA_COLUMNS = sorted((value for value in range(1 << CACHE_CHECK_BITS)
                       if _weight(value) % 2 and _weight(value) >= 3),
                      key=lambda value: (_weight(value), value))


def cache_column(bit):
    if bit < CACHE_DATA_BITS:
        return DATA_COLUMNS[bit]
    return 1 << (bit - CACHE_DATA_BITS)


def inject_value(bit0, bit1=0, double=False):
    return (ARM | (DOUBLE if double else 0) | (D.ECC_MEM_CACHE << D.EI_MEM_LSB)
            | (bit0 << D.EI_BIT0_LSB) | (bit1 << D.EI_BIT1_LSB))


def first_fields(uncorrectable, syndrome):
    """ECC_FIRST of a cache error, WHERE left out."""
    return (FIRST_VALID | (FIRST_UNCORR if uncorrectable else 0)
            | (D.ECC_MEM_CACHE << D.EF_MEM_LSB) | (syndrome << D.EF_SYNDROME_LSB))


# ===========================================================================
# Base
# ===========================================================================
class CacheTest(TopTest):
    """One group of a leader and one follower per occasion and no other job
    in flight, so the injection armed before it lands in the group's entry."""

    max_cycles = 300_000

    def start_model(self):
        self.model = error_regs.install(self.fw)
        self.corr = 0
        self.uncorr = 0
        self.watch = CacheWatch(self.env.dut)
        if len(DATA_COLUMNS) != CACHE_DATA_BITS:
            raise AssertionError(f"{len(DATA_COLUMNS)} data columns in the cache code")

    def group(self, label):
        """A leader for 0x1111 and a follower for 0x2222 on one buffer; the DCI
        is sent to 0x2222, so only the follower reports it."""
        jobs = self.jobs
        leader = jobs.dci(164, 432, rntis=[0x1111], tx_rnti=0x2222, es_n0_db=2.0,
                          label=f"{label}: leader")
        share_buffer(self.fw, [leader])
        follower = member(jobs, leader, [0x2222], label=f"{label}: follower")
        return as_occasion([leader, follower])

    def expected(self, job):
        for entry in self.env.scoreboard.expected[RING_HP]:
            if entry.job is job:
                return entry
        raise AssertionError(f"{job.label}: no expected record")

    def decode_alone(self, job):
        """The follower decoded as a job of its own, with its own RNTIs."""
        entry = self.expected(job)
        if not entry.record.follower or not entry.record.found:
            raise AssertionError(f"{job.label}: the model does not make it a reporting "
                                 "follower")
        model = self.fw.model
        desc = job.desc
        outcome = model.decode(desc, desc.job_rntis())
        entry.record = model.member_record(Record(ring=RING_HP, seq=entry.seq, tag=desc.tag),
                                           desc, outcome)
        return entry.record

    async def run_occasion(self, occasion):
        writes = len(self.watch.writes)
        reads = len(self.watch.reads)
        await self.fw.submit_group(RING_HP, occasion)
        await self.fw.wait_records(60_000)
        written = self.watch.writes[writes:]
        read = self.watch.reads[reads:]
        if not written or written[0] not in read:
            raise AssertionError(f"cache entries written {written}, read {read}, for one group")
        return written[0]

    async def expect_counts(self, what, first=None, entry=None, corr=None):
        fw = self.fw
        wanted = {D.REG_ECC_CORR: (self.corr if corr is None else corr, "ECC_CORR"),
                  D.REG_ECC_UNCORR: (self.uncorr, "ECC_UNCORR")}
        for address, (value, name) in wanted.items():
            seen = await fw.read_reg(address)
            if seen not in ((value,) if isinstance(value, int) else value):
                raise AssertionError(f"{what}: {name} {seen}, expected {value}")
            self.model.expect_count(address, seen)
        value = await fw.read_reg(D.REG_ECC_FIRST)
        if first is not None:
            if value & ~WHERE_MASK != first or value & WHERE_MASK != entry:
                raise AssertionError(f"{what}: ECC_FIRST {value:#010x}, expected "
                                     f"{first | entry:#010x}")
            self.model.expect_first(value)
        return value

    async def expect_disarmed(self, what):
        self.model.inject_taken()
        value = await self.fw.read_reg(D.REG_ECC_INJECT)
        if value & ARM:
            raise AssertionError(f"{what}: ECC_INJECT {value:#010x}, ARM kept after the write")

    async def irq_seen(self):
        return self.fw.irq_status_seen | await self.fw.read_reg(D.REG_IRQ_STATUS)

    async def clear_first(self):
        await self.fw.write_reg(D.REG_ECC_FIRST, FIRST_VALID)


# ===========================================================================
# Injected upsets
# ===========================================================================
class CacheCorrected(CacheTest):
    """A single flipped bit of the cache entry, in the data and in the check
    bits, is corrected: the follower copies the leader's outcome as the
    model predicts, ECC_CORR counts one, ECC_FIRST holds the cache, the
    entry and the bit's column, and ARM clears after the write."""

    async def scenario(self):
        fw, env = self.fw, self.env
        self.start_model()
        await fw.setup(hp_size=16, np_size=4, cq_size=16)
        for bit in (env.rng.randrange(CACHE_DATA_BITS), 250):
            await fw.write_reg(D.REG_ECC_INJECT, inject_value(bit))
            entry = await self.run_occasion(self.group(f"single flip of bit {bit}"))
            await self.expect_disarmed(f"bit {bit}")
            self.corr += 1
            await self.expect_counts(f"bit {bit}", first_fields(False, cache_column(bit)), entry)
            await self.clear_first()
        seen = await self.irq_seen()
        if not seen & IRQ_ECC_CORR or seen & (IRQ_ECC_UNCORR | IRQ_INTERNAL):
            raise AssertionError(f"IRQ_STATUS causes {seen:#x} after corrected cache errors")
        await env.finish()


class CacheUncorrectable(CacheTest):
    """Two flipped bits make the entry uncorrectable: the follower is decoded
    as a job of its own with its own RNTIs and FOLLOWER 0, ECC_UNCORR counts
    one and ECC_FIRST holds the two columns; INTERNAL_ERR stays 0."""

    async def scenario(self):
        fw, env = self.fw, self.env
        self.start_model()
        await fw.setup(hp_size=16, np_size=4, cq_size=16)
        for bit0, bit1 in ((3, 200), (100, 251)):
            await fw.write_reg(D.REG_ECC_INJECT, inject_value(bit0, bit1, double=True))
            occasion = self.group(f"double flip of bits {bit0} and {bit1}")
            await fw.submit_group(RING_HP, occasion)
            writes = len(self.watch.writes)
            record = self.decode_alone(occasion[1])
            if not record.found:
                raise AssertionError(f"{occasion[1].label}: the model does not decode it alone")
            await fw.wait_records(60_000)
            entry = self.watch.writes[writes] if len(self.watch.writes) > writes else None
            if entry is None:
                raise AssertionError("no cache write for the group")
            await self.expect_disarmed(f"bits {bit0} and {bit1}")
            self.uncorr += 1
            await self.expect_counts(f"bits {bit0} and {bit1}",
                                     first_fields(True, cache_column(bit0) ^ cache_column(bit1)),
                                     entry)
            await self.clear_first()
        seen = await self.irq_seen()
        if not seen & IRQ_ECC_UNCORR or seen & IRQ_INTERNAL:
            raise AssertionError(f"IRQ_STATUS causes {seen:#x} after uncorrectable cache errors")
        await env.finish()


class CacheRecheckMismatch(CacheTest):
    """Three payload bits of the entry are inverted in the cache macro's
    array by the testbench right after the write, because ECC_INJECT flips
    at most two. SECDED takes the word for a single error and miscorrects
    it, the follower's CRC recheck fails, and the follower is decoded as a
    job of its own. INTERNAL_ERR and ECC_UNCORR count one each and raise
    their causes. The specification does not say whether the miscorrected
    read also counts in ECC_CORR, so 0 and 1 are both taken."""

    async def scenario(self):
        fw, env = self.fw, self.env
        self.start_model()
        await fw.setup(hp_size=16, np_size=4, cq_size=16)
        self.watch.upset_next_write(TRIPLE_UPSET)
        occasion = self.group("three flipped bits")
        await fw.submit_group(RING_HP, occasion)
        writes = len(self.watch.writes)
        self.decode_alone(occasion[1])
        fw.model.internal_errors += 1
        await fw.wait_records(60_000)
        if not self.watch.upsets or self.watch.upsets[0] != self.watch.writes[writes]:
            raise AssertionError(f"upset entries {self.watch.upsets}, written "
                                 f"{self.watch.writes[writes:]}")
        self.uncorr += 1
        value = await self.expect_counts("three flipped bits", corr=(0, 1))
        if not value & FIRST_VALID or value & (3 << D.EF_MEM_LSB) != \
                D.ECC_MEM_CACHE << D.EF_MEM_LSB:
            raise AssertionError(f"ECC_FIRST {value:#010x} after a cache recheck mismatch")
        internal = await fw.read_reg(D.REG_INTERNAL_ERR)
        if internal != 1:
            raise AssertionError(f"INTERNAL_ERR {internal} after one recheck mismatch")
        seen = await self.irq_seen()
        if seen & (IRQ_INTERNAL | IRQ_ECC_UNCORR) != IRQ_INTERNAL | IRQ_ECC_UNCORR:
            raise AssertionError(f"IRQ_STATUS causes {seen:#x} after a recheck mismatch")
        self.logger.info(f"ECC_CORR {await fw.read_reg(D.REG_ECC_CORR)}, ECC_FIRST "
                         f"{value:#010x} after the miscorrected read")

        # the next group is copied again, and the normal ring was never held up
        await self.run_occasion(self.group("after the mismatch"))
        await fw.submit(RING_NP, [self.jobs.pbch()])
        await env.finish()


@cocotb.test()
async def cache_corrected(dut):
    await run(CacheCorrected)


@cocotb.test()
async def cache_uncorrectable(dut):
    await run(CacheUncorrectable)


@cocotb.test()
async def cache_recheck_mismatch(dut):
    await run(CacheRecheckMismatch)
