"""Envelope demodulator model against its specification's tables and against float64
references: scipy.signal.sosfilt and scipy.signal.hilbert within the bound of section 9.4, the
CORDIC bound of 7.4, and the end-to-end defect line of each demodulator mode."""

import math

import numpy as np
import pytest
from scipy import signal

import env_defs as d
import env_design as ds
import env_model as m

FS = ds.FS


# ------------------------------------------------------------------ definitions (4)
def test_rnd_sat():
    assert m.rnd(3, 1) == 2 and m.rnd(-3, 1) == -1 and m.rnd(5, 0) == 5
    assert m.rnd(-(1 << 21), 22) == 0 and m.rnd(-(1 << 21) - 1, 22) == -1
    assert m.sat(1 << 19, 20) == ((1 << 19) - 1, True)
    assert m.sat(-(1 << 19) - 1, 20) == (-(1 << 19), True)
    assert m.sat(100, 20) == (100, False)


# ------------------------------------------------------------------ Hilbert FIR (5.4)
def test_hilbert_taps_match_formula_and_table():
    assert [d.hilbert_tap(k) for k in d.HIL_K] == list(d.HIL_TABLE)


def test_hilbert_gain_figures():
    g = [ds.hilbert_gain(f * FS) for f in np.linspace(0.05, 0.45, 801)]
    assert 0.978 <= min(g)
    assert abs(ds.hilbert_gain(0.02 * FS) - 0.59) < 0.01
    assert abs(ds.hilbert_gain(0.015 * FS) - 0.46) < 0.01
    assert abs(ds.hilbert_gain(0.01 * FS) - 0.32) < 0.01
    assert abs(ds.HIL_ERR_GAIN - 2.05) < 0.01


def test_hilbert_gain_max_figure():
    # specification 5.4: at most 1.0054 over 0.05 fs .. 0.45 fs (the figure was 1.001 before
    # the specification was corrected from the tap table)
    g = [ds.hilbert_gain(f * FS) for f in np.linspace(0.05, 0.45, 801)]
    assert max(g) <= 1.0054 + 5e-5
    assert max(g) > 1.0050


# ------------------------------------------------------------------ CORDIC (7.4)
def test_cordic_constants():
    assert abs(d.COR_K - 1.6467602) < 1e-7
    assert round(2 ** 23 / d.COR_K) == d.COR_C


def test_cordic_bound():
    rng = np.random.default_rng(7)
    pts = [(a, b) for a in (0, 1, 2, 32767, 32768) for b in (0, 1, 2, 32767, 32768)]
    pts += [(int(a), int(b)) for a, b in rng.integers(0, 32769, size=(20000, 2))]
    pts += [(a, a) for a in range(0, 32769, 37)]
    pts += [(a, 3 * a // 7) for a in range(0, 32769, 41)]
    worst = 0.0
    for a, b in pts:
        e = abs(m.cordic(a, b) - 16 * math.hypot(a, b))
        worst = max(worst, e)
    assert worst <= d.COR_BOUND, worst


def test_cordic_clamp_is_a_saturation_event():
    run = m.ChannelRun()
    st = m.ChannelSettings(d.AMAG, 0, 0, 0, 1, 4)
    prof = m.profile([], [])
    sats = []
    for x in [-32768, 32767] * 40:
        _, sv, tr = run.sample(x, st, prof)
        sats.append(sv)
    # |I| = 32768 and a large Q give a magnitude above 2^19 - 1 once the line is filled
    assert any(sats[17:])


# ------------------------------------------------------------------ schedule (6.3, 6.4)
TABLE_63 = {
    (d.ABS, 0): (3, 11, 16), (d.ABS, 1): (12, 17, 22), (d.ABS, 2): (17, 22, 27),
    (d.ABS, 3): (22, 27, 32), (d.ABS, 4): (27, 32, 37),
    (d.SQR, 0): (7, 12, 17), (d.SQR, 1): (16, 21, 26), (d.SQR, 2): (21, 26, 31),
    (d.SQR, 3): (26, 31, 36), (d.SQR, 4): (31, 36, 41),
    (d.AMAG, 0): (30, 35, 40), (d.AMAG, 1): (30, 35, 40), (d.AMAG, 2): (30, 35, 40),
    (d.AMAG, 3): (30, 35, 40), (d.AMAG, 4): (34, 39, 44),
}


@pytest.mark.parametrize("mode,nbp", sorted(TABLE_63))
def test_cycles_per_sample_table(mode, nbp):
    for nlp in range(3):
        sch = m.schedule(mode, nbp, nlp)
        assert sch["T"] == TABLE_63[(mode, nbp)][nlp]
        assert sch["L"] == sch["T"] + 5
        assert sch["T"] <= 44 <= 50


def test_latency_table():
    for (mode, nbp, nlp), (e, t, lat) in {(d.ABS, 0, 0): (1, 3, 8), (d.ABS, 4, 2): (35, 37, 42),
                                          (d.SQR, 4, 2): (39, 41, 46),
                                          (d.AMAG, 2, 0): (28, 30, 35),
                                          (d.AMAG, 4, 2): (42, 44, 49)}.items():
        sch = m.schedule(mode, nbp, nlp)
        assert (sch["E"], sch["T"], sch["L"]) == (e, t, lat)
    assert m.schedule(d.AMAG, 4, 2)["ops"] == 38


# ------------------------------------------------------------------ against scipy (9.4)
def _chain_ref(x, st, bp, lp):
    """float64 reference of one run (quantized coefficients); returns u_ref, d_ref, f_ref."""
    s0 = 16.0 * np.asarray(x, dtype=float)
    u = signal.sosfilt(m.sos_of_ints(bp), s0) if bp else s0
    if st.mode == d.ABS:
        dr = np.abs(u)
    elif st.mode == d.SQR:
        dr = u * u / 2 ** 19
    else:
        a = np.abs(signal.hilbert(u))
        dr = np.concatenate([np.zeros(16), a[:-16]])
    f = signal.sosfilt(m.sos_of_ints(lp), dr) if lp else dr
    return u, dr, f


def _dec_ref(f, dd, shift):
    n = len(f) // dd
    return f[:n * dd].reshape(n, dd).sum(axis=1) / 2 ** shift


CONFIGS = [
    ("ABS", d.ABS, 4, 2, 8, 7), ("ABS", d.ABS, 2, 1, 1, 4), ("ABS", d.ABS, 0, 2, 4, 6),
    ("SQR", d.SQR, 4, 2, 8, 6), ("SQR", d.SQR, 1, 0, 1, 4),
]


@pytest.mark.parametrize("name,mode,nbp,nlp,dd,shift", CONFIGS)
def test_against_sosfilt(name, mode, nbp, nlp, dd, shift):
    bp = ds.design_bp(8000, 30000, nbp) if nbp else []
    lp = ds.design_lp(4000, nlp) if nlp else []
    prof = m.profile(bp, lp)
    x = ds.sine(6000, 17000, 0.35, noise=0.03, seed=nbp + 10 * nlp) + \
        ds.sine(6000, 3000, 0.1, seed=2)
    x = np.clip(x, -32768, 32767)
    st = m.ChannelSettings(mode, 0, nbp, nlp, dd, shift)
    outs, fins, sats, trs = m.run_channel(x, st, prof)
    assert not any(sats)
    u_ref, d_ref, f_ref = _chain_ref(x, st, bp, lp)
    u = np.array([t["u"] for t in trs], dtype=float)
    e_u = ds.cascade_round_bound(bp) if bp else 0.0
    assert np.abs(u - u_ref).max() <= e_u
    if mode == d.ABS:
        e_d = e_u
    else:
        e_d = 2 * np.abs(u_ref).max() * e_u / 2 ** 19 + e_u ** 2 / 2 ** 19 + 0.5
    dv = np.array([t["d"] for t in trs], dtype=float)
    assert np.abs(dv - d_ref).max() <= e_d
    lp_f = m.sos_of_ints(lp) if lp else []
    e_f = ds.l1_norm_impulse(lp_f) * e_d + (ds.cascade_round_bound(lp) if lp else 0.0)
    assert np.abs(np.array(fins, dtype=float) - f_ref).max() <= e_f
    y = np.array([o[0] for o in outs], dtype=float)
    y_ref = _dec_ref(f_ref, dd, shift)
    e_y = dd * e_f / 2 ** shift + 0.5
    print("\nsosfilt %s NBP %d NLP %d D %d S %d: |u - ref| %.2f <= %.2f Q19, |f - ref| %.2f <= %.2f"
          " Q19, |y - ref| %.3f <= %.3f LSB" % (name, nbp, nlp, dd, shift, np.abs(u - u_ref).max(),
                                                e_u, np.abs(np.array(fins, dtype=float) - f_ref).max(),
                                                e_f, np.abs(y - y_ref).max(), e_y))
    assert np.abs(y - y_ref).max() <= e_y, (np.abs(y - y_ref).max(), e_y)


@pytest.mark.parametrize("f_tone,nbp", [(25000.0, 0), (60000.0, 0), (4000.0, 0),
                                       (25000.0, 2)])
def test_amag_against_hilbert(f_tone, nbp):
    n = 8192
    bins = round(f_tone * n / FS)
    f_tone = bins * FS / n  # periodic in the record: the FFT-based ideal transformer is exact
    amp = 0.6
    x = ds.sine(n, f_tone, amp)
    bp = ds.design_bp(15000, 35000, nbp) if nbp else []
    prof = m.profile(bp, [])
    st = m.ChannelSettings(d.AMAG, 0, nbp, 0, 1, 4)
    outs, fins, sats, trs = m.run_channel(x, st, prof)
    assert not any(sats)
    u_ref, _, _ = _chain_ref(x, st, bp, [])
    # the ideal transformer on the second half, periodic once the band-pass transient is over
    half = n // 2
    a = np.abs(signal.hilbert(u_ref[half:]))
    d_ref = np.zeros(n)
    d_ref[half + 16:] = a[:-16]
    e_u = ds.cascade_round_bound(bp) if bp else 0.0
    a19 = np.abs(u_ref[half:]).max()
    e_v = e_u + 8.0
    e_q = 8.0 + ds.HIL_ERR_GAIN * e_v + abs(1 - ds.hilbert_gain(f_tone)) * a19
    e_d = e_v + e_q + d.COR_BOUND
    lo = half + 16
    err = np.abs(np.array(fins[lo:n - 64], dtype=float) - d_ref[lo:n - 64]).max()
    print("\nhilbert %.0f Hz NBP %d: |d - |hilbert(u)|| %.1f <= %.1f Q19" % (f_tone, nbp, err, e_d))
    assert err <= e_d, (err, e_d)
    y = np.array([o[0] for o in outs], dtype=float)
    assert np.abs(y[lo:n - 64] - d_ref[lo:n - 64] / 16).max() <= e_d / 16 + 0.5


# ------------------------------------------------------------------ decimation and flags (5.5)
def test_decimation_mean_and_first():
    prof = m.profile([], [])
    st = m.ChannelSettings(d.ABS, 0, 0, 0, 16, 8)
    x = [1000 + (i % 3) for i in range(64)]
    outs, fins, sats, trs = m.run_channel(x, st, prof)
    assert len(outs) == 4
    assert [o[1] & d.F_FIRST for o in outs] == [d.F_FIRST, 0, 0, 0]
    for k, (y, _) in enumerate(outs):
        assert y == m.rnd(sum(16 * v for v in x[16 * k:16 * k + 16]), 8)


def test_full_scale_steps_flag_sat():
    prof = m.profile([], [])
    x = ds.steps(64, 8, seed=1)
    outs, fins, sats, trs = m.run_channel(x, m.ChannelSettings(d.ABS, 0, 0, 0, 1, 4), prof)
    for xi, (y, fl), sv in zip(x, outs, sats):
        assert sv == (xi == -32768) and bool(fl & d.F_SAT) == sv
    # D = 4, S = 0: the sum of four full-scale words clamps in sat16
    outs, *_ = m.run_channel([32767] * 8, m.ChannelSettings(d.ABS, 0, 0, 0, 4, 0), prof)
    assert outs[0] == (32767, d.F_SAT | d.F_FIRST) and outs[1] == (32767, d.F_SAT)


def test_sqr_full_scale():
    prof = m.profile([], [])
    outs, fins, sats, _ = m.run_channel([-32768, 32767, 16384], m.ChannelSettings(d.SQR, 0, 0, 0,
                                                                                  1, 0), prof)
    assert fins == [(1 << 19) - 1, m.rnd(8 * 16 * 32767 * 16 * 32767, 22), 1 << 17]
    assert sats == [True, False, False]


def test_input_gap_flag():
    prof = m.profile([], [])
    outs, *_ = m.run_channel([5] * 8, m.ChannelSettings(d.ABS, 0, 0, 0, 4, 6), prof,
                             gaps=[0, 0, 1, 0, 0, 0, 0, 0])
    assert [o[1] & d.F_GAP for o in outs] == [d.F_GAP, 0]


# ------------------------------------------------------------------ end to end
@pytest.mark.parametrize("mode", [d.ABS, d.SQR, d.AMAG])
def test_defect_line(mode):
    f_def = 710.0
    bp = ds.design_bp(3500, 6500, 4)
    lp = ds.design_lp(1500, 2)
    prof = m.profile(bp, lp)
    x = ds.impact_train(16000, 5000.0, f_def, amp=0.3, noise=0.03, seed=3)
    st = m.ChannelSettings(mode, 0, 4, 2, 16, 6 if mode == d.SQR else 8)
    outs, fins, sats, trs = m.run_channel(x, st, prof)
    assert not any(sats)
    y = [o[0] for o in outs][8:]
    f_peak, bin_w = ds.peak_frequency(y, FS / 16)
    print("\ndefect line %s: %.1f Hz (defect %.1f Hz, bin %.1f Hz)" % (d.MODE_NAMES[mode], f_peak,
                                                                      f_def, bin_w))
    assert abs(f_peak - f_def) <= bin_w, (f_peak, bin_w)
