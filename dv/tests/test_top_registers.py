# ---------------------------------------------------------------------------
# test_top_registers.py : register map, strobes and PSLVERR at the top level
# ---------------------------------------------------------------------------
import cocotb

from tb import error_regs
from tb.defs import D
from tb.env import TopTest, run
from tmg_model.block import UNIT_REGS
from tmg_model.layout import RING_HP, RING_NP

MAPPED = sorted({D.REG_ID, D.REG_CTRL, D.REG_STATUS, D.REG_IRQ_STATUS, D.REG_IRQ_ENABLE,
                 D.REG_SCL_EN,
                 *range(D.REG_HP_BASE_LO, D.REG_HP_CI + 4, 4),
                 *range(D.REG_NP_BASE_LO, D.REG_NP_CI + 4, 4),
                 *range(D.REG_CQ_BASE_LO, D.REG_CQ_CI + 4, 4),
                 D.REG_ECC_CORR, D.REG_ECC_UNCORR, D.REG_ECC_FIRST, D.REG_INTERNAL_ERR,
                 D.REG_WDOG_EXP, *UNIT_REGS})
WRITABLE = [D.REG_IRQ_ENABLE, D.REG_SCL_EN, D.REG_HP_BASE_LO, D.REG_HP_BASE_HI, D.REG_NP_BASE_LO,
            D.REG_NP_BASE_HI, D.REG_CQ_BASE_LO, D.REG_CQ_BASE_HI, *sorted(UNIT_REGS)]
READ_ONLY = [D.REG_ID, D.REG_STATUS, D.REG_HP_CI, D.REG_NP_CI, D.REG_CQ_PI, D.REG_ECC_CORR,
             D.REG_ECC_UNCORR, D.REG_ECC_FIRST, D.REG_INTERNAL_ERR, D.REG_WDOG_EXP]


class RegisterAccess(TopTest):
    """Every access is compared with the model's register file: reset values,
    byte strobes, read-only and reserved bits, unmapped and unaligned
    addresses, ring sizes and indices out of range, and ring registers
    written while the ring runs."""

    max_cycles = 40_000

    async def scenario(self):
        fw, env = self.fw, self.env
        rng = env.rng
        error_regs.install(fw)

        async def compare(address):
            value = await fw.read_reg(address)
            expected, _ = fw.model.apb_read(address)
            if value != expected:
                writes = [f"{data:#010x} strobes {strobes:#x}" for _, kind, where, data, strobes, _
                          in fw.apb.history if kind == "write" and where == address]
                raise AssertionError(f"register {address:#05x} reads {value:#010x}, expected "
                                     f"{expected:#010x}; writes so far: {writes[-3:]}")

        for address in MAPPED:
            await compare(address)
        for address in (0x018, 0x034, 0x05C, 0x07C, 0x0B8, 0x100, 0xFFC):
            await compare(address)
        for address in (0x001, 0x002, 0x023, 0x06E):
            await compare(address)
            await fw.write_reg(address, 0xFFFFFFFF)

        # strobes, each byte lane alone and none
        for address in WRITABLE:
            for strobes in (0x0, 0x1, 0x2, 0x4, 0x8, 0xF, rng.randrange(16)):
                await fw.write_reg(address, rng.getrandbits(32), strb=strobes)
                await compare(address)
        for address in READ_ONLY:
            await fw.write_reg(address, 0xFFFFFFFF)
            await compare(address)

        # SCL_EN never holds two zeros
        for value, strobes in ((0x0, 0x1), (0x2, 0x1), (0x0, 0xE), (0xFFFF_FFFC, 0xF),
                               (0x2, 0xF), (0x1, 0x0), (0x3, 0x1)):
            await fw.write_reg(D.REG_SCL_EN, value, strb=strobes)
            await compare(D.REG_SCL_EN)

        # ring sizes and indices
        for size in (0, 1, 2, 1024, 1025, 0x7FF, 16):
            for base in (D.REG_HP_SIZE, D.REG_NP_SIZE, D.REG_CQ_SIZE):
                await fw.write_reg(base, size)
                await compare(base)
        for address in (D.REG_HP_PI, D.REG_NP_PI, D.REG_CQ_CI):
            for value in (16, 17, 15, 0):
                await fw.write_reg(address, value)
                await compare(address)

        # ring registers while the rings run, then after disabling
        await fw.write_ctrl((1 << D.CTRL_HP_EN_BIT) | (1 << D.CTRL_NP_EN_BIT))
        await compare(D.REG_CTRL)
        for address in (D.REG_HP_BASE_LO, D.REG_HP_SIZE, D.REG_NP_BASE_HI, D.REG_CQ_SIZE,
                        D.REG_CQ_BASE_LO):
            await fw.write_reg(address, 0x40)
            await compare(address)
        await fw.write_ctrl(1 << D.CTRL_NP_EN_BIT)
        await fw.write_reg(D.REG_HP_SIZE, 8)
        await compare(D.REG_HP_SIZE)
        await fw.write_reg(D.REG_CQ_SIZE, 8)
        await compare(D.REG_CQ_SIZE)
        await fw.write_ctrl(0)
        for address in MAPPED:
            await compare(address)
        if env.monitor.reads_outstanding or env.monitor.read_beats:
            raise AssertionError("the block read memory with empty rings")

        # a job still runs on rings set up after all of that
        await fw.setup(hp_size=4, np_size=4, cq_size=4)
        await fw.submit(RING_HP, [self.jobs.dci(64, 216)])
        await fw.submit(RING_NP, [self.jobs.pbch()])
        await env.finish()


@cocotb.test()
async def register_access(dut):
    await run(RegisterAccess)
