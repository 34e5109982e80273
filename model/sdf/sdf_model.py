"""Bit-true model of the sigma-delta front end filters (specification sections 4.3 and 5 to 7).

Data filter: the +-1 stream convolved with the boxcar kernel raised to the order, decimated,
start-up outputs suppressed, then offset, arithmetic shift and sat16, each output with the
offset set in force for it (5.5). Comparator filter: the same definition with its own order and
ratio, over and under decisions against the threshold set in force for each output (6.2, 6.5),
hysteresis flags and the majority-vote event filter (6.3). Manchester decoder (4.3) on the
first synchronizer flop's transitions. Supervision: the stuck-data run length. The hardware arithmetic (integrators and combs modulo 2^33 or 2^16 with
the fix-up of section 5.2) is modelled separately so that the tests can show it equals the
convolution. Cycle timing (capture edges, comb slots, FIFO) is in sdf_timeline.py.
"""

import numpy as np

import sdf_defs as d

EVF_W_MAX = d.EVF_W_MAX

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

    Outputs m = 0 .. N-2 fill the comb history and are not emitted; m = N-1 carries FIRST.
    offset and shift: one value for every output, or a function of m giving the offset set
    (offset, shift) in force for output m (5.5)."""
    raw = decimated_raw(pm1(bits), order, ratio)
    out = []
    for m in range(order - 1, len(raw)):
        if callable(offset):
            ofs, shf = offset(m)
        else:
            ofs, shf = offset, shift
        data, sat = post_process(raw[m : m + 1], ofs, shf)
        out.append((m, int(data[0]), bool(sat[0]), m == order - 1, (m + 1) * ratio - 1))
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


def decisions(value, thr_hi, thr_lo, hyst):
    """The two decisions of one compared output (6.2): (hi_over, hi_under, lo_over, lo_under)."""
    value = int(value)
    return (value >= thr_hi, value < thr_hi - hyst, value <= thr_lo, value > thr_lo + hyst)


def hysteresis_flag(overs, unders, flag=False):
    """Hysteresis flag after each decision: sets on over, clears on under, else holds."""
    out = []
    for over, under in zip(overs, unders):
        if over:
            flag = True
        elif under:
            flag = False
        out.append(flag)
    return out


def vote(overs, unders, window, threshold):
    """Event filter (6.3): the live flag after each decision, from the last `window` decisions
    (decisions before the start count as neither): sets if at least `threshold` are over,
    otherwise clears if at least `threshold` are under, otherwise holds."""
    if not 1 <= threshold <= window <= EVF_W_MAX:
        raise ValueError("event filter needs 1 <= T <= W <= 32")
    flag = False
    out = []
    for m in range(len(overs)):
        first = max(0, m - window + 1)
        n_over = sum(1 for x in overs[first : m + 1] if x)
        n_under = sum(1 for x in unders[first : m + 1] if x)
        if n_over >= threshold:
            flag = True
        elif n_under >= threshold:
            flag = False
        out.append(flag)
    return out


def comparator_live(bits, order, ratio, sets, evf_hi=None, evf_lo=None):
    """Live flags of one comparator run from its bit 0 (6.1 to 6.5): list of
    (m, v, hi, lo, k_m) for the compared outputs m >= Nc - 1. sets: (thr_hi, thr_lo, hyst) for
    every output, or a function of m giving the threshold set in force for output m.
    evf_hi, evf_lo: None for bypass (the hysteresis flag), else (W, T) of the vote."""
    values = decimated_raw(pm1(bits), order, ratio)
    index = list(range(order - 1, len(values)))
    dec = []
    for m in index:
        thr_hi, thr_lo, hyst = sets(m) if callable(sets) else sets
        dec.append(decisions(values[m], thr_hi, thr_lo, hyst))
    flags = []
    for pos, evf in ((0, evf_hi), (2, evf_lo)):
        overs = [x[pos] for x in dec]
        unders = [x[pos + 1] for x in dec]
        if evf is None:
            flags.append(hysteresis_flag(overs, unders))
        else:
            flags.append(vote(overs, unders, evf[0], evf[1]))
    return [
        (m, int(values[m]), hi, lo, (m + 1) * ratio - 1)
        for m, hi, lo in zip(index, flags[0], flags[1])
    ]


def trip_bound(step_bit, order, ratio, threshold=1):
    """Last bit of the output at which a step at bit j sets the flag at the latest (6.4):
    k_trip = j + Nc(Rc - 1) + T Rc - 1 (bypass: T = 1)."""
    return step_bit + order * (ratio - 1) + threshold * ratio - 1


# ------------------------------------------------------------------ Manchester decoder
def manchester_decode(transitions, period, ckpol, start, stop=None):
    """Decoder of section 4.3 on the first synchronizer flop. transitions: sorted (t, level)
    of the first-flop edges t whose value `level` differs from the one at t - 1; period: CLK.MPER
    P; ckpol: coding convention; start: edge w of the CTRL write that set EN (transitions from
    w - 1 on are processed); stop: the first edge after which EN is 0, or None.
    Returns (bits, errors): bits [(s_k, bit)] with s_k = t of a mid-bit transition and the bit
    (1 = +1); errors [t_e] of decode errors, t_e = r + floor(5P/4) + 1."""
    lo_num = 3 * period  # 4 (t - x) >= 3P
    hi_num = 5 * period  # 4 (t - x) <= 5P
    t_err_ofs = (5 * period) // 4 + 1
    last_t = None if stop is None else stop - 2  # the decoder sees t at t + 1 with EN = 1
    bits = []
    errors = []
    locked = False
    ref = None
    prev = None  # q: last transition of any kind
    for t, level in transitions:
        if t < start - 1 or (last_t is not None and t > last_t):
            continue
        if locked and t >= ref + t_err_ofs:
            t_err = ref + t_err_ofs
            errors.append(t_err)
            locked = False
            if t == t_err:
                prev = t
                continue
        if locked:
            span = 4 * (t - ref)
            if lo_num <= span <= hi_num:
                bits.append((t, level ^ (ckpol & 1)))
                ref = t
            prev = t
            continue
        if prev is not None and lo_num <= 4 * (t - prev) <= hi_num:
            bits.append((t, level ^ (ckpol & 1)))
            locked = True
            ref = t
        prev = t
    # a locked decoder that sees no more transitions times out
    while locked:
        t_err = ref + t_err_ofs
        if last_t is not None and t_err > last_t + 2:
            break
        if last_t is None:
            break
        errors.append(t_err)
        locked = False
    return bits, errors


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


def evf_fields(word):
    """((W, T) or None for HI, the same for LO) of an EVF register value (None: bypass)."""
    out = []
    for w_lsb, t_lsb, en in ((d.F_EVF_HI_W_LSB, d.F_EVF_HI_T_LSB, d.F_EVF_HI_EN),
                             (d.F_EVF_LO_W_LSB, d.F_EVF_LO_T_LSB, d.F_EVF_LO_EN)):
        if (word >> en) & 1:
            out.append((((word >> w_lsb) & 0x1F) + 1, ((word >> t_lsb) & 0x1F) + 1))
        else:
            out.append(None)
    return tuple(out)


def clk_fields(word):
    """(mode, ckpol, sdly, mper) of a CLK register value; mode 0 internal, 1 external, 2
    Manchester (3 is refused by the register bank)."""
    mode = (word & 1) | (((word >> d.F_MAN) & 1) << 1)
    return mode, (word >> d.F_CKPOL) & 1, (word >> d.F_SDLY_LSB) & 0x7F, (word >> d.F_MPER_LSB) & 0xFF
