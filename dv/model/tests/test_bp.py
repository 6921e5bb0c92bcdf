# ---------------------------------------------------------------------------
# test_bp.py : bit-exact BP pass self-checks
# ---------------------------------------------------------------------------
import numpy as np
import pytest
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrPolarEncode import nrPolarEncode
from py3gpp.nrRateMatchPolar import nrRateMatchPolar

from tmg_model import bp, chains, channel, codecon, construct, crc, ratercv

SEED = 7300
RNTI = 0x4601
OTHER_RNTI = 0x1234


def dci_tables(A, E):
    N = construct.select_n(A + 24, E, 9)
    return codecon.build_tables(codecon.JOB_DCI, N.bit_length() - 1, A + 24, E)


def pbch_tables():
    return codecon.build_tables(codecon.JOB_PBCH, 9, 56, chains.PBCH_E)


def clean_slot(bits, tables, magnitude=100):
    llr = np.where(np.asarray(bits) == 0, magnitude, -magnitude)
    slot, _ = ratercv.recover(llr, tables.K, tables.N)
    return slot


def noisy_slots(tables, A, E, snr, count, rng, rnti=RNTI):
    payload = rng.integers(0, 2, (count, A)).astype(np.uint8)
    bits = chains.dci_encode(payload, rnti, E)
    slot, _ = ratercv.recover(channel.llr_bytes(bits, snr, rng).astype(np.int64),
                              tables.K, tables.N)
    return payload, slot


# ---------------------------------------------------------------------------
# Plain min-sum reference
# ---------------------------------------------------------------------------
def minsum_reference(ch, frozen, count):
    """Textbook min-sum round trips with 63 clipping, on float arrays."""
    N = len(ch)
    n = N.bit_length() - 1
    left = np.zeros((n + 2, N))
    right = np.zeros((n + 2, N))
    left[n + 1] = ch
    right[1] = np.where(frozen, 63.0, 0.0)

    def f(a, b):
        return np.sign(a) * np.sign(b) * np.minimum(np.abs(a), np.abs(b))

    out = []
    for _ in range(count):
        for s in range(n, 0, -1):
            h = 1 << (s - 1)
            top = np.array([i for i in range(N) if not i & h])
            bottom = top + h
            left[s, top] = np.clip(f(left[s + 1, top], left[s + 1, bottom] + right[s, bottom]),
                                   -63, 63)
            left[s, bottom] = np.clip(f(right[s, top], left[s + 1, top]) + left[s + 1, bottom],
                                      -63, 63)
        for s in range(1, n + 1):
            h = 1 << (s - 1)
            top = np.array([i for i in range(N) if not i & h])
            bottom = top + h
            right[s + 1, top] = np.clip(f(right[s, top], left[s + 1, bottom] + right[s, bottom]),
                                        -63, 63)
            right[s + 1, bottom] = np.clip(f(right[s, top], left[s + 1, top]) + right[s, bottom],
                                           -63, 63)
        u = ((left[1] < 0) & ~np.asarray(frozen)).astype(int)
        x = ((left[n + 1] + right[n + 1]) < 0).astype(int)
        out.append((list(u), list(x)))
    return out


# ---------------------------------------------------------------------------
# Arithmetic
# ---------------------------------------------------------------------------
def test_check_function_rounds_on_magnitude():
    assert bp.check(1, 5, 8) == 1
    assert bp.check(1, 5, 7) == 0
    assert bp.check(-1, 5, 8) == -1
    assert bp.check(-3, -40, 12) == 2          # (3 * 12 + 8) >> 4
    assert bp.check(0, -40, 16) == 0
    for a in range(-70, 71, 7):
        for b in range(-70, 71, 5):
            assert bp.check(a, b, 16) == np.sign(a) * np.sign(b) * min(abs(a), abs(b))
            assert bp.check(a, b, 12) == -bp.check(-a, b, 12)


def test_message_saturation_limits():
    assert bp.sat(bp.check(63, 63, 16) + 63) == 63
    assert bp.sat(-126) == -63
    assert bp.sat(62) == 62

    rng = np.random.default_rng(SEED)
    tables = dci_tables(40, 864)
    _, slot = noisy_slots(tables, 40, 864, 2.0, 1, rng)
    core = bp.ScalarCore(bp.bp_shift(slot[0], 0), tables.frozen, tables.n_log, 16)
    reached = False
    for _ in range(4):
        core.step()
        for s in range(1, tables.n_log + 2):
            assert max(abs(v) for v in core.left[s]) <= 63
            assert max(abs(v) for v in core.right[s]) <= 63
        reached |= any(abs(v) == 63 for s in range(2, tables.n_log + 2)
                       for v in core.right[s])
    assert reached, "no internal message reached the limit"


def test_two_point_graph_by_hand():
    """N = 2, u_0 frozen: every message worked out from the table of section 7.1."""
    core = bp.ScalarCore([-5, 7], [True, False], 1, 12)
    u, x = core.step()
    assert core.left[1] == [-4, 3]      # g(-5, 7) and g(63, -5) + 7
    assert core.right[2] == [5, -4]     # g(63, 7) and g(63, -5) + 0
    assert u == [0, 0] and x == [0, 0]


@pytest.mark.parametrize("shift, table", [
    (0, {1: 1, 2: 2, 31: 31}),
    (1, {1: 1, 2: 1, 3: 2, 4: 2, 5: 3, 31: 16}),
    (2, {1: 0, 2: 1, 3: 1, 5: 1, 6: 2, 31: 8}),
])
def test_shift_rounds_symmetrically(shift, table):
    for value, expected in table.items():
        assert bp.bp_shift([value], shift)[0] == expected
        assert bp.bp_shift([-value], shift)[0] == -expected
    assert bp.bp_shift([0], shift)[0] == 0


def test_shift_out_of_range_is_rejected():
    with pytest.raises(ValueError):
        bp.bp_shift([1], 4)


# ---------------------------------------------------------------------------
# Core against the plain min-sum reference
# ---------------------------------------------------------------------------
@pytest.mark.parametrize("log2n", [5, 6, 7, 8, 9])
def test_scale_16_is_plain_min_sum(log2n):
    rng = np.random.default_rng(SEED + log2n)
    N = 1 << log2n
    frozen = rng.random(N) < 0.5
    ch = rng.integers(-31, 32, N)
    ours = bp.bp_core_iterations(ch, frozen, log2n, 16, 6)
    reference = minsum_reference(ch, frozen, 6)
    assert ours == reference


def test_scaling_changes_the_messages():
    """A scale below 16 must not give the min-sum result (the scale reaches the PEs)."""
    rng = np.random.default_rng(SEED + 20)
    tables = dci_tables(40, 216)
    _, slot = noisy_slots(tables, 40, 216, -1.0, 1, rng)
    plain = bp.ScalarCore(slot[0], tables.frozen, tables.n_log, 16)
    scaled = bp.ScalarCore(slot[0], tables.frozen, tables.n_log, 11)
    plain.step()
    scaled.step()
    assert plain.left[1] != scaled.left[1]


# ---------------------------------------------------------------------------
# Noise-free codewords
# ---------------------------------------------------------------------------
@pytest.mark.parametrize("A, E", [(12, 108), (40, 216), (40, 864), (64, 432), (140, 1728),
                                  (20, 54)])
@pytest.mark.parametrize("term", [bp.TERM_G, bp.TERM_CRC, bp.TERM_BOTH])
def test_noise_free_dci_resolves(A, E, term):
    rng = np.random.default_rng(SEED + A + E)
    tables = dci_tables(A, E)
    payload = rng.integers(0, 2, (3, A)).astype(np.uint8)
    slot = clean_slot(chains.dci_encode(payload, RNTI, E), tables)
    for row in range(3):
        result = bp.bp_decode(slot[row], tables, [OTHER_RNTI, RNTI], term=term, shift=1)
        assert result.cls == bp.CLASS_RESOLVED
        assert result.found and result.rnti_idx == 1
        assert np.array_equal(result.payload, payload[row])
        assert result.iters == len(result.trace) <= 2
        assert result.trace[0].flips == tables.K


def test_noise_free_from_py3gpp_resolves():
    """DCI with repetition and PBCH, both encoded by py3gpp."""
    rng = np.random.default_rng(SEED + 1)
    A, E = 40, 864
    tables = dci_tables(A, E)
    payload = rng.integers(0, 2, A).astype(np.uint8)
    prefixed = np.concatenate([np.ones(24, dtype=int), payload])
    block = nrCRCEncode(prefixed, "24C", RNTI)[24:, 0]
    encoded = nrPolarEncode(block, E, nmax=9, iil=True)
    bits = nrRateMatchPolar(encoded, A + 24, E)
    result = bp.bp_decode(clean_slot(bits, tables), tables, [RNTI])
    assert result.found and np.array_equal(result.payload, payload)

    tables = pbch_tables()
    payload = rng.integers(0, 2, 32).astype(np.uint8)
    block = nrCRCEncode(payload.astype(int), "24C")[:, 0]
    bits = nrRateMatchPolar(nrPolarEncode(block, chains.PBCH_E, nmax=9, iil=True), 56,
                            chains.PBCH_E)
    for shift in (0, 1, 2):
        result = bp.bp_decode(clean_slot(bits, tables), tables, shift=shift)
        assert result.found and result.rnti_idx == 0
        assert np.array_equal(result.payload, payload)


def test_decisions_of_a_clean_codeword():
    """On a clean codeword u_1 is the transmitted u and x_1 its transform."""
    rng = np.random.default_rng(SEED + 2)
    tables = dci_tables(40, 216)
    code = chains.dci_code(40, 216)
    payload = rng.integers(0, 2, (1, 40)).astype(np.uint8)
    block = crc.dci_attach(payload, RNTI)
    u = construct.place_bits(code, block[:, construct.interleaver_pattern(64)])[0]
    x = construct.polar_transform(u)
    ch = np.where(x == 0, 16, -16)
    (u1, x1), = bp.bp_core_iterations(ch, tables.frozen, tables.n_log, 12, 1)
    assert u1 == list(u) and x1 == list(x)


# ---------------------------------------------------------------------------
# All-zero input
# ---------------------------------------------------------------------------
def test_weak_input_with_shift_2_is_not_run():
    """Every LLR in [-1, +1] becomes 0 with a shift of 2, so BP must not decode it."""
    rng = np.random.default_rng(SEED + 3)
    tables = pbch_tables()
    slot = rng.integers(-1, 2, tables.N)
    slot[0] = 1
    result = bp.bp_decode(slot, tables, shift=2)
    assert result.cls == bp.CLASS_NOT_RUN and result.iters == 0
    assert not result.found and result.trace == []
    assert not result.payload.any()
    batch = bp.bp_decode_batch(slot[None, :], tables, shift=2)
    assert batch.cls[0] == bp.CLASS_NOT_RUN and batch.iters[0] == 0

    kept = bp.bp_decode(slot, tables, shift=1, iter_cap=3)
    assert kept.cls != bp.CLASS_NOT_RUN and kept.iters >= 1

    zero = bp.bp_decode(np.zeros(tables.N, dtype=int), tables, shift=0)
    assert zero.cls == bp.CLASS_NOT_RUN and not zero.found


# ---------------------------------------------------------------------------
# Termination rules
# ---------------------------------------------------------------------------
def wrong_rnti_slot():
    """A clean DCI checked against an RNTI it was not sent to: G passes, CRC never."""
    rng = np.random.default_rng(SEED + 4)
    tables = dci_tables(40, 216)
    payload = rng.integers(0, 2, (1, 40)).astype(np.uint8)
    return tables, clean_slot(chains.dci_encode(payload, RNTI, 216), tables)[0]


def test_g_mode_converges_on_a_wrong_rnti():
    tables, slot = wrong_rnti_slot()
    result = bp.bp_decode(slot, tables, [OTHER_RNTI], term=bp.TERM_G)
    assert result.cls == bp.CLASS_CONVERGED and result.iters == 1
    assert result.trace[0].g_pass and result.trace[0].crc_pass == 0


def test_stable_count_converges():
    tables, slot = wrong_rnti_slot()
    for stable in (1, 2, 5):
        result = bp.bp_decode(slot, tables, [OTHER_RNTI], term=bp.TERM_CRC, stable=stable,
                              osc=0, noprog=0, iter_cap=63)
        assert result.cls == bp.CLASS_CONVERGED
        assert result.iters == stable + 1
        assert [it.flips for it in result.trace[1:]] == [0] * stable


def test_no_progress_count_ends_unconverged():
    tables, slot = wrong_rnti_slot()
    result = bp.bp_decode(slot, tables, [OTHER_RNTI], term=bp.TERM_BOTH, stable=0, osc=0,
                          noprog=3, iter_cap=63)
    assert result.cls == bp.CLASS_UNCONVERGED and result.iters == 5


def test_iteration_cap_ends_unconverged():
    tables, slot = wrong_rnti_slot()
    for cap in (1, 7, 63):
        result = bp.bp_decode(slot, tables, [OTHER_RNTI], term=bp.TERM_BOTH, stable=0, osc=0,
                              noprog=0, iter_cap=cap)
        assert result.cls == bp.CLASS_UNCONVERGED and result.iters == cap


def test_resolution_wins_over_the_cap():
    tables, slot = wrong_rnti_slot()
    result = bp.bp_decode(slot, tables, [OTHER_RNTI, RNTI], iter_cap=1)
    assert result.cls == bp.CLASS_RESOLVED and result.rnti_idx == 1


def replay_termination(trace, K, settings):
    """Class and iteration count from the trace alone, by a second reading of 7.5."""
    info_history = []
    flips_seen = []
    stable = oscillation = noprog = 0
    for it in trace:
        t = it.t
        stable = stable + 1 if it.flips == 0 else 0
        same = len(info_history) >= 2 and info_history[-2] == it.u
        oscillation = oscillation + 1 if (t >= 3 and it.flips > 0 and same) else 0
        noprog = 0 if t == 1 or it.flips < min(flips_seen) else noprog + 1
        flips_seen.append(it.flips)
        info_history.append(it.u)
        # a CRC pass counts only with the G-matrix test or an unchanged word
        crc = it.crc_pass != 0 and (it.g_pass or (t > 1 and it.flips == 0))
        if settings.term == bp.TERM_CRC and crc:
            return bp.CLASS_RESOLVED, t
        if settings.term != bp.TERM_CRC and crc and it.g_pass:
            return bp.CLASS_RESOLVED, t
        if settings.term == bp.TERM_G and it.g_pass:
            return bp.CLASS_CONVERGED, t
        if 0 < settings.stable <= stable:
            return bp.CLASS_CONVERGED, t
        if 0 < settings.osc <= oscillation:
            return bp.CLASS_OSCILLATION, t
        if t == settings.iter_cap or 0 < settings.noprog <= noprog:
            return bp.CLASS_UNCONVERGED, t
    raise AssertionError("trace ended without a class")


def test_every_class_is_reached_and_replays():
    """Noisy DCIs: each class occurs, and the trace explains every class."""
    rng = np.random.default_rng(SEED + 5)
    tables = dci_tables(40, 216)
    settings = bp.BpSettings(term=bp.TERM_BOTH, iter_cap=20, scale=12, shift=1, stable=3,
                             osc=2, noprog=5)
    seen = set()
    for snr in (-4.0, -3.0, -1.0, 1.0):
        _, slot = noisy_slots(tables, 40, 216, snr, 16, rng)
        for row in range(slot.shape[0]):
            result = bp.bp_decode(slot[row], tables, [RNTI], settings=settings)
            seen.add(result.cls)
            assert replay_termination(result.trace, tables.K, settings) == (result.cls,
                                                                             result.iters)
            for it in result.trace:
                assert it.g_pass == (list(construct.polar_transform(np.array(it.u)))
                                     == it.x)
    assert {bp.CLASS_RESOLVED, bp.CLASS_CONVERGED, bp.CLASS_OSCILLATION,
            bp.CLASS_UNCONVERGED} <= seen


def test_oscillation_rule_fires_on_a_period_two_pattern():
    """Find an oscillating job, then check that O = 0 turns the rule off."""
    rng = np.random.default_rng(SEED + 6)
    tables = dci_tables(40, 216)
    settings = bp.BpSettings(term=bp.TERM_BOTH, iter_cap=40, scale=12, shift=1, stable=0,
                             osc=2, noprog=0)
    _, slot = noisy_slots(tables, 40, 216, -3.0, 100, rng)
    batch = bp.bp_decode_batch(slot, tables, [RNTI], settings=settings)
    oscillating = np.flatnonzero(batch.cls == bp.CLASS_OSCILLATION)
    assert oscillating.size, "no oscillating job in the sample"
    row = int(oscillating[0])
    result = bp.bp_decode(slot[row], tables, [RNTI], settings=settings)
    assert result.cls == bp.CLASS_OSCILLATION
    trace = result.trace
    t = result.iters
    info = tables.info_positions
    for back in (0, 1):
        now = [trace[t - 1 - back].u[p] for p in info]
        before = [trace[t - 3 - back].u[p] for p in info]
        assert now == before and trace[t - 1 - back].flips > 0
    off = bp.bp_decode(slot[row], tables, [RNTI], settings=settings, osc=0)
    assert off.cls != bp.CLASS_OSCILLATION and off.iters > t


def test_crc_mode_may_resolve_without_g():
    """In CRC mode a CRC pass is enough; in both mode the same job goes on."""
    rng = np.random.default_rng(SEED + 7)
    tables = dci_tables(40, 216)
    _, slot = noisy_slots(tables, 40, 216, 0.0, 200, rng)
    loose = bp.BpSettings(term=bp.TERM_CRC, iter_cap=30, scale=12, shift=1, stable=0, osc=0,
                          noprog=0)
    crc_only = bp.bp_decode_batch(slot, tables, [RNTI], settings=loose)
    both = bp.bp_decode_batch(slot, tables, [RNTI], settings=loose, term=bp.TERM_BOTH)
    earlier = np.flatnonzero(crc_only.found & (~both.found | (both.iters > crc_only.iters)))
    assert earlier.size, "no CRC-only resolution in the sample"
    row = int(earlier[0])
    result = bp.bp_decode(slot[row], tables, [RNTI], settings=loose)
    assert result.found and not result.trace[-1].g_pass
    assert result.trace[-1].flips == 0 and result.iters > 1
    assert result.iters == crc_only.iters[row]


def test_crc_pass_counts_only_with_g_or_an_unchanged_word():
    """Iterations whose CRC passes while G fails and the word changed go on.

    The rule before this one resolved at the first CRC pass in CRC mode.
    """
    rng = np.random.default_rng(SEED + 8)
    tables = dci_tables(40, 216)
    loose = bp.BpSettings(term=bp.TERM_CRC, iter_cap=30, scale=12, shift=1, stable=0, osc=0,
                          noprog=0)
    passed_over = 0
    for snr in (-1.0, 0.0, 1.0):
        _, slot = noisy_slots(tables, 40, 216, snr, 60, rng)
        for row in range(slot.shape[0]):
            result = bp.bp_decode(slot[row], tables, [RNTI], settings=loose)
            for it in result.trace[:-1]:
                assert not (it.crc_pass and (it.g_pass or (it.t > 1 and it.flips == 0)))
                passed_over += it.crc_pass != 0
            last = result.trace[-1]
            if result.found:
                assert last.crc_pass and (last.g_pass or (last.t > 1 and last.flips == 0))
    assert passed_over > 0, "no CRC pass without G or an unchanged word in the sample"


def test_first_iteration_is_never_unchanged():
    """A word whose CRC passes at t = 1 while G fails resolves at t = 2 at the earliest."""
    rng = np.random.default_rng(SEED + 9)
    tables = dci_tables(40, 216)
    _, slot = noisy_slots(tables, 40, 216, 4.0, 200, rng)
    u, x = bp.bp_core_batch(slot, tables.frozen, tables.n_log, 12, 1)
    g_pass = (construct.polar_transform(u[0]) == x[0]).all(axis=-1)
    targets = bp._targets(tables, [RNTI])
    rows = [row for row in np.flatnonzero(~g_pass)
            if bp.crc_test(u[0, row, tables.info_positions], tables, targets)]
    assert rows, "no word with its CRC passing before G at t = 1"
    for row in rows:
        result = bp.bp_decode(slot[row], tables, [RNTI], term=bp.TERM_CRC, scale=12, shift=0)
        assert result.trace[0].crc_pass and not result.trace[0].g_pass
        assert result.trace[0].flips == tables.K and result.iters > 1


def test_rnti_index_is_the_lowest_passing():
    tables, slot = wrong_rnti_slot()
    result = bp.bp_decode(slot, tables, [OTHER_RNTI, RNTI, 0x7777, RNTI])
    assert result.found and result.rnti_idx == 1
    assert result.trace[-1].crc_pass == 0b1010


# ---------------------------------------------------------------------------
# Batch path against the scalar one
# ---------------------------------------------------------------------------
@pytest.mark.parametrize("log2n", [5, 7, 9])
def test_batch_core_matches_scalar(log2n):
    rng = np.random.default_rng(SEED + 30 + log2n)
    N = 1 << log2n
    frozen = rng.random(N) < 0.4
    ch = rng.integers(-31, 32, (4, N))
    u, x = bp.bp_core_batch(ch, frozen, log2n, 9, 5)
    for row in range(4):
        scalar = bp.bp_core_iterations(ch[row], frozen, log2n, 9, 5)
        for t, (su, sx) in enumerate(scalar):
            assert list(u[t, row]) == su and list(x[t, row]) == sx


CASES = [
    (40, 216, (-3.0, -1.0, 0.5),
     bp.BpSettings(term=bp.TERM_BOTH, iter_cap=20, scale=12, shift=1, stable=2, osc=2, noprog=4)),
    (40, 864, (-7.0, -5.0),
     bp.BpSettings(term=bp.TERM_CRC, iter_cap=9, scale=16, shift=0, stable=3, osc=0, noprog=0)),
    (100, 300, (0.0, 2.0),
     bp.BpSettings(term=bp.TERM_G, iter_cap=16, scale=7, shift=2, stable=0, osc=3, noprog=6)),
    (12, 108, (-2.0, 1.0),
     bp.BpSettings(term=bp.TERM_CRC, iter_cap=20, scale=14, shift=0, stable=2, osc=2, noprog=5)),
]


@pytest.mark.parametrize("A, E, snrs, settings", CASES)
def test_batch_decode_matches_scalar(A, E, snrs, settings):
    rng = np.random.default_rng(SEED + A + E)
    tables = dci_tables(A, E)
    rntis = [OTHER_RNTI, RNTI]
    for snr in snrs:
        _, slot = noisy_slots(tables, A, E, snr, 12, rng)
        batch = bp.bp_decode_batch(slot, tables, rntis, settings=settings)
        for row in range(slot.shape[0]):
            one = bp.bp_decode(slot[row], tables, rntis, settings=settings)
            assert (one.cls, one.iters, one.found, one.rnti_idx) == (
                batch.cls[row], batch.iters[row], batch.found[row], batch.rnti_idx[row])
            assert np.array_equal(one.payload, batch.payload[row])


def test_batch_decode_matches_scalar_for_pbch():
    rng = np.random.default_rng(SEED + 40)
    tables = pbch_tables()
    payload = rng.integers(0, 2, (16, 32)).astype(np.uint8)
    bits = chains.pbch_encode(payload)
    slot, _ = ratercv.recover(channel.llr_bytes(bits, -7.0, rng).astype(np.int64),
                              tables.K, tables.N)
    batch = bp.bp_decode_batch(slot, tables)
    for row in range(16):
        one = bp.bp_decode(slot[row], tables)
        assert (one.cls, one.iters, one.found) == (batch.cls[row], batch.iters[row],
                                                   batch.found[row])
        assert np.array_equal(one.payload, batch.payload[row])
        if one.found:
            assert np.array_equal(one.payload, payload[row])


def weak_pbch_slots(tables, count, rng, values=(-2, -1, 1, 2), twos=0, extra=8):
    """Slots of K + extra small values at received positions and no codeword,
    with twos of them +/-2."""
    data = np.zeros((count, tables.E), dtype=np.int64)
    for row in range(count):
        where = rng.choice(tables.N, tables.K + extra, replace=False)
        picked = rng.choice(np.array(values), tables.K + extra)
        picked[:twos] = 2 * rng.choice((-1, 1), twos)
        data[row, where] = picked
    slot, empty = ratercv.recover(data, tables.K, tables.N)
    assert not empty.any()
    return slot


@pytest.mark.parametrize("term, shift, bp_list, ones", [(bp.TERM_CRC, 0, 0, False),
                                                        (bp.TERM_CRC, 2, 0, False),
                                                        (bp.TERM_BOTH, 2, 0, True),
                                                        (bp.TERM_CRC, 2, 3, False)])
def test_all_zero_pbch_word_never_counts(term, shift, bp_list, ones):
    """The all-zero PBCH word passes CRC24C on any input, so its CRC test fails.

    Weak slots decide it at iterations 1 and 2, where the rule before this
    one resolved them as the all-zero MIB.
    """
    rng = np.random.default_rng(SEED + 45 + shift + 3 * term + bp_list)
    tables = pbch_tables()
    slot = weak_pbch_slots(tables, 8, rng, (-1, 1), 1) if ones else weak_pbch_slots(tables, 8, rng)
    settings = bp.BpSettings(term=term, iter_cap=20, scale=14, shift=shift, stable=2, osc=2,
                             noprog=5, bp_list=bp_list, amp=2, gate_flips=bp.FLIPS_MAX,
                             gate_conv=1, gate_osc=1)
    info = tables.info_positions
    batch = bp.bp_decode_batch(slot, tables, settings=settings)
    assert not batch.found.any()
    zero_words = 0
    for row in range(slot.shape[0]):
        one = bp.bp_decode(slot[row], tables, settings=settings)
        assert (one.cls, one.iters, one.found, one.extra) == (
            batch.cls[row], batch.iters[row], batch.found[row], batch.extra[row])
        for it in one.trace:
            if not np.asarray(it.u)[info].any():
                assert it.crc_pass == 0
                second = it.g_pass or (it.t > 1 and it.flips == 0)
                zero_words += second and (term == bp.TERM_CRC or it.g_pass)
    assert zero_words > 0, "no all-zero word with its second test passed in the sample"


def test_all_zero_word_rule_is_pbch_only():
    """The all-zero info word passes the PBCH CRC equation and fails DCI's."""
    pbch = pbch_tables()
    zeros = [0] * pbch.K
    assert int(pbch.constant) == 0
    assert bp.zero_word(zeros, pbch) and bp.crc_test(zeros, pbch, [0]) == 0
    dci = dci_tables(40, 216)
    assert not bp.zero_word([0] * dci.K, dci)
    assert int(dci.constant) != 0 and bp.crc_test([0] * dci.K, dci, [0]) == 0


# ---------------------------------------------------------------------------
# Reported payloads
# ---------------------------------------------------------------------------
def test_reported_payloads_pass_their_crc():
    rng = np.random.default_rng(SEED + 50)
    tables = dci_tables(40, 216)
    _, slot = noisy_slots(tables, 40, 216, -2.0, 200, rng)
    rntis = [OTHER_RNTI, RNTI]
    batch = bp.bp_decode_batch(slot, tables, rntis)
    assert batch.found.any()
    for row in np.flatnonzero(batch.found):
        rnti = rntis[batch.rnti_idx[row]]
        block = crc.dci_attach(batch.payload[row][None, :], rnti)
        assert crc.dci_check(block, rnti).all()
    assert not batch.internal_error.any()
