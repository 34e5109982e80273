"""Tests of the band-energy alarm model against the specification's rules and independent
numpy arithmetic."""

import numpy as np
import pytest

import bea_defs as d
import bea_model as m
from bea_math import Level, avg_step, band_energies_numpy, band_energy

RNG = np.random.default_rng(7)


# ------------------------------------------------------------------ arithmetic (section 5)
def test_energy_against_numpy_int64():
    for _ in range(300):
        x = RNG.integers(-32768, 32768, d.NBINS)
        bands = [tuple(sorted(RNG.integers(0, 32, 2))) for _ in range(8)] + [(5, 3), (0, 31)]
        want = band_energies_numpy(x, bands)
        got = [band_energy(x, lo, hi) for lo, hi in bands]
        assert got == want


def test_energy_full_scale_fits_36_bits():
    x = np.full(d.NBINS, -32768)
    e = band_energy(x, 0, 31)
    assert e == 2 ** 35 == band_energies_numpy(x, [(0, 31)])[0]
    assert e < 2 ** 36
    assert band_energy(x, 31, 0) == 0  # LO > HI: empty


def test_average_exact_floor_shift():
    for _ in range(2000):
        avg = int(RNG.integers(0, 2 ** 36))
        e = int(RNG.integers(0, 2 ** 36))
        a = int(RNG.integers(0, 8))
        new = avg_step(avg, e, a)
        assert new == avg + int(np.floor((e - avg) / 2 ** a))
        assert min(avg, e) <= new <= max(avg, e)
    assert avg_step(123, 456789, 0) == 456789  # A = 0: averaging off


def run_level(values, set_thr, clr_thr, n_set, n_clr):
    level, out = Level(), []
    for v in values:
        if v is None:  # a bad spectrum: nothing changes
            out.append(level.on)
            continue
        level.step(v, set_thr, clr_thr, n_set, n_clr)
        out.append(level.on)
    return out


def test_level_threshold_exactly_at_set_and_clear():
    assert run_level([160], 160, 80, 1, 1) == [True]
    assert run_level([159], 160, 80, 1, 1) == [False]
    assert run_level([160, 80], 160, 80, 1, 1) == [True, True]  # V >= CLR keeps it
    assert run_level([160, 79], 160, 80, 1, 1) == [True, False]


def test_level_debounce_broken_one_short():
    on = [200] * 3
    assert run_level(on + [0] + on, 100, 50, 4, 1) == [False] * 7
    assert run_level(on + [0] + on + [200], 100, 50, 4, 1)[-1] is True
    off = [200, 10, 10, 200, 10, 10, 10]
    assert run_level(off, 100, 50, 1, 3) == [True, True, True, True, True, True, False]


def test_level_bad_frame_neither_counts_nor_breaks():
    assert run_level([200, None, 200], 100, 50, 3, 1) == [False, False, False]
    assert run_level([200, None, 200, 200], 100, 50, 3, 1)[-1] is True
    assert run_level([200, 10, None, 10], 100, 50, 1, 2) == [True, True, True, False]


# ------------------------------------------------------------------ block (sections 4, 7, 9)
def apb_write(events, a, addr, data, strb=0xF, err=0):
    events.append((a, m.PH_APB, "write", (addr, data, strb, err)))


def apb_read(events, a, addr):
    events.append((a - 1, m.PH_SAMPLE, "read", (a, addr, 0, 0)))


def stream(events, h0, chan, bins, bad=False):
    for k in range(32):
        events.append((h0 + k, m.PH_INPUT, "bin",
                       (chan, k, int(bins[k]) & 0xFFFF, int(k == 31), int(bad))))
    return h0 + 31


def configure(events, chan=0, src=0, band=None, thr=(10, 5, 20, 8)):
    band = d.band_word(0, 31, 1) if band is None else band
    apb_write(events, 10, d.band_addr(chan, 0, d.R_BAND), band)
    for r, value in enumerate(thr, 1):
        apb_write(events, 11 + r, d.band_addr(chan, 0, r), value)
    apb_write(events, 20, d.A_CTRL, (1 << chan) | (src << (8 + chan)) | (src << 16))


def run(events, end=100000):
    events.append((1, m.PH_PIPE + 1, "release", None))
    blk = m.Block()
    blk.run(sorted(events, key=lambda ev: (ev[0], ev[1])), end)
    return blk


def test_stream_decision_latency_and_energy():
    ev = []
    configure(ev)
    x = RNG.integers(-32768, 32768, 32)
    end = stream(ev, 40, 0, x)
    apb_read(ev, end + 9, d.band_addr(0, 0, d.R_ENERGY))  # sampled after end + 7 (U)
    apb_read(ev, end + 8, d.band_addr(0, 0, d.R_ENERGY))  # sampled after end + 6: not yet
    blk = run(ev)
    assert blk.decisions == [(end + d.DEC_LAT_IN, 0, 0)]
    want = int(np.sum(x.astype(np.int64) ** 2))
    got = {r[0]: r[2] for r in blk.reads}
    assert got[end + 9] == want & 0xFFFFFFFF
    assert got[end + 8] == 0


def test_full_scale_alarm():
    ev = []
    configure(ev, thr=(2 ** 31, 2 ** 31, 2 ** 31 - 1, 2 ** 31 - 1))
    end = stream(ev, 40, 0, [-32768] * 32)
    blk = run(ev)
    dd = end + d.DEC_LAT_IN
    # E = 2^35 = 16 * 2^31: exactly at the warning set threshold and over the alarm's
    assert (dd, 1) in blk.changes["warn"] and (dd, 1) in blk.changes["alarm"]


def test_tap_bad_response_never_reaches_energy():
    ev = []
    configure(ev, src=1)
    apb_write(ev, 21, d.A_TAP_CHANS, 8)  # locked while TAP_EN: error
    o = 50
    ev.append((o, m.PH_INPUT, "open", (0, 15, 2, 1, 0)))
    for n in range(16):
        ev.append((o + 1 + n, m.PH_INPUT, "beat", (0x40004000, 0xF, int(n == 15))))
    ev.append((o + 18, m.PH_INPUT, "bresp", (2, 0)))
    apb_read(ev, o + 40, d.band_addr(0, 0, d.R_ENERGY))
    blk = run(ev)
    assert blk.writes[-1][2] == 1
    assert blk.decisions == [(o + 18 + d.DEC_LAT_TAP, 0, 1)]
    assert blk.reads[-1][2] == 0
    assert (o + 18, 0) in blk.changes["ready"] and (o + 19, 1) in blk.changes["ready"]


def test_apb_access_rules():
    blk = m.Block()
    assert blk.read_value(0x028) == (0, 1)
    assert blk.read_value(0x002) == (0, 1)
    assert blk.read_value(d.A_ID) == (d.ID_VALUE, 0)
    assert blk.write_error(d.A_LIVE, 0) == 1
    assert blk.write_error(d.band_addr(1, 2, d.R_MAX), 0) == 1
    assert blk.write_error(d.A_TAP_CHANS, 9) == 1
    assert blk.write_error(d.A_TAP_CHANS, 1) == 0
    assert blk.write_error(d.band_addr(0, 0, d.R_BAND), d.band_word(0, 3, 1, w_nset=0)) == 1
    blk.ctrl = 1
    assert blk.write_error(d.band_addr(0, 0, d.R_WARN_SET), 5) == 1
    assert blk.write_error(d.band_addr(1, 0, d.R_WARN_SET), 5) == 0


@pytest.mark.parametrize("addr,name", [(0x000, "ID"), (0x09C, "MAXCLR"), (0x0A0, None),
                                       (0x7FC, None), (0x800, "BAND_REG"), (0xFFC, "BAND_REG")])
def test_map_edges(addr, name):
    reg = d.decode(addr)
    assert (reg[0] if reg else None) == name
