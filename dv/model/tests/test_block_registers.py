# ---------------------------------------------------------------------------
# test_block_registers.py : model register file against the strobe rules
# ---------------------------------------------------------------------------
import numpy as np
import pytest
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrPolarEncode import nrPolarEncode
from py3gpp.nrRateMatchPolar import nrRateMatchPolar

from tmg_model import bp, block, chains, codecon, ratercv
from tmg_model.block import BlockModel
from tmg_model.layout import (ENGINE_SCL, ENGINE_SCL1, RING_HP, RING_NP, TYPE_PBCH,
                              Descriptor)

SEED = 5150
HP = block.RING_REGS[RING_HP]
NP = block.RING_REGS[RING_NP]
CQ = block.REG_CQ
SETUP_OFFSETS = (block.OFF_BASE_LO, block.OFF_BASE_HI, block.OFF_SIZE)


def ready_model():
    """Rings of 16 entries, disabled, with every index away from 0."""
    model = BlockModel()
    for base in (HP, NP, CQ):
        assert model.apb_write(base + block.OFF_BASE_LO, 0x0001_0000) == 0
        assert model.apb_write(base + block.OFF_BASE_HI, 0x12) == 0
        assert model.apb_write(base + block.OFF_SIZE, 16) == 0
    for ring in (RING_HP, RING_NP):
        model.rings[ring].pi = 5
        model.rings[ring].ci = 3
    model.cq.pi = 7
    model.cq.ci = 6
    model.phase = 0
    return model


def ring_state(model):
    return ([(ring.base, ring.size, ring.pi, ring.ci) for ring in model.rings.values()],
            (model.cq.base, model.cq.size, model.cq.pi, model.cq.ci, model.phase))


# ---------------------------------------------------------------------------
# INTERNAL_ERR
# ---------------------------------------------------------------------------
def test_internal_err_is_cleared_by_any_strobe():
    model = BlockModel()
    for strobes in (0x1, 0x2, 0x4, 0x8, 0xF):
        model.internal_errors = 9
        assert model.apb_write(block.REG_INTERNAL_ERR, 0, strb=strobes) == 0
        assert model.apb_read(block.REG_INTERNAL_ERR) == (0, 0)


def test_internal_err_keeps_its_count_without_strobes():
    model = BlockModel()
    model.internal_errors = 9
    assert model.apb_write(block.REG_INTERNAL_ERR, 0xFFFFFFFF, strb=0) == 0
    assert model.apb_read(block.REG_INTERNAL_ERR) == (9, 0)


def test_internal_err_counts_again_after_a_clear():
    model = BlockModel()
    model._count_internal()
    model._count_internal()
    assert model.apb_read(block.REG_INTERNAL_ERR) == (2, 0)
    model.apb_write(block.REG_INTERNAL_ERR, 0, strb=0x8)
    model._count_internal()
    assert model.apb_read(block.REG_INTERNAL_ERR) == (1, 0)


# ---------------------------------------------------------------------------
# SCL_EN
# ---------------------------------------------------------------------------
def test_scl_en_resets_to_both_engines():
    model = BlockModel()
    model.apb_write(block.REG_SCL_EN, 0x1)
    model.reset()
    assert model.apb_read(block.REG_SCL_EN) == (0x3, 0)
    assert block.scl_engines(model.scl_enable) == (ENGINE_SCL, ENGINE_SCL1)


@pytest.mark.parametrize("value", [0x1, 0x2, 0x3])
def test_scl_en_takes_each_nonzero_value(value):
    model = BlockModel()
    assert model.apb_write(block.REG_SCL_EN, value, strb=0x1) == 0
    assert model.apb_read(block.REG_SCL_EN) == (value, 0)


@pytest.mark.parametrize("before", [0x1, 0x2, 0x3])
def test_scl_en_write_of_zero_leaves_scl0(before):
    model = BlockModel()
    model.apb_write(block.REG_SCL_EN, before)
    assert model.apb_write(block.REG_SCL_EN, 0x0) == 0
    assert model.apb_read(block.REG_SCL_EN) == (0x1, 0)
    assert block.scl_engines(model.scl_enable) == (ENGINE_SCL,)


def test_scl_en_reserved_bits_read_zero():
    model = BlockModel()
    model.apb_write(block.REG_SCL_EN, 0xFFFF_FFFE)
    assert model.apb_read(block.REG_SCL_EN) == (0x2, 0)
    model.apb_write(block.REG_SCL_EN, 0xFFFF_FFFC)
    assert model.apb_read(block.REG_SCL_EN) == (0x1, 0)


@pytest.mark.parametrize("strobes", [0x0, 0x2, 0x4, 0x8, 0xE])
def test_scl_en_needs_strobe_0(strobes):
    model = BlockModel()
    model.apb_write(block.REG_SCL_EN, 0x2)
    for data in (0x0, 0x1, 0x3):
        assert model.apb_write(block.REG_SCL_EN, data, strb=strobes) == 0
        assert model.apb_read(block.REG_SCL_EN) == (0x2, 0)


def test_scl_en_never_reads_zero():
    model = BlockModel()
    rng = np.random.default_rng(SEED)
    for _ in range(200):
        model.apb_write(block.REG_SCL_EN, int(rng.integers(0, 1 << 32)),
                        strb=int(rng.integers(0, 16)))
        value, error = model.apb_read(block.REG_SCL_EN)
        assert error == 0 and value in (0x1, 0x2, 0x3)


def pbch_llr(payload):
    code_block = nrCRCEncode(payload.astype(int), "24C")[:, 0]
    bits = nrRateMatchPolar(nrPolarEncode(code_block, chains.PBCH_E, nmax=9, iil=True), 56,
                            chains.PBCH_E)
    return np.where(np.asarray(bits) == 0, 100, -100).astype(np.int8)


def test_scl_en_changes_no_record():
    """The engine choice is free, so the model's records do not follow SCL_EN."""
    results = []
    for value in (0x3, 0x1, 0x2):
        model = BlockModel()
        model.apb_write(block.REG_SCL_EN, value)
        for base, size in ((HP, 8), (NP, 8), (CQ, 8)):
            model.apb_write(base + block.OFF_BASE_LO, 0x0001_0000 * (1 + base // 0x20))
            model.apb_write(base + block.OFF_SIZE, size)
        payload = np.random.default_rng(SEED).integers(0, 2, 32).astype(np.uint8)
        llr = pbch_llr(payload)
        address = 0x0800_0000
        model.memory.write(address, llr.tobytes(), record=False)
        desc = Descriptor(type=TYPE_PBCH, K=56, E=864, log2n=9, list_log2=3, tag=7,
                          in_addr=address)
        model.memory.write(model.rings[RING_NP].base, desc.pack(), record=False)
        model.apb_write(block.REG_CTRL, 0x3)
        model.apb_write(NP + block.OFF_PI, 1)
        records = model.run().records[RING_NP]
        assert len(records) == 1 and records[0].found
        assert tuple(records[0].payload) == tuple(payload)
        assert records[0].engine == ENGINE_SCL
        results.append(records[0].pack())
    assert results[0] == results[1] == results[2]


# ---------------------------------------------------------------------------
# Writes without strobes
# ---------------------------------------------------------------------------
@pytest.mark.parametrize("base", [HP, NP, CQ])
@pytest.mark.parametrize("offset", SETUP_OFFSETS)
def test_setup_register_without_strobes_changes_nothing(base, offset):
    model = ready_model()
    before = ring_state(model)
    assert model.apb_write(base + offset, 0xFFFFFFFF, strb=0) == 0
    assert ring_state(model) == before


@pytest.mark.parametrize("address", [HP + block.OFF_PI, NP + block.OFF_PI,
                                     CQ + block.OFF_CI])
def test_index_without_strobes_changes_nothing(address):
    model = ready_model()
    before = ring_state(model)
    assert model.apb_write(address, 0xFFFFFFFF, strb=0) == 0
    assert ring_state(model) == before


@pytest.mark.parametrize("address", [HP + block.OFF_PI, NP + block.OFF_PI,
                                     CQ + block.OFF_CI])
def test_index_of_a_ring_of_size_zero(address):
    """No value is below a size of 0, so only a write without strobes passes."""
    model = BlockModel()
    assert model.apb_write(address, 0, strb=0) == 0
    assert model.apb_write(address, 0, strb=0x1) == 1
    assert model.apb_read(address) == (0, 0)


@pytest.mark.parametrize("address", [block.REG_CTRL, block.REG_IRQ_ENABLE,
                                     block.REG_BP_SHIFT, block.REG_WDOG_UCI,
                                     block.REG_ECC_INJECT])
def test_read_write_register_without_strobes_changes_nothing(address):
    model = BlockModel()
    model.apb_write(address, 0x0000_0001 if address == block.REG_CTRL else 0xFFFF_FFFF)
    before = model.apb_read(address)
    assert model.apb_write(address, 0, strb=0) == 0
    assert model.apb_read(address) == before


@pytest.mark.parametrize("strobes", [0x0, 0x2, 0xE])
def test_ctrl_enables_need_strobe_0(strobes):
    model = BlockModel()
    model.apb_write(block.REG_CTRL, block.CTRL_HP_EN | block.CTRL_NP_EN)
    assert model.apb_write(block.REG_CTRL, 0, strb=strobes) == 0
    assert model.apb_read(block.REG_CTRL) == (block.CTRL_HP_EN | block.CTRL_NP_EN, 0)
    assert model.apb_write(block.REG_CTRL, 0, strb=strobes | 0x1) == 0
    assert model.apb_read(block.REG_CTRL) == (0, 0)


def test_ctrl_abort_needs_strobe_1():
    model = BlockModel()
    model.apb_write(block.REG_CTRL, block.CTRL_HP_EN)
    model.apb_write(block.REG_CTRL, block.CTRL_HP_ABORT | block.CTRL_HP_EN, strb=0xD)
    assert model.apb_read(block.REG_STATUS)[0] & block.STAT_HP_DRAINED == 0
    assert model.apb_read(block.REG_CTRL) == (block.CTRL_HP_EN, 0)
    model.apb_write(block.REG_CTRL, block.CTRL_HP_ABORT | block.CTRL_HP_EN, strb=0x2)
    assert model.apb_read(block.REG_STATUS)[0] & block.STAT_HP_DRAINED
    assert model.apb_read(block.REG_CTRL) == (0, 0)


def test_wdog_exp_without_strobes_clears_nothing():
    model = BlockModel()
    model.wdog_expiries = 4
    assert model.apb_write(block.REG_WDOG_EXP, 0, strb=0) == 0
    assert model.apb_read(block.REG_WDOG_EXP) == (4, 0)


# ---------------------------------------------------------------------------
# PSLVERR rules
# ---------------------------------------------------------------------------
@pytest.mark.parametrize("offset", SETUP_OFFSETS)
def test_setup_of_an_active_ring_fails_whatever_the_strobes(offset):
    model = ready_model()
    model.apb_write(block.REG_CTRL, block.CTRL_HP_EN)
    before = ring_state(model)
    for strobes in (0x0, 0x1, 0xF):
        assert model.apb_write(HP + offset, 8, strb=strobes) == 1
        assert model.apb_write(CQ + offset, 8, strb=strobes) == 1
    assert ring_state(model) == before
    assert model.apb_write(NP + offset, 8 if offset == block.OFF_SIZE else 0) == 0


def test_setup_of_an_aborting_ring_fails():
    model = ready_model()
    model.rings[RING_NP].aborting = True
    assert model.apb_write(NP + block.OFF_SIZE, 8, strb=0) == 1
    assert model.apb_write(NP + block.OFF_SIZE, 8) == 1
    assert model.apb_write(CQ + block.OFF_SIZE, 8) == 1
    assert model.apb_write(HP + block.OFF_SIZE, 8) == 0


def test_size_is_checked_after_the_strobes():
    model = ready_model()
    size = HP + block.OFF_SIZE
    # 0x0410 after the strobes
    assert model.apb_write(size, 0x0000_0400, strb=0x2) == 1
    assert model.apb_read(size) == (16, 0)
    assert model.apb_read(HP + block.OFF_PI) == (5, 0)
    # 0x0310 after the strobes, although the whole word is out of range
    assert model.apb_write(size, 0xFFFF_0300, strb=0x2) == 0
    assert model.apb_read(size) == (0x310, 0)
    assert model.apb_read(HP + block.OFF_PI) == (0, 0)
    # 0 after the strobes
    assert model.apb_write(size, 0xFFFF_0000, strb=0x3) == 1
    assert model.apb_read(size) == (0x310, 0)


@pytest.mark.parametrize("address", [HP + block.OFF_PI, CQ + block.OFF_CI])
def test_index_is_checked_after_the_strobes(address):
    model = ready_model()
    # byte 0 is not written, so the index keeps its low byte
    assert model.apb_write(address, 0x0000_00FF, strb=0x2) == 0
    assert model.apb_write(address, 0x0000_0100, strb=0x2) == 1
    assert model.apb_write(address, 0xFFFF_FF0F, strb=0x1) == 0
    assert model.apb_read(address) == (15, 0)
    assert model.apb_write(address, 0x10, strb=0x1) == 1
    assert model.apb_read(address) == (15, 0)


def test_setup_with_one_strobe_clears_the_indices():
    model = ready_model()
    assert model.apb_write(CQ + block.OFF_BASE_HI, 0x34, strb=0x1) == 0
    assert model.cq.pi == 0 and model.cq.ci == 0 and model.phase == 1
    assert model.apb_write(HP + block.OFF_BASE_LO, 0, strb=0x8) == 0
    assert (model.rings[RING_HP].pi, model.rings[RING_HP].ci) == (0, 0)
    assert (model.rings[RING_NP].pi, model.rings[RING_NP].ci) == (5, 3)


# ---------------------------------------------------------------------------
# BP_SHIFT of 3
# ---------------------------------------------------------------------------
def test_shift_3_rounds_symmetrically():
    for value, expected in {1: 0, 3: 0, 4: 1, 11: 1, 12: 2, 20: 3, 31: 4}.items():
        assert bp.bp_shift([value], 3)[0] == expected
        assert bp.bp_shift([-value], 3)[0] == -expected
    assert bp.bp_shift([0], 3)[0] == 0


def test_shift_above_3_is_rejected():
    with pytest.raises(ValueError):
        bp.bp_shift([1], 4)


def test_clean_pbch_frame_with_shift_3():
    rng = np.random.default_rng(SEED)
    tables = codecon.build_tables(codecon.JOB_PBCH, 9, 56, chains.PBCH_E)
    payload = rng.integers(0, 2, 32).astype(np.uint8)
    code_block = nrCRCEncode(payload.astype(int), "24C")[:, 0]
    bits = nrRateMatchPolar(nrPolarEncode(code_block, chains.PBCH_E, nmax=9, iil=True), 56,
                            chains.PBCH_E)
    llr = np.where(np.asarray(bits) == 0, 100, -100)
    slot, _ = ratercv.recover(llr, tables.K, tables.N)
    result = bp.bp_decode(slot, tables, shift=3)
    assert result.found and np.array_equal(result.payload, payload)
    batch = bp.bp_decode_batch(slot[None, :], tables, shift=3)
    assert (batch.cls[0], batch.iters[0]) == (result.cls, result.iters)


def test_block_model_passes_shift_3_to_bp():
    """Every LLR within +/-3 rounds to 0 under a shift of 3 but not of 2, so
    the pass ends at once as not run only with the register at 3."""
    model = BlockModel(units=("watchdog", "bp"))
    assert model.apb_write(block.REG_BP_SHIFT, 0xFFFF_FFFF) == 0
    assert model.apb_read(block.REG_BP_SHIFT) == (3, 0)
    descriptor = Descriptor(type=TYPE_PBCH, K=56, E=chains.PBCH_E, log2n=9, bp_en=1,
                            bp_iter=20, bp_scale=14, term=bp.TERM_CRC)
    tables = codecon.build_tables(codecon.JOB_PBCH, 9, 56, chains.PBCH_E)
    slot = np.random.default_rng(SEED + 1).integers(-3, 4, tables.N)
    slot[0] = 3

    result = bp.bp_decode(slot, tables, settings=model.bp_settings(descriptor))
    assert result.cls == bp.CLASS_NOT_RUN and result.iters == 0

    model.apb_write(block.REG_BP_SHIFT, 2)
    result = bp.bp_decode(slot, tables, settings=model.bp_settings(descriptor))
    assert result.iters > 0
