# ---------------------------------------------------------------------------
# test_far_list.py : false-report counts of the BP list mode
# ---------------------------------------------------------------------------
from dataclasses import replace

import numpy as np
import pytest

from tmg_model import bp, far, scl_fixed

SEED = 6021
OPEN_GATE = dict(gate_flips=bp.FLIPS_MAX, gate_conv=1, gate_osc=1)


def scalar_list(slot, tables, settings):
    """Words whose CRC BP tested over every attempt, from the single-job trace."""
    result = bp.bp_decode(slot, tables, far.RNTIS, settings)
    words = set()
    for step in result.trace:
        unchanged = step.t > 1 and step.flips == 0
        if not (step.g_pass or unchanged):
            continue
        if settings.term != bp.TERM_CRC and not step.g_pass:
            continue
        words.add(tuple(step.u[p] for p in tables.info_positions))
    return result, len(words)


@pytest.mark.parametrize("E", [108, 216])
def test_list_counts_match_single_job_trace(E, monkeypatch):
    modes = {name: replace(settings, **OPEN_GATE) for name, settings in far.LIST_MODES.items()}
    monkeypatch.setattr(far, "LIST_MODES", modes)
    tables = far.dci_tables(E)
    rng = np.random.default_rng(SEED + E)
    slot, empty = far.noise_candidates(far.AWGN, tables, 24, rng)
    counts, _ = far.measure(slot, empty, tables)
    sums = far.measure_lists(slot, empty, tables, counts)
    for name, settings in modes.items():
        iters = extra = words = 0
        for job in range(len(slot)):
            result, job_words = scalar_list(slot[job], tables, settings)
            assert not result.found
            iters += result.total_iters
            extra += result.extra
            words += job_words
        assert extra > 0, "the open gate ran no extra attempt"
        for list_size in far.LIST_SIZES:
            entry = sums[far.list_name(name, list_size)]
            assert (entry["bp_iters"], entry["bp_extra"], entry["bp_words"]) == \
                (iters, extra, words), (name, list_size)
            assert entry["recount_errors"] == 0 and entry["bp_false"] == 0


def test_list_scl_reports_use_each_list_size(monkeypatch):
    tables = far.dci_tables(216)
    slot, empty = far.noise_candidates(far.UNIFORM, tables, 12, np.random.default_rng(SEED))
    counts, _ = far.measure(slot, empty, tables)
    calls = []
    decode = scl_fixed.decode_scl_batch

    def spy(llr6, tables, list_size, rntis=()):
        calls.append((len(llr6), list_size))
        return decode(llr6, tables, list_size, rntis)

    monkeypatch.setattr(scl_fixed, "decode_scl_batch", spy)
    sums = far.measure_lists(slot, empty, tables, counts)
    assert calls == [(12, 4)]
    for name in far.LIST_MODES:
        assert sums[far.list_name(name, 8)]["scl_false"] == int(counts[name].scl_found.sum())


def list_entry(count, **fields):
    base = {"candidates": count, "empty": 0, "bp_iters": 0, "bp_extra": 0, "bp_words": 0,
            "bp_false": 0, "scl_false": 0, "recount_errors": 0}
    base.update(fields)
    return base


def test_list_verdict_against_l_r_2_27():
    # words R 2^-24 at L R 2^-27: L/8 words a candidate
    for list_size in far.LIST_SIZES:
        name = far.list_name("crc", list_size)
        at_target = list_entry(80, bp_words=10 * list_size)
        assert far.verdict({("awgn", 216, name): at_target}, {216: 16})[0]
        above = list_entry(80, bp_words=10 * list_size + 1)
        passed, reasons = far.verdict({("awgn", 216, name): above}, {216: 16})
        assert not passed and "L R 2^-27" in reasons[0]
    for field in ("bp_false", "scl_false", "recount_errors"):
        passed, reasons = far.verdict({("awgn", 216, far.list_name("both", 4)):
                                       list_entry(10, **{field: 1})}, {216: 16})
        assert not passed and len(reasons) == 1
    assert not far.verdict({("awgn", 216, far.list_name("both", 8)): list_entry(0)},
                           {216: 16})[0]
