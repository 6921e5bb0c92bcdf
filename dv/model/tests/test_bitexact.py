# ---------------------------------------------------------------------------
# test_bitexact.py : code tables, rate recovery and fixed-point SCL
# ---------------------------------------------------------------------------
from collections import Counter

import numpy as np
import pytest

from scl_scalar import ScalarScl
from tmg_model import chains, channel, codecon, construct, crc, ratematch, ratercv, scl_fixed

SEED = 9100


def dci_tables(A, E):
    N = construct.select_n(A + 24, E, 9)
    return codecon.build_tables(codecon.JOB_DCI, N.bit_length() - 1, A + 24, E)


def quantize(llr):
    return np.clip(np.round(llr), -128, 127).astype(np.int64)


# ---------------------------------------------------------------------------
# Code construction tables
# ---------------------------------------------------------------------------
@pytest.mark.parametrize("K", range(36, 165))
def test_parity_bits_follow_their_payload_bits(K):
    """Checking a parity bit at the end of its leaf equals checking at the bit."""
    A = K - 24
    pattern = construct.interleaver_pattern(K)
    columns = codecon.crc_columns(A)
    place = {bit: j for j, bit in enumerate(pattern)}
    for j, bit in enumerate(pattern):
        if bit >= A:
            covered = [i for i in range(A) if (columns[i] >> (bit - A)) & 1]
            assert all(place[i] < j for i in covered)


def test_tables_match_reference_construction():
    rng = np.random.default_rng(SEED)
    for A, E in ((12, 108), (40, 216), (40, 864), (100, 140), (140, 300), (64, 8192)):
        tables = dci_tables(A, E)
        code = chains.dci_code(A, E)
        assert np.array_equal(tables.frozen, ~code.info_mask)
        assert np.array_equal(tables.info_positions, code.info_positions)
        payload = rng.integers(0, 2, A).astype(np.uint8)
        parity = codecon.column_word(crc.dci_parity(payload, 0))
        assert tables.parity(payload) == parity
        words = tables.info_words()
        rows = tables.frozen_rows()
        assert len(words) == A + 24 and len(rows) == tables.N // 16
        for j, word in enumerate(words):
            assert (word >> 32) == int(tables.is_crc[j])
            assert (word >> 24) & 0xFF == tables.index[j]
            assert word & 0xFFFFFF == tables.column[j]
        assert all(((rows[p // 16] >> (p % 16)) & 1) == 0 for p in tables.info_positions)


def test_pbch_tables():
    tables = codecon.build_tables(codecon.JOB_PBCH, 9, 56, 864)
    assert tables.constant == 0 and tables.A == 32
    payload = np.zeros(32, dtype=np.uint8)
    payload[[0, 5, 31]] = 1
    assert tables.parity(payload) == codecon.column_word(crc.crc_bits(payload, "24C"))


def test_rnti_parity_mask():
    assert codecon.rnti_parity_mask(0x8000) == 1 << 8
    assert codecon.rnti_parity_mask(0x0001) == 1 << 23
    assert codecon.rnti_parity_mask(0xFFFF) == 0xFFFF00


def test_plan_of_largest_code():
    tables = dci_tables(140, 864)
    assert tables.N == 512
    leaves = scl_fixed.plan_leaves(tables.frozen)
    kinds = Counter(leaf.kind for leaf in leaves)
    assert len(leaves) == 50
    assert kinds == {"rate0": 16, "rep": 12, "spc": 12, "rate1": 10}
    assert sum(leaf.size for leaf in leaves) == 512
    assert sum(scl_fixed.split_steps(leaf, 8) for leaf in leaves) == 112


# ---------------------------------------------------------------------------
# Rate recovery
# ---------------------------------------------------------------------------
def test_rate_recovery_modes():
    rng = np.random.default_rng(SEED + 1)
    for K, E, N in ((40, 216, 256), (100, 140, 256), (40, 864, 512), (56, 864, 512), (64, 64, 64)):
        data = rng.integers(-20, 21, E)
        slot, empty = ratercv.recover(data, K, N)
        reference = ratematch.rate_recover(data.astype(float), K, N, known_zero=31.0)
        assert np.array_equal(slot, np.clip(reference, -31, 31).astype(np.int64))
        received = np.unique(ratematch.buffer_positions(K, E, N))
        nonzero = np.count_nonzero(slot[construct.subblock_indices(N)][received])
        assert empty == (nonzero < K)
        mode = construct.rate_matching_mode(K, E, N)
        y = slot[construct.subblock_indices(N)]
        if mode == construct.PUNCTURING:
            assert not y[:N - E].any()
        if mode == construct.SHORTENING:
            assert (y[E:] == 31).all()


def test_rate_recovery_saturates_in_arrival_order():
    N, K = 32, 20
    data = np.zeros(96, dtype=np.int64)
    data[0], data[32], data[64] = 100, 100, -31     # 31, then 31, then 0
    data[1], data[33], data[65] = -31, 100, 100     # 0, 31, then 31
    slot, _ = ratercv.recover(data, K, N)
    y = slot[construct.subblock_indices(N)]
    assert y[0] == 0 and y[1] == 31


def test_rate_recovery_linked_after_primary():
    N, K, E = 64, 40, 64
    primary = np.full(E, 30)
    linked = np.full(E, -128)
    slot, _ = ratercv.recover(primary, K, N, linked)
    assert (slot == -1).all()
    slot, zero = ratercv.recover(np.full(E, 5), K, N, np.full(E, -5))
    assert zero


def received_job(K, E, N, nonzero, rng):
    """Bytes whose slot has exactly `nonzero` nonzero LLRs at received positions."""
    positions = ratematch.buffer_positions(K, E, N)
    first = np.unique(positions, return_index=True)[1]
    data = np.zeros(E, dtype=np.int64)
    chosen = rng.choice(first, nonzero, replace=False)
    data[chosen] = rng.choice([-1, 1], nonzero) * rng.integers(1, 128, nonzero)
    return data


@pytest.mark.parametrize("K,E,N", [(40, 108, 128), (100, 140, 256), (60, 100, 128),
                                   (56, 864, 512), (64, 64, 64), (164, 8192, 512)])
def test_empty_slot_rule(K, E, N):
    rng = np.random.default_rng(SEED + K + E)
    for nonzero, expected in ((K - 1, True), (K, False), (0, True)):
        data = received_job(K, E, N, nonzero, rng)
        slot, empty = ratercv.recover(data, K, N)
        assert empty == expected, (nonzero, K)
    # batch form agrees row by row
    everything = min(E, N)
    rows = np.stack([received_job(K, E, N, count, rng) for count in (K - 1, K, everything)])
    _, empty = ratercv.recover(rows, K, N)
    assert empty.tolist() == [True, False, False]


def test_empty_slot_leaves_out_shortened_and_punctured():
    # shortened positions hold +31 and do not count, so zeros alone are empty
    slot, empty = ratercv.recover(np.zeros(100, dtype=np.int64), 60, 128)
    assert empty and (slot == 31).sum() == 28

    # sums that cancel to zero in repetition do not count either
    K, E, N = 40, 256, 128
    data = np.zeros(E, dtype=np.int64)
    data[:K] = 7
    data[N:N + K] = -7
    assert ratercv.recover(data, K, N)[1]
    data[N:N + K] = 7
    assert not ratercv.recover(data, K, N)[1]

    # punctured positions read 0 and are not received, so K received LLRs suffice
    K, E, N = 40, 100, 256
    assert construct.rate_matching_mode(K, E, N) == construct.PUNCTURING
    data = np.zeros(E, dtype=np.int64)
    data[:K] = -3
    slot, empty = ratercv.recover(data, K, N)
    assert not empty and np.count_nonzero(slot) == K


# ---------------------------------------------------------------------------
# Fixed-point SCL
# ---------------------------------------------------------------------------
@pytest.mark.parametrize("list_size", [1, 2, 4, 8])
@pytest.mark.parametrize("A,E", [(12, 108), (40, 112), (40, 216), (40, 864), (100, 140),
                                 (140, 320), (140, 864), (16, 56)])
def test_noise_free_dci(A, E, list_size):
    rng = np.random.default_rng(SEED + A * 100 + E + list_size)
    tables = dci_tables(A, E)
    payload = rng.integers(0, 2, (6, A)).astype(np.uint8)
    bits = chains.dci_encode(payload, 0xC0DE, E)
    slot, _ = ratercv.recover(quantize(20.0 * (1.0 - 2.0 * bits)), tables.K, tables.N)
    result = scl_fixed.decode_scl_batch(slot, tables, list_size, [0x1234, 0xC0DE])
    assert result.found.all()
    assert (result.rnti_index == 1).all()
    assert np.array_equal(result.payload, payload)
    assert not result.internal_error.any()


@pytest.mark.parametrize("list_size", [1, 8])
def test_noise_free_pbch(list_size):
    rng = np.random.default_rng(SEED + 2)
    tables = codecon.build_tables(codecon.JOB_PBCH, 9, 56, 864)
    payload = rng.integers(0, 2, (6, 32)).astype(np.uint8)
    bits = chains.pbch_encode(payload)
    slot, _ = ratercv.recover(quantize(6.0 * (1.0 - 2.0 * bits)), 56, 512)
    result = scl_fixed.decode_scl_batch(slot, tables, list_size)
    assert result.found.all()
    assert np.array_equal(result.payload, payload)


def test_wrong_rnti_ends_early():
    rng = np.random.default_rng(SEED + 3)
    tables = dci_tables(40, 216)
    payload = rng.integers(0, 2, 40).astype(np.uint8)
    bits = chains.dci_encode(payload, 0xAAAA, 216)
    slot, _ = ratercv.recover(quantize(20.0 * (1.0 - 2.0 * bits)), tables.K, tables.N)
    result = scl_fixed.decode_scl(slot, tables, 8, [0x5555])
    assert not result.found and result.early_stop
    last = result.trace[-1]
    assert last.kind == "kill" and last.paths and all(path.dead for path in last.paths)
    assert set(last.killed) == {path.slot for path in last.paths}
    assert result.metric == 0 and not result.payload.any()


def test_single_path_metric_and_trace():
    tables = dci_tables(40, 216)
    rng = np.random.default_rng(SEED + 4)
    payload = rng.integers(0, 2, 40).astype(np.uint8)
    bits = chains.dci_encode(payload, 0x0101, 216)
    slot, _ = ratercv.recover(quantize(20.0 * (1.0 - 2.0 * bits)), tables.K, tables.N)
    result = scl_fixed.decode_scl(slot, tables, 1, [0x0101])
    sorts = [event for event in result.trace if event.kind == "sort"]
    repetitions = [leaf for leaf in scl_fixed.plan_leaves(tables.frozen) if leaf.kind == "rep"]
    assert len(sorts) == len(repetitions)
    assert all(len(event.paths) == 1 and event.paths[0].metric == 0 for event in sorts)
    assert result.found and result.metric == 0


def random_job(rng):
    A = int(rng.integers(12, 141))
    E = int(rng.integers(A + 24, 1400))
    tables = dci_tables(A, E)
    rntis = [int(v) for v in rng.integers(0, 1 << 16, int(rng.integers(1, 5)))]
    payload = rng.integers(0, 2, A).astype(np.uint8)
    bits = chains.dci_encode(payload, rntis[-1], E)
    llr = (1.0 - 2.0 * bits) * rng.uniform(1, 12) + rng.normal(0, rng.uniform(1, 20), E)
    slot, _ = ratercv.recover(quantize(llr), tables.K, tables.N)
    return tables, slot, rntis


def scalar_trace(events):
    return [(e.kind, (e.leaf.start, e.leaf.size, e.leaf.kind), e.step,
             tuple((p.slot, p.parent, p.candidate, p.metric, p.alive) for p in e.paths),
             e.killed) for e in events]


@pytest.mark.parametrize("case", range(12))
def test_against_scalar_reading(case):
    rng = np.random.default_rng(SEED + 100 + case)
    tables, slot, rntis = random_job(rng)
    for list_size in (1, 2, 4, 8):
        result = scl_fixed.decode_scl(slot, tables, list_size, rntis)
        scalar = ScalarScl(slot, tables, list_size, rntis)
        outcome = scalar.run()
        assert scalar_trace(result.trace) == scalar.trace
        assert result.alive_paths == scalar.leaf_alive
        assert result.dead_paths == scalar.leaf_dead
        if outcome is None:
            assert result.early_stop
        else:
            best, metric, alive, _ = outcome
            assert result.slot == best
            assert not result.early_stop
            if result.found:
                assert result.metric == metric
                assert alive >> result.rnti_index & 1


def test_batch_equals_single():
    rng = np.random.default_rng(SEED + 5)
    tables = dci_tables(40, 216)
    payload = rng.integers(0, 2, (24, 40)).astype(np.uint8)
    bits = chains.dci_encode(payload, 0x2222, 216)
    llr = (1.0 - 2.0 * bits) * 4 + rng.normal(0, 6, bits.shape)
    slot, _ = ratercv.recover(quantize(llr), tables.K, tables.N)
    batch = scl_fixed.decode_scl_batch(slot, tables, 8, [0x2222])
    for row in range(24):
        single = scl_fixed.decode_scl(slot[row], tables, 8, [0x2222], trace=False)
        assert single.found == batch.found[row]
        assert single.metric == batch.metric[row]
        assert np.array_equal(single.payload, batch.payload[row])
    assert 0 < batch.found.sum() < 24


# ---------------------------------------------------------------------------
# Dead marks
# ---------------------------------------------------------------------------
def noise_jobs(job_type, count, seed):
    rng = np.random.default_rng(seed)
    if job_type == codecon.JOB_DCI:
        tables = dci_tables(40, 108)
    else:
        tables = codecon.build_tables(codecon.JOB_PBCH, 9, 56, 864)
    llr = rng.normal(0, 12, (count, tables.E))
    slot, _ = ratercv.recover(quantize(llr), tables.K, tables.N)
    return tables, slot


def sent_jobs(count, es_n0_db, seed, E=108):
    rng = np.random.default_rng(seed)
    tables = dci_tables(40, E)
    payload = rng.integers(0, 2, (count, 40)).astype(np.uint8)
    bits = chains.dci_encode(payload, 0x8D37, E)
    slot, _ = ratercv.recover(channel.llr_bytes(bits, es_n0_db, rng).astype(np.int64),
                              tables.K, tables.N)
    return tables, slot, payload


RNTIS = [0x4601, 0x1C2B, 0x8D37, 0xFFFF]


def list_course(result, list_size):
    """Checks the dead-mark rules on one trace; returns counts of what it saw."""
    seen = {"dead_held": 0, "dead_ahead": 0, "pushed_out": 0}
    occupied = 1
    masks = {0: None}
    for event in result.trace:
        slots = [path.slot for path in event.paths]
        assert slots == sorted(slots)
        if event.kind == "sort":
            # the list fills and never shrinks, whatever the kills
            occupied = min(list_size, 2 * occupied)
            assert slots == list(range(occupied))
            metrics = [path.metric for path in event.paths]
            assert metrics == sorted(metrics) and metrics[0] == 0
            for path in event.paths:
                assert path.candidate // 2 == path.parent
                if masks.get(path.parent) is not None:
                    assert path.alive == masks[path.parent]
            alive_before = sum(1 for mask in masks.values() if mask)
            if event.alive_paths < alive_before and event.alive_paths < occupied:
                seen["pushed_out"] += 1
            dead = [path for path in event.paths if path.dead]
            seen["dead_held"] += bool(dead)
            seen["dead_ahead"] += any(
                low.dead and not high.dead and low.metric < high.metric
                for low in event.paths for high in event.paths if low.slot < high.slot)
        else:
            assert slots == list(range(occupied))
            for path in event.paths:
                before = masks.get(path.slot)
                if before is not None:
                    assert path.alive & ~before == 0
                assert (path.slot in event.killed) == (bool(before) and path.dead)
            assert event.kind == ("kill" if event.killed else "mask")
        masks = {path.slot: path.alive for path in event.paths}
    return seen


@pytest.mark.parametrize("job_type", [codecon.JOB_DCI, codecon.JOB_PBCH])
def test_dead_paths_keep_their_slots(job_type):
    tables, slot = noise_jobs(job_type, 40, SEED + 6)
    seen = {"dead_held": 0, "dead_ahead": 0, "pushed_out": 0}
    ended = 0
    for row in range(slot.shape[0]):
        result = scl_fixed.decode_scl(slot[row], tables, 8, RNTIS)
        for name, count in list_course(result, 8).items():
            seen[name] += count
        last = result.trace[-1]
        if result.early_stop:
            # the job ends at the first event that leaves no path alive
            ended += 1
            assert last.alive_paths == 0 and not result.found
            assert all(event.alive_paths > 0 for event in result.trace[:-1])
            assert result.metric == 0 and not result.payload.any()
        else:
            assert len(result.alive_paths) == len(scl_fixed.plan_leaves(tables.frozen))
            assert last.alive_paths > 0 and result.alive_paths[-1] > 0
            assert not last.paths[result.slot].dead
    assert ended > 0
    # dead paths stay in the sorts, sit ahead of alive ones by metric, and
    # push alive ones out of the list
    assert seen["dead_held"] > 0 and seen["dead_ahead"] > 0 and seen["pushed_out"] > 0


def test_pbch_mark_is_one_bit():
    tables, slot = noise_jobs(codecon.JOB_PBCH, 8, SEED + 8)
    for row in range(slot.shape[0]):
        result = scl_fixed.decode_scl(slot[row], tables, 8, [])
        assert all(path.alive in (0, 1) for event in result.trace for path in event.paths)
        assert result.trace[0].paths[0].alive == 1 or result.trace[0].kind != "sort"


def test_final_choice_takes_smallest_alive_path():
    tables, slot, payload = sent_jobs(60, 0.0, SEED + 9)
    dead_better = 0
    found = 0
    for row in range(slot.shape[0]):
        result = scl_fixed.decode_scl(slot[row], tables, 8, RNTIS)
        list_course(result, 8)
        if result.early_stop:
            continue
        final = {path.slot: path for path in result.trace[-1].paths}
        alive = [path for path in final.values() if not path.dead]
        best = min(alive, key=lambda path: (path.metric, path.slot))
        assert result.slot == best.slot
        dead_better += any(path.dead and path.metric < best.metric for path in final.values())
        if result.found:
            found += 1
            assert result.rnti_index == 2 and np.array_equal(result.payload, payload[row])
    assert found > 0 and dead_better > 0


def test_alive_path_pushed_out_ends_not_found():
    # Sent DCIs at a low SNR: at least one job loses its last alive path in a
    # sort to dead paths of smaller metric and ends there.
    tables, slot, _ = sent_jobs(200, -1.0, SEED + 10)
    pushed = 0
    for row in range(slot.shape[0]):
        result = scl_fixed.decode_scl(slot[row], tables, 8, RNTIS)
        last = result.trace[-1]
        if result.early_stop and last.kind == "sort":
            pushed += 1
            assert last.alive_paths == 0 and not result.found
            assert len(last.paths) == 8
            assert result.alive_paths == [] or result.alive_paths[-1] > 0
    assert pushed > 0


def test_dead_mark_batch_equals_single():
    tables, slot = noise_jobs(codecon.JOB_DCI, 24, SEED + 7)
    rntis = [0x4601, 0x1C2B]
    batch = scl_fixed.decode_scl_batch(slot, tables, 8, rntis)
    for row in range(slot.shape[0]):
        single = scl_fixed.decode_scl(slot[row], tables, 8, rntis)
        assert single.early_stop == batch.early_stop[row]
        assert single.found == batch.found[row]
        if not single.early_stop:
            assert single.alive_paths[-1] == batch.alive_paths[row]
            assert single.dead_paths[-1] == batch.dead_paths[row]
        else:
            assert batch.alive_paths[row] == 0
    assert batch.early_stop.any() and (batch.dead_paths > 0).any()
