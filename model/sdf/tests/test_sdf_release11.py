"""Release 1.1 model functions against independent computations: the event filter's vote
(6.3) against a brute-force count and its special cases, the decisions and hysteresis (6.2),
the trip-latency bound (6.4) on steps, the data filter with per-output offset sets (5.5), and
the Manchester decoder (4.3) on lines coded by the test modulator (sdf_mod2.manchester) and
sampled at the clock with jitter, in both conventions, at P = 8 and above, with decode errors."""

import itertools

import numpy as np
import pytest

import sdf_mod2 as mod2
import sdf_model as model


# ------------------------------------------------------------------ event filter
def brute_vote(overs, unders, window, threshold):
    flag = False
    out = []
    history = [(False, False)] * window  # before the start: neither
    for over, under in zip(overs, unders):
        history = history[1:] + [(over, under)]
        n_over = len([h for h in history if h[0]])
        n_under = len([h for h in history if h[1]])
        if n_over >= threshold:
            flag = True
        elif n_under >= threshold:
            flag = False
        out.append(flag)
    return out


@pytest.mark.parametrize("window", [1, 2, 3, 5, 8, 17, 31, 32])
def test_vote_matches_brute_force(window):
    rng = np.random.default_rng(window)
    for threshold in sorted({1, 2, (window + 1) // 2, window - 1, window} - {0}):
        if threshold > window:
            continue
        kind = rng.integers(0, 3, 600)  # 0 neither, 1 over, 2 under
        overs = list(kind == 1)
        unders = list(kind == 2)
        assert model.vote(overs, unders, window, threshold) == brute_vote(overs, unders, window, threshold)


def test_vote_w1_t1_is_hysteresis():
    rng = np.random.default_rng(5)
    kind = rng.integers(0, 3, 400)
    overs, unders = list(kind == 1), list(kind == 2)
    assert model.vote(overs, unders, 1, 1) == model.hysteresis_flag(overs, unders)


def test_vote_glitch_rejected_and_set_wins():
    # one over among unders never sets with T = 2
    overs = [False] * 10 + [True] + [False] * 10
    unders = [not o for o in overs]
    assert not any(model.vote(overs, unders, 5, 2))
    # T = 2 of W = 4: two overs and two unders in the window: setting wins
    overs = [True, True, False, False]
    unders = [False, False, True, True]
    assert model.vote(overs, unders, 4, 2) == [False, True, True, True]
    # clears after T unders
    assert model.vote(overs + [False], unders + [True], 4, 3) == [False, False, False, False, False]


def test_vote_rejects_bad_settings():
    with pytest.raises(ValueError):
        model.vote([True], [False], 4, 5)
    with pytest.raises(ValueError):
        model.vote([True], [False], 33, 1)


def test_decisions_table():
    assert model.decisions(100, 100, -100, 10) == (True, False, False, True)
    assert model.decisions(89, 100, -100, 10) == (False, True, False, True)
    assert model.decisions(90, 100, -100, 10) == (False, False, False, True)
    assert model.decisions(-100, 100, -100, 10) == (False, True, True, False)
    assert model.decisions(-90, 100, -100, 10) == (False, True, False, False)
    assert model.decisions(-89, 100, -100, 10) == (False, True, False, True)
    # extreme thresholds and hysteresis, 18-bit exact arithmetic
    assert model.decisions(-32768, -32768, 32767, 65535) == (True, False, True, False)


def test_comparator_live_bypass_equals_release10():
    rng = np.random.default_rng(3)
    bits = rng.integers(0, 2, 3000)
    for order, ratio in itertools.product([1, 2, 3], [1, 4, 7, 32]):
        full = ratio**order
        sets = (full // 3, -full // 4, full // 10)
        old = model.comparator(bits, order, ratio, sets[0], sets[1], sets[2])
        new = model.comparator_live(bits, order, ratio, sets)
        assert old == new


@pytest.mark.parametrize("order,ratio,window,threshold", [(1, 1, 1, 1), (3, 16, 4, 3), (2, 32, 32, 32), (3, 5, 9, 5)])
def test_trip_bound_on_steps(order, ratio, window, threshold):
    full = ratio**order
    for step in range(200, 200 + 2 * ratio + 1):
        bits = np.r_[np.zeros(step, dtype=np.int64), np.ones(order * ratio + (threshold + 2) * ratio + 10, dtype=np.int64)]
        out = model.comparator_live(bits, order, ratio, (full, -full - 1, 0), evf_hi=(window, threshold))
        trips = [k for (_m, _v, hi, _lo, k) in out if hi]
        assert trips, "no trip"
        bound = model.trip_bound(step, order, ratio, threshold)
        assert trips[0] <= bound
        # with a full-scale threshold the trip is at the T-th full window after the step
        first_full = min(k for (_m, _v, _hi, _lo, k) in out if k >= step + order * (ratio - 1))
        assert trips[0] == first_full + (threshold - 1) * ratio
        assert bound - trips[0] < ratio


def test_comparator_live_per_output_sets():
    rng = np.random.default_rng(9)
    bits = rng.integers(0, 2, 2000)
    order, ratio = 2, 8

    def sets(m):
        return (20, -20, 5) if m < 100 else (2, -2, 0)

    out = model.comparator_live(bits, order, ratio, sets)
    values = model.decimated_raw(model.pm1(bits), order, ratio)
    hi = lo = False
    for (m, v, f_hi, f_lo, _k) in out:
        thr_hi, thr_lo, hyst = sets(m)
        assert v == values[m]
        hi = True if v >= thr_hi else (False if v < thr_hi - hyst else hi)
        lo = True if v <= thr_lo else (False if v > thr_lo + hyst else lo)
        assert (f_hi, f_lo) == (hi, lo)


def test_data_filter_per_output_sets():
    rng = np.random.default_rng(11)
    bits = rng.integers(0, 2, 4000)
    order, ratio = 3, 16

    def sets(m):
        return (1000 * m, m % 7)

    out = model.data_filter(bits, order, ratio, sets)
    raw = model.decimated_raw(model.pm1(bits), order, ratio)
    for m, data, sat, _first, _k in out:
        ofs, shift = sets(m)
        value = (int(raw[m]) - ofs) >> shift
        clamped = max(-32768, min(32767, value))
        assert (data, sat) == (clamped, clamped != value)


# ------------------------------------------------------------------ Manchester
def sample_line(levels, half_ps, phase_ps, clk_ps=12500, jitter=None, rng=None):
    """First-flop values at every clk edge of a Manchester line (levels per half bit, each
    half_ps long from phase_ps), and its transitions [(t, level)]."""
    total = phase_ps + half_ps * len(levels)
    edges = np.arange(1, total // clk_ps + 1)
    times = edges * clk_ps
    if jitter:
        times = times + rng.integers(-jitter, jitter + 1, len(times))
    index = np.clip((times - phase_ps) // half_ps, -1, len(levels) - 1)
    values = np.where(index < 0, 0, levels[np.maximum(index, 0)])
    trans = []
    for i in range(1, len(values)):
        if values[i] != values[i - 1]:
            trans.append((int(edges[i]), int(values[i])))
    return trans


@pytest.mark.parametrize("period", [8, 9, 16, 33, 100, 255])
@pytest.mark.parametrize("ckpol", [0, 1])
def test_manchester_decode_round_trip(period, ckpol):
    rng = np.random.default_rng(period * 2 + ckpol)
    bits = rng.integers(0, 2, 600).astype(np.uint8)
    bits[100:140] = 1  # runs: boundary transitions between equal bits
    bits[200:260] = 0
    levels = mod2.manchester(bits, one_rises=(ckpol == 0))
    half_ps = period * 12500 // 2
    trans = sample_line(levels, half_ps, 3001, jitter=3000, rng=rng)
    decoded, errors = model.manchester_decode(trans, period, ckpol, start=1)
    values = [b for _s, b in decoded]
    assert not errors
    # the first bits may be lost before lock; then every bit, in order
    assert len(values) >= len(bits) - 3
    offset = len(bits) - len(values)
    assert values == list(bits[offset:])
    spacing = np.diff([s for s, _b in decoded])
    assert spacing.min() >= -(-3 * period // 4)


def test_manchester_rate_tolerance_at_p8():
    rng = np.random.default_rng(1)
    bits = rng.integers(0, 2, 400).astype(np.uint8)
    for modulator_cycles in (7.0, 7.5, 8.0, 8.5, 9.0):
        levels = mod2.manchester(bits)
        half_ps = int(modulator_cycles * 12500 / 2) & ~1
        trans = sample_line(levels, half_ps, 1001)
        decoded, errors = model.manchester_decode(trans, 8, 0, start=1)
        assert not errors, modulator_cycles
        values = [b for _s, b in decoded]
        assert values == list(bits[len(bits) - len(values) :]) and len(values) >= 396


def test_manchester_decode_errors():
    rng = np.random.default_rng(2)
    bits = rng.integers(0, 2, 300).astype(np.uint8)
    skips = (50, 120, 121, 200)
    levels = mod2.manchester(bits, skip=skips)
    period = 16
    trans = sample_line(levels, period * 12500 // 2, 777)
    decoded, errors = model.manchester_decode(trans, period, 0, start=1)
    assert 1 <= len(errors) <= len(skips)
    # every error is flagged within a bit period and a quarter of the last good mid-bit edge
    mids = [s for s, _b in decoded]
    for t_err in errors:
        before = max(s for s in mids if s < t_err)
        assert t_err == before + (5 * period) // 4 + 1
    # the bits decoded are the source's bits at their positions
    decoded_set = {s: b for s, b in decoded}
    half = period / 2
    for s, b in decoded_set.items():
        index = int(round((s * 12500 - 777) / 12500 / period - 0.5))
        assert bits[index] == b


def test_manchester_constant_line_gives_nothing():
    assert model.manchester_decode([], 8, 0, start=1) == ([], [])
    # a lone transition only becomes q
    assert model.manchester_decode([(50, 1)], 8, 0, start=1) == ([], [])
    # transitions before EN are not seen
    assert model.manchester_decode([(10, 1), (18, 0)], 8, 0, start=30) == ([], [])


def test_manchester_encoder():
    assert list(mod2.manchester([1, 0, 1])) == [0, 1, 1, 0, 0, 1]
    assert list(mod2.manchester([1, 0], one_rises=False)) == [1, 0, 0, 1]
    assert list(mod2.manchester([1, 0], skip=(1,))) == [0, 1, 1, 1]
