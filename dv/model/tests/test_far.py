# ---------------------------------------------------------------------------
# test_far.py : false-report measurement self-checks
# ---------------------------------------------------------------------------
import math

import numpy as np
import pytest

from tmg_model import bp, chains, channel, crc, far, ratercv, scl_fixed

SEED = 9100
R = len(far.RNTIS)


def popcount(value):
    return bin(int(value)).count("1")


# ---------------------------------------------------------------------------
# Hand-worked counts
# ---------------------------------------------------------------------------
def test_distinct_words_hand_case():
    # nine bits, so that a difference in the last bit sits in the padding byte
    first = [1, 0, 1, 1, 0, 0, 1, 0, 0]
    second = [0, 1, 1, 1, 0, 0, 1, 0, 0]
    third = [1, 0, 1, 1, 0, 0, 1, 0, 1]
    words = np.array([
        [first, first, first],
        [second, first, second],
        [first, first, third],
        [third, second, third],
    ], dtype=np.uint8)
    tested = np.array([
        [True, True, False],
        [True, True, False],
        [True, False, False],
        [True, False, False],
    ])
    assert far.distinct_words(words, tested).tolist() == [3, 1, 0]

    tested[:, 2] = [False, True, True, True]
    assert far.distinct_words(words, tested).tolist() == [3, 1, 2]


def test_crc_recount_of_info_words():
    tables = far.dci_tables(216)
    rng = np.random.default_rng(SEED)
    payload = rng.integers(0, 2, (5, far.PAYLOAD)).astype(np.uint8)
    blocks = crc.dci_attach(payload, far.RNTIS[3])
    order = np.where(tables.is_crc, tables.A + tables.index, tables.index)
    words = blocks[:, order]
    assert np.array_equal(far.info_blocks(words, tables), blocks)
    passes = far.crc_passes(words, tables, far.RNTIS)
    assert passes[:, 3].all() and not passes[:, :3].any()

    words[:, -1] ^= 1
    assert not far.crc_passes(words, tables, far.RNTIS).any()


def test_figures_hand_case():
    entry = {"candidates": 4, "bp_iters": 40, "bp_words": 2, "scl_charge": 96,
             "scl_late": 8, "scl_tests": 8, "bp_false": 0, "scl_false": 0}
    figures = far.figures(entry, final_bits=16)
    assert figures["bp_words"] == 0.5
    assert figures["bp_estimate"] == 0.5 * R / 2 ** 24
    assert figures["scl_estimate"] == 24 / 2 ** 24
    assert figures["scl_late"] == 2 / 2 ** 24
    assert figures["scl_final"] == 2.0 / 2 ** 16
    assert figures["false"] == 0


def entry(count, **fields):
    base = {"candidates": count, "bp_false": 0, "scl_false": 0, "recount_errors": 0,
            "scl_charge": far.SCL_TARGET * count, "bp_words": count, "scl_tests": 0,
            "scl_tests_squared": 0}
    base.update(fields)
    return base


BITS = {108: 16, 216: 16, 864: 16}


def test_verdict_fails_on_a_report_or_an_estimate_above_target():
    # exactly at both targets passes
    assert far.verdict({("awgn", 216, "crc"): entry(10)}, BITS)[0]
    assert far.verdict({("awgn", 216, "crc"): entry(10, scl_charge=0, bp_words=0)}, BITS)[0]
    for field, value in (("bp_false", 1), ("scl_false", 1), ("recount_errors", 1),
                         ("scl_charge", far.SCL_TARGET * 10 + 1), ("bp_words", 11)):
        passed, reasons = far.verdict({("awgn", 216, "crc"): entry(10),
                                       ("uniform", 864, "both"): entry(10, **{field: value})},
                                      BITS)
        assert not passed and len(reasons) == 1, (field, reasons)
    assert not far.verdict({("awgn", 216, "crc"): entry(0)}, BITS)[0]


def test_verdict_on_the_final_check_figure():
    # 10,000 candidates with 1 test each in a tenth of them: mean 0.1, standard
    # error 0.003, so the figure 0.1 x 2^-16 = 1.53e-6 lies under 2^-19
    count = 10_000
    near = entry(count, scl_tests=1000, scl_tests_squared=1000)
    assert far.verdict({("awgn", 216, "crc"): near}, BITS)[0]
    # 0.2 a candidate is 3.05e-6, far above 2^-19 = 1.91e-6
    high = entry(count, scl_tests=2000, scl_tests_squared=2000)
    passed, reasons = far.verdict({("awgn", 216, "crc"): high}, BITS)
    assert not passed and "final-check" in reasons[0]
    # the same mean from 40 candidates is not significant
    few = entry(40, scl_tests=8, scl_tests_squared=8)
    assert far.verdict({("awgn", 216, "crc"): few}, BITS)[0]


# ---------------------------------------------------------------------------
# Judgement of the reports seen
# ---------------------------------------------------------------------------
def poisson_cdf(count, expected):
    return sum(math.exp(-expected) * expected ** k / math.factorial(k) for k in range(count + 1))


@pytest.mark.parametrize("expected, bound", [
    (0.0, 0), (0.01, 0), (0.0101, 1),
    (120_000 * 2.0 ** -19, 2), (120_000 * 2.0 ** -22, 1), (1.0, 4), (10.0, 18)])
def test_poisson_bound(expected, bound):
    assert far.poisson_bound(expected) == bound
    assert poisson_cdf(bound, expected) >= 0.99
    if bound:
        assert poisson_cdf(bound - 1, expected) < 0.99


def test_reports_judged_over_the_run():
    # 120,000 candidates over six points: SCL at L R 2^-24 expects 0.23 and
    # allows two, BP at 2^-22 expects 0.03 and allows one
    points = [("awgn", E, "crc") for E in (108, 216, 864)]
    points += [("uniform", E, "crc") for E in (108, 216, 864)]

    def totals(**fields):
        run = {point: entry(20_000) for point in points}
        run[points[2]] = entry(20_000, **fields)
        return run

    rows = {(name, engine): row for name, engine, *row in far.judgements(totals())}
    count, seen, expected, bound = rows[("crc", "SCL")]
    assert (count, seen, bound) == (120_000, 0, 2)
    assert expected == pytest.approx(0.2289, abs=1e-4)
    assert rows[("crc", "BP")][3] == 1
    assert far.verdict(totals(scl_false=2), BITS)[0]
    assert far.verdict(totals(bp_false=1), BITS)[0]
    for field, value in (("scl_false", 3), ("bp_false", 2)):
        passed, reasons = far.verdict(totals(**{field: value}), BITS)
        assert not passed and len(reasons) == 1 and "Poisson bound" in reasons[0], reasons

    # each mode is judged on its own candidates: 20,000 expect 0.04 and allow one
    run = totals(scl_false=2)
    run[("awgn", 216, "both")] = entry(20_000, scl_false=2)
    passed, reasons = far.verdict(run, BITS)
    assert not passed and "TERM both SCL" in reasons[0]


def test_list_mode_allowances():
    assert far.allowances(far.list_name("crc", 4)) == {"SCL": 2.0 ** -20, "BP": 2.0 ** -23}
    assert far.allowances("both") == {"SCL": 2.0 ** -19, "BP": 2.0 ** -22}


def test_targets():
    assert far.SCL_TARGET * far.UNIT == 2.0 ** -19
    assert far.BP_TARGET * far.UNIT == 2.0 ** -22


@pytest.mark.parametrize("E", sorted(far.POINTS))
def test_leaf_bits_cover_every_parity_bit_once(E):
    tables = far.dci_tables(E)
    bits, remaining = far.leaf_bits(tables)
    leaves = scl_fixed.plan_leaves(tables.frozen)
    assert sum(bits.values()) == far.CRC_BITS
    assert remaining[leaves[0].start] == far.CRC_BITS
    assert all(remaining[a.start] == remaining[b.start] + bits[a.start]
               for a, b in zip(leaves, leaves[1:]))


# ---------------------------------------------------------------------------
# Counts against the single-job model and its trace
# ---------------------------------------------------------------------------
def scalar_bp_words(slot, tables, settings):
    result = bp.bp_decode(slot, tables, far.RNTIS, settings)
    words = set()
    for step in result.trace:
        unchanged = step.t > 1 and step.flips == 0
        if not (step.g_pass or unchanged):
            continue
        if settings.term != bp.TERM_CRC and not step.g_pass:
            continue
        words.add(tuple(step.u[p] for p in tables.info_positions))
    return result.iters, len(words)


def scalar_scl_counts(slot, tables):
    """Charge in units of 2^-24 and the final-check pairs, from the single-job trace."""
    result = scl_fixed.decode_scl(slot, tables, far.LIST_SIZE, list(far.RNTIS))
    _, remaining = far.leaf_bits(tables)
    pairs = [1] * R
    charge = R
    for event in result.trace:
        now = [len(event.paths)] * R
        if event.kind == "sort":
            entered = sum(max(0, new - old) for new, old in zip(now, pairs))
            charge += entered << (far.CRC_BITS - remaining[event.leaf.start])
        pairs = now
    last = int(tables.info_positions[-1])
    sorts = [event for event in result.trace if event.kind == "sort"
             and event.leaf.start <= last < event.leaf.start + event.leaf.size]
    paths = [path for path in sorts[-1].paths if not path.dead] if sorts else []
    return charge, len(paths), sum(popcount(path.alive) for path in paths)


@pytest.mark.parametrize("E", sorted(far.POINTS))
def test_counts_match_single_job_trace(E):
    tables = far.dci_tables(E)
    rng = np.random.default_rng(SEED + E)
    slot, empty = far.noise_candidates(far.AWGN, tables, 60, rng)
    assert not empty.any()
    counts, _ = far.measure(slot, empty, tables)
    mode = counts["crc"]
    for job in range(12):
        for name, settings in far.MODES.items():
            iters, words = scalar_bp_words(slot[job], tables, settings)
            assert counts[name].bp_iters[job] == iters
            assert counts[name].bp_words[job] == words
        charge, paths, tests = scalar_scl_counts(slot[job], tables)
        assert mode.scl_charge[job] == charge
        assert mode.scl_words[job] == paths
        assert mode.scl_tests[job] == tests
    assert mode.recount_errors == 0


@pytest.mark.parametrize("E", sorted(far.POINTS))
def test_full_list_is_charged_l_r_2_24(E):
    # The list fills before the first parity bit, so each of its L slots
    # meets every CRC bit as a test for every RNTI.
    tables = far.dci_tables(E)
    slot, empty = far.noise_candidates(far.UNIFORM, tables, 200, np.random.default_rng(E))
    counts = far.scl_counts(slot, tables, far.RNTIS)
    normal = counts.late_charge == 0
    assert normal.mean() > 0.9
    assert (counts.charge[normal] == far.SCL_TARGET).all()


def test_refilled_slots_exceed_the_target():
    # A decoder that drops dead paths and refills their slots from the alive
    # ones (the rule before the dead marks) spends parity bits on choosing
    # paths; its charge must exceed L R 2^-24.
    tables = far.dci_tables(216)
    slot, _ = far.noise_candidates(far.AWGN, tables, 300, np.random.default_rng(SEED + 1))
    decoder = far._CountingDecoder(slot, tables, far.LIST_SIZE, list(far.RNTIS))
    original = decoder._crc

    def refill(leaf, u):
        original(leaf, u)
        decoder.valid &= decoder.alive != 0
    decoder._crc = refill
    decoder.run()
    assert decoder.charge.sum() > far.SCL_TARGET * slot.shape[0]
    assert (decoder.late_charge > 0).any()


def test_counting_decoder_leaves_results_unchanged():
    tables = far.dci_tables(216)
    rng = np.random.default_rng(SEED)
    slot, _ = far.noise_candidates(far.UNIFORM, tables, 300, rng)
    model = scl_fixed.decode_scl_batch(slot, tables, far.LIST_SIZE, list(far.RNTIS))
    counts = far.scl_counts(slot, tables, far.RNTIS)
    for name in ("found", "payload", "rnti_index", "metric", "early_stop", "internal_error",
                 "alive_paths", "dead_paths"):
        assert np.array_equal(getattr(counts.result, name), getattr(model, name)), name
    assert np.array_equal(counts.survivors, model.found)
    assert (counts.tests <= counts.words * R).all()


def test_narrowed_rnti_masks_are_counted():
    # At E = 108 the scrambled parity bits are split over several leaves, so a
    # path can reach the last one with only some of its RNTIs alive.
    tables = far.dci_tables(108)
    _, slot = sent_candidates(tables, 60, 1, 1.0, np.random.default_rng(1))
    counts = far.scl_counts(slot, tables, far.RNTIS)
    assert counts.final_bits == 4
    reached = np.flatnonzero(counts.words > 0)
    assert reached.size
    for job in reached[:10]:
        charge, paths, tests = scalar_scl_counts(slot[job], tables)
        assert (counts.charge[job], counts.words[job], counts.tests[job]) == (charge, paths,
                                                                              tests)
    assert (counts.tests[reached] < counts.words[reached] * R).any()


def test_noise_candidates():
    tables = far.dci_tables(864)
    slot, empty = far.noise_candidates(far.UNIFORM, tables, 50, np.random.default_rng(SEED))
    assert slot.shape == (50, tables.N) and not empty.any()
    assert np.abs(slot).max() == 31
    assert (np.abs(slot) == 31).mean() > 0.5
    tables = far.dci_tables(216)
    slot, empty = far.noise_candidates(far.AWGN, tables, 50, np.random.default_rng(SEED))
    expected, _ = ratercv.recover(np.zeros((1, 216), dtype=np.int64), tables.K, tables.N)
    assert slot.shape == (50, tables.N) and not empty.any()
    assert not (slot == expected).all(axis=1).any()


def test_adaptive_noise_candidates():
    tables = far.dci_tables(216)
    slot, empty = far.noise_candidates(far.AWGN, tables, 50, np.random.default_rng(SEED), 16, 1)
    rng = np.random.default_rng(SEED)
    variance = 10.0 ** (-far.POINTS[216] / 10.0)
    received = rng.normal(0.0, np.sqrt(variance / 2.0), (50, 216))
    data = channel.quantize(2.0 * np.sqrt(2.0) * received / variance, 16).astype(np.int64)
    expected, expected_empty, shift = ratercv.recover(data, tables.K, tables.N, quant=1,
                                                      with_shift=True)
    assert np.array_equal(slot, expected) and np.array_equal(empty, expected_empty)
    assert (shift > 0).all()
    plain, _ = far.noise_candidates(far.AWGN, tables, 50, np.random.default_rng(SEED), 16)
    assert not np.array_equal(slot, plain)


def test_empty_candidates_are_not_decoded():
    tables = far.dci_tables(216)
    slot, empty = far.noise_candidates(far.UNIFORM, tables, 6, np.random.default_rng(SEED))
    empty = empty.copy()
    empty[::2] = True
    counts, _ = far.measure(slot, empty, tables)
    for mode in counts.values():
        assert not mode.scl_run[::2].any() and (mode.scl_charge[::2] == 0).all()
        assert (mode.bp_iters[::2] == 0).all() and (mode.bp_words[::2] == 0).all()
        assert mode.scl_run[1::2].all() and (mode.scl_charge[1::2] > 0).all()


# ---------------------------------------------------------------------------
# Candidates that carry a DCI
# ---------------------------------------------------------------------------
def sent_candidates(tables, count, rnti_index, es_n0_db, rng):
    payload = rng.integers(0, 2, (count, far.PAYLOAD)).astype(np.uint8)
    bits = chains.dci_encode(payload, far.RNTIS[rnti_index], tables.E)
    llr = channel.llr_bytes(bits, es_n0_db, rng)
    slot, _ = ratercv.recover(llr.astype(np.int64), tables.K, tables.N)
    return payload, slot


def test_real_dci_is_found_not_false():
    tables = far.dci_tables(216)
    rng = np.random.default_rng(SEED + 1)
    payload, slot = sent_candidates(tables, 20, 2, 4.0, rng)
    modes = {"crc": far.BP_CRC, "off": None}
    empty = np.zeros(20, dtype=bool)
    counts, _ = far.measure(slot, empty, tables, modes=modes, sent=(payload, np.full(20, 2)))

    with_bp = counts["crc"]
    assert (with_bp.bp_found | with_bp.scl_found).all()
    assert not with_bp.false.any()
    assert (with_bp.bp_words[with_bp.bp_found] >= 1).all()
    assert (with_bp.scl_words[with_bp.bp_found] == 0).all()

    scl_only = counts["off"]
    assert scl_only.scl_found.all() and not scl_only.false.any()
    assert (scl_only.bp_words == 0).all()
    assert (scl_only.scl_words >= 1).all()
    assert (scl_only.scl_tests >= 1).all()
    assert with_bp.recount_errors == 0 and scl_only.recount_errors == 0


def test_recount_catches_a_lost_bp_report(monkeypatch):
    tables = far.dci_tables(216)
    rng = np.random.default_rng(SEED + 3)
    payload, slot = sent_candidates(tables, 10, 0, 4.0, rng)
    decode = bp.bp_decode_batch

    def losing(*args, **kwargs):
        result = decode(*args, **kwargs)
        result.found = np.zeros_like(result.found)
        return result

    monkeypatch.setattr(far.bp, "bp_decode_batch", losing)
    counts, _ = far.measure(slot, np.zeros(10, dtype=bool), tables, modes={"crc": far.BP_CRC},
                            sent=(payload, np.zeros(10, dtype=np.int64)))
    assert counts["crc"].recount_errors >= 10


def test_report_on_wrong_candidate_is_false():
    tables = far.dci_tables(864)
    rng = np.random.default_rng(SEED + 2)
    payload, slot = sent_candidates(tables, 10, 1, 0.0, rng)
    modes = {"crc": far.BP_CRC, "off": None}

    # the same DCIs declared as noise, then as sent to another RNTI
    for sent in (None, (payload, np.zeros(10, dtype=np.int64))):
        counts, _ = far.measure(slot, np.zeros(10, dtype=bool), tables, modes=modes, sent=sent)
        for mode in counts.values():
            reported = mode.bp_found | mode.scl_found
            assert reported.all()
            assert np.array_equal(mode.false, reported)
