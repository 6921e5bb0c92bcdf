# ---------------------------------------------------------------------------
# test_far.py : false-report measurement self-checks
# ---------------------------------------------------------------------------
import numpy as np
import pytest

from tmg_model import bp, chains, channel, crc, far, ratercv, scl_fixed

SEED = 9100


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
    entry = {"candidates": 4, "bp_iters": 40, "bp_words": 32, "bp_tests": 128,
             "scl_words": 2, "scl_tests": 8, "bp_false": 0, "scl_false": 0}
    figures = far.figures(entry, final_bits=16)
    assert figures["bp_words"] == 8.0
    assert figures["bp_tests"] == 32.0
    assert figures["bp_bound"] == 32.0 / 2 ** 24
    assert figures["scl_bound"] == 2.0 / 2 ** 24
    assert figures["scl_final"] == 2.0 / 2 ** 16
    assert figures["false"] == 0


def test_verdict_fails_on_any_report():
    clean = {"candidates": 10, "bp_false": 0, "scl_false": 0, "recount_errors": 0}
    assert far.verdict({("awgn", 216, "crc"): clean})[0]
    for field in ("bp_false", "scl_false", "recount_errors"):
        entry = dict(clean, **{field: 1})
        passed, reasons = far.verdict({("awgn", 216, "crc"): clean,
                                       ("uniform", 864, "both"): entry})
        assert not passed and len(reasons) == 1
    assert not far.verdict({("awgn", 216, "crc"): dict(clean, candidates=0)})[0]


# ---------------------------------------------------------------------------
# Counts against the single-job model and its trace
# ---------------------------------------------------------------------------
def scalar_bp_words(slot, tables, settings):
    result = bp.bp_decode(slot, tables, far.RNTIS, settings)
    words = set()
    for step in result.trace:
        if settings.term != bp.TERM_CRC and not step.g_pass:
            continue
        words.add(tuple(step.u[p] for p in tables.info_positions))
    return result.iters, len(words)


def scalar_scl_tests(slot, tables):
    """Paths and RNTI tests of the last CRC leaf, from the single-job trace."""
    result = scl_fixed.decode_scl(slot, tables, far.LIST_SIZE, list(far.RNTIS))
    last = int(tables.info_positions[-1])
    sorts = [event for event in result.trace if event.kind == "sort"
             and event.leaf.start <= last < event.leaf.start + event.leaf.size]
    if not sorts:
        return 0, 0
    paths = sorts[-1].paths
    return len(paths), sum(popcount(path.alive) for path in paths)


@pytest.mark.parametrize("E", [216, 864])
def test_counts_match_single_job_trace(E):
    tables = far.dci_tables(E)
    rng = np.random.default_rng(SEED + E)
    slot = far.noise_candidates(far.AWGN, tables, 60, rng)
    counts, final_bits = far.measure(slot, tables)
    assert final_bits == 16

    # some that reach the last CRC leaf and some that die before it
    reached = np.flatnonzero(counts["crc"].scl_words > 0)
    died = np.flatnonzero(counts["crc"].scl_words == 0)
    assert reached.size and died.size
    chosen = list(reached[:2]) + list(died[:1])

    for job in chosen:
        for name, settings in far.MODES.items():
            iters, words = scalar_bp_words(slot[job], tables, settings)
            mode = counts[name]
            assert mode.bp_iters[job] == iters
            assert mode.bp_words[job] == words
            assert mode.bp_tests[job] == words * len(far.RNTIS)
        paths, tests = scalar_scl_tests(slot[job], tables)
        assert counts["crc"].scl_words[job] == paths
        assert counts["crc"].scl_tests[job] == tests
    assert (counts["crc"].scl_words <= far.LIST_SIZE).all()
    assert counts["crc"].recount_errors == 0


def test_narrowed_rnti_masks_are_counted():
    # At E = 108 the scrambled parity bits are split over several leaves, so a
    # path can reach the last one with only some of its RNTIs alive.
    tables = far.dci_tables(108)
    _, slot = sent_candidates(tables, 60, 1, 1.0, np.random.default_rng(1))
    final = far.scl_final(slot, tables, far.RNTIS)
    assert final.final_bits == 4
    reached = np.flatnonzero(final.words > 0)
    assert reached.size
    for job in reached:
        assert (final.words[job], final.tests[job]) == scalar_scl_tests(slot[job], tables)
    assert (final.tests[reached] < final.words[reached] * len(far.RNTIS)).any()


def test_final_check_decoder_leaves_results_unchanged():
    tables = far.dci_tables(216)
    rng = np.random.default_rng(SEED)
    slot = far.noise_candidates(far.UNIFORM, tables, 300, rng)
    model = scl_fixed.decode_scl_batch(slot, tables, far.LIST_SIZE, list(far.RNTIS))
    final = far.scl_final(slot, tables, far.RNTIS)
    for name in ("found", "payload", "rnti_index", "metric", "early_stop", "internal_error"):
        assert np.array_equal(getattr(final.result, name), getattr(model, name)), name
    assert np.array_equal(final.survivors, model.found)
    assert (final.tests <= final.words * len(far.RNTIS)).all()


def test_uniform_candidates_saturate():
    tables = far.dci_tables(864)
    slot = far.noise_candidates(far.UNIFORM, tables, 50, np.random.default_rng(SEED))
    assert slot.shape == (50, tables.N)
    assert np.abs(slot).max() == 31
    assert (np.abs(slot) == 31).mean() > 0.5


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
    counts, _ = far.measure(slot, tables, modes=modes, sent=(payload, np.full(20, 2)))

    with_bp = counts["crc"]
    assert (with_bp.bp_found | with_bp.scl_found).all()
    assert not with_bp.false.any()
    assert (with_bp.bp_words[with_bp.bp_found] >= 1).all()
    assert (with_bp.scl_words[with_bp.bp_found] == 0).all()

    scl_only = counts["off"]
    assert scl_only.scl_found.all() and not scl_only.false.any()
    assert (scl_only.bp_tests == 0).all()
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
    counts, _ = far.measure(slot, tables, modes={"crc": far.BP_CRC},
                            sent=(payload, np.zeros(10, dtype=np.int64)))
    assert counts["crc"].recount_errors >= 10


def test_report_on_wrong_candidate_is_false():
    tables = far.dci_tables(864)
    rng = np.random.default_rng(SEED + 2)
    payload, slot = sent_candidates(tables, 10, 1, 0.0, rng)
    modes = {"crc": far.BP_CRC, "off": None}

    # the same DCIs declared as noise, then as sent to another RNTI
    for sent in (None, (payload, np.zeros(10, dtype=np.int64))):
        counts, _ = far.measure(slot, tables, modes=modes, sent=sent)
        for mode in counts.values():
            reported = mode.bp_found | mode.scl_found
            assert reported.all()
            assert np.array_equal(mode.false, reported)
