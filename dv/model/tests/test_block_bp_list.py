# ---------------------------------------------------------------------------
# test_block_bp_list.py : BP list mode in the block model
# ---------------------------------------------------------------------------
from dataclasses import replace

import numpy as np
import pytest

from test_block import LLR_BASE, dci, put, setup
from tmg_model import block, bp, chains, channel, checks, codecon, layout, ratercv
from tmg_model.block import BlockModel
from tmg_model.layout import Descriptor, Record
from tmg_model.memory import Memory

SEED = 5150
RNTIS = [0x4601, 0x1C2B]
E = 216
K = 64


def list_dci(address=LLR_BASE, **fields):
    values = dict(bp_en=1, bp_iter=20, bp_scale=14, term=layout.TERM_CRC, bp_list=3,
                  list_log2=3)
    values.update(fields)
    return dci(E, K, address, RNTIS, **values)


def model_settings(model, desc):
    return model.bp_settings(desc)


def find_llr(want, settings, limit=400):
    """LLR bytes of a DCI sent with RNTIS[1] whose BP pass satisfies want(result)."""
    rng = np.random.default_rng(SEED)
    tables = codecon.build_tables(codecon.JOB_DCI, 8, K, E)
    for _ in range(limit):
        payload = rng.integers(0, 2, 40).astype(np.uint8)
        llr = channel.llr_bytes(chains.dci_encode(payload, RNTIS[1], E), -1.0, rng)
        slot, empty = ratercv.recover(llr.astype(np.int64), K, 256)
        if empty:
            continue
        result = bp.bp_decode(slot, tables, RNTIS, settings=settings)
        if want(result):
            return llr, payload, result
    raise AssertionError("no candidate of the wanted kind in the search")


def run_ring(model, descs):
    setup(model)
    for index, desc in enumerate(descs):
        put(model, layout.RING_HP, index, desc)
    model.apb_write(0x02C, len(descs))
    model.apb_write(0x004, 1)
    return model.run().records[layout.RING_HP]


# ---------------------------------------------------------------------------
# Fields and registers
# ---------------------------------------------------------------------------
def test_descriptor_and_record_fields():
    desc = list_dci(bp_list=2)
    word2 = int.from_bytes(desc.pack()[8:12], "little")
    assert (word2 >> 6) & 3 == 2
    assert Descriptor.unpack(desc.pack()) == desc
    record = Record(bp_extra=3, bp_class=layout.BP_RESOLVED, bp_iters=9, metric=0x3FF)
    word2 = int.from_bytes(record.pack()[8:12], "little")
    assert (word2 >> 24) & 3 == 3
    assert Record.unpack(record.pack()).bp_extra == 3


@pytest.mark.parametrize("list_log2", [0, 1, 2, 3])
@pytest.mark.parametrize("bp_list", [0, 1, 3])
def test_field_check_needs_list_of_four(list_log2, bp_list):
    desc = list_dci(bp_list=bp_list, list_log2=list_log2)
    expected = layout.ST_ERR_BP if bp_list and list_log2 < 2 else layout.ST_OK
    assert checks.field_check(desc, layout.RING_HP) == expected
    pbch = Descriptor(type=layout.TYPE_PBCH, K=56, E=864, log2n=9, bp_en=1, bp_iter=20,
                      bp_scale=14, bp_list=bp_list, list_log2=list_log2)
    assert checks.field_check(pbch, layout.RING_NP) == expected
    # BP off: the field is ignored
    assert checks.field_check(replace(desc, bp_en=0), layout.RING_HP) == layout.ST_OK


def test_field_check_order_around_the_list_rule():
    desc = list_dci(bp_list=1, list_log2=0, term=layout.TERM_RESERVED)
    assert checks.field_check(desc, layout.RING_HP) == layout.ST_ERR_TERM
    desc = list_dci(bp_list=1, list_log2=0, link=1, link_addr=LLR_BASE)
    assert checks.field_check(desc, layout.RING_HP) == layout.ST_ERR_BP


def test_list_registers_reset_and_masks():
    model = BlockModel()
    gate_reset = (bp.RESET_GATE_FLIPS | bp.RESET_GATE_CONV << 16 | bp.RESET_GATE_OSC << 17)
    assert model.apb_read(block.REG_BP_AMP) == (bp.RESET_AMP, 0)
    assert model.apb_read(block.REG_BP_SEED) == (bp.RESET_SEED, 0)
    assert model.apb_read(block.REG_BP_GATE) == (gate_reset, 0)
    for address, mask in ((block.REG_BP_AMP, 0x1F), (block.REG_BP_SEED, 0xFFFF),
                          (block.REG_BP_GATE, 0x303FF)):
        assert model.apb_write(address, 0xFFFF_FFFF) == 0
        assert model.apb_read(address) == (mask, 0)
        assert model.apb_write(address, 0, strb=0) == 0
        assert model.apb_read(address) == (mask, 0)
    model.apb_write(block.REG_BP_GATE, 0, strb=0x4)
    assert model.apb_read(block.REG_BP_GATE) == (0x3FF, 0)
    model.apb_write(block.REG_BP_GATE, 0, strb=0x2)
    assert model.apb_read(block.REG_BP_GATE) == (0x0FF, 0)
    model.reset()
    assert model.apb_read(block.REG_BP_GATE) == (gate_reset, 0)


def test_settings_follow_registers_and_descriptor():
    model = BlockModel(units=("bp", "watchdog"))
    model.apb_write(block.REG_BP_AMP, 5)
    model.apb_write(block.REG_BP_SEED, 0x1357)
    model.apb_write(block.REG_BP_GATE, 7 | 1 << 17)
    settings = model.bp_settings(list_dci(bp_list=2))
    assert (settings.bp_list, settings.amp, settings.seed) == (2, 5, 0x1357)
    assert (settings.gate_flips, settings.gate_conv, settings.gate_osc) == (7, 0, 1)


def test_group_key_holds_bp_list():
    assert block.group_key(list_dci(bp_list=1)) != block.group_key(list_dci(bp_list=2))
    assert block.group_key(list_dci()) == block.group_key(list_dci(tag=9))


# ---------------------------------------------------------------------------
# Records
# ---------------------------------------------------------------------------
def test_resolved_in_a_later_attempt():
    model = BlockModel(Memory(), units=("bp", "watchdog"))
    settings = model_settings(model, list_dci())
    llr, payload, expected = find_llr(lambda r: r.found and r.extra > 0, settings)
    model.memory.write(LLR_BASE, llr.tobytes())
    descs = [list_dci(tag=1, occ_start=1, occ_cnt=3),
             dci(E, K, LLR_BASE, [RNTIS[1]], tag=2, bp_en=1, bp_iter=20, bp_scale=14,
                 term=layout.TERM_CRC, bp_list=3, list_log2=3),
             list_dci(tag=3, bp_list=0)]
    records = run_ring(model, descs)

    leader, follower, single = records
    assert leader.status == layout.ST_OK and leader.engine == layout.ENGINE_BP
    assert tuple(leader.payload) == tuple(payload) and leader.rnti == RNTIS[1]
    assert (leader.bp_class, leader.bp_iters, leader.bp_extra) == \
        (layout.BP_RESOLVED, expected.iters, expected.extra)
    assert follower.follower == 1 and follower.leader == 0
    assert (follower.bp_class, follower.bp_iters, follower.bp_extra) == \
        (leader.bp_class, leader.bp_iters, leader.bp_extra)
    # BP_LIST 0 is another group, decoded by the single pass
    assert single.follower == 0 and single.bp_extra == 0
    assert single.bp_class == expected.attempts[0].cls
    assert single.bp_iters == expected.attempts[0].iters


def test_miss_reports_the_last_attempt():
    model = BlockModel(Memory(), units=("bp", "watchdog"))
    settings = model_settings(model, list_dci())
    llr, _, expected = find_llr(lambda r: not r.found and r.extra > 0, settings)
    model.memory.write(LLR_BASE, llr.tobytes())
    record, = run_ring(model, [list_dci()])
    assert record.engine in layout.SCL_ENGINES
    assert (record.bp_class, record.bp_iters, record.bp_extra) == \
        (expected.cls, expected.iters, expected.extra)


def test_registers_are_read_at_job_start():
    model = BlockModel(Memory(), units=("bp", "watchdog"))
    settings = model_settings(model, list_dci())
    llr, _, expected = find_llr(lambda r: r.found and r.extra > 0, settings)
    model.memory.write(LLR_BASE, llr.tobytes())
    model.apb_write(block.REG_BP_GATE, 0)
    closed = bp.bp_decode(ratercv.recover(llr.astype(np.int64), K, 256)[0],
                          codecon.build_tables(codecon.JOB_DCI, 8, K, E), RNTIS,
                          settings=replace(settings, gate_flips=0, gate_conv=0, gate_osc=0))
    record, = run_ring(model, [list_dci()])
    assert record.bp_extra == closed.extra
    assert (record.bp_class, record.bp_iters) == (closed.cls, closed.iters)
    assert closed.extra < expected.extra


def test_bp_off_ignores_bp_list():
    model = BlockModel(Memory(), units=("bp", "watchdog"))
    llr, _, _ = find_llr(lambda r: r.found and r.extra > 0,
                         model_settings(model, list_dci()))
    model.memory.write(LLR_BASE, llr.tobytes())
    record, = run_ring(model, [list_dci(bp_en=0, list_log2=0)])
    assert record.status in (layout.ST_OK, layout.ST_NOT_FOUND)
    assert (record.bp_class, record.bp_iters, record.bp_extra) == (layout.BP_NOT_RUN, 0, 0)


def test_watchdog_reports_no_extra_attempt():
    model = BlockModel(Memory(), units=("bp", "watchdog"))
    llr, _, _ = find_llr(lambda r: not r.found and r.extra > 0,
                         model_settings(model, list_dci()))
    model.memory.write(LLR_BASE, llr.tobytes())
    model.apb_write(block.REG_WDOG_BP, 1)
    record, = run_ring(model, [list_dci()])
    assert (record.bp_class, record.bp_iters, record.bp_extra) == (layout.BP_WATCHDOG, 0, 0)


def test_retry_resumes_with_the_same_outcome():
    model = BlockModel(Memory(), units=("bp", "watchdog"))
    desc = list_dci()
    llr, _, expected = find_llr(lambda r: r.extra >= 2, model_settings(model, desc))
    model.memory.write(LLR_BASE, llr.tobytes())
    first = model.decode(desc, RNTIS)
    for attempt in range(1, expected.extra + 1):
        again = model.decode(desc, RNTIS, bp_start_attempt=attempt)
        assert (again.status, again.found, again.bp_class, again.bp_iters, again.bp_extra,
                again.payload, again.engine) == \
            (first.status, first.found, first.bp_class, first.bp_iters, first.bp_extra,
             first.payload, first.engine)
        assert again.bp.trace[0].attempt == attempt
