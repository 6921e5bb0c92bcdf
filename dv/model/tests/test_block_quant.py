# ---------------------------------------------------------------------------
# test_block_quant.py : adaptive LLR quantization in the block model
# ---------------------------------------------------------------------------
from dataclasses import replace

import numpy as np
import pytest

from test_block import LLR_BASE, dci, setup
from tmg_model import block, chains, channel, layout, ratercv
from tmg_model.block import BlockModel
from tmg_model.construct import (PUNCTURING, REPETITION, SHORTENING, rate_matching_mode,
                                 subblock_indices)
from tmg_model.layout import Descriptor, Record
from tmg_model.memory import RESP_SLVERR, Memory

SEED = 7310
RNTIS = [0x4601, 0x2B2B]
SHIFTS = range(-2, 5)


# ===========================================================================
# Second reading of the rule, one position at a time
# ===========================================================================
def circular_position(j, K, E, N):
    mode = rate_matching_mode(K, E, N)
    if mode == REPETITION:
        return j % N
    if mode == PUNCTURING:
        return j + N - E
    return j


def reference(primary, K, N, linked=None, quant=1, target=8):
    """(slot, empty, shift) by the rule as written, with Python integers."""
    E = len(primary)
    byte_max, add_max = (127, 511) if quant else (31, 31)
    accumulator = [0] * N
    magnitudes = 0
    for source in [primary] + ([linked] if linked is not None else []):
        for j, byte in enumerate(source):
            value = max(-byte_max, min(byte_max, int(byte)))
            magnitudes += abs(value)
            k = circular_position(j, K, E, N)
            accumulator[k] = max(-add_max, min(add_max, accumulator[k] + value))

    shift = 0
    if quant:
        positions = min(E, N)
        shift = -2
        for j in SHIFTS:
            if 4 * magnitudes >= positions * target * 2 ** (j + 2):
                shift = j
    final = []
    for value in accumulator:
        magnitude = abs(value)
        if shift > 0:
            magnitude = (magnitude + (1 << (shift - 1))) >> shift
        elif shift < 0:
            magnitude = magnitude << -shift
        final.append((1 if value > 0 else -1) * min(magnitude, 31) if value else 0)

    mode = rate_matching_mode(K, E, N)
    received = [circular_position(j, K, E, N) for j in range(min(E, N))]
    if mode == SHORTENING:
        final[E:] = [31] * (N - E)
    slot = np.zeros(N, dtype=np.int64)
    slot[subblock_indices(N)] = final
    nonzero = sum(1 for k in set(received) if final[k] != 0)
    return slot, nonzero < K, shift


def check_recover(primary, K, N, linked=None, quant=1, target=8):
    slot, empty, shift = ratercv.recover(np.asarray(primary, dtype=np.int64), K, N,
                                         None if linked is None
                                         else np.asarray(linked, dtype=np.int64),
                                         quant=quant, target=target, with_shift=True)
    want_slot, want_empty, want_shift = reference(primary, K, N, linked, quant, target)
    assert shift == want_shift
    assert bool(empty) == want_empty
    assert np.array_equal(slot, want_slot)
    return slot, bool(empty), shift


# ===========================================================================
# Rate recovery
# ===========================================================================
@pytest.mark.parametrize("K, E, N", [(64, 216, 256), (40, 100, 256), (140, 288, 512),
                                     (64, 1728, 512), (56, 864, 512), (36, 1000, 64)])
def test_rule_against_second_reading(K, E, N):
    rng = np.random.default_rng(SEED + E)
    for target in (0, 1, 5, 8, 17, 31):
        for spread in (2, 20, 128):
            primary = rng.integers(-spread, spread, E)
            linked = rng.integers(-128, 128, E) if spread == 20 else None
            check_recover(primary, K, N, linked, target=target)
        check_recover(rng.integers(-128, 128, E), K, N, quant=0)


@pytest.mark.parametrize("K, E, N", [(64, 216, 256), (40, 100, 256), (64, 1728, 512)])
def test_every_shift_in_each_mode(K, E, N):
    """Bytes of one magnitude a, linked or not, step s through -2 to +4."""
    seen = set()
    for magnitude in range(0, 128):
        primary = np.full(E, magnitude)
        primary[1::3] *= -1
        _, _, shift = check_recover(primary, K, N, target=4)
        seen.add(shift)
    assert seen == set(SHIFTS)


@pytest.mark.parametrize("shift", SHIFTS)
def test_ties_of_the_comparison(shift):
    """4S = P M 2^(s+2) exactly picks s; one less picks s - 1."""
    K, E, N = 64, 216, 256
    target = 2
    total = E * target * 2 ** (shift + 2) // 4
    primary = np.zeros(E, dtype=np.int64)
    for j in range(E):
        primary[j] = min(127, total - int(primary.sum()))
    assert primary.sum() == total
    assert check_recover(primary, K, N, target=target)[2] == shift
    primary[np.nonzero(primary)[0][-1]] -= 1
    assert check_recover(primary, K, N, target=target)[2] == max(shift - 1, -2)


def test_accumulator_bound_in_arrival_order():
    """The linked pair of design review R35: 508, then 511, then 130."""
    K, E, N = 140, 1728, 512
    position = 7
    primary = np.zeros(E, dtype=np.int64)
    linked = np.zeros(E, dtype=np.int64)
    primary[position::N] = 127
    linked[position::N] = -127
    linked[position] = 127
    slot, _, shift = check_recover(primary, K, N, linked, target=0)
    assert shift == 4
    assert slot[subblock_indices(N)[position]] == (130 + 8) >> 4 == 8


def test_byte_of_minus_128():
    K, E, N = 64, 216, 256
    primary = np.full(E, -128)
    slot, _, shift = check_recover(primary, K, N, target=8)
    plain, _, _ = check_recover(np.full(E, -127), K, N, target=8)
    assert np.array_equal(slot, plain) and shift == 3


def test_gain_empties_a_slot():
    """K nonzero sums before the gain, fewer after it."""
    K, E, N = 64, 216, 256
    primary = np.zeros(E, dtype=np.int64)
    primary[:K] = 1
    primary[K:K + 20] = 127
    _, empty, shift = check_recover(primary, K, N, target=2)
    assert shift >= 2 and empty
    assert not check_recover(primary, K, N, quant=0)[1]


@pytest.mark.parametrize("shift", SHIFTS)
def test_punctured_and_shortened_positions(shift):
    for K, E, N in ((40, 100, 256), (100, 200, 256)):
        target = 4
        magnitude = min(127, target * 2 ** shift)
        slot, _, chosen = check_recover(np.full(E, magnitude), K, N, target=target)
        codeword = subblock_indices(N)
        if rate_matching_mode(K, E, N) == PUNCTURING:
            assert np.all(slot[codeword[:N - E]] == 0)
        else:
            assert np.all(slot[codeword[E:]] == 31)
        assert chosen == shift or magnitude == 127


def test_mode_0_is_unchanged():
    rng = np.random.default_rng(SEED)
    for K, E, N in ((64, 216, 256), (56, 864, 512), (40, 100, 256)):
        primary = rng.integers(-128, 128, E)
        linked = rng.integers(-128, 128, E)
        old = ratercv.recover(primary, K, N, linked)
        new = ratercv.recover(primary, K, N, linked, quant=0, target=0, with_shift=True)
        assert np.array_equal(old[0], new[0]) and old[1] == new[1] and new[2] == 0


# ===========================================================================
# Descriptor, record and register
# ===========================================================================
def test_descriptor_bit_and_record_field():
    desc = dci(216, 64, LLR_BASE, RNTIS, quant=1)
    assert int.from_bytes(desc.pack()[0:4], "little") >> 7 & 1 == 1
    assert Descriptor.unpack(desc.pack()) == desc
    assert Descriptor.unpack(replace(desc, quant=0).pack()).quant == 0
    for shift in SHIFTS:
        record = Record(q_shift=shift, bp_extra=3, metric=0x3FF)
        word2 = int.from_bytes(record.pack()[8:12], "little")
        assert word2 >> 26 & 0xF == shift & 0xF and word2 >> 30 == 0
        assert Record.unpack(record.pack()).q_shift == shift


def test_register():
    model = BlockModel()
    assert block.QUANT_M_RESET == ratercv.TARGET_RESET
    assert model.apb_read(block.REG_QUANT_M) == (ratercv.TARGET_RESET, 0)
    assert model.apb_write(block.REG_QUANT_M, 0xFFFF_FFFF) == 0
    assert model.apb_read(block.REG_QUANT_M) == (0x1F, 0)
    model.apb_write(block.REG_QUANT_M, 0, strb=0x2)
    assert model.apb_read(block.REG_QUANT_M) == (0x1F, 0)
    model.apb_write(block.REG_QUANT_M, 0x100, strb=0x1)
    assert model.apb_read(block.REG_QUANT_M) == (0, 0)
    model.reset()
    assert model.quant_target() == ratercv.TARGET_RESET


def test_group_key_holds_quant():
    desc = dci(216, 64, LLR_BASE, RNTIS)
    assert block.group_key(desc) != block.group_key(replace(desc, quant=1))


# ===========================================================================
# Jobs
# ===========================================================================
def run_jobs(model, descs, ring=layout.RING_HP):
    base = 0x1_0000_0000 if ring == layout.RING_HP else 0x1_0000_4000
    for index, desc in enumerate(descs):
        model.memory.write(base + 64 * index, desc.pack(), record=False)
    model.apb_write(0x02C if ring == layout.RING_HP else 0x04C, len(descs))
    model.apb_write(0x004, 3)
    result = model.run()
    return result.records[ring], result.leaders[ring]


def dci_bytes(rng, rnti, E, es_n0_db, scale):
    payload = rng.integers(0, 2, 40).astype(np.uint8)
    bits = chains.dci_encode(payload, rnti, E)
    return channel.llr_bytes(bits, es_n0_db, rng, scale).astype(np.int64), payload


def test_record_carries_the_shift():
    rng = np.random.default_rng(SEED)
    model = BlockModel(Memory())
    setup(model)
    llr, payload = dci_bytes(rng, RNTIS[0], 216, 2.0, 16.0)
    model.memory.write(LLR_BASE, llr.astype(np.int8).tobytes(), record=False)
    descs = [dci(216, 64, LLR_BASE, RNTIS, quant=1, list_log2=3),
             dci(216, 64, LLR_BASE, RNTIS, quant=0, list_log2=3)]
    records, _ = run_jobs(model, descs)
    shift = reference(llr, 64, 256, target=ratercv.TARGET_RESET)[2]
    assert shift > 0
    assert records[0].status == layout.ST_OK and records[0].q_shift == shift
    assert records[0].payload == tuple(int(b) for b in payload)
    assert records[1].q_shift == 0


def test_empty_slot_and_read_error():
    model = BlockModel(Memory())
    setup(model)
    model.memory.write(LLR_BASE, bytes(216), record=False)
    model.apb_write(block.REG_QUANT_M, 5)
    descs = [dci(216, 64, LLR_BASE, RNTIS, quant=1), dci(216, 64, LLR_BASE + 0x1000, RNTIS,
                                                          quant=1)]
    model.memory.write(LLR_BASE + 0x1000, bytes(216), record=False)
    model.add_read_fault(LLR_BASE + 0x1000, 216, RESP_SLVERR)
    records, _ = run_jobs(model, descs)
    assert records[0].status == layout.ST_NOT_FOUND and records[0].engine == 0
    assert records[0].q_shift == -2
    assert records[1].status == layout.ST_ERR_RD_SLVERR and records[1].q_shift == 0
    model.apb_write(block.REG_QUANT_M, 0)
    model.memory.write(0x1_0000_0000 + 64 * 2, descs[0].pack(), record=False)
    model.apb_write(0x02C, 3)
    records = model.run().records[layout.RING_HP]
    assert records[0].status == layout.ST_NOT_FOUND and records[0].q_shift == 4


def test_group_members_and_quant_split():
    """Followers copy Q_SHIFT, a filtered member keeps it, and QUANT splits groups."""
    rng = np.random.default_rng(SEED + 1)
    model = BlockModel(Memory())
    setup(model)
    llr, _ = dci_bytes(rng, RNTIS[0], 216, 1.0, 16.0)
    model.memory.write(LLR_BASE, llr.astype(np.int8).tobytes(), record=False)
    head = dci(216, 64, LLR_BASE, RNTIS[:1], quant=1, list_log2=3, cce=4, agg=2, occ_start=1,
               occ_cnt=4)
    follower = replace(head, occ_start=0, occ_cnt=0, rntis=[RNTIS[1], 0, 0, 0])
    plain = replace(follower, quant=0)
    plain_follower = replace(plain, rntis=[RNTIS[0], 0, 0, 0])
    records, leaders = run_jobs(model, [head, follower, plain, plain_follower])
    shift = reference(llr, 64, 256, target=ratercv.TARGET_RESET)[2]
    assert leaders == [None, 0, None, 2]
    assert records[0].found and records[0].q_shift == shift
    assert records[1].follower and records[1].status == layout.ST_NOT_FOUND
    assert records[1].q_shift == shift and records[1].metric == records[0].metric
    assert not records[2].follower and records[2].q_shift == 0
    assert records[3].follower and records[3].q_shift == 0


def test_pbch_and_uci_with_quant():
    rng = np.random.default_rng(SEED + 2)
    model = BlockModel(Memory(), units=("watchdog", "uci"))
    setup(model)
    payload = rng.integers(0, 2, 32).astype(np.uint8)
    llr = channel.llr_bytes(chains.pbch_encode(payload), 4.0, rng, 2.0).astype(np.int64)
    model.memory.write(LLR_BASE, llr.astype(np.int8).tobytes(), record=False)
    model.apb_write(block.REG_QUANT_M, 12)
    pbch = Descriptor(type=layout.TYPE_PBCH, K=56, E=864, log2n=9, in_addr=LLR_BASE, quant=1,
                      list_log2=2)
    uci_payload = bytes(rng.integers(0, 256, 3).astype(np.uint8))
    model.memory.write(LLR_BASE + 0x2000, uci_payload, record=False)
    uci = Descriptor(type=layout.TYPE_UCI, K=20, E=100, log2n=7, in_addr=LLR_BASE + 0x2000,
                     out_addr=LLR_BASE + 0x3000, quant=1)
    records, _ = run_jobs(model, [pbch, uci], ring=layout.RING_NP)
    assert records[0].found and records[0].q_shift == reference(llr, 56, 512, target=12)[2]
    assert records[0].payload == tuple(int(b) for b in payload)
    assert records[1].status == layout.ST_OK and records[1].q_shift == 0
    image = model.memory.read(LLR_BASE + 0x3000, 13)
    again = BlockModel(Memory(), units=("watchdog", "uci"))
    setup(again)
    again.memory.write(LLR_BASE + 0x2000, uci_payload, record=False)
    run_jobs(again, [replace(uci, quant=0)], ring=layout.RING_NP)
    assert again.memory.read(LLR_BASE + 0x3000, 13) == image
