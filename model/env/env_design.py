"""Coefficient profiles and stimuli for the envelope demodulator's tests (scipy.signal
designs quantized as the envelope demodulator specification, section 5.2, prescribes) and the
error bound of section 9.4 for a given set of quantized sections."""

import numpy as np
from scipy import signal

import env_defs as d
import env_model as m

FS = 200000.0


def design_bp(f_lo, f_hi, nsec, fs=FS):
    """Butterworth band-pass of nsec second-order sections (order 2 nsec), gain balanced."""
    if nsec == 0:
        return []
    sos = signal.butter(nsec, [f_lo, f_hi], btype="bandpass", fs=fs, output="sos")
    return m.quantize_sos(m.balance_sos(sos))


def design_lp(f_c, nsec, fs=FS):
    if nsec == 0:
        return []
    sos = signal.butter(2 * nsec, f_c, btype="lowpass", fs=fs, output="sos")
    return m.quantize_sos(m.balance_sos(sos))


def design_hp_bp(f_c, nsec, fs=FS):
    """A high-pass cascade (band-pass use for a resonance above f_c)."""
    sos = signal.butter(2 * nsec, f_c, btype="highpass", fs=fs, output="sos")
    return m.quantize_sos(m.balance_sos(sos))


def l1_norm_impulse(sos_list, n=1 << 16):
    """||h||_1 of the cascade of float sections (an empty cascade has norm 1)."""
    if len(sos_list) == 0:
        return 1.0
    imp = np.zeros(n)
    imp[0] = 1.0
    h = signal.sosfilt(np.asarray(sos_list), imp)
    assert abs(h[-1]) < 1e-9 * max(1.0, np.abs(h).max()), "impulse response not decayed"
    return float(np.abs(h).sum())


def cascade_round_bound(sections):
    """Bound of 9.4 for a cascade of quantized sections: sum_j 0.5 ||g_j||_1 in Q19 units, g_j
    the response from section j's output rounding (1/A_j times the later sections)."""
    sos = m.sos_of_ints(sections)
    total = 0.0
    for j in range(len(sos)):
        g = [np.array([1.0, 0.0, 0.0, 1.0, sos[j][4], sos[j][5]])] + [row for row in sos[j + 1:]]
        total += 0.5 * l1_norm_impulse(g)
    return total


def hilbert_gain(f, fs=FS):
    """|H(f)| of the 31-tap FIR (5.4)."""
    return abs(2 * sum(h / 2 ** 22 * np.sin(2 * np.pi * k * f / fs)
                       for h, k in zip(d.HIL_H, d.HIL_K)))


HIL_ERR_GAIN = 2 * sum(d.HIL_H) / 2 ** 22  # 2.05: Q's gain on an error of v


def impact_train(n, f_res, f_def, fs=FS, amp=0.3, decay=2500.0, noise=0.02, seed=1,
                 jitter=0.0):
    """Bearing-defect stimulus: a resonance at f_res rung by an impact every 1/f_def seconds,
    exponential decay (1/s), white noise (rms), as Q15 integers."""
    rng = np.random.default_rng(seed)
    t = np.arange(n) / fs
    x = np.zeros(n)
    period = fs / f_def
    k = 0
    while True:
        start = k * period + (rng.normal(0, jitter * period) if jitter else 0.0)
        k += 1
        if start >= n:
            break
        i0 = int(np.ceil(max(start, 0)))
        tt = t[i0:] - start / fs
        x[i0:] += amp * np.exp(-decay * tt) * np.sin(2 * np.pi * f_res * tt)
    x += rng.normal(0, noise, n)
    return np.clip(np.round(x * 32768), -32768, 32767).astype(np.int64)


def sine(n, f, amp, fs=FS, phase=0.0, offset=0.0, noise=0.0, seed=1):
    rng = np.random.default_rng(seed)
    x = offset + amp * np.sin(2 * np.pi * f * np.arange(n) / fs + phase)
    if noise:
        x += rng.normal(0, noise, n)
    return np.clip(np.round(x * 32768), -32768, 32767).astype(np.int64)


def steps(n, dwell, seed=1):
    """Full-scale steps: +max, -min, 0, random rails."""
    rng = np.random.default_rng(seed)
    levels = [32767, -32768, 0, 32767, 32767, -32768, -32768, 16384]
    out = np.zeros(n, dtype=np.int64)
    for i in range(0, n, dwell):
        out[i:i + dwell] = levels[(i // dwell) % len(levels)] if rng.random() < 0.8 \
            else rng.integers(-32768, 32768)
    return out


def noise(n, rms, seed=1):
    rng = np.random.default_rng(seed)
    return np.clip(np.round(rng.normal(0, rms, n) * 32768), -32768, 32767).astype(np.int64)


peak_frequency = m.peak_frequency
