"""Bit-true model of the sigma-delta front end filters (specification sections 5 to 7).

Data filter: the +-1 stream convolved with the boxcar kernel raised to the order, decimated,
start-up outputs suppressed, then offset, arithmetic shift and sat16. Comparator filter: the
same definition with its own order and ratio, thresholds with hysteresis. Supervision: the
stuck-data run length. The hardware arithmetic (integrators and combs modulo 2^33 or 2^16 with
the fix-up of section 5.2) is modelled separately so that the tests can show it equals the
convolution. Cycle timing (capture edges, comb slots, FIFO) is in sdf_timeline.py.
"""

import numpy as np

import sdf_defs as d

Q15_MAX = 32767
Q15_MIN = -32768


def pm1(bits):
    """0/1 stream to +-1 values (1 is +1, 0 is -1), int64."""
    return 2 * np.asarray(bits, dtype=np.int64) - 1


def kernel(order, ratio):
    """h_N: ones(R) convolved with itself N times, length N(R-1)+1, sum R^N."""
    box = np.ones(ratio, dtype=np.int64)
    taps = box
    for _ in range(order - 1):
        taps = np.convolve(taps, box)
    return taps


def decimated_raw(values, order, ratio):
    """raw[m] for every output m whose last bit k_m = (m+1)R-1 is in the stream (section 5.1).

    values: +-1 stream from bit 0 of the filter's start (b[i] = 0 for i < 0)."""
    values = np.asarray(values, dtype=np.int64)
    count = len(values) // ratio
    if count == 0:
        return np.zeros(0, dtype=np.int64)
    full = np.convolve(values, kernel(order, ratio))[: count * ratio]
    return full[ratio - 1 :: ratio]


def post_process(raw, offset, shift):
    """sat16(floor((raw - DF_OFS) / 2^SHIFT)) and the SAT flag, exact in int64."""
    diff = np.asarray(raw, dtype=np.int64) - np.int64(offset)
    shifted = diff >> np.int64(shift)
    sat = (shifted > Q15_MAX) | (shifted < Q15_MIN)
    return np.clip(shifted, Q15_MIN, Q15_MAX).astype(np.int64), sat


def data_filter(bits, order, ratio, offset=0, shift=0):
    """Emitted outputs of one filter phase from its bit 0: list of (m, data, sat, first, k_m).

    Outputs m = 0 .. N-2 fill the comb history and are not emitted; m = N-1 carries FIRST."""
    raw = decimated_raw(pm1(bits), order, ratio)
    data, sat = post_process(raw, offset, shift)
    out = []
    for m in range(order - 1, len(raw)):
        out.append((m, int(data[m]), bool(sat[m]), m == order - 1, (m + 1) * ratio - 1))
    return out


# ------------------------------------------------------------------ hardware arithmetic
def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def cic_modular(bits, order, ratio, acc_w):
    """Integrators at the bit rate and combs at the output rate, modulo 2^acc_w, zero history,
    with the fix-up of section 5.2: a comb result of -2^(acc_w-1) whose newest bit is +1 is
    +2^(acc_w-1). Returns raw[m] for every output (start-up outputs included)."""
    mask = (1 << acc_w) - 1
    integ = [0] * order
    history = [0] * order
    out = []
    for k, bit in enumerate(bits):
        value = 1 if bit else mask  # +1 or -1 modulo 2^acc_w
        for stage in range(order):
            integ[stage] = (integ[stage] + value) & mask
            value = integ[stage]  # the next stage adds the new value: no extra delay
        if (k + 1) % ratio == 0:
            comb = integ[order - 1]
            for stage in range(order):
                comb, history[stage] = (comb - history[stage]) & mask, comb
            result = to_signed(comb, acc_w)
            if result == -(1 << (acc_w - 1)) and bit:
                result = 1 << (acc_w - 1)
            out.append(result)
    return np.array(out, dtype=np.int64)


# ------------------------------------------------------------------ comparator
def hysteresis(values, thr_hi, thr_lo, hyst, hi=False, lo=False):
    """HI and LO flags after each compared value (section 6.2), exact integer arithmetic."""
    flags = []
    for value in values:
        value = int(value)
        if not hi and value >= thr_hi:
            hi = True
        elif hi and value < thr_hi - hyst:
            hi = False
        if not lo and value <= thr_lo:
            lo = True
        elif lo and value > thr_lo + hyst:
            lo = False
        flags.append((hi, lo))
    return flags


def comparator(bits, order, ratio, thr_hi, thr_lo, hyst):
    """Compared outputs of one comparator run from its bit 0: list of (m, v, hi, lo, k_m)."""
    values = decimated_raw(pm1(bits), order, ratio)
    compared = values[order - 1 :]
    flags = hysteresis(compared, thr_hi, thr_lo, hyst)
    return [
        (m, int(values[m]), hi, lo, (m + 1) * ratio - 1)
        for m, (hi, lo) in zip(range(order - 1, len(values)), flags)
    ]


# ------------------------------------------------------------------ supervision
def stuck_runs(bits, stuck_n):
    """Live STUCK after each captured bit since EN (section 7): the run of equal bits, counted
    from 1 and saturating at 255, has reached STUCK_N (0: off)."""
    limit = (1 << d.STUCK_W) - 1
    run = 0
    previous = None
    flags = []
    for bit in bits:
        run = min(run + 1, limit) if bit == previous else 1
        previous = bit
        flags.append(stuck_n != 0 and run >= stuck_n)
    return flags


# ------------------------------------------------------------------ register fields
def df_fields(word):
    """(order, ratio, shift) of a DF register value."""
    order = word & 0x7
    ratio = ((word >> d.F_DF_RATIO_LSB) & 0xFF) + 1
    shift = (word >> d.F_DF_SHIFT_LSB) & 0x1F
    return order, ratio, shift


def cmp_fields(word, thr_word):
    """(order, ratio, hyst, thr_hi, thr_lo) of CMP and CMP_THR register values."""
    order = word & 0x3
    ratio = ((word >> d.F_CMP_RATIO_LSB) & 0x1F) + 1
    hyst = (word >> d.F_HYST_LSB) & 0xFFFF
    return order, ratio, hyst, to_signed(thr_word >> 16, 16), to_signed(thr_word, 16)
