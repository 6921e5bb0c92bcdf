# ---------------------------------------------------------------------------
# test_top_setup.py : ring set-up read-back and cancelling cache flips
# ---------------------------------------------------------------------------
import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from test_top_cache import (CACHE_CHECK_BITS, CACHE_DATA_BITS, IRQ_ECC_CORR, IRQ_ECC_UNCORR,
                            IRQ_INTERNAL, CacheTest, cache_column, first_fields, inject_value)
from tb import error_regs
from tb.defs import D
from tb.env import TopTest, run
from tb.firmware import OFF_CI, OFF_PI, OFF_SIZE, RING_REG
from tmg_model.layout import DESC_BYTES, RING_HP, RING_NP

APB_INPUTS = ("s_apb_psel", "s_apb_penable", "s_apb_pwrite", "s_apb_paddr", "s_apb_pwdata",
              "s_apb_pstrb", "s_apb_pprot")
ECC_CAUSES = IRQ_ECC_CORR | IRQ_ECC_UNCORR | IRQ_INTERNAL


# ===========================================================================
# Back-to-back APB
# ===========================================================================
def _drive(dut, **values):
    for name, value in values.items():
        getattr(dut, f"s_apb_{name}").value = value


def _sample(signal):
    value = signal.value
    return int(value) if value.is_resolvable else None


async def write_then_read(env, write_address, data, read_address):
    """A full-strobe write, then a read whose setup phase is the cycle right
    after the write's access phase. Returns the write's (PREADY, PSLVERR) and
    the read's (PREADY, PSLVERR, PRDATA).

    The inputs change on the falling edge, so the edge that ends the write's
    access phase already samples the read's setup phase on the next one. Two
    idle edges come first because the APB host drops PSEL one edge after its
    last transfer returns."""
    dut = env.dut
    async with env.apb.lock:
        if not env.apb.host.idle:
            raise AssertionError("APB host busy before the back-to-back accesses")
        await RisingEdge(dut.clk)
        await RisingEdge(dut.clk)

        # write
        await FallingEdge(dut.clk)
        _drive(dut, psel=1, penable=0, pwrite=1, paddr=write_address, pwdata=data, pstrb=0xF,
               pprot=0)
        await FallingEdge(dut.clk)
        _drive(dut, penable=1)
        await ReadOnly()
        write = (_sample(dut.s_apb_pready), _sample(dut.s_apb_pslverr))

        # read
        await FallingEdge(dut.clk)
        _drive(dut, psel=1, penable=0, pwrite=0, paddr=read_address, pwdata=0, pstrb=0)
        await FallingEdge(dut.clk)
        _drive(dut, penable=1)
        await ReadOnly()
        read = (_sample(dut.s_apb_pready), _sample(dut.s_apb_pslverr), _sample(dut.s_apb_prdata))

        await FallingEdge(dut.clk)
        for name in APB_INPUTS:
            getattr(dut, name).value = 0
    env.apb.history.append((env.monitor.cycle, "write", write_address, data, 0xF, write[1]))
    env.apb.history.append((env.monitor.cycle, "read", read_address, read[2], 0, read[1]))
    return write, read


# ===========================================================================
# Ring set-up, then a read in the next cycle
# ===========================================================================
class SetupReadBack(TopTest):
    """Each ring runs a few jobs so its indices are away from 0, is aborted
    and drained, and is set up again by a SIZE write. The read of the index
    that the block updates (HP_CI, NP_CI, CQ_PI) in the cycle right after
    that write's access phase returns 0. The rings then run jobs again."""

    max_cycles = 200_000

    async def scenario(self):
        fw, jobs, env = self.fw, self.jobs, self.env
        error_regs.install(fw)
        await fw.setup(hp_size=8, np_size=4, cq_size=16)
        await fw.submit(RING_HP, [jobs.dci(64, 216) for _ in range(3)])
        await fw.submit(RING_NP, [jobs.pbch(), jobs.pbch()])
        await fw.wait_records(60_000)

        for ring, size in ((RING_HP, 16), (RING_NP, 8)):
            base = RING_REG[ring]
            before = await fw.read_reg(base + OFF_CI)
            if before == 0:
                raise AssertionError(f"ring {ring}: CI is 0 before the set-up, nothing to clear")
            _, unfetched = await fw.abort(ring)
            fw.resync_after_abort(ring, unfetched)
            await self.setup_and_read(base + OFF_SIZE, size, base + OFF_CI, f"ring {ring}")
            state = fw.rings[ring]
            state.size = size
            state.pi = 0
            state.ci_seen = 0
            fw.scoreboard.allow_read(state.base, DESC_BYTES * size)
            if await fw.read_reg(base + OFF_PI) != 0:
                raise AssertionError(f"ring {ring}: PI not 0 after the set-up")

        records = await fw.read_reg(D.REG_CQ_PI)
        if records == 0:
            raise AssertionError("CQ_PI is 0 before the set-up, nothing to clear")
        await self.setup_and_read(D.REG_CQ_SIZE, 16, D.REG_CQ_PI, "completion ring")

        # the rings run again from the set-up
        await fw.setup(hp_size=16, np_size=8, cq_size=16)
        await fw.submit(RING_HP, [jobs.dci(64, 216), jobs.dci(100, 432)])
        await fw.submit(RING_NP, [jobs.pbch()])
        await env.finish()

    async def setup_and_read(self, size_address, size, index_address, what):
        fw = self.fw
        expected_error = fw.model.apb_write(size_address, size)
        expected_index = fw.model.apb_read(index_address)[0]
        if expected_error or expected_index:
            raise AssertionError(f"{what}: the model refuses the set-up (PSLVERR "
                                 f"{expected_error}, index {expected_index})")
        write, read = await write_then_read(self.env, size_address, size, index_address)
        self.logger.info(f"{what}: write of {size_address:#05x} PREADY/PSLVERR {write}, read "
                         f"of {index_address:#05x} PREADY/PSLVERR/PRDATA {read}")
        if write != (1, 0):
            raise AssertionError(f"{what}: set-up write of {size_address:#05x} gives "
                                 f"PREADY/PSLVERR {write}, expected (1, 0)")
        if read != (1, 0, 0):
            raise AssertionError(f"{what}: read of {index_address:#05x} right after the set-up "
                                 f"gives PREADY/PSLVERR/PRDATA {read}, expected (1, 0, 0)")


# ===========================================================================
# Cache injection of one bit twice
# ===========================================================================
class CacheFlipsCancel(CacheTest):
    """ECC_INJECT for the cache with DOUBLE and BIT1 equal to BIT0 flips one
    bit twice, so the entry is written clean: the follower copies the
    leader's outcome, no count moves, ECC_FIRST stays clear and no ECC cause
    is raised, while ARM still clears after the write. Two different bits
    then give one uncorrectable event and a follower decoded alone."""

    async def scenario(self):
        fw, env = self.fw, self.env
        rng = env.rng
        self.start_model()
        await fw.setup(hp_size=16, np_size=4, cq_size=16)

        for bit in (rng.randrange(CACHE_DATA_BITS), CACHE_DATA_BITS
                    + rng.randrange(CACHE_CHECK_BITS)):
            what = f"bit {bit} flipped twice"
            await fw.write_reg(D.REG_ECC_INJECT, inject_value(bit, bit, double=True))
            occasion = self.group(what)
            await fw.submit_group(RING_HP, occasion)
            predicted = self.expected(occasion[1]).record
            if not predicted.follower or not predicted.found:
                raise AssertionError(f"{what}: the model does not make it a reporting follower")
            writes = len(self.watch.writes)
            reads = len(self.watch.reads)
            await fw.wait_records(60_000)
            written = self.watch.writes[writes:]
            if not written or written[0] not in self.watch.reads[reads:]:
                raise AssertionError(f"{what}: cache entries written {written}, read "
                                     f"{self.watch.reads[reads:]}")
            await self.expect_disarmed(what)
            first = await self.expect_counts(what)
            if first:
                raise AssertionError(f"{what}: ECC_FIRST {first:#010x}, no error was made")
            internal = await fw.read_reg(D.REG_INTERNAL_ERR)
            if internal:
                raise AssertionError(f"{what}: INTERNAL_ERR {internal}")
        seen = await self.irq_seen()
        if seen & ECC_CAUSES:
            raise AssertionError(f"IRQ_STATUS causes {seen:#x} after flips that cancel")

        # two different bits, for comparison
        bit0 = rng.randrange(CACHE_DATA_BITS)
        bit1 = (bit0 + 1 + rng.randrange(CACHE_DATA_BITS + CACHE_CHECK_BITS - 1)) % (
            CACHE_DATA_BITS + CACHE_CHECK_BITS)
        what = f"bits {bit0} and {bit1} flipped"
        await fw.write_reg(D.REG_ECC_INJECT, inject_value(bit0, bit1, double=True))
        occasion = self.group(what)
        await fw.submit_group(RING_HP, occasion)
        writes = len(self.watch.writes)
        record = self.decode_alone(occasion[1])
        if not record.found or record.follower:
            raise AssertionError(f"{what}: the model does not decode the follower alone")
        await fw.wait_records(60_000)
        if len(self.watch.writes) == writes:
            raise AssertionError(f"{what}: no cache write for the group")
        entry = self.watch.writes[writes]
        await self.expect_disarmed(what)
        self.uncorr += 1
        await self.expect_counts(what, first_fields(True, cache_column(bit0) ^ cache_column(bit1)),
                                 entry)
        seen = await self.irq_seen()
        if seen & ECC_CAUSES != IRQ_ECC_UNCORR:
            raise AssertionError(f"IRQ_STATUS causes {seen:#x} after one uncorrectable entry")
        await env.finish()


@cocotb.test()
async def setup_read_back(dut):
    await run(SetupReadBack)


@cocotb.test()
async def cache_flips_cancel(dut):
    await run(CacheFlipsCancel)
