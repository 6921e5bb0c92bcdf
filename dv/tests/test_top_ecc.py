# ---------------------------------------------------------------------------
# test_top_ecc.py : store errors injected through ECC_INJECT
# ---------------------------------------------------------------------------
import cocotb

from secded_code import CODE_W, column
from tb import error_regs
from tb.defs import D
from tb.env import TopTest, run
from tmg_model.layout import ENGINE_SCL, RING_HP, RING_NP, ST_ABORTED, Record

ARM = 1 << D.EI_ARM_BIT
DOUBLE = 1 << D.EI_DOUBLE_BIT
PERSIST = 1 << D.EI_PERSIST_BIT
FIRST_VALID = 1 << D.EF_VALID_BIT
FIRST_UNCORR = 1 << D.EF_UNCORR_BIT
WHERE_MASK = (1 << D.EF_WHERE_W) - 1
ENGINE_MASK = error_regs.FIRST_ENGINE
STORE_WHERE_MASK = 0xFF
IRQ_ECC_CORR = 1 << D.IRQ_ECC_CORR_BIT
IRQ_ECC_UNCORR = 1 << D.IRQ_ECC_UNCORR_BIT
IRQ_RECORD = 1 << D.IRQ_RECORD_BIT


def inject_value(bit0, bit1=0, double=False, persist=False):
    """ECC_INJECT armed for the channel LLR store."""
    return (ARM | (DOUBLE if double else 0) | (PERSIST if persist else 0)
            | (D.ECC_MEM_STORE << D.EI_MEM_LSB) | (bit0 << D.EI_BIT0_LSB)
            | (bit1 << D.EI_BIT1_LSB))


def first_fields(uncorrectable, syndrome):
    """ECC_FIRST of a store error, WHERE and ENGINE left out."""
    return (FIRST_VALID | (FIRST_UNCORR if uncorrectable else 0)
            | (D.ECC_MEM_STORE << D.EF_MEM_LSB) | (syndrome << D.EF_SYNDROME_LSB))


def ecc_failed(entry):
    """Record of a job whose second SCL load met an uncorrectable store error;
    the SCL result completed it, with the ENGINE of either SCL engine."""
    return Record(ring=entry.ring, seq=entry.seq, tag=entry.record.tag, status=D.ST_ERR_ECC,
                  retried=1, engine=ENGINE_SCL)


# ===========================================================================
# Base
# ===========================================================================
class EccTest(TopTest):
    """Register helpers: every count and ECC_FIRST is compared with the value
    predicted from the errors the test injected."""

    max_cycles = 200_000

    def start_model(self):
        self.model = error_regs.install(self.fw)
        self.corr = 0
        self.uncorr = 0
        self.captured = 0

    async def arm(self, value):
        await self.fw.write_reg(D.REG_ECC_INJECT, value)

    async def run_job(self, ring, job, retried=False, failed=False):
        """Submits one job alone and waits for its record."""
        fw, env = self.fw, self.env
        await fw.submit(ring, [job])
        entry = env.scoreboard.expected[ring][-1]
        if retried:
            entry.record.retried = 1
        if failed:
            entry.record = ecc_failed(entry)
        await fw.wait_records(40_000)
        return entry

    async def expect_counts(self, what, first=None, first_where=None,
                            engines=error_regs.SCL_LOADERS):
        """With `first`, ECC_FIRST holds it outside WHERE and ENGINE, ENGINE
        names one of `engines` (the loaders of BP-off jobs by default, as
        either SCL engine may take them), and with `first_where` the capture
        is the one held from before."""
        fw, model = self.fw, self.model
        model.expect_count(D.REG_ECC_CORR, self.corr)
        model.expect_count(D.REG_ECC_UNCORR, self.uncorr)
        for address, name in ((D.REG_ECC_CORR, "ECC_CORR"), (D.REG_ECC_UNCORR, "ECC_UNCORR")):
            value = await fw.read_reg(address)
            expected = model.apb_read(address)[0]
            if value != expected:
                raise AssertionError(f"{what}: {name} {value}, expected {expected}")
        value = await fw.read_reg(D.REG_ECC_FIRST)
        if first is not None:
            if value & ~(WHERE_MASK | ENGINE_MASK) != first:
                raise AssertionError(f"{what}: ECC_FIRST {value:#010x}, expected {first:#010x} "
                                     "outside WHERE and ENGINE")
            if error_regs.first_engine(value) not in engines:
                raise AssertionError(f"{what}: ECC_FIRST ENGINE {error_regs.first_engine(value)}, "
                                     f"the loading engine is one of {list(engines)}")
            if value & WHERE_MASK & ~STORE_WHERE_MASK:
                raise AssertionError(f"{what}: ECC_FIRST WHERE {value & WHERE_MASK:#x} is not a "
                                     "store slot and row")
            if first_where is not None and value & WHERE_MASK != first_where:
                raise AssertionError(f"{what}: ECC_FIRST WHERE {value & WHERE_MASK:#x}, held "
                                     f"value {first_where:#x}")
            if first_where is not None and value & ENGINE_MASK != self.captured & ENGINE_MASK:
                raise AssertionError(f"{what}: ECC_FIRST ENGINE {error_regs.first_engine(value)}, "
                                     f"held value {error_regs.first_engine(self.captured)}")
            if first_where is None:
                self.captured = value
            model.expect_first(value)
        elif value != model.apb_read(D.REG_ECC_FIRST)[0]:
            raise AssertionError(f"{what}: ECC_FIRST {value:#010x}, expected "
                                 f"{model.apb_read(D.REG_ECC_FIRST)[0]:#010x}")
        return value

    async def expect_disarmed(self, what):
        self.model.inject_taken()
        value = await self.fw.read_reg(D.REG_ECC_INJECT)
        expected = self.model.apb_read(D.REG_ECC_INJECT)[0]
        if value != expected:
            raise AssertionError(f"{what}: ECC_INJECT {value:#010x} after the write, expected "
                                 f"{expected:#010x}")

    async def irq_seen(self, bits):
        pending = await self.fw.read_reg(D.REG_IRQ_STATUS)
        return (self.fw.irq_status_seen | pending) & bits


# ===========================================================================
# Correctable and uncorrectable errors
# ===========================================================================
class CorrectableError(EccTest):
    """A single flipped bit in a slot is corrected, counted once and
    captured, the decision is the model's, and ARM clears after the write.
    Flips outside the code word and a double flip of one bit change nothing."""

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        self.start_model()
        await fw.setup(hp_size=8, np_size=4, cq_size=16)
        rng = env.rng

        bits = [rng.randrange(96), 96 + rng.randrange(8), rng.randrange(CODE_W)]
        held = None
        for index, bit in enumerate(bits):
            await self.arm(inject_value(bit))
            ring = RING_HP if index != 1 else RING_NP
            job = jobs.dci(64, 216) if ring == RING_HP else jobs.pbch()
            await self.run_job(ring, job)
            await self.expect_disarmed(f"single flip of bit {bit}")
            self.corr += 1
            value = await self.expect_counts(f"single flip of bit {bit}",
                                             first_fields(False, column(bits[0])), held)
            held = value & WHERE_MASK
            self.logger.info(f"bit {bit}: ECC_FIRST {value:#010x}")
        if not await self.irq_seen(IRQ_ECC_CORR):
            raise AssertionError("IRQ_STATUS.ECC_CORR never set")
        if await self.irq_seen(IRQ_ECC_UNCORR):
            raise AssertionError("IRQ_STATUS.ECC_UNCORR set by correctable errors")

        # nothing to flip
        for value, what in ((inject_value(CODE_W), "bit 104, outside the code word"),
                            (inject_value(200), "bit 200"),
                            (inject_value(37, 37, double=True), "BIT1 equal to BIT0")):
            await self.arm(value)
            await self.run_job(RING_HP, jobs.dci(100, 432))
            await self.expect_disarmed(what)
            await self.expect_counts(what)

        # a job without injection
        await self.run_job(RING_HP, jobs.dci(64, 216))
        await self.expect_counts("no injection")
        await env.finish()


class UncorrectableRetry(EccTest):
    """An uncorrectable error in a slot sends the job back to rate recovery;
    the record is the model's with RETRIED set. The same with the next job
    already queued behind it, which completes normally."""

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        self.start_model()
        await fw.setup(hp_size=8, np_size=4, cq_size=16)
        rng = env.rng

        bit0, bit1 = rng.sample(range(CODE_W), 2)
        await self.arm(inject_value(bit0, bit1, double=True))
        await self.run_job(RING_HP, jobs.dci(64, 216), retried=True)
        await self.expect_disarmed("double flip")
        self.uncorr += 1
        await self.expect_counts("double flip", first_fields(True, column(bit0) ^ column(bit1)))
        if not await self.irq_seen(IRQ_ECC_UNCORR):
            raise AssertionError("IRQ_STATUS.ECC_UNCORR not set")

        # the next job queued behind the failing one
        for ring, make in ((RING_HP, lambda: jobs.dci(124, 864, es_n0_db=3.0)),
                           (RING_NP, lambda: jobs.pbch())):
            bit0, bit1 = rng.sample(range(CODE_W), 2)
            await self.arm(inject_value(bit0, bit1, double=True))
            await fw.submit(ring, [make(), make()])
            first, second = list(env.scoreboard.expected[ring])[-2:]
            first.record.retried = 1
            await fw.wait_records(60_000)
            await self.expect_disarmed("double flip with a job queued")
            self.uncorr += 1
            await self.expect_counts("double flip with a job queued")
        await env.finish()


class UncorrectableTwice(EccTest):
    """With PERSIST every store write is flipped twice, so the retried job
    meets a second uncorrectable error and completes with ERR_ECC and
    RETRIED; after ARM is written 0 the next job is normal."""

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        self.start_model()
        await fw.setup(hp_size=8, np_size=4, cq_size=16)
        rng = env.rng
        for ring, job in ((RING_HP, jobs.dci(64, 216)), (RING_NP, jobs.pbch())):
            bit0, bit1 = rng.sample(range(CODE_W), 2)
            value = inject_value(bit0, bit1, double=True, persist=True)
            await self.arm(value)
            await self.run_job(ring, job, failed=True)
            armed = await fw.read_reg(D.REG_ECC_INJECT)
            if armed != value:
                raise AssertionError(f"ECC_INJECT {armed:#010x} in PERSIST mode, written "
                                     f"{value:#010x}")
            await self.arm(0)
            uncorr = await fw.read_reg(D.REG_ECC_UNCORR)
            if uncorr < self.uncorr + 2:
                raise AssertionError(f"ECC_UNCORR {uncorr} after two uncorrectable loads, "
                                     f"{self.uncorr} before")
            self.logger.info(f"ECC_UNCORR rose by {uncorr - self.uncorr} for two loads of an "
                             "every-row error")
            self.uncorr = uncorr
            await self.expect_counts("persist", first_fields(True, column(bit0) ^ column(bit1))
                                     if ring == RING_HP else None)
            await self.run_job(ring, jobs.dci(64, 216) if ring == RING_HP else jobs.pbch())
            await self.expect_counts("after persist")
        await env.finish()


class InjectionBackpressure(EccTest):
    """Correctable and uncorrectable injections, one job at a time, with 30 %
    backpressure on every AXI channel and long read latencies."""

    backpressure = 0.3
    read_latency = (2, 24)
    max_cycles = 400_000

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        self.start_model()
        await fw.setup(hp_size=8, np_size=4, cq_size=8)
        rng = env.rng
        for index in range(8):
            double = index % 2 == 1
            bit0, bit1 = rng.sample(range(CODE_W), 2)
            await self.arm(inject_value(bit0, bit1, double=double))
            ring = RING_NP if index % 4 == 3 else RING_HP
            job = jobs.pbch() if ring == RING_NP else jobs.dci(rng.choice((40, 64, 140)), 432)
            await self.run_job(ring, job, retried=double)
            await self.expect_disarmed(f"injection {index}")
            if double:
                self.uncorr += 1
            else:
                self.corr += 1
            first = first_fields(False, column(bit0)) if index == 0 else None
            await self.expect_counts(f"injection {index}", first)
        await env.finish()


class InjectionAbort(EccTest):
    """PERSIST double flips armed while three long jobs run, then an abort
    of the ring: every record is ABORTED, the model's with RETRIED, or
    ERR_ECC. After the drain and ARM written 0 the ring runs normal jobs."""

    read_latency = (4, 24)
    max_cycles = 400_000

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        self.start_model()
        await fw.setup(hp_size=8, np_size=4, cq_size=16, irq_enable=IRQ_RECORD)
        await self.arm(inject_value(5, 77, double=True, persist=True))
        await fw.submit(RING_HP, [jobs.dci(164, 8192, log2n=9, label=f"long DCI {n}")
                                  for n in range(3)])
        for entry in env.scoreboard.expected[RING_HP]:
            retried = Record(**{**entry.record.__dict__})
            retried.retried = 1
            entry.alternatives += [retried, ecc_failed(entry)]
        while env.monitor.read_beats < 700:
            await env.cycles(1)
        status, unfetched = await fw.abort(RING_HP)
        fw.resync_after_abort(RING_HP, unfetched)
        await self.arm(0)
        kinds = [("ABORTED" if record.status == ST_ABORTED else f"status {record.status:#x}")
                 for _, record in env.scoreboard.matched[RING_HP]]
        self.logger.info(f"records at the abort: {kinds}")
        uncorr = await fw.read_reg(D.REG_ECC_UNCORR)
        self.logger.info(f"ECC_UNCORR {uncorr} after the abort")

        await fw.resize_ring(RING_HP, 8)
        await fw.write_ctrl((1 << D.CTRL_HP_EN_BIT) | (1 << D.CTRL_NP_EN_BIT))
        before = uncorr
        await fw.submit(RING_HP, [jobs.dci(64, 216), jobs.dci(100, 432)])
        await fw.submit(RING_NP, [jobs.pbch()])
        await fw.wait_records(60_000)
        if await fw.read_reg(D.REG_ECC_UNCORR) != before:
            raise AssertionError("store errors counted after ARM was written 0")
        await env.finish()


class FirstHoldAndClear(EccTest):
    """ECC_FIRST holds the first error while later ones are only counted,
    clears only on a write of bit 31 with PSTRB[3], and captures the next
    error after that; each count clears on a write with any strobe and keeps
    its value on a write without strobes."""

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        self.start_model()
        await fw.setup(hp_size=8, np_size=4, cq_size=16)

        await self.arm(inject_value(11))
        await self.run_job(RING_HP, jobs.dci(64, 216))
        self.corr += 1
        first = await self.expect_counts("first error", first_fields(False, column(11)))
        await self.arm(inject_value(3, 90, double=True))
        await self.run_job(RING_HP, jobs.dci(64, 216), retried=True)
        self.uncorr += 1
        await self.expect_counts("second error held off", first_fields(False, column(11)),
                                 first & WHERE_MASK)

        for data, strb in ((0x7FFF_FFFF, 0xF), (0x8000_0000, 0x7), (0xFFFF_FFFF, 0x0)):
            await fw.write_reg(D.REG_ECC_FIRST, data, strb=strb)
            if await fw.read_reg(D.REG_ECC_FIRST) != first:
                raise AssertionError(f"ECC_FIRST cleared by {data:#010x} with strobes {strb:#x}")
        await fw.write_reg(D.REG_ECC_FIRST, 0x8000_0000, strb=0x8)
        await self.expect_counts("ECC_FIRST cleared")

        await self.arm(inject_value(100, 101, double=True))
        await self.run_job(RING_NP, jobs.pbch(), retried=True)
        self.uncorr += 1
        await self.expect_counts("error after the clear",
                                 first_fields(True, column(100) ^ column(101)))

        # counts clear on any write with strobes
        for address in (D.REG_ECC_CORR, D.REG_ECC_UNCORR):
            await fw.write_reg(address, 0xFFFF_FFFF, strb=0)
            await self.expect_counts("write without strobes")
            await fw.write_reg(address, env.rng.getrandbits(32), strb=1 << env.rng.randrange(4))
            if address == D.REG_ECC_CORR:
                self.corr = 0
            else:
                self.uncorr = 0
            await self.expect_counts(f"count at {address:#05x} written")
        for address in (D.REG_INTERNAL_ERR, D.REG_WDOG_EXP):
            await fw.write_reg(address, 0x1234, error=0)
            if await fw.read_reg(address, error=0) != 0:
                raise AssertionError(f"register {address:#05x} not 0 after a write")
        await self.run_job(RING_HP, jobs.dci(64, 216))
        await self.expect_counts("a job after the clears")
        await env.finish()


@cocotb.test()
async def correctable_error(dut):
    await run(CorrectableError)


@cocotb.test()
async def uncorrectable_retry(dut):
    await run(UncorrectableRetry)


@cocotb.test()
async def uncorrectable_twice(dut):
    await run(UncorrectableTwice)


@cocotb.test()
async def injection_backpressure(dut):
    await run(InjectionBackpressure)


@cocotb.test()
async def injection_abort(dut):
    await run(InjectionAbort)


@cocotb.test()
async def first_hold_and_clear(dut):
    await run(FirstHoldAndClear)
