# ---------------------------------------------------------------------------
# test_quant.py : adaptive quantization study self-checks
# ---------------------------------------------------------------------------
import numpy as np
import pytest

from tmg_model import channel, construct, quant, ratercv

SEED = 8800
RESET = ratercv.TARGET_RESET
LONG = quant.RUNS["long"]
SHORT = quant.RUNS["short"]


# ---------------------------------------------------------------------------
# Synthetic reports
# ---------------------------------------------------------------------------
def gap_entry(float_rates, fixed_rates, codewords=4000, linked=False, E=216):
    """One grid whose adaptive c = 4, 8, 16 curves are fixed_rates and mode 0 the float."""
    snrs = [0.0, 0.5, 1.0, 1.5]
    chosen = quant.configs(E, linked, ())
    points = []
    for key in range(len(snrs)):
        point = {"codewords": codewords, "float": round(float_rates[key] * codewords)}
        for config in chosen:
            rates = fixed_rates if config[1] else float_rates
            shifts = np.zeros(quant.SHIFT_COUNT, dtype=np.int64)
            shifts[2] = codewords
            point[config] = {"errors": round(rates[key] * codewords), "shifts": shifts}
        points.append(point)
    return {"snrs": snrs, "points": points, "configs": chosen}


def test_gap_crossings_hand_case():
    # float crosses 1e-2 at 0.5 dB, the adaptive curve at 1.0 dB
    entry = gap_entry([0.1, 0.01, 0.001, 0.0001], [0.5, 0.1, 0.01, 0.001])
    gap, float_at = quant.gap_of(entry, (4, 1, RESET))
    assert float_at == pytest.approx(0.5) and gap == pytest.approx(0.5)
    gap, _ = quant.gap_of(entry, (4, 0, 0))
    assert gap == pytest.approx(0.0)
    # halfway on a log scale between 1e-1 and 1e-3
    entry = gap_entry([0.1, 0.001, 0.0001, 0.0001], [0.1, 0.001, 0.0001, 0.0001])
    assert quant.gap_of(entry, (4, 1, RESET))[1] == pytest.approx(0.25)


def test_gap_target_fails_on_a_miss():
    report = {"gaps": {(216, False): gap_entry([0.1, 0.01, 0.001, 0.0001],
                                               [0.1, 0.01, 0.001, 0.0001]),
                       (864, False): gap_entry([0.1, 0.01, 0.001, 0.0001],
                                               [0.2, 0.02, 0.002, 0.0002], E=864)}}
    lines, failures = quant.gap_lines(report, LONG)
    assert failures == []
    assert sum(" pass " in line for line in lines) == 6

    # 0.31 dB above the float crossing at E = 864
    report["gaps"][(864, False)] = gap_entry([0.1, 0.01, 0.001, 0.0001],
                                             [0.2, 0.03, 0.005, 0.0005], E=864)
    gap, _ = quant.gap_of(report["gaps"][(864, False)], (8, 1, RESET))
    assert 0.25 < gap < 0.40
    _, failures = quant.gap_lines(report, LONG)
    assert len(failures) == 3 and all("E=864" in reason for reason in failures)
    # within the short run's slack, but a clear miss still fails it
    assert quant.gap_lines(report, SHORT)[1] == []
    report["gaps"][(864, False)] = gap_entry([0.1, 0.01, 0.001, 0.0001],
                                             [0.5, 0.1, 0.02, 0.01], E=864)
    assert len(quant.gap_lines(report, SHORT)[1]) == 3


def test_gap_not_measured_fails():
    report = {"gaps": {(216, False): gap_entry([0.1, 0.01, 0.001, 0.0001],
                                               [0.5, 0.4, 0.3, 0.2])}}
    _, failures = quant.gap_lines(report, LONG)
    assert len(failures) == 3 and "not measured" in failures[0]


def test_untargeted_points_never_fail():
    report = {"gaps": {(108, False): gap_entry([0.1, 0.01, 0.001, 0.0001],
                                               [0.5, 0.4, 0.3, 0.2], E=108),
                       (864, True): gap_entry([0.1, 0.01, 0.001, 0.0001],
                                              [0.5, 0.4, 0.3, 0.2], linked=True, E=864)}}
    assert quant.gap_lines(report, LONG)[1] == []


def bp_report(resolved, iters, false=0, total=1000):
    cell = {"resolved": resolved, "iters": iters, "false": false, "scl_errors": 1,
            "shifts": np.bincount([2], minlength=quant.SHIFT_COUNT)}
    return {"bp": {216: {"snrs": [0.0], "rates": [1e-3], "point": 0.0,
                         "counts": {"codewords": total, 0: dict(cell), RESET: dict(cell)}}}}


def test_bp_target_limits():
    assert quant.bp_lines(bp_report(800, 6400), LONG, ())[1] == []
    assert len(quant.bp_lines(bp_report(799, 6000), LONG, ())[1]) == 1
    assert len(quant.bp_lines(bp_report(800, 6401), LONG, ())[1]) == 1
    assert len(quant.bp_lines(bp_report(900, 4000, false=1), LONG, ())[1]) == 1
    assert quant.bp_lines(bp_report(760, 6400), SHORT, ())[1] == []
    assert len(quant.bp_lines(bp_report(700, 6400), SHORT, ())[1]) == 1
    missing = {"bp": {864: {"snrs": [0.0], "rates": [0.0], "point": None}}}
    assert len(quant.bp_lines(missing, LONG, ())[1]) == 1


# ---------------------------------------------------------------------------
# Demapper bytes and work items
# ---------------------------------------------------------------------------
def test_minus_128_reads_as_minus_127():
    tables = quant.code_tables(216)
    rng = np.random.default_rng(SEED)
    data = rng.integers(-128, 128, (20, 216))
    data[:, :40] = -128
    clipped = np.maximum(data, -127)
    for mode in (0, 1):
        first = ratercv.recover(data, tables.K, tables.N, quant=mode, with_shift=True)
        second = ratercv.recover(clipped, tables.K, tables.N, quant=mode, with_shift=True)
        assert all(np.array_equal(a, b) for a, b in zip(first, second))


def test_configs():
    assert quant.configs(216, False, ()) == tuple(
        [(c, 0, 0) for c in quant.SCALES] + [(c, 1, RESET) for c in quant.SCALES])
    linked = quant.configs(864, True, (4, 16))
    assert {config[0] for config in linked} == set(quant.LINKED_SCALES)
    study = quant.configs(216, False, (6, RESET, 16))
    assert len(study) == len(set(study)) == 4 * len(quant.SCALES)


def test_linked_recovery_uses_both_buffers():
    tables = quant.code_tables(864)
    rng = np.random.default_rng(SEED)
    payload, llr, second = quant.transmit(864, 10, -9.0, rng, True, quant.RNTIS[0])
    slot, empty, shift = quant.recover(tables, llr, second, 16, 1, RESET)
    primary = channel.quantize(llr, 16).astype(np.int64)
    linked = channel.quantize(second, 16).astype(np.int64)
    expected = ratercv.recover(primary, tables.K, tables.N, linked_bytes=linked, quant=1,
                               with_shift=True)
    assert np.array_equal(slot, expected[0]) and np.array_equal(shift, expected[2])
    alone = ratercv.recover(primary, tables.K, tables.N, quant=1, with_shift=True)
    assert not np.array_equal(slot, alone[0])


def test_gap_chunk_at_high_snr():
    # at 3 dB above the E = 216 operating point every decoder finds every DCI
    chosen = quant.configs(216, False, (4,))
    key, counts = quant.run_chunk((quant.GAP, 216, False, 0, 2.0, 40, SEED, 1, chosen))
    assert key == (quant.GAP, 216, False, 0)
    assert counts["codewords"] == 40 and counts["float"] == 0
    for config in chosen:
        assert counts[config]["errors"] == 0
        assert counts[config]["shifts"].sum() == 40
    # c = 16 bytes are four times c = 4 bytes, so the mean puts s two higher
    low = np.flatnonzero(counts[(4, 1, RESET)]["shifts"])
    high = np.flatnonzero(counts[(16, 1, RESET)]["shifts"])
    assert abs(high.mean() - low.mean() - 2) <= 1


def test_gap_chunk_counts_a_wrong_rnti_as_an_error(monkeypatch):
    # the decoders search the four RNTIs; reporting the payload under another
    # RNTI is an error
    chosen = ((4, 0, 0),)
    _, right = quant.run_chunk((quant.GAP, 216, False, 0, 2.0, 20, SEED, 1, chosen))
    monkeypatch.setattr(quant, "correct",
                        lambda found, payload, rnti, sent, index:
                        found & (payload == sent).all(axis=1) & (rnti == index + 1))
    _, wrong = quant.run_chunk((quant.GAP, 216, False, 0, 2.0, 20, SEED, 1, chosen))
    assert right[(4, 0, 0)]["errors"] == 0 and wrong[(4, 0, 0)]["errors"] == 20
    assert wrong["float"] == 20


def test_bp_chunk_at_high_snr():
    _, counts = quant.run_chunk((quant.BP_POINT, 216, False, 0, 2.0, 40, SEED, 0, (RESET,)))
    for target in (0, RESET):
        assert counts[target]["resolved"] >= 38 and counts[target]["false"] == 0
        assert counts[target]["scl_errors"] == 0
    assert counts[0]["shifts"][-ratercv.SHIFT_MIN] == 40


def test_shift_helpers():
    shifts = np.array([1, 0, 2, 3, 0, 0, 4])
    assert quant.end_share(shifts) == 0.5
    entry = {"snrs": [0.0, 0.5, 1.0], "points": [{"c": {"shifts": shifts * k}} for k in (1, 2, 3)]}
    at, chosen = quant.shifts_near(entry, "c", 0.6)
    assert at == 0.5 and np.array_equal(chosen, shifts * 2)


# ---------------------------------------------------------------------------
# Rate recovery against the rule written out one position at a time
# ---------------------------------------------------------------------------
def scalar_recover(primary, linked, K, N, quant_mode, target):
    E = len(primary)
    if E >= N:
        source = [j % N for j in range(E)]
    elif 16 * K <= 7 * E:
        source = [j + N - E for j in range(E)]
    else:
        source = list(range(E))
    byte_max, add_max = (127, 511) if quant_mode else (31, 31)
    accumulator = [0] * N
    total = 0
    for buffer in [primary] + ([linked] if linked is not None else []):
        for j, value in enumerate(buffer):
            value = max(-byte_max, min(byte_max, int(value)))
            total += abs(value)
            k = source[j]
            accumulator[k] = max(-add_max, min(add_max, accumulator[k] + value))

    shift = 0
    if quant_mode:
        shift = -2
        for j in range(-2, 5):
            if 4 * total >= min(E, N) * target * 2 ** (j + 2):
                shift = j
    received = set(source)
    slot = [0] * N
    for k in range(N):
        v = accumulator[k]
        if shift > 0:
            c = (abs(v) + (1 << (shift - 1))) >> shift
            c = c if v >= 0 else -c
        else:
            c = v * 2 ** -shift
        c = max(-31, min(31, c))
        if k not in received:
            c = 0 if E < N and 16 * K <= 7 * E else 31
        d = construct.SUBBLOCK_PATTERN[32 * k // N] * (N // 32) + k % (N // 32)
        slot[d] = c
    empty = sum(1 for k in received
                if slot[construct.SUBBLOCK_PATTERN[32 * k // N] * (N // 32) + k % (N // 32)]) < K
    return slot, empty, shift


@pytest.mark.parametrize("K, E, N", [(64, 108, 128), (64, 216, 256), (40, 100, 128),
                                     (64, 864, 512), (32, 40, 64)])
def test_recover_matches_the_written_rule(K, E, N):
    rng = np.random.default_rng(SEED + E)
    for trial in range(24):
        level = [1, 3, 8, 30, 128][trial % 5]
        primary = np.clip(np.round(rng.normal(0, level, E)), -128, 127).astype(np.int64)
        linked = None
        if trial % 3 == 0:
            linked = np.clip(np.round(rng.normal(0, level, E)), -128, 127).astype(np.int64)
        if trial % 4 == 1:
            primary[rng.choice(E, E // 3, replace=False)] = 0
        for mode in (0, 1):
            target = int(rng.integers(0, 32)) if trial % 2 else RESET
            slot, empty, shift = ratercv.recover(primary, K, N, linked_bytes=linked,
                                                 quant=mode, target=target, with_shift=True)
            expected = scalar_recover(primary, linked, K, N, mode, target)
            assert slot.tolist() == expected[0], (trial, mode)
            assert (bool(empty), int(shift)) == expected[1:], (trial, mode)
