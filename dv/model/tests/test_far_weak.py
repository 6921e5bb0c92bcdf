# ---------------------------------------------------------------------------
# test_far_weak.py : weak-input false-report sweep
# ---------------------------------------------------------------------------
from dataclasses import replace

import numpy as np
import pytest

from tmg_model import bp, far_weak, ratercv

SEED = 4711
# N - E of the one shortened code of the sweep
SHORTENED = {"dci108": 20}
OPEN_AMP31 = dict(bp_list=bp.LIST_MAX, amp=bp.AMP_MAX, gate_flips=bp.FLIPS_MAX, gate_conv=1,
                  gate_osc=1)


@pytest.mark.parametrize("code", ["pbch", "dci108", "dci216", "dci864"])
@pytest.mark.parametrize("name, extra, values, twos", [
    entry for entry in far_weak.WEAK if entry[1] is not None])
def test_weak_slots_hold_the_drawn_values(code, name, extra, values, twos):
    tables = far_weak.code_tables(code)
    data = far_weak.candidate_bytes(code, name, 8, np.random.default_rng(SEED))
    width = min(tables.E, tables.N)
    nonzero = min(2 * tables.K if extra == "2K" else tables.K + extra, width)
    assert data.shape == (8, tables.E)
    assert not data[:, width:].any()
    assert ((data != 0).sum(axis=1) == nonzero).all()
    if twos:
        assert (np.abs(data).max(axis=1) == 2).all()
        assert ((np.abs(data) == 2).sum(axis=1) == twos).all()
    allowed = set(values) | {0} | ({-2, 2} if twos else set())
    assert set(np.unique(data)) <= allowed

    # shortened positions recover as +31
    slot, empty = ratercv.recover(data, tables.K, tables.N)
    assert not empty.any()
    shortened = slot == bp.CHANNEL_MAX
    assert shortened.sum(axis=1).tolist() == [SHORTENED.get(code, 0)] * 8
    assert ((slot != 0) & ~shortened).sum(axis=1).tolist() == [nonzero] * 8
    assert set(np.unique(slot[~shortened])) <= allowed


@pytest.mark.parametrize("code, shift", [("dci108", 2), ("dci216", 0)])
def test_attempt_loop_matches_the_model(code, shift):
    tables = far_weak.code_tables(code)
    rntis = (0x4601,)
    rng = np.random.default_rng(SEED)
    data = np.concatenate([far_weak.candidate_bytes(code, "weak K+8", 8, rng),
                           far_weak.candidate_bytes(code, "awgn -14.00 dB"
                                                    if code == "dci108" else "awgn -16.00 dB",
                                                    8, rng)])
    slot, empty = ratercv.recover(data, tables.K, tables.N)
    slot = slot[~empty]
    for point in (far_weak.ListPoint(bp_list=bp.LIST_MAX),
                  far_weak.ListPoint(bp_list=bp.LIST_MAX, amp=bp.AMP_MAX, gate="open")):
        settings = point.settings(shift)
        targets = np.array(bp._targets(tables, list(rntis)), dtype=np.int64)
        first = bp._batch_pass(bp.bp_shift(slot, shift), tables, targets, rntis,
                               replace(settings, bp_list=0), zero_rule=True)
        found, _, extra, cls, iters, _, _ = far_weak.attempt_loop(slot, tables, rntis, settings,
                                                                  first)
        reference = bp.bp_decode_batch(slot, tables, rntis, settings=settings)
        assert (found == reference.found).all()
        assert (extra == reference.extra).all()
        assert (cls == reference.cls).all()
        assert (iters == reference.iters).all()
    assert extra.sum() > 0, "the open gate ran no extra attempt"


def test_all_zero_later_input_is_counted():
    tables = far_weak.code_tables("dci108")
    seed = 0x5EED
    fixed = bp.fixed_positions(tables.N, tables.E, tables.K)
    slot = -bp.perturbation(seed, 1, tables.N, bp.AMP_MAX)
    slot[fixed] = 0
    slot = slot[None, :]
    shift = 0
    assert bp.bp_shift(slot, shift).any()

    counts = far_weak.potential_zero(slot, tables, shift, (bp.AMP_MAX,), (seed,))
    assert counts[(seed, bp.AMP_MAX, 1)] == 1
    assert counts[(seed, bp.AMP_MAX, 2)] == 0

    settings = replace(far_weak.BASE, shift=shift, seed=seed, **OPEN_AMP31)
    rntis = (0x4601,)
    targets = np.array(bp._targets(tables, list(rntis)), dtype=np.int64)
    first = bp._batch_pass(bp.bp_shift(slot, shift), tables, targets, rntis, settings,
                           zero_rule=True)
    assert first.cls[0] != bp.CLASS_NOT_RUN
    _, _, extra, _, _, zero_later, _ = far_weak.attempt_loop(slot, tables, rntis, settings,
                                                             first)
    assert zero_later[0] == (not first.found[0] and extra[0] >= 1)


def test_any_report_fails_the_run():
    code, source, shift = "pbch", "weak K+0", 0
    point = far_weak.ListPoint()
    entry = dict(candidates=4, empty=0, zero_first=0, extra=0, zero_later=0,
                 zero_later_found=0, bp_found=0, bp_found_later=0, bp_found_zero_payload=0,
                 scl4_found=0, scl8_found=0)
    off = dict(candidates=4, empty=0, scl4_found=0, scl8_found=0)
    totals = {(code, source, shift, point): dict(entry),
              (code, source, shift, "bp off"): dict(off)}
    _, failures = far_weak.report(totals, {}, {}, 0, [code])
    assert failures == []

    totals[(code, source, shift, point)]["bp_found"] = 1
    lines, failures = far_weak.report(totals, {}, {}, 0, [code])
    assert len(failures) == 1 and "reports at 1 of 1 settings" in failures[0]
    summary = lines[lines.index("=== summary") + 2].split()
    assert summary[:4] == ["pbch", "1", "4", "1"]


@pytest.mark.parametrize("code", ["pbch", "dci108", "dci864"])
def test_adaptive_mode_scales_weak_slots_up(code):
    # a mean magnitude below M / 4 takes the largest gain, 4
    tables = far_weak.code_tables(code)
    data = far_weak.candidate_bytes(code, "weak K+8", 8, np.random.default_rng(SEED))
    plain, _ = ratercv.recover(data, tables.K, tables.N)
    slot, empty, shift = ratercv.recover(data, tables.K, tables.N, quant=1, with_shift=True)
    assert (shift == ratercv.SHIFT_MIN).all() and not empty.any()
    received = np.abs(plain) != bp.CHANNEL_MAX
    assert np.array_equal(slot[received], 4 * plain[received])
    assert np.array_equal(slot[~received], plain[~received])


def test_awgn_bytes_at_demapper_scale():
    plain = far_weak.candidate_bytes("dci216", "awgn -6.00 dB", 8, np.random.default_rng(SEED))
    fine = far_weak.candidate_bytes("dci216", "awgn -6.00 dB", 8, np.random.default_rng(SEED),
                                    scale=16)
    inside = np.abs(fine) < 127
    assert inside.mean() > 0.5
    assert (np.abs(fine[inside] - 4 * plain[inside]) <= 2).all()
