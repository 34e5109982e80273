"""Bit-exact model of the envelope demodulator's signal chain and its schedule, written from
the envelope demodulator specification (sections 4 to 7, 9.1, 10): biquad cascades, Hilbert
FIR, CORDIC, demodulator modes, decimation, output shift and sat16, flags; cycles per sample,
last cycle E and latency of each configuration (6.2 to 6.4)."""

import numpy as np

import env_defs as d


# ------------------------------------------------------------------ integer helpers (4)
def rnd(a, s):
    """Round to nearest, ties toward plus infinity: floor((a + 2^(s-1)) / 2^s)."""
    if s == 0:
        return a
    return (a + (1 << (s - 1))) >> s


def sat(a, n):
    """Clamp to n-bit two's complement; returns (value, clamped)."""
    hi = (1 << (n - 1)) - 1
    lo = -(1 << (n - 1))
    if a > hi:
        return hi, True
    if a < lo:
        return lo, True
    return a, False


def sext(value, n):
    value &= (1 << n) - 1
    return value - (1 << n) if value >> (n - 1) else value


# ------------------------------------------------------------------ CORDIC (7.4)
def cordic(a, b):
    """Vectoring CORDIC of the first-quadrant operands a = |I|, b = |Q| (0..32768): m in Q19."""
    assert 0 <= a <= 32768 and 0 <= b <= 32768
    x = a << d.COR_G
    y = b << d.COR_G
    for i in range(d.COR_N):
        if y >= 0:
            x, y = x + (y >> i), y - (x >> i)
        else:
            x, y = x - (y >> i), y + (x >> i)
        assert -(1 << 23) <= x < (1 << 23) and -(1 << 23) <= y < (1 << 23)
    return rnd(x * d.COR_C, d.COR_SHIFT)


# ------------------------------------------------------------------ one channel (5)
class ChannelSettings:
    """Settings a sample takes with it (8.2)."""

    def __init__(self, mode=0, prof=0, nbp=0, nlp=0, dec=1, shift=4):
        self.mode, self.prof, self.nbp, self.nlp = mode, prof, nbp, nlp
        self.dec, self.shift = dec, shift

    @classmethod
    def from_words(cls, cfg, dec):
        c = d.cfg_fields(cfg)
        q = d.dec_fields(dec)
        return cls(c["mode"], c["prof"], c["nbp"], c["nlp"], q["d"], q["shift"])

    def key(self):
        return (self.mode, self.nbp, self.nlp)

    def __repr__(self):
        return "mode %s nbp %d nlp %d prof %d D %d S %d" % (
            d.MODE_NAMES.get(self.mode, "?"), self.nbp, self.nlp, self.prof, self.dec, self.shift)


def biquad(coef, a0, a1, a2, y1, y2):
    """One direct-form I section (5.2): coef (b0, b1, b2, a1, a2) integers, returns (y, sat)."""
    b0, b1, b2, c1, c2 = coef
    acc = b0 * a0 + b1 * a1 + b2 * a2 - c1 * y1 - c2 * y2
    assert -(1 << 45) <= acc < (1 << 45)
    return sat(rnd(acc, d.CFRAC), d.DW)


class ChannelRun:
    """The filter state and decimator of one run of one channel (n counts from the start)."""

    def __init__(self):
        self.n = 0
        self.hist = {}        # signal index -> [g[n-1], g[n-2]]
        self.v = []           # delay line v[0], v[1], ..
        self.phase = 0
        self.acc = 0
        self.gsat = False
        self.ggap = False
        self.m = 0

    def _past(self, g):
        return self.hist.get(g, [0, 0])

    def _push(self, g, value):
        h = self._past(g)
        self.hist[g] = [value, h[0]]

    def _section(self, coef, g_in, g_out, a_now):
        a1, a2 = self._past(g_in)
        y1, y2 = self._past(g_out)
        return biquad(coef, a_now, a1, a2, y1, y2)

    def vpast(self, lag):
        i = self.n - lag
        return self.v[i] if i >= 0 else 0

    def sample(self, x, settings, coefs):
        """Process one input sample x (Q15 integer); coefs[s][k] of the channel's profile.
        Returns (f, sat_event, trace)."""
        st = settings
        satev = False
        tr = {}
        s = [None] * 8
        s[0] = 16 * x
        for j in range(st.nbp):
            s[j + 1], c = self._section(coefs[j], j, j + 1, s[j])
            satev |= c
        u = s[st.nbp]
        tr["u"] = u
        if st.mode == d.ABS:
            dv = min(abs(u), (1 << 19) - 1)
            satev |= (u == -(1 << 19))
        elif st.mode == d.SQR:
            dv, c = sat(rnd(8 * u * u, d.CFRAC), d.DW)
            satev |= c
        elif st.mode == d.AMAG:
            qacc = 0
            for h, k in zip(d.HIL_H, d.HIL_K):
                qacc += h * (self.vpast(16 + k) - self.vpast(16 - k))
            q, c = sat(rnd(qacc, d.CFRAC), 16)
            satev |= c
            i_val = self.vpast(16)
            m = cordic(abs(i_val), abs(q))
            dv = min(m, (1 << 19) - 1)
            satev |= (m > (1 << 19) - 1)
            v, c = sat(rnd(u, 4), 16)
            satev |= c
            self.v.append(v)
            tr["I"], tr["Q"], tr["v"] = i_val, q, v
        else:
            raise ValueError("mode 3 is reserved")
        tr["d"] = dv
        s[5] = dv
        for t in range(st.nlp):
            s[6 + t], c = self._section(coefs[d.LP_SECT0 + t], 5 + t, 6 + t, s[5 + t])
            satev |= c
        f = s[5 + st.nlp]
        # the state: every signal used is pushed once (two past values per signal, 8.1)
        for g in list(range(st.nbp + 1)) + list(range(5, 6 + st.nlp)):
            self._push(g, s[g])
        self.n += 1
        tr["f"] = f
        return f, satev, tr

    def decimate(self, f, satev, gap, settings):
        """Stage A..C of 7.6: returns None or (y, flags without the output FIFO's gap)."""
        self.acc += f
        self.gsat |= satev
        self.ggap |= gap
        assert -(1 << 25) <= self.acc < (1 << 25)
        if self.phase < settings.dec - 1:
            self.phase += 1
            return None
        y, c = sat(rnd(self.acc, settings.shift), 16)
        flags = (d.F_SAT if (self.gsat or c) else 0) | (d.F_GAP if self.ggap else 0) \
            | (d.F_FIRST if self.m == 0 else 0)
        self.m += 1
        self.phase = 0
        self.acc = 0
        self.gsat = False
        self.ggap = False
        return y, flags, c


def run_channel(xs, settings, coefs, gaps=None):
    """Model of one run: xs Q15 integers; returns (outputs [(y, flags)], finals f, sat events,
    traces)."""
    run = ChannelRun()
    outs, fins, sats, trs = [], [], [], []
    for i, x in enumerate(xs):
        f, sv, tr = run.sample(int(x), settings, coefs)
        fins.append(f)
        sats.append(sv)
        trs.append(tr)
        o = run.decimate(f, sv, bool(gaps[i]) if gaps is not None else False, settings)
        if o is not None:
            outs.append((o[0], o[1]))
    return outs, fins, sats, trs


# ------------------------------------------------------------------ schedule (6.2 to 6.4)
def schedule(mode, nbp, nlp):
    """Cycle figures of a configuration: dict with U, Dd, S1, Wv, Yf, E, T, L, ops."""
    h = 8 if mode == d.AMAG else 0
    u = h + 5 * nbp + 4 if nbp >= 1 else 0
    if mode == d.ABS:
        dd = u + 1
    elif mode == d.SQR:
        dd = u + 5
    else:
        dd = 28
    last = u if mode == d.SQR else h + 5 * nbp - 1
    s1 = max(last + 1, dd - 4)
    wv = max(u, 9) if mode == d.AMAG else None
    yf = s1 + 5 * nlp + 4 if nlp >= 1 else dd
    e = yf
    if nbp >= 1:
        e = max(e, u)
    if mode == d.AMAG:
        e = max(e, wv)
    ops = 5 * nbp + 5 * nlp + (1 if mode == d.SQR else 0) + (8 if mode == d.AMAG else 0)
    return dict(H=h, U=u, Dd=dd, S1=s1, Wv=wv, Yf=yf, E=e, T=e + 2, L=e + 7, ops=ops)


def cycles_per_sample(mode, nbp, nlp):
    return schedule(mode, nbp, nlp)["T"]


def latency(mode, nbp, nlp):
    return schedule(mode, nbp, nlp)["L"]


# ------------------------------------------------------------------ coefficients (5.2)
def quantize_sos(sos):
    """scipy second-order sections [b0 b1 b2 1 a1 a2] to the stored integers (b0 b1 b2 a1 a2),
    round(c * 2^22) clamped to 24 bits, as the software that writes them does."""
    out = []
    for row in np.asarray(sos, dtype=float):
        assert abs(row[3] - 1.0) < 1e-12
        vals = [row[0], row[1], row[2], row[4], row[5]]
        out.append(tuple(sat(int(round(v * 2 ** 22)), 24)[0] for v in vals))
    return out


def sos_of_ints(sections):
    """The float sections of the quantized integers (value c / 2^22)."""
    return np.array([[b0, b1, b2, 2 ** 22, a1, a2] for (b0, b1, b2, a1, a2) in sections],
                    dtype=float) / 2 ** 22


def balance_sos(sos, n_freq=4096):
    """Scale the numerators of a scipy sos (whose overall gain scipy puts in section 0) so that
    every partial cascade 0..i has a peak gain of 1 (L-infinity scaling): no section output
    clamps for a full-scale input, and the small numerators keep their precision in Q2.22."""
    from scipy import signal
    sos = np.array(sos, dtype=float)
    total = signal.sosfreqz(sos, worN=n_freq)[1]
    peak_total = np.abs(total).max()
    for i in range(len(sos)):
        resp = np.abs(signal.sosfreqz(sos[:i + 1], worN=n_freq)[1]).max()
        sos[i, :3] /= resp
    sos[-1, :3] *= peak_total
    return sos


def profile(bp_sections, lp_sections):
    """A profile of six sections: up to four band-pass (0..3) and two low-pass (4, 5) integer
    tuples; unused sections are zero."""
    prof = [(0, 0, 0, 0, 0)] * 6
    for i, s in enumerate(bp_sections[:4]):
        prof[i] = tuple(s)
    for i, s in enumerate(lp_sections[:2]):
        prof[4 + i] = tuple(s)
    return prof


# ------------------------------------------------------------------ spectrum
def peak_frequency(y, fs_out):
    """Largest spectral line of y (DC removed, Hann window), in Hz, and the bin width."""
    y = np.asarray(y, dtype=float)
    y = y - y.mean()
    spec = np.abs(np.fft.rfft(y * np.hanning(len(y))))
    spec[0] = 0.0
    k = int(np.argmax(spec))
    return k * fs_out / len(y), fs_out / len(y)
