"""Bit-true integer models of the shipped programs (specification section 11, Numerics).

The DCT-II and FIR models compute what the datapath computes: integer products, an exact
sum, an arithmetic right shift (floor) and 16-bit saturation. They depend on NumPy only and
are independent of the program tables and of the instruction-set simulator.
"""

import numpy as np

FRAME_LEN = 32
DCT_SHIFT = 20
FIR_SHIFT = 15
FIR_TAPS = 16
Q15_MIN = -32768
Q15_MAX = 32767


def sat16(values):
    """Clamp to the signed 16-bit range; returns (clamped int64 array, any clamp happened)."""
    arr = np.asarray(values, dtype=np.int64)
    clamped = np.clip(arr, Q15_MIN, Q15_MAX)
    return clamped, bool(np.any(clamped != arr))


def dct_coef_matrix():
    """C[k][n] = clip(round(32768 cos(pi k (2n+1) / 64)), -32768, 32767) as int64 (32 x 32)."""
    k = np.arange(FRAME_LEN, dtype=np.float64).reshape(-1, 1)
    n = np.arange(FRAME_LEN, dtype=np.float64).reshape(1, -1)
    real = 32768.0 * np.cos(np.pi * k * (2.0 * n + 1.0) / (2.0 * FRAME_LEN))
    return np.clip(np.round(real), Q15_MIN, Q15_MAX).astype(np.int64)


def _as_frame(x):
    arr = np.asarray(x, dtype=np.int64)
    if arr.shape[-1] != FRAME_LEN:
        raise ValueError("a frame has %d samples" % FRAME_LEN)
    if np.any(arr < Q15_MIN) or np.any(arr > Q15_MAX):
        raise ValueError("samples must be signed 16-bit")
    return arr


def dct_model(x):
    """X[k] = sat16(floor(sum_n x[n] C[k][n] / 2^20)) for one frame (32) or a batch (M x 32).

    The saturation never acts for 16-bit inputs (section 4.5); it is kept so that the model is
    the capture rule of the MAC.
    """
    arr = _as_frame(x)
    acc = arr @ dct_coef_matrix().T
    out, _ = sat16(acc >> DCT_SHIFT)
    return out


def fir_band_matrix(h):
    """H[n][m] = h[n - m] for 0 <= n - m <= 15, else 0 (32 x 32, int64)."""
    taps = np.asarray(h, dtype=np.int64)
    if taps.shape != (FIR_TAPS,):
        raise ValueError("the FIR has %d taps" % FIR_TAPS)
    n = np.arange(FRAME_LEN).reshape(-1, 1)
    m = np.arange(FRAME_LEN).reshape(1, -1)
    lag = n - m
    inside = (lag >= 0) & (lag < FIR_TAPS)
    return np.where(inside, taps[np.clip(lag, 0, FIR_TAPS - 1)], 0).astype(np.int64)


def fir_model(x, h):
    """y[n] = sat16(floor(sum_t h[t] x[n-t] / 2^15)), x[m < 0] = 0.

    Returns (y, sat): y has the shape of x (one frame or a batch); sat is True when any output
    of a single frame clamped, or a boolean array per frame for a batch.
    """
    arr = _as_frame(x)
    acc = arr @ fir_band_matrix(h).T
    raw = acc >> FIR_SHIFT
    out = np.clip(raw, Q15_MIN, Q15_MAX)
    sat = np.any(out != raw, axis=-1)
    if arr.ndim == 1:
        sat = bool(sat)
    return out, sat


def read_taps(path):
    """Reads a tap file: one signed decimal per line, '#' starts a comment."""
    taps = []
    with open(path, encoding="ascii") as handle:
        for line in handle:
            text = line.split("#", 1)[0].strip()
            if text:
                taps.append(int(text))
    if len(taps) != FIR_TAPS:
        raise ValueError("%s: expected %d taps, found %d" % (path, FIR_TAPS, len(taps)))
    return taps
