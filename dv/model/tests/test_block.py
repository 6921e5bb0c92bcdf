# ---------------------------------------------------------------------------
# test_block.py : transaction-level model scenarios
# ---------------------------------------------------------------------------
import numpy as np

from tmg_model import block, chains, channel, checks, construct, layout
from tmg_model.block import BlockModel
from tmg_model.layout import Descriptor, Record
from tmg_model.memory import RESP_DECERR, RESP_SLVERR, Memory

SEED = 4242
HP_BASE = 0x1_0000_0000
NP_BASE = 0x1_0000_4000
CQ_BASE = 0x1_0000_8000
LLR_BASE = 0x2_0000_0000


def setup(model, hp_size=64, np_size=8, cq_size=128):
    for base, reg in ((HP_BASE, 0x020), (NP_BASE, 0x040), (CQ_BASE, 0x060)):
        assert model.apb_write(reg, base & 0xFFFFFFFF) == 0
        assert model.apb_write(reg + 4, base >> 32) == 0
    assert model.apb_write(0x028, hp_size) == 0
    assert model.apb_write(0x048, np_size) == 0
    assert model.apb_write(0x068, cq_size) == 0


def put(model, ring, index, desc):
    base = HP_BASE if ring == layout.RING_HP else NP_BASE
    model.memory.write(base + 64 * index, desc.pack(), record=False)


def dci(E, K, address, rntis, log2n=None, **fields):
    return Descriptor(type=layout.TYPE_DCI, K=K, E=E,
                      log2n=log2n or construct.select_n(K, E, 9).bit_length() - 1,
                      in_addr=address, rnti_cnt=len(rntis), rntis=list(rntis) + [0] * (4 - len(rntis)),
                      **fields)


def test_registers():
    model = BlockModel()
    assert model.apb_read(0x000) == (0x544D4701, 0)
    assert model.apb_read(0x0FC) == (0, 1)
    assert model.apb_read(0x002) == (0, 1)
    assert model.apb_write(0x028, 1) == 1
    assert model.apb_write(0x028, 1025) == 1
    assert model.apb_write(0x028, 16) == 0
    assert model.apb_write(0x02C, 16) == 1
    assert model.apb_write(0x02C, 15) == 0
    assert model.apb_write(0x030, 3) == 0 and model.apb_read(0x030) == (0, 0)
    assert model.apb_write(0x020, 0xFFFFFFFF) == 0
    assert model.apb_read(0x020) == (0xFFFFFFC0, 0)
    assert model.apb_read(0x02C) == (0, 0)
    model.apb_write(0x004, 1)
    assert model.apb_write(0x028, 8) == 1
    assert model.apb_write(0x02C, 3) == 0
    assert model.apb_write(0x068, 8) == 1
    model.apb_write(0x004, 0)
    assert model.apb_write(0x068, 8) == 0
    assert model.apb_read(0x080) == (0, 0)
    model.apb_write(0x080, 2)
    assert model.apb_read(0x080) == (2, 0)
    model.apb_write(0x094, 0xFFFFFFFF, strb=0x1)
    assert model.apb_read(0x094) == (0x020FF, 0)
    model.apb_write(0x010, 0xFFF)
    assert model.apb_read(0x010) == (0xFF, 0)
    model.apb_write(0x004, 1 << 8)
    assert model.apb_read(0x008)[0] & block.STAT_HP_DRAINED
    assert model.irq == 1
    model.apb_write(0x00C, 0x2)
    assert model.irq == 0


def test_field_check_order():
    base = dci(216, 64, 0, [1])
    assert checks.field_check(base, layout.RING_HP) == layout.ST_OK
    assert checks.field_check(base, layout.RING_NP) == layout.ST_ERR_TYPE
    wrong = Descriptor(**{**base.__dict__, "K": 300, "E": 0})
    assert checks.field_check(wrong, layout.RING_HP) == layout.ST_ERR_K
    wrong = Descriptor(**{**base.__dict__, "E": 60})
    assert checks.field_check(wrong, layout.RING_HP) == layout.ST_ERR_K_E
    wrong = Descriptor(**{**base.__dict__, "log2n": 5})
    assert checks.field_check(wrong, layout.RING_HP) == layout.ST_ERR_K_N
    wrong = Descriptor(**{**base.__dict__, "rnti_cnt": 0, "term": 3})
    assert checks.field_check(wrong, layout.RING_HP) == layout.ST_ERR_RNTI
    wrong = Descriptor(**{**base.__dict__, "occ_start": 1, "occ_cnt": 5})
    assert checks.field_check(wrong, layout.RING_HP, visible=4) == layout.ST_ERR_OCC_VISIBLE
    assert checks.field_check(wrong, layout.RING_HP, visible=5) == layout.ST_OK
    uci = Descriptor(type=layout.TYPE_UCI, K=19, E=20, log2n=5, out_addr=0x100)
    assert checks.field_check(uci, layout.RING_NP) == layout.ST_ERR_UCI_CB
    uci.E = 28
    assert checks.field_check(uci, layout.RING_NP) == layout.ST_OK
    uci.out_addr = 0x108
    assert checks.field_check(uci, layout.RING_NP) == layout.ST_ERR_ALIGN
    pbch = Descriptor(type=layout.TYPE_PBCH, K=56, E=864, log2n=9, link=1)
    assert checks.field_check(pbch, layout.RING_NP) == layout.ST_ERR_LINK


def test_record_layout_roundtrip():
    record = Record(ring=1, seq=0xBEEF, status=0x01, tag=0x1234, found=1, follower=1,
                    rnti=0xC0DE, rnti_idx=3, engine=2, bp_iters=63, bp_class=5, retried=1,
                    metric=1023, leader=1023, payload=tuple([1, 0, 1] * 48))
    again = Record.unpack(record.pack(phase=1))
    assert again.phase == 1 and not record.same_fields(again)
    desc = dci(216, 64, 0x12_3456_789A, [1, 2, 3], tag=7, cce=200, agg=16, occ_start=1,
               occ_cnt=48, link=1, link_addr=0xFF_0000_0010, bp_en=1, bp_iter=30, bp_scale=12)
    assert Descriptor.unpack(desc.pack()) == desc


def test_occasion_and_normal_ring():
    rng = np.random.default_rng(SEED)
    memory = Memory()
    model = BlockModel(memory)
    setup(model)

    payload_a = rng.integers(0, 2, 40).astype(np.uint8)
    payload_b = rng.integers(0, 2, 100).astype(np.uint8)
    memory.write(LLR_BASE, channel.llr_bytes(chains.dci_encode(payload_a, 0x1111, 216), 3.0, rng).tobytes())
    memory.write(LLR_BASE + 0x1000, channel.llr_bytes(chains.dci_encode(payload_b, 0x3333, 432), 6.0, rng).tobytes())

    descs = [
        dci(216, 64, LLR_BASE, [0x2222], tag=1, occ_start=1, occ_cnt=6),
        dci(216, 64, LLR_BASE, [0x1111, 0x4444], tag=2),
        dci(216, 64, LLR_BASE, [0x5555, 0x6666], tag=3),
        dci(432, 124, LLR_BASE + 0x1000, [0x3333], tag=4),
        dci(432, 124, LLR_BASE + 0x1000, [0x3333], tag=5, link=1, link_addr=LLR_BASE + 0x1000),
        dci(432, 124, LLR_BASE + 0x1000, [0x3333], tag=6, log2n=6),
        dci(216, 64, LLR_BASE, [0x1111], tag=7),
    ]
    for index, desc in enumerate(descs):
        put(model, layout.RING_HP, index, desc)
    pbch_payload = rng.integers(0, 2, 32).astype(np.uint8)
    memory.write(LLR_BASE + 0x2000, channel.llr_bytes(chains.pbch_encode(pbch_payload), 0.0, rng).tobytes())
    put(model, layout.RING_NP, 0, Descriptor(type=layout.TYPE_PBCH, K=56, E=864, log2n=9,
                                             in_addr=LLR_BASE + 0x2000, tag=9))
    put(model, layout.RING_NP, 1, Descriptor(type=layout.TYPE_PBCH, K=56, E=864, log2n=9,
                                             in_addr=LLR_BASE + 0x3000, tag=10))
    put(model, layout.RING_NP, 2, Descriptor(type=layout.TYPE_UCI, K=20, E=100, log2n=6,
                                             out_addr=LLR_BASE + 0x4000, tag=11))
    memory.add_error(LLR_BASE + 0x3000, 16, RESP_SLVERR)

    model.apb_write(0x02C, len(descs))
    model.apb_write(0x04C, 3)
    model.apb_write(0x004, 3)
    result = model.run()
    hp = result.records[layout.RING_HP]
    normal = result.records[layout.RING_NP]

    assert [r.seq for r in hp] == list(range(7)) and [r.tag for r in hp] == list(range(1, 8))
    assert hp[0].status == layout.ST_NOT_FOUND and not hp[0].follower
    assert hp[1].status == layout.ST_OK and hp[1].follower and hp[1].leader == 0
    assert hp[1].rnti == 0x1111 and hp[1].rnti_idx == 0
    assert tuple(hp[1].payload) == tuple(payload_a)
    assert hp[2].follower == 0 and hp[2].status == layout.ST_NOT_FOUND
    assert hp[3].status == layout.ST_OK and hp[3].engine == layout.ENGINE_SCL
    assert hp[4].follower == 0 and hp[4].status == layout.ST_OK
    assert hp[5].status == layout.ST_ERR_K_N
    assert hp[6].follower == 0 and hp[6].found == 1
    assert [r.status for r in normal] == [layout.ST_OK, layout.ST_ERR_RD_SLVERR, layout.ST_UNSUPPORTED]
    assert tuple(normal[0].payload) == tuple(pbch_payload) and normal[0].rnti == 0

    # records in the completion ring with phase 1, HP first
    for slot, record in enumerate(hp + normal):
        image = memory.read(CQ_BASE + 32 * slot, 32)
        assert Record.unpack(image).phase == 1
        assert not record.same_fields(Record.unpack(image))
    assert model.apb_read(0x06C) == (10, 0)
    assert model.apb_read(0x030) == (7, 0)


def test_group_limits_and_uci():
    rng = np.random.default_rng(SEED + 1)
    memory = Memory()
    model = BlockModel(memory, units=("watchdog", "uci"))
    setup(model, cq_size=4)
    payload = rng.integers(0, 2, 40).astype(np.uint8)
    memory.write(LLR_BASE, channel.llr_bytes(chains.dci_encode(payload, 9, 216), 4.0, rng).tobytes())
    descs = [dci(216, 64, LLR_BASE, [1, 2, 3], occ_start=1, occ_cnt=3),
             dci(216, 64, LLR_BASE, [4, 5], tag=1),
             dci(216, 64, LLR_BASE, [5, 9], tag=2)]
    for index, desc in enumerate(descs):
        put(model, layout.RING_HP, index, desc)
    uci_payload = rng.integers(0, 2, 30).astype(np.uint8)
    packed = np.packbits(uci_payload, bitorder="little").tobytes()
    memory.write(LLR_BASE + 0x8000, packed)
    put(model, layout.RING_NP, 0, Descriptor(type=layout.TYPE_UCI, K=30, E=77, log2n=7,
                                             in_addr=LLR_BASE + 0x8000, out_addr=LLR_BASE + 0x9000))
    model.apb_write(0x02C, 3)
    model.apb_write(0x04C, 1)
    model.apb_write(0x004, 3)
    result = model.run()
    hp = result.records[layout.RING_HP]
    assert [r.follower for r in hp] == [0, 0, 1]
    assert hp[2].leader == 1 and hp[2].found and hp[2].rnti_idx == 1
    assert not hp[1].found

    # three records fit a ring of four; the fourth waits for CQ_CI
    assert model.apb_read(0x06C) == (3, 0)
    assert model.apb_read(0x008)[0] & block.STAT_CQ_FULL
    model.apb_write(0x070, 2)
    assert model.apb_read(0x06C) == (0, 0)
    assert Record.unpack(memory.read(CQ_BASE + 96, 32)).phase == 1

    coded = chains.uci_encode(uci_payload, 77)
    written = np.unpackbits(np.frombuffer(memory.read(LLR_BASE + 0x9000, 10), dtype=np.uint8),
                            bitorder="little")
    assert np.array_equal(written[:77], coded) and not written[77:].any()
    assert result.records[layout.RING_NP][0].status == layout.ST_OK


def test_descriptor_read_error_and_all_zero():
    memory = Memory()
    model = BlockModel(memory)
    setup(model)
    put(model, layout.RING_HP, 0, dci(216, 64, LLR_BASE, [1], tag=5))
    put(model, layout.RING_HP, 1, dci(216, 64, LLR_BASE + 0x1000, [1], tag=6))
    memory.add_error(HP_BASE + 64, 64, RESP_DECERR)
    model.apb_write(0x02C, 2)
    model.apb_write(0x004, 1)
    hp = model.run().records[layout.RING_HP]
    assert hp[0].status == layout.ST_NOT_FOUND and hp[0].engine == layout.ENGINE_NONE
    assert hp[1].status == layout.ST_ERR_DESC_DECERR and hp[1].tag == 0 and hp[1].seq == 1


def test_completion_write_error_halts():
    memory = Memory()
    model = BlockModel(memory)
    setup(model)
    put(model, layout.RING_HP, 0, dci(216, 64, LLR_BASE, [1]))
    memory.add_error(CQ_BASE, 32, RESP_SLVERR)
    model.apb_write(0x02C, 1)
    model.apb_write(0x004, 1)
    model.run()
    status = model.apb_read(0x008)[0]
    assert status & block.STAT_FATAL and status & block.STAT_HALTED
    assert model.irq_status & block.IRQ_FATAL


def test_empty_slot_completes_without_a_decode():
    # A PBCH slot with K - 1 positive LLRs and zeros elsewhere decodes to the
    # all-zero codeword, whose CRC passes; the rule completes it as not found.
    memory = Memory()
    model = BlockModel(memory)
    setup(model)
    positions = np.unique(np.arange(864) % 512, return_index=True)[1]
    llr = np.zeros(864, dtype=np.int8)
    for index, (address, count) in enumerate(((LLR_BASE, 55), (LLR_BASE + 0x1000, 56))):
        data = llr.copy()
        data[positions[:count]] = 20
        memory.write(address, data.tobytes(), record=False)
        desc = Descriptor(type=layout.TYPE_PBCH, K=56, E=864, log2n=9, in_addr=address, tag=index)
        put(model, layout.RING_NP, index, desc)
    model.apb_write(0x04C, 2)
    model.apb_write(0x004, 2)
    records = model.run().records[layout.RING_NP]
    assert records[0].status == layout.ST_NOT_FOUND and records[0].engine == layout.ENGINE_NONE
    assert records[0].bp_class == 0 and records[0].bp_iters == 0 and not records[0].found
    assert records[1].status == layout.ST_OK and records[1].found
    assert records[1].engine != layout.ENGINE_NONE and not any(records[1].payload)
