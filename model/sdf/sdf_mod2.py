"""Behavioural second-order sigma-delta modulator for test stimuli (double precision).

Two delaying integrators and a one-bit quantizer, feedback gains 1 and 2:
x1 += u - y, x2 += x1 - 2y, y = sign(x2); the bitstream is Y = z^-2 U + (1 - z^-1)^2 E.
Inputs are in full-scale units (+-1); sine plus uniform noise, steps and constants.
"""

import numpy as np


def modulate(signal):
    """One bit per input sample (1 is +1, 0 is -1), uint8."""
    x1 = 0.0
    x2 = 0.0
    bits = np.empty(len(signal), dtype=np.uint8)
    for n, value in enumerate(np.asarray(signal, dtype=np.float64)):
        out = 1.0 if x2 >= 0.0 else -1.0
        bits[n] = out > 0
        x2 += x1 - 2.0 * out
        x1 += value - out
    return bits


def sine(length, amplitude, cycles_per_bit, phase=0.0, noise=0.0, offset=0.0, rng=None):
    """amplitude * sin(2 pi f n + phase) + offset + uniform noise in [-noise, noise]."""
    n = np.arange(length, dtype=np.float64)
    wave = amplitude * np.sin(2.0 * np.pi * cycles_per_bit * n + phase) + offset
    if noise:
        rng = rng if rng is not None else np.random.default_rng(0)
        wave += rng.uniform(-noise, noise, length)
    return wave


def steps(length, levels, dwell, noise=0.0, rng=None):
    """Piecewise-constant input: levels in turn, each held for dwell bits, plus noise."""
    wave = np.array([levels[(n // dwell) % len(levels)] for n in range(length)], dtype=np.float64)
    if noise:
        rng = rng if rng is not None else np.random.default_rng(0)
        wave += rng.uniform(-noise, noise, length)
    return wave


def manchester(bits, one_rises=True, skip=()):
    """Manchester line code of a bitstream: two half-bit levels per bit, the second the inverse
    of the first (a mid-bit transition in every bit). one_rises: a 1 is sent low then high
    (IEEE 802.3), else high then low. Bits whose index is in skip keep their first level for the
    whole bit (no mid-bit transition: a decode error). Returns uint8 levels, length 2 len(bits)."""
    bits = np.asarray(bits, dtype=np.uint8) & 1
    first = (1 - bits) if one_rises else bits.copy()
    second = 1 - first
    for index in skip:
        second[index] = first[index]
    levels = np.empty(2 * len(bits), dtype=np.uint8)
    levels[0::2] = first
    levels[1::2] = second
    return levels
