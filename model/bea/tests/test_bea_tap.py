"""Tests of the model's tap bookkeeping (band-energy alarm specification, section 4.4): one
outstanding-burst flag, overlaps that abandon a burst whose B never came and are tracked as bad
bursts, overlaps in the cycle of a B, stray B, outside slots, TAP_EN and reset."""

import numpy as np
import pytest

import bea_defs as d
import bea_model as m

RNG = np.random.default_rng(11)
BASE, STRIDE = 0x00050000, 0x40
AW_OK = (15, 2, 1, 0)  # AWLEN, AWSIZE, AWBURST, AWID of the engine's bursts
CTRL_ALL = 0x1FFFF  # EN and SRC = tap for all eight channels, TAP_EN


def slot(chan):
    return (BASE + chan * STRIDE) & 0xFFFFFFFF


def write(ev, a, addr, data):
    ev.append((a, m.PH_APB, "write", (addr, data, 0xF, 0)))


def read(ev, a, addr):
    ev.append((a - 1, m.PH_SAMPLE, "read", (a, addr, 0, 0)))


def setup(ev, ctrl=CTRL_ALL):
    """Band 0 of every channel over bins 0..31 with thresholds no spectrum reaches; the tap on
    eight slots at BASE + c * STRIDE; CTRL last (the settings are locked after it)."""
    a = 4
    for chan in range(d.NCH):
        write(ev, a, d.band_addr(chan, 0, d.R_BAND), d.band_word(0, 31, 1))
        for r in range(1, 5):
            write(ev, a + r, d.band_addr(chan, 0, r), 0xFFFFFFFF)
        a += 5
    write(ev, a, d.A_TAP_BASE, BASE)
    write(ev, a + 1, d.A_TAP_STRIDE, STRIDE)
    write(ev, a + 2, d.A_TAP_CHANS, 8)
    write(ev, a + 3, d.A_CTRL, ctrl)
    return a + 10


def bins(scale=1000):
    return [int(v) for v in RNG.integers(-scale, scale + 1, d.NBINS)]


def beat_word(x, n):
    return ((x[2 * n + 1] & 0xFFFF) << 16) | (x[2 * n] & 0xFFFF)


def burst(ev, o, addr, x=None, beats=16, lag=1, b_lat=1, b=True, resp=0, aw=AW_OK):
    """A burst opening at o, `beats` W beats on consecutive edges from o + lag (WLAST on beat
    15), its B b_lat edges after the last beat (or none). Returns the B edge, or the last
    beat's edge when there is no B."""
    x = bins() if x is None else x
    ev.append((o, m.PH_INPUT, "open", (addr,) + aw))
    last = o + lag - 1
    for n in range(beats):
        last = o + lag + n
        ev.append((last, m.PH_INPUT, "beat", (beat_word(x, n), 0xF, int(n == 15))))
    if not b:
        return last
    bedge = last + b_lat
    ev.append((bedge, m.PH_INPUT, "bresp", (resp, 0)))
    return bedge


def run(ev, end=100000):
    ev.append((1, m.PH_PIPE + 1, "release", None))
    blk = m.Block()
    blk.run(sorted(ev, key=lambda e: (e[0], e[1])), end)
    return blk


def read_at(blk, a):
    return [r[2] for r in blk.reads if r[0] == a][0]


def energy(x):
    return int(np.sum(np.asarray(x, dtype=np.int64) ** 2))


# ------------------------------------------------------------------ the cut drain
def test_cut_burst_abandoned_by_next_aw_every_later_spectrum_decided():
    """A burst cut after five W beats, never answered: the next AW is an overlap that abandons
    it and is tracked in its place as a bad burst; every burst is decided 10 edges after its
    B, and every later one is good (the cut costs its own spectrum and the next one's)."""
    ev = []
    t = setup(ev)
    x0 = bins()
    b0 = burst(ev, t, slot(0), x0)
    cut = burst(ev, b0 + 10, slot(1), beats=5, b=False)
    o = cut + 30
    want = [(b0 + d.DEC_LAT_TAP, 0, 0)]
    xs = {}
    for i, n in enumerate(list(range(8)) * 2):
        x = bins()
        b = burst(ev, o, slot(n), x)
        want.append((b + d.DEC_LAT_TAP, n, int(i == 0)))
        xs.setdefault(n, []).append((b, x))
        o = b + 3
    b_first = xs[0][0][0]
    read(ev, b_first + 20, d.band_addr(0, 0, d.R_ENERGY))  # before the second burst of ch 0
    read(ev, o + 20, d.A_TAP_CNT)
    read(ev, o + 24, d.A_STATUS)
    for chan in (0, 1, 7):
        read(ev, o + 28 + 4 * chan, d.band_addr(chan, 0, d.R_ENERGY))
    read(ev, o + 64, d.A_CNT)
    blk = run(ev)
    assert sorted(blk.decisions) == want
    assert blk.fig["overlap"] == 1 and blk.fig["abandoned"] == 1
    assert blk.fig["stray"] == 0 and blk.fig["good"] == 16 and blk.fig["bad"] == 1
    assert read_at(blk, o + 20) == 1 << 16  # TAP_CNT.OVERLAP
    assert read_at(blk, o + 24) == (1 << d.ST_OVERLAP) | (1 << d.ST_BAD)  # BAD of channel 0
    assert read_at(blk, o + 64) == 2 | (1 << 16)  # CNT of channel 0: two good, one bad
    # the bad overlap updated nothing: channel 0 still shows the first burst's energy
    assert read_at(blk, b_first + 20) == energy(x0)
    # the last burst of each channel: the cut burst's five beats left nothing in the sums
    for chan in (0, 1, 7):
        assert read_at(blk, o + 28 + 4 * chan) == energy(xs[chan][-1][1])


def test_first_burst_after_the_cut_is_the_overlap_and_counts_once():
    ev = []
    t = setup(ev)
    cut = burst(ev, t, slot(1), beats=5, b=False)
    b1 = burst(ev, cut + 5, slot(2))
    read(ev, b1 + 3, d.A_TAP_CNT)  # sampled after b1 + 1
    b2 = burst(ev, b1 + 4, slot(3))
    read(ev, b2 + 20, d.A_TAP_CNT)
    blk = run(ev)
    assert sorted(blk.decisions) == [(b1 + 10, 2, 1), (b2 + 10, 3, 0)]
    assert read_at(blk, b1 + 3) == read_at(blk, b2 + 20) == 1 << 16


def test_successive_cuts_no_saturation():
    """Cuts at 0, 16 (after WLAST) and 7 beats, an AW-only cut (no beat), one after another:
    each later AW abandons the one before; no count saturates; the burst after the last cut
    is a bad overlap, the one after it good."""
    ev = []
    t = setup(ev)
    o = t
    for beats in (0, 16, 7, 0, 3):
        o = burst(ev, o, slot(beats % 8), beats=beats, b=False) + 4
    b = burst(ev, o, slot(5))
    b2 = burst(ev, b + 2, slot(6))
    read(ev, b2 + 20, d.A_TAP_CNT)
    blk = run(ev)
    assert blk.decisions == [(b + 10, 5, 1), (b2 + 10, 6, 0)]
    assert blk.fig["overlap"] == 5 and blk.fig["abandoned"] == 5
    assert read_at(blk, b2 + 20) == 5 << 16


def test_cut_after_wlast_abandoned_without_a_result():
    ev = []
    t = setup(ev)
    x_cut = [30000] * 32
    cut = burst(ev, t, slot(4), x_cut, beats=16, b=False)
    b_ovl = burst(ev, cut + 2, slot(4))
    x = bins()
    b = burst(ev, b_ovl + 2, slot(4), x)
    read(ev, b + 20, d.band_addr(4, 0, d.R_ENERGY))
    read(ev, b + 24, d.A_CNT + 16)
    blk = run(ev)
    assert blk.decisions == [(b_ovl + 10, 4, 1), (b + 10, 4, 0)]
    assert read_at(blk, b + 20) == energy(x)
    assert read_at(blk, b + 24) == 1 | (1 << 16)  # CNT of channel 4: one good, one bad


# ------------------------------------------------------------------ overlap in a B's cycle
def test_overlap_in_the_cycle_of_a_b_is_not_tracked():
    """An AW opening in the cycle of the outstanding burst's B: that B closes the old burst,
    the new one is counted but not tracked, and the next B answers it (no stray)."""
    ev = []
    t = setup(ev)
    b_a = burst(ev, t, slot(0))
    b_c = burst(ev, b_a, slot(2))  # opens at the edge of A's B
    b_d = burst(ev, b_c + 3, slot(3))
    read(ev, b_d + 20, d.A_TAP_CNT)
    blk = run(ev)
    assert sorted(blk.decisions) == [(b_a + 10, 0, 0), (b_d + 10, 3, 0)]
    assert blk.fig["overlap"] == 1 and blk.fig["abandoned"] == 0 and blk.fig["stray"] == 0
    assert read_at(blk, b_d + 20) == 1 << 16


def test_overlap_in_b_cycle_beat_of_that_cycle_goes_to_the_old_burst():
    """A's last beat (WLAST) in the cycle of its B and of the overlap's AW: the beat counts for
    A, which is bad (B in the cycle of WLAST); the overlap takes nothing."""
    ev = []
    t = setup(ev)
    b_a = burst(ev, t, slot(0), b_lat=0)
    b_c = burst(ev, b_a, slot(2), lag=1)
    blk = run(ev)
    assert blk.decisions == [(b_a + 10, 0, 1)]
    assert blk.fig["overlap"] == 1 and blk.fig["stray"] == 0
    assert blk.fig["tap_spectra"] == 1 and b_c > b_a


def test_untracked_overlap_left_without_b_is_abandoned_by_the_next_aw():
    ev = []
    t = setup(ev)
    b_a = burst(ev, t, slot(0))
    last_c = burst(ev, b_a, slot(2), beats=4, b=False)  # in A's B cycle, then cut
    b_d = burst(ev, last_c + 5, slot(3))
    b_e = burst(ev, b_d + 2, slot(4))
    read(ev, b_e + 20, d.A_TAP_CNT)
    blk = run(ev)
    assert sorted(blk.decisions) == [(b_a + 10, 0, 0), (b_d + 10, 3, 1), (b_e + 10, 4, 0)]
    # C was never tracked: nothing abandoned; D is an overlap (C outstanding), tracked, bad
    assert blk.fig["overlap"] == 2 and blk.fig["abandoned"] == 0
    assert read_at(blk, b_e + 20) == 2 << 16


def test_stray_b_in_the_opening_cycle_of_a_burst():
    """No burst outstanding: a B in the cycle a burst opens is stray, and the burst is
    tracked (it is not answered by that B)."""
    ev = []
    t = setup(ev)
    ev.append((t, m.PH_INPUT, "bresp", (0, 0)))
    b = burst(ev, t, slot(6))
    read(ev, b + 20, d.A_TAP_CNT)
    blk = run(ev)
    assert blk.decisions == [(b + 10, 6, 0)]
    assert blk.fig["stray"] == 1 and blk.fig["overlap"] == 0
    assert read_at(blk, b + 20) == 1 << 24


# ------------------------------------------------------------------ a tracked overlap is bad
@pytest.mark.parametrize("lag", [0, 1, 4])
def test_tracked_overlap_is_bad_whenever_its_first_beat_comes(lag):
    """lag 0: the first W beat in the overlap's opening cycle; later beats as the engine's."""
    ev = []
    t = setup(ev)
    cut = burst(ev, t, slot(1), beats=5, b=False)
    b = burst(ev, cut + 3, slot(2), lag=lag)
    b2 = burst(ev, b + 2, slot(2), lag=lag)
    blk = run(ev)
    assert blk.decisions == [(b + 10, 2, 1), (b2 + 10, 2, 0)]
    assert blk.fig["bad_tap"] == 1 and blk.fig["abandoned"] == 1


def test_w_beat_in_the_opening_cycle_without_overlap_is_taken():
    """With none outstanding a W beat in the AW's first cycle is beat 0 (legal AXI)."""
    ev = []
    t = setup(ev)
    x = bins()
    b = burst(ev, t, slot(2), x, lag=0)
    read(ev, b + 20, d.band_addr(2, 0, d.R_ENERGY))
    blk = run(ev)
    assert blk.decisions == [(b + 10, 2, 0)]
    assert read_at(blk, b + 20) == energy(x)


# ------------------------------------------------------------------ outside the engine's pattern
def test_second_aw_before_b_loses_the_older_burst():
    """Another master's AW while a tracked burst waits for its B: the older burst is lost, the
    newer takes the following beats, and the next B is taken for it."""
    ev = []
    t = setup(ev)
    x = bins()
    ev.append((t, m.PH_INPUT, "open", (slot(0),) + AW_OK))
    for n in range(16):
        w = t + 2 + n + (1 if n >= 4 else 0)  # the second AW opens at t + 6, between beats
        ev.append((w, m.PH_INPUT, "beat", (beat_word(x, n), 0xF, int(n == 15))))
    ev.append((t + 6, m.PH_INPUT, "open", (slot(1),) + AW_OK))
    ev.append((t + 20, m.PH_INPUT, "bresp", (0, 0)))
    ev.append((t + 22, m.PH_INPUT, "bresp", (0, 0)))
    blk = run(ev)
    # the newer burst is a tracked overlap: bad, on the newer slot's channel, and the B left
    # over is stray
    assert blk.decisions == [(t + 30, 1, 1)]
    assert blk.fig["overlap"] == 1 and blk.fig["abandoned"] == 1 and blk.fig["stray"] == 1


def test_overlap_outside_every_slot_is_counted_twice_and_ends_the_tracking():
    ev = []
    t = setup(ev)
    cut = burst(ev, t, slot(3), beats=9, b=False)
    b_out = burst(ev, cut + 3, BASE - 0x40)
    b = burst(ev, b_out + 2, slot(3))
    read(ev, b + 20, d.A_TAP_CNT)
    blk = run(ev)
    assert blk.decisions == [(b + 10, 3, 0)]
    assert blk.fig["overlap"] == 1 and blk.fig["outside"] == 1 and blk.fig["abandoned"] == 1
    assert read_at(blk, b + 20) == (1 << 16) | 1


def test_cut_after_cut_then_outside_overlap_leaves_nothing_in_the_next_sums():
    """Two cut bursts in a row in slots, then a burst outside every slot with its B: the second
    cut abandons the first, the outside burst abandons the second (both overlaps, the outside
    one counted twice); the next burst in a slot is good with its own energy only."""
    ev = []
    t = setup(ev)
    c1 = burst(ev, t, slot(3), [20000] * 32, beats=9, b=False)
    c2 = burst(ev, c1 + 3, slot(4), [20000] * 32, beats=4, b=False)
    b_out = burst(ev, c2 + 3, BASE ^ 0x01000000)
    x = bins()
    b = burst(ev, b_out + 2, slot(7), x)
    read(ev, b + 20, d.band_addr(7, 0, d.R_ENERGY))
    read(ev, b + 24, d.A_TAP_CNT)
    blk = run(ev)
    assert blk.decisions == [(b + 10, 7, 0)]
    assert blk.fig["overlap"] == 2 and blk.fig["outside"] == 1 and blk.fig["abandoned"] == 2
    assert read_at(blk, b + 20) == energy(x)
    assert read_at(blk, b + 24) == (2 << 16) | 1


# ------------------------------------------------------------------ TAP_EN, SRC, reset
def test_bookkeeping_runs_with_tap_en_off_and_counts_nothing():
    ev = []
    t = setup(ev)
    cut = burst(ev, t, slot(1), beats=5, b=False)
    write(ev, cut + 2, d.A_CTRL, CTRL_ALL & ~(1 << 16))
    b1 = burst(ev, cut + 5, slot(2))  # an overlap, not counted; tracked and dropped
    write(ev, b1 + 2, d.A_CTRL, CTRL_ALL)
    b2 = burst(ev, b1 + 5, slot(2))  # not an overlap: the flag was cleared by b1's B
    read(ev, b2 + 20, d.A_TAP_CNT)
    read(ev, b2 + 24, d.A_STATUS)
    blk = run(ev)
    assert blk.decisions == [(b2 + 10, 2, 0)]
    assert blk.fig["overlap"] == 0 and blk.fig["dropped"] == 1 and blk.fig["abandoned"] == 1
    assert read_at(blk, b2 + 20) == 0 and read_at(blk, b2 + 24) == 0


def test_abandoned_burst_of_a_dropped_channel_and_src_change():
    """A cut burst of a channel whose SRC then goes to the stream: the overlap still abandons
    it; CTRL toggles between bursts do not clear the flag, only B or an overlap ends it."""
    ev = []
    t = setup(ev)
    cut = burst(ev, t, slot(5), beats=2, b=False)
    a = cut + 3
    for value in (0x0FFFF, 0x1FFFF, 0x100FF, 0x1FFFF, 0x1FF00, 0x1FFFF):
        write(ev, a, d.A_CTRL, value)
        a += 3
    b = burst(ev, a + 3, slot(5))
    b2 = burst(ev, b + 3, slot(5))
    read(ev, b2 + 20, d.A_TAP_CNT)
    blk = run(ev)
    assert blk.decisions == [(b + 10, 5, 1), (b2 + 10, 5, 0)]
    assert blk.fig["overlap"] == 1 and read_at(blk, b2 + 20) == 1 << 16


def test_reset_clears_the_outstanding_flag():
    ev = []
    t = setup(ev)
    cut = burst(ev, t, slot(1), beats=5, b=False)
    ev.append((cut + 5, m.PH_PIPE + 1, "reset", None))
    ev.append((cut + 9, m.PH_PIPE + 1, "release", None))
    a = cut + 12  # settings back at reset values; thresholds keep theirs
    write(ev, a, d.band_addr(2, 0, d.R_BAND), d.band_word(0, 31, 1))
    write(ev, a + 1, d.A_TAP_BASE, BASE)
    write(ev, a + 2, d.A_TAP_STRIDE, STRIDE)
    write(ev, a + 3, d.A_CTRL, 0x10404)  # channel 2 on the tap
    b = burst(ev, a + 10, slot(2))
    read(ev, b + 20, d.A_TAP_CNT)
    blk = run(ev)
    assert blk.decisions == [(b + 10, 2, 0)]
    assert blk.fig["overlap"] == 0 and read_at(blk, b + 20) == 0
