"""Operation lists of the bea top-level tests (band-energy alarm specification).

Usage: python3 model/bea/bea_cases.py RECIPE SEED OUTDIR

Writes OUTDIR/ops.txt, played by tb/bea/top/tb_bea_top.sv. The lists say only what to do
(APB writes and reads, spectra for the bin stream, bursts for the AXI write-channel driver,
waits, resets, timing knobs); what the block must answer is computed afterwards from the run
record by model/bea/bea_check.py. Operations:
  K knob value            timing knob of the source, driver or APB master
  W addr data strb        APB write (hex)          R addr        APB read (hex)
  A addr                  add addr to the background read set (reads while waiting)
  F ch bad bins           stream spectrum, bins as 128 hex digits (bin 31 first)
  FX ch bad len order bins   stream frame with its own index list (bad input)
  FC ch alt pos bad bins  stream spectrum whose bins from position pos on carry channel alt
  T kind addr len size burst id beats wlast_at strb_at b_after resp bid data
                          tap item: 0 burst, 1 overlapping AW, 2 stray B, 3 cut burst: AW,
                          `beats` W beats, then no beat and no B ever; with b_after > 0 (and
                          beats 0) AWVALID held b_after cycles without AWREADY, then dropped;
                          4 AW opening in the cycle of the previous burst's B (after a kind 0
                          item; AW only, its B follows) (data 128 hex)
  P 0|1                   pause the source between frames
  S n                     wait until the source and driver are idle, then n cycles
  C n                     wait n cycles          RST n         reset for n cycles
"""

import math
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import bea_defs as d  # noqa: E402

# A stream spectrum that closes while a channel is quiet: guard cycles after the last decision
# before EN or a channel's settings change (section 7: D = X + 10 at most, sticky at D + 1).
QUIET = 16


def hex_bins(values):
    word = 0
    for k, v in enumerate(values):
        word |= (int(v) & 0xFFFF) << (16 * k)
    return "%0128x" % word


def hex_order(indices):
    word = 0
    for j, k in enumerate(indices):
        word |= (int(k) & 0x1F) << (5 * j)
    return "%080x" % word


def beats_hex(values):
    """The 16 W beats of a spectrum as 128 hex digits: beat n = bin 2n+1 << 16 | bin 2n."""
    return hex_bins(values)  # the same packing: beat n holds bins 2n, 2n+1 in bits 32n..


def four_squares(n):
    """Four bins (each <= 32767) whose squares sum to n."""
    lim = 32767
    a = min(math.isqrt(n), lim)
    for a in range(a, max(-1, a - 400), -1):
        r1 = n - a * a
        b0 = min(math.isqrt(r1), lim)
        for b in range(b0, max(-1, b0 - 400), -1):
            r2 = r1 - b * b
            c0 = min(math.isqrt(r2), lim)
            for c in range(c0, max(-1, c0 - 60), -1):
                r3 = r2 - c * c
                e = math.isqrt(r3)
                if e * e == r3 and e <= lim:
                    return [a, b, c, e]
    raise ValueError("no four squares for %d" % n)


class Ops:
    def __init__(self, seed):
        self.lines = []
        self.rng = np.random.default_rng(seed)
        self.thr_written = set()
        self.watched = set()
        self.tap_base = 0
        self.tap_stride = 0
        self.ctrl = 0

    def add(self, text):
        self.lines.append(text)

    def knob(self, key, value):
        self.add("K %s %d" % (key, value))

    def write(self, addr, data, strb=0xF):
        self.add("W %03x %08x %x" % (addr, data & 0xFFFFFFFF, strb))
        if strb == 0xF:
            reg = d.decode(addr)
            if reg and reg[0] == "BAND_REG" and 1 <= reg[3] <= 4:
                self.thr_written.add(addr)

    def read(self, addr):
        self.add("R %03x" % addr)

    def watch(self, addr):
        if addr not in self.watched:
            self.watched.add(addr)
            self.add("A %03x" % addr)

    def frame(self, chan, values, bad=0):
        self.add("F %d %d %s" % (chan, bad, hex_bins(values)))

    def frame_x(self, chan, values, indices, bad=0):
        self.add("FX %d %d %d %s %s" % (chan, bad, len(indices), hex_order(indices),
                                        hex_bins(values)))

    def burst(self, addr, values, resp=0, kind=0, length=15, size=2, burst=1, ident=0,
              beats=16, wlast_at=15, strb_at=-1, b_after=None, bid=0):
        b_after = beats if b_after is None else b_after
        self.add("T %d %08x %d %d %d %d %d %d %d %d %d %d %s" % (
            kind, addr, length, size, burst, ident, beats, wlast_at, strb_at, b_after, resp,
            bid, beats_hex(values)))

    def cut(self, addr, values, beats, aw_cycles=0):
        """A burst cut as by a reset of the engine and its memory (the alarm not reset): its
        AW, `beats` W beats (WLAST on beat 15), then nothing; aw_cycles > 0: AWVALID dropped
        after that many cycles without AWREADY, no beat."""
        self.burst(addr, values, kind=3, beats=beats, b_after=aw_cycles)

    def slot(self, chan):
        return (self.tap_base + chan * self.tap_stride) & 0xFFFFFFFF

    def sync(self, extra=QUIET):
        self.add("S %d" % extra)

    def wait(self, count):
        self.add("C %d" % count)

    def reset(self, hold=3):
        self.add("RST %d" % hold)
        self.ctrl = 0
        self.thr_written = set(self.thr_written)  # thresholds keep their values

    def set_ctrl(self, value):
        self.ctrl = value
        self.write(d.A_CTRL, value)

    # -------------------------------------------------------------- configuration
    def band(self, chan, band, lo, hi, ben=1, avg_a=0, w=(1, 1), a=(1, 1)):
        self.write(d.band_addr(chan, band, d.R_BAND),
                   d.band_word(lo, hi, ben, avg_a, w[0], w[1], a[0], a[1]))

    def thresholds(self, chan, band, warn_set, warn_clr, alarm_set, alarm_clr):
        for r, value in zip((1, 2, 3, 4), (warn_set, warn_clr, alarm_set, alarm_clr)):
            self.write(d.band_addr(chan, band, r), value)

    def watch_channel(self, chan):
        self.watch(d.A_CNT + 4 * chan)
        self.watch(d.A_LEVELS + 4 * chan)
        for b in range(d.NBANDS):
            for r in (d.R_ENERGY, d.R_AVG, d.R_MAX):
                self.watch(d.band_addr(chan, b, r))
        self.watch(d.A_HI)

    def watch_globals(self):
        for addr in (d.A_ID, d.A_CTRL, d.A_STATUS, d.A_IRQ_EN, d.A_LIVE, d.A_TAP_CNT, d.A_HI,
                     d.A_TAP_BASE, d.A_TAP_STRIDE, d.A_TAP_CHANS):
            self.watch(addr)

    def random_bins(self, scale=32767):
        return self.rng.integers(-scale - 1 if scale == 32767 else -scale, scale + 1, 32)

    def random_band_setup(self, chan, avg=True):
        for b in range(d.NBANDS):
            lo, hi = sorted(int(x) for x in self.rng.integers(0, 32, 2))
            if self.rng.random() < 0.1:
                lo, hi = hi, lo  # empty when lo > hi
            n = [int(x) for x in self.rng.integers(1, 5, 4)]
            self.band(chan, b, lo, hi, ben=int(self.rng.random() < 0.85),
                      avg_a=int(self.rng.integers(0, 8)) if avg else 0, w=(n[0], n[1]),
                      a=(n[2], n[3]))
            width = max(hi - lo + 1, 1)
            # thresholds around the expected energy of random bins (E ~ width * 2^28)
            typ = width * (1 << 28) // 16
            ws = int(typ * self.rng.uniform(0.3, 1.2))
            wc = int(ws * self.rng.uniform(0.5, 1.0))
            als = int(typ * self.rng.uniform(0.8, 1.6))
            alc = int(als * self.rng.uniform(0.5, 1.0))
            self.thresholds(chan, b, ws, wc, als, alc)

    def text(self):
        return "\n".join(self.lines + ["END"]) + "\n"


# ------------------------------------------------------------------ directed recipes
def base_setup(ops, irq=0x0FFFFFFF):
    ops.watch_globals()
    ops.write(d.A_IRQ_EN, irq)


def tap_slots(ops, base, stride):
    """The tap's slot settings for all eight channels (section 4.4)."""
    ops.tap_base, ops.tap_stride = base, stride
    ops.write(d.A_TAP_BASE, ops.tap_base)
    ops.write(d.A_TAP_STRIDE, ops.tap_stride)
    ops.write(d.A_TAP_CHANS, 8)


def recipe_thr_edges(ops):
    """Thresholds exactly at set and clear and one below (section 5.3), averaging off."""
    base_setup(ops)
    plan = []
    for chan in range(4):
        set_t = int(ops.rng.integers(1 << 20, 1 << 26))
        clr_t = set_t - int(ops.rng.integers(1, set_t // 2))
        # warning on band 0 (bins 0..3), alarm thresholds the same on band 1 (bins 4..7)
        ops.band(chan, 0, 0, 3)
        ops.band(chan, 1, 4, 7)
        for b in range(2, 8):
            ops.band(chan, b, 8 + b, 8 + b, ben=0)
        ops.thresholds(chan, 0, set_t, clr_t, set_t, clr_t)
        ops.thresholds(chan, 1, set_t, clr_t, set_t, clr_t)
        ops.watch_channel(chan)
        plan.append((set_t, clr_t))
    ops.set_ctrl(0x0F)
    ops.knob("src_gap_pct", 20)
    ops.knob("bg_pct", 30)
    for _ in range(2):
        for chan, (set_t, clr_t) in enumerate(plan):
            for energy in (16 * set_t - 1, 16 * set_t, 16 * clr_t, 16 * clr_t - 1,
                           16 * set_t + 1, 16 * clr_t + 1, 16 * clr_t - 1):
                x = [0] * 32
                x[0:4] = four_squares(energy)
                x[4:8] = [-v for v in four_squares(energy)]
                for k in range(8, 32):
                    x[k] = int(ops.rng.integers(-32768, 32768))
                ops.frame(chan, x)
        ops.sync()


def recipe_debounce(ops):
    """Debounce runs broken one frame short; bad spectra inside runs (stream bad flag,
    protocol error, tap error) neither count nor break a run."""
    base_setup(ops)
    tap_slots(ops, 0x20000, 0x40)
    hi_val, lo_val = 20000, 100
    for chan in (0, 1):
        ops.band(chan, 0, 0, 31, w=(4, 3), a=(5, 2))
        for b in range(1, 8):
            ops.band(chan, b, b, b + 3, w=(1 + b % 4, 2), a=(3, 1 + b % 3))
            ops.thresholds(chan, b, 1 << 22, 1 << 20, 1 << 23, 1 << 21)
        e_hi = 32 * hi_val * hi_val
        ops.thresholds(chan, 0, e_hi // 16, e_hi // 32, e_hi // 16, e_hi // 32)
        ops.watch_channel(chan)
    # channel 0 on the stream, channel 1 on the tap
    ops.set_ctrl(0x03 | (0x02 << 8) | (1 << 16))
    ops.knob("src_gap_pct", 30)
    ops.knob("ax_wready", 70)
    ops.knob("ax_b_lat", 5)
    ops.knob("bg_pct", 20)
    seq = "HHHL" "HHHH" "LLH" "LLL" "HHbHH" "LLbL" "HHHeH" "LbbLL" "HHHH" "LL"
    for sym in seq:
        x = [hi_val if sym in "Hbe" else lo_val] * 32
        x = [v * (1 if k % 2 else -1) for k, v in enumerate(x)]
        if sym == "e":  # protocol error on the stream: index 5 skipped; a bad-strobe burst
            idx = list(range(32))
            idx[5] = 6
            ops.frame_x(0, x, idx)
            ops.burst(ops.slot(1), x, strb_at=3)
        else:
            ops.frame(0, x, bad=int(sym == "b"))
            ops.burst(ops.slot(1), x, resp=2 if sym == "b" else 0)
        ops.sync(4)
    ops.sync()


def recipe_overlap(ops):
    """Overlapping bands, empty and single-bin bands, averaging shifts 0..7, max-hold."""
    base_setup(ops)
    ranges = [(0, 31), (0, 15), (8, 23), (16, 31), (12, 12), (20, 5), (3, 28), (31, 31)]
    for chan in range(8):
        for b, (lo, hi) in enumerate(ranges):
            ops.band(chan, b, lo, hi, avg_a=(b + chan) % 8, w=(2, 2), a=(3, 1))
            ops.thresholds(chan, b, 1 << 24, 1 << 23, 1 << 26, 1 << 25)
        ops.watch_channel(chan)
    ops.set_ctrl(0xFF)
    ops.knob("src_gap_pct", 10)
    ops.knob("bg_pct", 40)
    for _ in range(6):
        for chan in range(8):
            ops.frame(chan, ops.random_bins(int(ops.rng.choice([2000, 12000, 32767]))))
    ops.sync()
    for chan in range(8):
        ops.write(d.A_MAXCLR + 4 * chan, int(ops.rng.integers(0, 256)))
    for _ in range(3):
        for chan in range(8):
            ops.frame(chan, ops.random_bins(3000))
    ops.sync()


def recipe_full_scale(ops):
    """-32768 in every bin (E = 2^35, exactly 16 x 2^31) on the stream and the tap."""
    base_setup(ops)
    tap_slots(ops, 0xFFFFFF00, 0x40)  # slots wrap past 2^32
    for chan in range(8):
        ops.band(chan, 0, 0, 31, avg_a=3)
        ops.band(chan, 1, 0, 30)
        ops.band(chan, 2, 31, 31)
        for b in range(3, 8):
            ops.band(chan, b, 0, 31, avg_a=b)
        for b in range(8):
            ops.thresholds(chan, b, 1 << 31, (1 << 31) - 1, (1 << 31) - 1, 1 << 30)
        ops.watch_channel(chan)
    ops.set_ctrl(0xFF | (0xF0 << 8) | (1 << 16))
    ops.knob("bg_pct", 40)
    for rnd in range(4):
        for chan in range(8):
            x = [-32768] * 32 if rnd != 2 else [32767] * 32
            if chan < 4:
                ops.frame(chan, x)
            else:
                ops.burst(ops.slot(chan), x)
        ops.sync(4)
    for chan in range(8):
        for b in range(3):
            for r in (d.R_ENERGY, d.R_AVG, d.R_MAX):
                ops.read(d.band_addr(chan, b, r))
                ops.read(d.A_HI)
    ops.sync()


def recipe_tap_b2b(ops):
    """Back-to-back 16-beat bursts of all eight channels, all ready, B at once: one beat per
    cycle through the tap with no loss (section 4.4)."""
    base_setup(ops)
    tap_slots(ops, 0x00020000, 0x440)
    for chan in range(8):
        ops.random_band_setup(chan)
        ops.watch_channel(chan)
    ops.set_ctrl(0xFF | (0xFF << 8) | (1 << 16))
    ops.knob("bg_pct", 30)
    for _ in range(12):
        for chan in range(8):
            ops.burst(ops.slot(chan), ops.random_bins())
    ops.sync()


def recipe_tap_bad(ops):
    """Every bad-burst rule of section 4.4, outside, overlap and stray, dropped bursts."""
    base_setup(ops)
    ops.tap_base, ops.tap_stride = 0x00001000, 0x80
    ops.write(d.A_TAP_BASE, ops.tap_base)
    ops.write(d.A_TAP_STRIDE, ops.tap_stride)
    ops.write(d.A_TAP_CHANS, 6)
    for chan in range(8):
        ops.random_band_setup(chan)
        ops.watch_channel(chan)
    ops.set_ctrl(0x7F | (0xFF << 8) | (1 << 16))  # channel 7 disabled, 6 and 7 no slot
    ops.knob("ax_wready", 60)
    ops.knob("ax_awready", 50)
    ops.knob("ax_b_lat", 6)
    ops.knob("ax_w_lag", 3)
    ops.knob("bg_pct", 25)
    x = ops.random_bins

    def good(chan):
        ops.burst(ops.slot(chan), x())

    for chan in range(6):
        good(chan)
    variants = [
        dict(length=7), dict(size=1), dict(burst=2), dict(ident=3), dict(strb_at=9),
        dict(wlast_at=10), dict(wlast_at=-1), dict(wlast_at=-1, beats=18, b_after=18),
        dict(b_after=12), dict(resp=1), dict(resp=2), dict(resp=3), dict(bid=5),
        dict(beats=20, wlast_at=15), dict(length=15, beats=16, wlast_at=15),
    ]
    for i, var in enumerate(variants):
        chan = i % 6
        ops.burst(ops.slot(chan), x(), **var)
        good((chan + 1) % 6)
    # not at the slot start: the slot's channel, bad
    ops.burst(ops.slot(2) + 0x10, x())
    # outside: beyond the last slot, below the base
    ops.burst(ops.slot(6), x())
    ops.burst(ops.tap_base - 0x40, x())
    good(3)
    # overlap: a second AW while a tracked burst is outstanding
    ops.burst(ops.slot(4), x())
    ops.burst(ops.slot(5), x(), kind=1)
    good(5)
    # stray B
    ops.burst(0, x(), kind=2)
    good(0)
    ops.sync()
    # SRC = 0 for channel 2 and TAP_EN off: bursts dropped, no events counted
    ops.set_ctrl(0x7F | (0xFB << 8) | (1 << 16))
    good(2)
    good(1)
    ops.sync()
    ops.set_ctrl(0x7F | (0xFF << 8))
    good(1)
    ops.burst(ops.slot(6), x())
    ops.burst(0, x(), kind=2)
    ops.sync()
    ops.read(d.A_TAP_CNT)
    ops.write(d.A_TAP_CNT, 0, 0)
    ops.read(d.A_TAP_CNT)
    ops.read(d.A_STATUS)


def recipe_tap_cut(ops):
    """A drain cut by a reset of the engine and its memory while the alarm runs on: a burst
    that took five W beats and never gets its B (section 4.4: the next AW abandons it and is
    tracked as a bad burst); every later spectrum decided, across TAP_EN, SRC and EN toggles.
    Then cuts abandoned by a burst outside every slot (the cut's partial sums cleared before
    the next good burst), and cuts after cuts. Then cuts at random beat counts 0..16, before
    the AW handshake and after WLAST, among good bursts, some followed by an outside burst,
    with random bus timing (W beats with the AW in two rounds), AWs opening in the cycle of a
    B (overlaps not tracked) and reads of ENERGY, AVG, MAX, TAP_CNT and STATUS."""
    base_setup(ops)
    tap_slots(ops, 0x00050000, 0x40)
    for chan in range(8):
        ops.random_band_setup(chan)
        ops.watch_channel(chan)
    ops.set_ctrl(0x1FFFF)
    ops.knob("bg_pct", 20)
    x = ops.random_bins
    # a good burst, decided 10 edges after its B
    ops.burst(ops.slot(0), x())
    ops.sync()
    # cut after five beats: no further beat, no B
    ops.cut(ops.slot(1), x(), 5)
    ops.sync(40)
    # sixteen bursts; the first is the overlap that abandons the cut one (decided bad)
    for n in range(8):
        ops.burst(ops.slot(n), x())
    ops.sync()
    for value in (0x0FFFF, 0x1FFFF, 0x100FF, 0x1FFFF, 0x1FF00, 0x1FFFF):
        ops.set_ctrl(value)
    for n in range(8):
        ops.burst(ops.slot(n), x())
    ops.sync()
    ops.read(d.A_TAP_CNT)
    ops.read(d.A_STATUS)
    for chan in range(8):
        for r in (d.R_ENERGY, d.R_AVG, d.R_MAX):
            ops.read(d.band_addr(chan, 0, r))
            ops.read(d.A_HI)
        ops.read(d.A_CNT + 4 * chan)

    def read_channel(chan):
        for b in range(d.NBANDS):
            for r in (d.R_ENERGY, d.R_AVG, d.R_MAX):
                ops.read(d.band_addr(chan, b, r))
                ops.read(d.A_HI)
        ops.read(d.A_CNT + 4 * chan)

    # addresses in no slot: past the last slot, below the base, far off, off a slot boundary
    outside = [ops.slot(8), ops.tap_base - 0x40, ops.tap_base ^ 0x01000000,
               ops.slot(8) + 0x24, 0x00000000]
    # a cut burst followed by a burst outside every slot, with its B: the outside burst opens
    # while the cut one is outstanding (OUTSIDE and OVERLAP counted) and abandons it; the cut
    # burst's partial sums must not reach the next burst in a slot, decided good
    for cut_chan, beats, out_addr, next_chan in ((2, 7, outside[0], 5), (6, 16, outside[1], 6),
                                                 (0, 1, outside[3], 3)):
        ops.cut(ops.slot(cut_chan), x(), beats)
        ops.burst(out_addr, x())
        ops.burst(ops.slot(next_chan), x())
        ops.sync()
        read_channel(next_chan)
        ops.burst(ops.slot(cut_chan), x())
        ops.sync()
        read_channel(cut_chan)
    # a cut after a cut: the second cut burst is a tracked overlap (bad) abandoning the first,
    # and is itself abandoned by the next AW, in a slot (a bad overlap) or outside every slot
    ops.cut(ops.slot(3), x(), 9)
    ops.cut(ops.slot(4), x(), 4)
    ops.burst(ops.slot(1), x())
    ops.burst(ops.slot(4), x())
    ops.sync()
    read_channel(4)
    ops.cut(ops.slot(7), x(), 12)
    ops.cut(ops.slot(1), x(), 3)
    ops.burst(outside[2], x())
    ops.burst(ops.slot(7), x())
    ops.sync()
    read_channel(7)
    ops.read(d.A_TAP_CNT)
    ops.read(d.A_STATUS)
    # random part: cuts among good bursts, every cut kind in each round, some cuts followed by
    # a burst outside every slot, and outside bursts on their own
    rng = ops.rng
    for rnd in range(6):
        for knob, lo, hi in (("ax_awready", 30, 100), ("ax_wready", 40, 100),
                             ("ax_bready", 40, 100), ("ax_b_lat", 0, 8), ("ax_w_lag", 1, 4),
                             ("ax_w_gap_pct", 0, 30), ("ax_aw_gap", 0, 5), ("bg_pct", 5, 30),
                             ("apb_idle", 0, 3)):
            ops.knob(knob, int(rng.integers(lo, hi + 1)))
        ops.knob("ax_w_early", int(rnd in (2, 5)))
        if rnd == 3:  # TAP_EN off: the bookkeeping runs on, nothing is counted or decided
            ops.set_ctrl(0x0FFFF)
            ops.cut(ops.slot(2), x(), int(rng.integers(0, 17)))
            ops.burst(ops.slot(3), x())
            ops.sync()
            ops.set_ctrl(0x1FFFF)
        cuts = [0, 16, -1] + [int(v) for v in rng.integers(0, 17, 3)]
        items = ["good"] * 10 + ["at_b"] * 2 + ["outside", "cut_out"] + cuts
        order = [items[int(i)] for i in rng.permutation(len(items))]
        for item in order:
            chan = int(rng.integers(0, 8))
            if item == "good":
                ops.burst(ops.slot(chan), x())
            elif item == "outside":
                ops.burst(outside[int(rng.integers(0, len(outside)))], x())
            elif item == "cut_out":  # a cut whose successor is outside every slot
                ops.cut(ops.slot(chan), x(), int(rng.integers(0, 17)))
                ops.burst(outside[int(rng.integers(0, len(outside)))], x())
            elif item == "at_b":  # a burst, and an AW with its B: counted, not tracked
                ops.burst(ops.slot(chan), x())
                ops.burst(ops.slot(int(rng.integers(0, 8))), x(), kind=4)
            elif item == -1:
                ops.cut(ops.slot(chan), x(), 0, aw_cycles=int(rng.integers(1, 6)))
            else:
                ops.cut(ops.slot(chan), x(), item)
            if rng.random() < 0.4:
                c = int(rng.integers(0, 8))
                ops.read(d.band_addr(c, int(rng.integers(0, 8)),
                                     int(rng.choice([d.R_ENERGY, d.R_AVG, d.R_MAX]))))
            if rng.random() < 0.3:
                ops.read(int(rng.choice([d.A_TAP_CNT, d.A_STATUS])))
        # the last item may be a cut left outstanding: one more burst answered by its B
        ops.burst(ops.slot(int(rng.integers(0, 8))), x())
        ops.sync()
        ops.read(d.A_TAP_CNT)
        ops.read(d.A_STATUS)
        if rnd % 2:
            ops.write(d.A_TAP_CNT, 0)
            ops.write(d.A_STATUS, 0xFFFFFFFF)
    ops.sync()


def recipe_stream_bad(ops):
    """Stream framing rules (4.2): index errors, no last, early last, channel change, bad
    flag, cut spectra; EN and SRC dropping spectra (4.1)."""
    base_setup(ops)
    for chan in range(8):
        ops.random_band_setup(chan)
        ops.watch_channel(chan)
    ops.set_ctrl(0xBF)  # channel 6 disabled
    ops.knob("src_gap_pct", 25)
    ops.knob("bg_pct", 25)
    seq = list(range(32))
    ops.frame(0, ops.random_bins())
    wrong = list(seq)
    wrong[0] = 1
    ops.frame_x(1, ops.random_bins(), wrong)
    ops.frame(2, ops.random_bins())
    ops.frame_x(3, ops.random_bins(), seq[:20])  # early last at position 19
    ops.frame(3, ops.random_bins())
    ops.frame_x(4, ops.random_bins(), seq + [0, 1, 2])  # last at position 34
    ops.frame(4, ops.random_bins())
    ops.frame_x(5, ops.random_bins(), seq[:31] + [30])  # index 30 at position 31
    ops.frame(6, ops.random_bins())  # disabled channel: dropped
    ops.frame(7, ops.random_bins(), bad=1)
    ops.frame(7, ops.random_bins())
    ops.frame_x(0, ops.random_bins(), seq[:1])  # last at position 0
    ops.frame(0, ops.random_bins())
    ops.sync()
    # channel change inside a spectrum: a frame whose later bins carry another channel
    ops.add("FC 2 5 12 0 %s" % hex_bins(ops.random_bins()))
    ops.frame(2, ops.random_bins())
    ops.sync()
    ops.set_ctrl(0xBF | (0x01 << 8))  # channel 0 now on the tap: its stream spectra dropped
    ops.frame(0, ops.random_bins())
    ops.frame(1, ops.random_bins())
    ops.sync()
    ops.read(d.A_STATUS)


def recipe_apb(ops):
    """Register access rules (9.1): outside the map, misaligned, read-only, locked, ranges,
    strobes, W1C, RC, IRQ_EN and bea_irq, HI, MAXCLR, reserved bits."""
    base_setup(ops, irq=0)
    for chan in range(8):
        ops.random_band_setup(chan)
        ops.watch_channel(chan)
    rng = ops.rng
    for _ in range(120):
        pick = rng.integers(0, 10)
        addr = int(rng.integers(0, 4096))
        if pick < 2:
            ops.read(addr)
        elif pick < 3:
            ops.read(addr & ~3)
        elif pick < 4:
            ops.write(int(rng.choice([0x028, 0x03C, 0x0A0, 0x400, 0x7FC, addr | 1, addr | 2])),
                      int(rng.integers(0, 1 << 32)), int(rng.integers(0, 16)))
        elif pick < 5:
            ro = [d.A_ID, d.A_LIVE, d.A_HI, d.A_LEVELS + 4 * int(rng.integers(0, 8)),
                  d.band_addr(int(rng.integers(0, 8)), int(rng.integers(0, 8)),
                              int(rng.integers(5, 8)))]
            ops.write(int(rng.choice(ro)), int(rng.integers(0, 1 << 32)), 0xF)
        elif pick < 6:
            ops.write(d.A_TAP_CHANS, int(rng.integers(0, 16)), int(rng.integers(0, 16)))
        elif pick < 7:
            chan, band = int(rng.integers(0, 8)), int(rng.integers(0, 8))
            ops.write(d.band_addr(chan, band, d.R_BAND), int(rng.integers(0, 1 << 32)),
                      int(rng.integers(0, 16)))
            ops.read(d.band_addr(chan, band, d.R_BAND))
        elif pick < 8:
            ops.write(d.A_IRQ_EN, int(rng.integers(0, 1 << 32)), int(rng.integers(0, 16)))
            ops.read(d.A_IRQ_EN)
        elif pick < 9:
            ops.write(int(rng.choice([d.A_TAP_BASE, d.A_TAP_STRIDE])),
                      int(rng.integers(0, 1 << 32)), int(rng.integers(0, 16)))
        else:
            ops.write(d.A_CTRL, int(rng.integers(0, 1 << 32)) & ~0xFF, int(rng.integers(0, 16)))
    # valid BAND settings again (random writes above may have left debounce counts anywhere)
    for chan in range(8):
        ops.random_band_setup(chan)
    ops.set_ctrl(0xFF)
    # locked now: band and threshold writes fail, TAP_* while TAP_EN
    for _ in range(20):
        chan, band, r = (int(v) for v in rng.integers(0, 8, 3))
        ops.write(d.band_addr(chan, band, r % 5), int(rng.integers(0, 1 << 32)))
    ops.set_ctrl(0xFF | (1 << 16))
    for addr in (d.A_TAP_BASE, d.A_TAP_STRIDE, d.A_TAP_CHANS):
        ops.write(addr, 0x40)
    ops.knob("bg_pct", 30)
    # spectra that set status bits; W1C with strobes; RC clears; IRQ_EN drives bea_irq
    for _ in range(3):
        for chan in range(8):
            ops.frame(chan, ops.random_bins(), bad=int(rng.random() < 0.3))
        ops.sync(4)
        ops.write(d.A_IRQ_EN, int(rng.integers(0, 1 << 28)))
        ops.read(d.A_STATUS)
        ops.write(d.A_STATUS, int(rng.integers(0, 1 << 32)), int(rng.integers(0, 16)))
        ops.read(d.A_STATUS)
        ops.write(d.A_CNT + 4 * int(rng.integers(0, 8)), 0, int(rng.integers(0, 16)))
        ops.write(d.A_MAXCLR + 4 * int(rng.integers(0, 8)), int(rng.integers(0, 256)),
                  int(rng.integers(0, 16)))
        for chan in range(8):
            ops.read(d.band_addr(chan, 0, d.R_MAX))
            ops.read(d.A_HI)
            ops.read(d.A_CNT + 4 * chan)
    # status bits set in the edge of their clearing write stay set: clear while spectra land
    for chan in range(8):
        ops.frame(chan, ops.random_bins(), bad=1)
    for _ in range(30):
        ops.write(d.A_STATUS, 0xFFFFFFFF)
        ops.write(d.A_CNT + 4 * int(rng.integers(0, 8)), 0)
    ops.sync()
    ops.set_ctrl(0)
    ops.sync(4)


def recipe_reset_mid(ops):
    """Reset in operation: during stream spectra, tap bursts and APB traffic; settings come
    back at their reset values, thresholds keep theirs, the next spectra decide normally."""
    rng = ops.rng
    for rnd in range(4):
        base_setup(ops)
        tap_slots(ops, 0x8000, 0x40)
        for chan in range(8):
            if rnd == 0:
                ops.random_band_setup(chan)
            else:  # thresholds survive reset; BAND settings do not
                for b in range(8):
                    lo, hi = sorted(int(v) for v in rng.integers(0, 32, 2))
                    ops.band(chan, b, lo, hi, avg_a=int(rng.integers(0, 4)), w=(2, 1),
                             a=(1, 2))
            ops.watch_channel(chan)
        ops.set_ctrl(0xFF | (0xF0 << 8) | (1 << 16))
        ops.knob("bg_pct", 30)
        ops.knob("src_gap_pct", 20)
        ops.knob("ax_wready", 70)
        for _ in range(3):
            for chan in range(8):
                if chan < 4:
                    ops.frame(chan, ops.random_bins())
                else:
                    ops.burst(ops.slot(chan), ops.random_bins())
        ops.wait(int(rng.integers(60, 400)))
        ops.reset(int(rng.integers(1, 6)))
        ops.sync()


# ------------------------------------------------------------------ random recipes
def recipe_random(ops, epochs=6, frames=10, resets=1, tap=True):
    """Random settings, spectra, sources, timing, illegal APB traffic, MAXCLR, EN toggles
    between epochs and resets."""
    rng = ops.rng
    reset_epochs = set(int(v) for v in rng.choice(range(1, epochs), resets, replace=False)) \
        if resets else set()
    for epoch in range(epochs):
        if epoch == 0 or epoch in reset_epochs:
            if epoch:
                ops.reset(int(rng.integers(1, 5)))
            base_setup(ops, irq=int(rng.integers(0, 1 << 28)))
            ops.tap_base = int(rng.integers(0, 1 << 26)) << 6
            ops.tap_stride = int(rng.choice([0, 0x40, 0x80, 0x1040, int(rng.integers(0, 64)) << 6]))
            ops.write(d.A_TAP_BASE, ops.tap_base)
            ops.write(d.A_TAP_STRIDE, ops.tap_stride)
            ops.write(d.A_TAP_CHANS, int(rng.integers(1, 9)))
            for chan in range(8):
                ops.random_band_setup(chan)
                ops.watch_channel(chan)
        else:
            # channels change settings only while disabled
            ops.set_ctrl(ops.ctrl & ~0xFF & ~(1 << 16))
            for chan in range(8):
                if rng.random() < 0.4:
                    ops.random_band_setup(chan)
        en = int(rng.integers(1, 256)) | int(rng.integers(1, 256))
        src = int(rng.integers(0, 256)) if tap else 0
        ops.set_ctrl(en | (src << 8) | (int(tap and rng.random() < 0.9) << 16))
        for knob, lo, hi in (("src_gap_pct", 0, 50), ("src_frame_gap", 0, 6),
                             ("ax_awready", 30, 100), ("ax_wready", 30, 100),
                             ("ax_bready", 40, 100), ("ax_b_lat", 0, 8), ("ax_w_lag", 1, 4),
                             ("ax_w_gap_pct", 0, 40), ("ax_aw_gap", 0, 5), ("bg_pct", 5, 40),
                             ("apb_idle", 0, 3), ("ax_w_early", 0, 1)):
            ops.knob(knob, int(rng.integers(lo, hi + 1)))
        for _ in range(frames):
            chan = int(rng.integers(0, 8))
            scale = int(rng.choice([500, 4000, 16000, 32767]))
            x = ops.random_bins(scale)
            if (src >> chan) & 1 and tap:
                r = rng.random()
                if r < 0.08:
                    ops.burst(ops.slot(chan), x, resp=int(rng.integers(1, 4)))
                elif r < 0.11:
                    ops.burst(ops.slot(chan), x, wlast_at=int(rng.integers(0, 15)))
                elif r < 0.13:
                    ops.burst((ops.slot(chan) + 0x100000) & 0xFFFFFFC0, x)
                else:
                    ops.burst(ops.slot(chan), x)
            else:
                r = rng.random()
                if r < 0.08:
                    ops.frame(chan, x, bad=1)
                elif r < 0.11:
                    idx = list(range(32))
                    idx[int(rng.integers(0, 32))] ^= 1
                    ops.frame_x(chan, x, idx)
                else:
                    ops.frame(chan, x)
            if rng.random() < 0.15:
                ops.write(d.A_MAXCLR + 4 * int(rng.integers(0, 8)), int(rng.integers(0, 256)))
            if rng.random() < 0.1:
                ops.write(d.A_STATUS, int(rng.integers(0, 1 << 32)))
            if rng.random() < 0.1:
                ops.write(int(rng.choice([0x028, 0x0A4, 0x7F0, 0x003, d.A_LIVE])),
                          int(rng.integers(0, 1 << 32)))
            if rng.random() < 0.05:
                ops.write(d.A_TAP_CNT, 0)
            if rng.random() < 0.05:
                ops.write(d.A_CNT + 4 * int(rng.integers(0, 8)), 0)
        ops.sync()


RECIPES = {
    "thr_edges": recipe_thr_edges,
    "debounce": recipe_debounce,
    "overlap": recipe_overlap,
    "full_scale": recipe_full_scale,
    "tap_b2b": recipe_tap_b2b,
    "tap_bad": recipe_tap_bad,
    "tap_cut": recipe_tap_cut,
    "stream_bad": recipe_stream_bad,
    "apb": recipe_apb,
    "reset_mid": recipe_reset_mid,
    "rand": lambda ops: recipe_random(ops, epochs=6, frames=14, resets=1),
    "rand_long": lambda ops: recipe_random(ops, epochs=10, frames=24, resets=2),
    "rand_stream": lambda ops: recipe_random(ops, epochs=5, frames=20, resets=1, tap=False),
}


def main(argv):
    if len(argv) != 4 or argv[1] not in RECIPES:
        sys.stderr.write("usage: %s RECIPE SEED OUTDIR\nrecipes: %s\n"
                         % (argv[0], " ".join(RECIPES)))
        return 2
    ops = Ops(int(argv[2]))
    RECIPES[argv[1]](ops)
    os.makedirs(argv[3], exist_ok=True)
    with open(os.path.join(argv[3], "ops.txt"), "w", encoding="ascii") as handle:
        handle.write("# generated by model/bea/bea_cases.py %s %s\n" % (argv[1], argv[2]))
        handle.write(ops.text())
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
