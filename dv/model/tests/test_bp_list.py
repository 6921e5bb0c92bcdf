# ---------------------------------------------------------------------------
# test_bp_list.py : BP list mode self-checks
# ---------------------------------------------------------------------------
import pathlib
import re
from dataclasses import replace
from fractions import Fraction

import numpy as np
import pytest

from tmg_model import bp, chains, channel, codecon, construct, ratematch, ratercv

SEED = 7410
RNTI = 0x4601
OTHER_RNTI = 0x1234
DEFS = pathlib.Path(__file__).resolve().parents[3] / "rtl" / "include" / "tmg_defs.vh"

LIST_SETTINGS = bp.BpSettings(term=bp.TERM_CRC, iter_cap=20, scale=14, bp_list=3, amp=12,
                              gate_flips=8, gate_conv=1, gate_osc=1)


def dci_tables(A, E):
    N = construct.select_n(A + 24, E, 9)
    return codecon.build_tables(codecon.JOB_DCI, N.bit_length() - 1, A + 24, E)


def noisy_slots(tables, A, E, snr, count, rng):
    payload = rng.integers(0, 2, (count, A)).astype(np.uint8)
    bits = chains.dci_encode(payload, RNTI, E)
    slot, _ = ratercv.recover(channel.llr_bytes(bits, snr, rng).astype(np.int64),
                              tables.K, tables.N)
    return payload, slot


# ---------------------------------------------------------------------------
# Generator against a plain implementation
# ---------------------------------------------------------------------------
def reference_d(seed, attempt, position, amp):
    """The generator written out on bit strings, MSB first."""
    value = ((attempt % 4) * 512 + position % 512) ^ seed
    for rotation, constant in ((5, 0x9E37), (9, 0x79B9), (3, 0x7F4A)):
        text = format(value, "016b")
        rotated = int(text[rotation:] + text[:rotation], 2)
        value = ((value + rotated) % 65536) ^ constant
    nibbles = [(value >> (4 * k)) & 15 for k in range(4)]
    first = nibbles[0] ^ nibbles[2]
    second = nibbles[1] ^ nibbles[3]
    triangle = first + second - 15
    magnitude = int(Fraction(abs(triangle) * amp, 16) + Fraction(1, 2))
    return magnitude if triangle >= 0 else -magnitude


@pytest.mark.parametrize("seed", [0x0000, 0xACE1, 0xFFFF, 0x1234])
@pytest.mark.parametrize("attempt", [1, 2, 3])
def test_generator_matches_reference(seed, attempt):
    for amp in (0, 1, 7, 8, 16, 31):
        d = bp.perturbation(seed, attempt, 512, amp)
        for position in (0, 1, 15, 16, 100, 255, 256, 511):
            assert d[position] == reference_d(seed, attempt, position, amp), \
                (seed, attempt, position, amp)


def test_generator_range_and_distribution():
    values = np.concatenate([bp.perturbation(seed, attempt, 512, 16)
                             for seed in range(0, 65536, 4099) for attempt in (1, 2, 3)])
    assert values.min() >= -15 and values.max() <= 15
    assert abs(values.mean()) < 0.3
    # the sum of two uniform nibbles is triangular: 0 about 16 times as likely as +-15
    counts = np.bincount(values + 15, minlength=31)
    assert counts[15] > 8 * max(counts[0], counts[30], 1)
    assert np.abs(bp.perturbation(0x5A5A, 3, 512, 31)).max() <= 29
    assert not bp.perturbation(0xACE1, 1, 512, 0).any()


def test_generator_depends_on_attempt_and_seed():
    base = bp.perturbation(0xACE1, 1, 512, 16)
    assert (base != bp.perturbation(0xACE1, 2, 512, 16)).mean() > 0.5
    assert (base != bp.perturbation(0xACE2, 1, 512, 16)).mean() > 0.5
    # N below 512 takes the first N values of the same sequence
    assert np.array_equal(bp.perturbation(0xACE1, 1, 128, 16), base[:128])


def test_constants_match_shared_definitions():
    text = DEFS.read_text()

    def value(name):
        match = re.search(rf"{name}\s*=\s*(?:\d+'([dhb]))?([0-9A-Fa-f_]+)", text)
        assert match, name
        base = {"d": 10, "h": 16, "b": 2, None: 10}[match.group(1)]
        return int(match.group(2).replace("_", ""), base)

    rounds = tuple((value(f"BP_HASH_ROT{k}"), value(f"BP_HASH_C{k}")) for k in (1, 2, 3))
    assert rounds == bp.HASH_ROUNDS
    assert value("BP_AMP_RESET") == bp.RESET_AMP
    assert value("BP_SEED_RESET") == bp.RESET_SEED
    assert value("BP_GATE_FLIPS_RESET") == bp.RESET_GATE_FLIPS
    assert value("BP_GATE_CONV_RESET") == bp.RESET_GATE_CONV
    assert value("BP_GATE_OSC_RESET") == bp.RESET_GATE_OSC


# ---------------------------------------------------------------------------
# Fixed positions against rate matching
# ---------------------------------------------------------------------------
def rate_matching_fixed(N, E, K):
    """Codeword positions that bit selection never transmits."""
    sent = np.zeros(N, dtype=bool)
    sent[construct.subblock_indices(N)[ratematch.buffer_positions(K, E, N)]] = True
    return ~sent


CODES = [(32, 20, 12), (64, 40, 30), (128, 108, 64), (128, 112, 49), (128, 100, 44),
         (256, 216, 64), (256, 160, 70), (256, 140, 64), (512, 432, 164), (512, 300, 164),
         (512, 512, 164), (512, 864, 64), (64, 64, 36), (128, 128, 64), (256, 128, 56)]


@pytest.mark.parametrize("N,E,K", CODES)
def test_fixed_positions_match_rate_matching(N, E, K):
    assert np.array_equal(bp.fixed_positions(N, E, K), rate_matching_fixed(N, E, K))


def test_fixed_positions_at_the_boundary():
    # 16 K = 7 E is puncturing, one more K is shortening
    N, E = 128, 112
    punctured = bp.fixed_positions(N, E, 49)
    shortened = bp.fixed_positions(N, E, 50)
    assert 16 * 49 == 7 * E
    assert construct.rate_matching_mode(49, E, N) == construct.PUNCTURING
    assert construct.rate_matching_mode(50, E, N) == construct.SHORTENING
    assert punctured.sum() == shortened.sum() == N - E
    assert np.array_equal(punctured, rate_matching_fixed(N, E, 49))
    assert np.array_equal(shortened, rate_matching_fixed(N, E, 50))
    assert not np.array_equal(punctured, shortened)


def test_perturb_keeps_fixed_positions_and_saturates():
    rng = np.random.default_rng(SEED)
    for N, E, K in ((256, 160, 70), (128, 108, 64)):
        llr = rng.integers(-31, 32, (3, N))
        fixed = bp.fixed_positions(N, E, K)
        llr[:, fixed] = 31 if 16 * K > 7 * E else 0
        moved = bp.perturb(llr, 0xACE1, 2, 31, fixed)
        d = bp.perturbation(0xACE1, 2, N, 31)
        assert np.array_equal(moved[:, fixed], llr[:, fixed])
        assert np.array_equal(moved[:, ~fixed], np.clip(llr + d, -31, 31)[:, ~fixed])
        assert np.abs(moved).max() <= 31


# ---------------------------------------------------------------------------
# Gate
# ---------------------------------------------------------------------------
def test_gate_decisions():
    closed = bp.BpSettings(gate_flips=0, gate_conv=0, gate_osc=0)
    opened = bp.BpSettings(gate_flips=5, gate_conv=1, gate_osc=1)
    for cls in (bp.CLASS_NOT_RUN, bp.CLASS_RESOLVED, bp.CLASS_WATCHDOG):
        assert not bp.gate_allows(opened, cls, 0)
    assert bp.gate_allows(opened, bp.CLASS_CONVERGED, 60)
    assert not bp.gate_allows(closed, bp.CLASS_CONVERGED, 0)
    assert bp.gate_allows(opened, bp.CLASS_OSCILLATION, 60)
    assert not bp.gate_allows(closed, bp.CLASS_OSCILLATION, 0)
    assert bp.gate_allows(opened, bp.CLASS_UNCONVERGED, 5)
    assert not bp.gate_allows(opened, bp.CLASS_UNCONVERGED, 6)
    assert bp.gate_allows(closed, bp.CLASS_UNCONVERGED, 0)
    assert not bp.gate_allows(closed, bp.CLASS_UNCONVERGED, 1)


def run_noisy(settings, count=40, E=216, snr=-1.5):
    rng = np.random.default_rng(SEED)
    tables = dci_tables(40, E)
    payload, slot = noisy_slots(tables, 40, E, snr, count, rng)
    results = [bp.bp_decode(slot[j], tables, [RNTI, OTHER_RNTI], settings=settings)
               for j in range(count)]
    return tables, payload, slot, results


def test_attempts_follow_the_gate():
    tables, payload, slot, results = run_noisy(LIST_SETTINGS)
    extra_seen = 0
    for job, result in enumerate(results):
        assert [a.attempt for a in result.attempts] == list(range(result.extra + 1))
        assert result.trace[-1].attempt == result.extra
        for previous in result.attempts[:-1]:
            assert previous.cls != bp.CLASS_RESOLVED
            assert bp.gate_allows(LIST_SETTINGS, previous.cls, previous.min_flips)
        last = result.attempts[-1]
        assert (last.cls, last.iters) == (result.cls, result.iters)
        if result.found:
            assert np.array_equal(result.payload, payload[job])
        elif result.extra < LIST_SETTINGS.bp_list:
            assert not bp.gate_allows(LIST_SETTINGS, last.cls, last.min_flips)
        # every attempt's trace counts iterations from 1
        for attempt in result.attempts:
            steps = [it.t for it in result.trace if it.attempt == attempt.attempt]
            assert steps == list(range(1, attempt.iters + 1))
            first = next(it for it in result.trace if it.attempt == attempt.attempt)
            assert first.flips == tables.K
        extra_seen += result.extra
    assert extra_seen > 0, "no job took an extra attempt; the check saw nothing"


def test_list_off_is_the_single_pass():
    tables, _, slot, results = run_noisy(replace(LIST_SETTINGS, bp_list=0), count=15)
    for job, result in enumerate(results):
        assert result.extra == 0 and all(it.attempt == 0 for it in result.trace)
        single = bp.bp_decode(slot[job], tables, [RNTI, OTHER_RNTI],
                              settings=replace(LIST_SETTINGS, bp_list=0, amp=0, gate_flips=0))
        assert (single.cls, single.iters, single.found) == (result.cls, result.iters,
                                                            result.found)


def test_closed_gate_runs_one_attempt():
    closed = replace(LIST_SETTINGS, gate_flips=0, gate_conv=0, gate_osc=0)
    _, _, _, results = run_noisy(closed, count=20)
    for result in results:
        # only an unconverged pass with no flips at all could open the gate
        assert result.extra == 0 or result.attempts[0].min_flips == 0


def test_attempt_uses_the_perturbed_input():
    tables, _, slot, results = run_noisy(LIST_SETTINGS, count=20)
    job = next(j for j, r in enumerate(results) if r.extra >= 1)
    result = results[job]
    ch = bp.bp_shift(bp.perturb(slot[job], LIST_SETTINGS.seed, 1, LIST_SETTINGS.amp,
                                bp.fixed_positions(tables.N, tables.E, tables.K)),
                     LIST_SETTINGS.shift)
    expected = bp.bp_core_iterations(ch, tables.frozen, tables.n_log, LIST_SETTINGS.scale,
                                     result.attempts[1].iters)
    trace = [it for it in result.trace if it.attempt == 1]
    for (u, x), it in zip(expected, trace):
        assert (list(u), list(x)) == (list(it.u), list(it.x))


def test_start_attempt_repeats_the_tail():
    tables, _, slot, results = run_noisy(LIST_SETTINGS, count=40)
    checked = 0
    for job, result in enumerate(results):
        for start in range(1, result.extra + 1):
            resumed = bp.bp_decode(slot[job], tables, [RNTI, OTHER_RNTI],
                                   settings=LIST_SETTINGS, start_attempt=start)
            assert (resumed.cls, resumed.iters, resumed.found, resumed.extra) == \
                (result.cls, result.iters, result.found, result.extra)
            tail = [it for it in result.trace if it.attempt >= start]
            assert [(it.attempt, it.t, it.flips, it.g_pass, it.crc_pass) for it in tail] == \
                [(it.attempt, it.t, it.flips, it.g_pass, it.crc_pass) for it in resumed.trace]
            checked += 1
    assert checked > 0
    with pytest.raises(ValueError):
        bp.bp_decode(slot[0], tables, [RNTI], settings=replace(LIST_SETTINGS, bp_list=1),
                     start_attempt=2)


def test_all_zero_rule_only_on_the_first_attempt():
    tables = dci_tables(40, 216)
    zero = np.zeros(tables.N, dtype=np.int64)
    first = bp.bp_decode(zero, tables, [RNTI], settings=LIST_SETTINGS)
    assert (first.cls, first.iters, first.extra) == (bp.CLASS_NOT_RUN, 0, 0)
    resumed = bp.bp_decode(zero, tables, [RNTI], settings=LIST_SETTINGS, start_attempt=1)
    assert resumed.iters > 0 and resumed.extra >= 1


@pytest.mark.parametrize("E,snr", [(108, 2.0), (216, -1.0), (864, -7.0)])
def test_batch_matches_scalar(E, snr):
    rng = np.random.default_rng(SEED + E)
    tables = dci_tables(40, E)
    _, slot = noisy_slots(tables, 40, E, snr, 30, rng)
    noise = ratercv.recover(rng.integers(-20, 21, (10, E)), tables.K, tables.N)[0]
    slot = np.concatenate([slot, noise])
    for start in (0, 1):
        batch = bp.bp_decode_batch(slot, tables, [RNTI, OTHER_RNTI], settings=LIST_SETTINGS,
                                   start_attempt=start)
        for job in range(len(slot)):
            scalar = bp.bp_decode(slot[job], tables, [RNTI, OTHER_RNTI],
                                  settings=LIST_SETTINGS, start_attempt=start)
            assert (scalar.cls, scalar.iters, scalar.found, scalar.extra,
                    scalar.total_iters, scalar.attempts[-1].min_flips) == \
                (batch.cls[job], batch.iters[job], batch.found[job], batch.extra[job],
                 batch.total_iters[job], batch.min_flips[job]), (E, start, job)
            assert np.array_equal(scalar.payload, batch.payload[job])
            assert scalar.rnti_idx == batch.rnti_idx[job]


# ---------------------------------------------------------------------------
# Gate study against the gated run
# ---------------------------------------------------------------------------
@pytest.mark.parametrize("flips,conv,osc", [(0, 0, 0), (4, 1, 1), (12, 0, 1), (64, 1, 0)])
def test_study_evaluation_matches_the_gated_run(flips, conv, osc, monkeypatch):
    from tmg_model import bp_list
    monkeypatch.setattr(bp_list, "STUDY_AMPS", (3,))
    rng = np.random.default_rng(SEED)
    code = (bp_list.DCI, 216)
    tables = bp_list.code_tables(code)
    payload, rnti_index, slot, empty = bp_list.sent_candidates(code, tables, -1.0, 60, rng)
    settings = replace(bp_list.SETTINGS, amp=3)

    def correct(result):
        found = result.found & ~empty
        right = found & (result.payload == payload).all(axis=1)
        right &= result.rnti_idx == rnti_index
        return right, found & ~right

    arrays = bp_list.study_arrays(slot, ~empty, tables, bp_list.RNTIS, settings, correct)
    arrays = {name: value[0] if name != "decoded" else value for name, value in arrays.items()}
    attempt, total, right, false = bp_list.evaluate(arrays, flips, conv, osc)
    gated = replace(settings, gate_flips=flips, gate_conv=conv, gate_osc=osc)
    result = bp.bp_decode_batch(slot, tables, bp_list.RNTIS, settings=gated)
    expected_right, expected_false = correct(result)
    decoded = ~empty
    assert np.array_equal(attempt[decoded], result.extra[decoded])
    assert np.array_equal(total[decoded], result.total_iters[decoded])
    assert np.array_equal(right, expected_right) and np.array_equal(false, expected_false)


def synthetic_totals(bp_list, handed_single, handed_list, noise_extra, iters=6):
    ending = np.zeros(2 + len(bp_list.FLIP_BINS), dtype=np.int64)
    totals = {}
    for code in bp_list.SENT_CODES + (bp_list.PBCH_CODE,):
        resolved = 1000 - handed_list
        totals[(bp_list.SENT, code, 0)] = {
            "count": 1000, "empty": 0, "extra": 0, "extra_squares": 0, "iters": 0,
            "first_iters": 0, "false": 0, "classes": np.zeros(6), "endings": ending,
            "extra_by_ending": ending, "single_resolved": 1000 - handed_single,
            "list_resolved": resolved, "single_to_scl": handed_single,
            "list_to_scl": handed_list, "resolved_iters": iters * resolved,
            "single_resolved_iters": 5 * (1000 - handed_single), "rescued_by_ending": ending}
    for E in bp_list.NOISE_ES:
        extra = int(noise_extra * 1000)
        totals[(bp_list.NOISE, (bp_list.DCI, E), 0)] = {
            "count": 1000, "empty": 0, "extra": extra, "extra_squares": 3 * extra,
            "iters": 9000, "first_iters": 9000, "false": 0, "classes": np.zeros(6),
            "endings": ending, "extra_by_ending": ending}
    return totals


def test_list_report_verdicts():
    from tmg_model import bp_list
    points = {code: {"point": 0.0, "snrs": [0.0], "rates": [0.01]}
              for code in bp_list.SENT_CODES + ((bp_list.DCI, 108), bp_list.PBCH_CODE)}
    run = bp_list.RUNS["long"]
    cases = [((200, 140, 0.2), (True, True)),     # 30 % fewer, noise within
             ((200, 141, 0.2), (False, True)),    # the cut alone missed
             ((200, 100, 0.3), (False, False)),   # noise above its limit
             ((200, 100, 0.2, 9), (False, True))]   # iterations above 8, a known miss
    for arguments, (passed, cut_only) in cases:
        totals = synthetic_totals(bp_list, *arguments)
        _, got_passed, got_cut_only = bp_list.report(points, totals, run, bp_list.SETTINGS)
        assert got_passed == passed, arguments
        if not passed:
            assert got_cut_only == cut_only, arguments
    # the short run's slack lets a figure pass within three standard errors
    totals = synthetic_totals(bp_list, 200, 145, 0.2)
    assert not bp_list.report(points, totals, run, bp_list.SETTINGS)[1]
    assert bp_list.report(points, totals, bp_list.RUNS["short"], bp_list.SETTINGS)[1]
