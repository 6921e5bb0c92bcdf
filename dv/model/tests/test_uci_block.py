# ---------------------------------------------------------------------------
# test_uci_block.py : UCI jobs in the transaction-level model
# ---------------------------------------------------------------------------
import numpy as np

from tmg_model import chains, layout, uci
from tmg_model.block import BlockModel
from tmg_model.layout import Descriptor, Record
from tmg_model.memory import RESP_DECERR, RESP_SLVERR, Memory

SEED = 5150
NP_BASE = 0x1_0000_4000
CQ_BASE = 0x1_0000_8000
PAYLOAD_BASE = 0x3_0000_0000
OUT_BASE = 0x4_0000_0000


def setup(model, np_size=16, cq_size=32):
    for base, reg in ((NP_BASE, 0x040), (CQ_BASE, 0x060)):
        assert model.apb_write(reg, base & 0xFFFFFFFF) == 0
        assert model.apb_write(reg + 4, base >> 32) == 0
    assert model.apb_write(0x048, np_size) == 0
    assert model.apb_write(0x068, cq_size) == 0


def uci_desc(A, E, log2n, index, offset, tag):
    return Descriptor(type=layout.TYPE_UCI, K=A, E=E, log2n=log2n, tag=tag,
                      in_addr=PAYLOAD_BASE + 0x1000 * index + offset,
                      out_addr=OUT_BASE + 0x1000 * index)


def run_jobs(memory, model, descs, payloads):
    for index, (desc, payload) in enumerate(zip(descs, payloads)):
        memory.write(NP_BASE + 64 * index, desc.pack(), record=False)
        # garbage above bit A of the last payload byte must not matter
        data = bytearray(uci.payload_to_bytes(payload))
        if desc.K % 8:
            data[-1] |= 0xFF << (desc.K % 8) & 0xFF
        memory.write(desc.in_addr, bytes(data), record=False)
    model.apb_write(0x04C, len(descs))
    model.apb_write(0x004, 2)
    return model.run()


def test_uci_jobs_use_the_descriptor_n():
    rng = np.random.default_rng(SEED)
    memory = Memory()
    model = BlockModel(memory, units=("watchdog", "uci"))
    setup(model)
    cases = [(12, 44, 6), (19, 400, 10), (64, 120, 10), (1013, 3001, 10), (1706, 8192, 10),
             (30, 77, 7), (200, 250, 8)]
    descs, payloads = [], []
    for index, (A, E, log2n) in enumerate(cases):
        descs.append(uci_desc(A, E, log2n, index, index % 16, 0x100 + index))
        payloads.append(rng.integers(0, 2, A).astype(np.uint8))
    result = run_jobs(memory, model, descs, payloads)
    records = result.records[layout.RING_NP]
    assert [r.status for r in records] == [layout.ST_OK] * len(cases)
    for desc, payload, record in zip(descs, payloads, records):
        assert record.tag == desc.tag and record.engine == layout.ENGINE_NONE
        assert not record.found and not any(record.payload)
        expected = uci.encode(desc.K, desc.E, desc.log2n, payload).image
        assert memory.read(desc.out_addr, len(expected)) == expected
        assert (desc.out_addr, expected) in result.writes
    # the standard's own N agrees with the reference chain
    A, E = 30, 77
    written = memory.read(descs[5].out_addr, 10)
    bits = np.unpackbits(np.frombuffer(written, dtype=np.uint8), bitorder="little")[:E]
    assert np.array_equal(bits, chains.uci_encode(payloads[5], E))


def test_uci_read_and_write_errors():
    rng = np.random.default_rng(SEED + 1)
    memory = Memory()
    model = BlockModel(memory, units=("watchdog", "uci"))
    setup(model)
    descs = [uci_desc(100, 300, 9, 0, 3, 1), uci_desc(100, 300, 9, 1, 5, 2),
             uci_desc(500, 2000, 10, 2, 0, 3), uci_desc(500, 2000, 10, 3, 0, 4),
             uci_desc(20, 64, 6, 4, 7, 5)]
    memory.add_error(descs[0].in_addr + 4, 1, RESP_SLVERR)
    memory.add_error(descs[1].in_addr, 13, RESP_DECERR)
    memory.add_error(descs[2].out_addr + 200, 1, RESP_SLVERR)
    memory.add_error(descs[3].out_addr, 1, RESP_DECERR)
    payloads = [rng.integers(0, 2, d.K).astype(np.uint8) for d in descs]
    result = run_jobs(memory, model, descs, payloads)
    statuses = [r.status for r in result.records[layout.RING_NP]]
    assert statuses == [layout.ST_ERR_RD_SLVERR, layout.ST_ERR_RD_DECERR,
                        layout.ST_ERR_WR_SLVERR, layout.ST_ERR_WR_DECERR, layout.ST_OK]


def test_uci_unsupported_without_the_unit():
    memory = Memory()
    model = BlockModel(memory, units=("watchdog",))
    setup(model)
    result = run_jobs(memory, model, [uci_desc(40, 100, 7, 0, 0, 9)],
                      [np.zeros(40, dtype=np.uint8)])
    record = result.records[layout.RING_NP][0]
    assert record.status == layout.ST_UNSUPPORTED
    image = memory.read(CQ_BASE, 32)
    assert not record.same_fields(Record.unpack(image))
