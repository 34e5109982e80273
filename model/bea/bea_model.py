"""Edge-exact model of bea_top (band-energy alarm specification, sections 4 to 9).

Driven by the events of a bench run: stream bin handshakes, the tap's bus events (burst opens,
W beats, B handshakes), APB transfers and resets. It computes what the block must show: every
decision strobe (edge D, channel, bad), the warning and alarm pins, bea_irq, bea_in_ready and
every APB read's PRDATA and PSLVERR. Edges count rising clk edges; "after edge e" is the value a
flop holds from e to e + 1.

Event conventions (written by the benches, read by model/bea/bea_check.py):
  stream bin at edge h: its handshake is in the cycle that ends at h;
  burst open at edge o: the first cycle of its AWVALID ends at o;
  W beat, B at edge w, b: handshake in the cycle that ends there;
  APB transfer whose access phase ends at edge a: setup ends at a - 1, where PRDATA and
  PSLVERR are loaded from the state after a - 2; a write acts at a.

Within one edge e the model applies, in order: (A) what is sampled from the state after e - 1
(reads whose setup ends at e, bea_irq), (B) the stream and tap inputs of e, (C) the APB write
ending at e, (D) the pipeline events due at e (updates, decisions, status sets, counters). W1C
and RC clears of (C) therefore lose against sets of (D) at the same edge, as section 9.2 says.
"""

import bisect
import heapq

import bea_defs as d
from bea_math import Level, avg_step, band_energy, to_signed16

PH_SAMPLE, PH_INPUT, PH_APB, PH_PIPE = 0, 1, 2, 3


class ModelError(Exception):
    """The run did something the specification leaves open (a test-construction fault)."""


class Spectrum:
    def __init__(self, source, chan, start):
        self.source = source  # "in" or "tap"
        self.chan = chan
        self.start = start  # edge ending the span's first cycle
        self.end = None  # end edge X
        self.bins = [0] * d.NBINS
        self.bad = False
        self.energies = None
        self.avgs = None
        self.dec = None  # decision edge D


class Block:
    def __init__(self):
        self.decisions = []  # (D, chan, bad)
        self.changes = {"warn": [], "alarm": [], "irq": [], "ready": []}  # (edge, value)
        self.reads = []  # (a, addr, expected data, expected err, got data, got err)
        self.writes = []  # (a, addr, expected err, got err)
        self.spectra = []  # closed, processed spectra
        self.fig = {k: 0 for k in (
            "good", "bad", "dropped", "seq_err", "outside", "overlap", "stray", "in_spectra",
            "tap_spectra", "warn_rises", "alarm_rises", "maxclr_taken", "thr_at", "thr_below",
            "resets", "reads", "writes", "slverr", "irq_rises", "bad_tap", "bad_in", "abandoned")}
        self.thr = [[[None] * 4 for _ in range(d.NBANDS)] for _ in range(d.NCH)]
        self.energy = [[0] * d.NBANDS for _ in range(d.NCH)]
        self.avg = [[0] * d.NBANDS for _ in range(d.NCH)]
        self.maxh = [[0] * d.NBANDS for _ in range(d.NCH)]
        self.heap = []
        self.seq = 0
        self.warn = self.alarm = self.irq = 0
        self.ready = 0
        self.ctrl_hist = [(-(1 << 40), 0)]  # (edge, CTRL after that edge)
        self.tap_cyc = {}  # edge -> the tap's events of that cycle, judged at "tapcycle"
        self._reset_regs()

    # -------------------------------------------------------------- reset
    def _reset_regs(self):
        self.ctrl = 0
        self.tap_base = 0
        self.tap_stride = 0
        self.tap_chans = d.TAP_CHANS_RESET
        self.status = 0
        self.irq_en = 0
        self.tap_cnt = [0, 0, 0]  # OUTSIDE, OVERLAP, STRAY
        self.hi = 0
        self.cnt_frames = [0] * d.NCH
        self.cnt_bad = [0] * d.NCH
        self.band = [[d.BAND_RESET] * d.NBANDS for _ in range(d.NCH)]
        self.primed = [False] * d.NCH
        self.clr_pending = [[None] * d.NBANDS for _ in range(d.NCH)]
        self.levels = [[[Level(), Level()] for _ in range(d.NBANDS)] for _ in range(d.NCH)]
        self.pos = 0
        self.in_spec = None
        self.out_flag = False  # a burst opened and not yet answered
        self.tracked = None

    def reset(self, edge):
        """rst_n asserted after edge: every control flop clears, in-flight work is lost."""
        self.fig["resets"] += 1
        # a strobe set at this very edge is cleared by the reset before anyone samples it
        for dec in self.decisions:
            if dec[0] == edge:
                self.fig["bad" if dec[2] else "good"] -= 1
        self.decisions = [dec for dec in self.decisions if dec[0] != edge]
        self.spectra = [spec for spec in self.spectra if spec.dec != edge]
        self.heap = [ev for ev in self.heap if ev[1] != PH_PIPE
                     and ev[3] != "irq"]
        heapq.heapify(self.heap)
        self._reset_regs()
        self.ctrl_hist.append((edge, 0))
        for name in ("warn", "alarm", "irq", "ready"):
            self._out(name, 0, edge)

    def release(self, edge):
        """Reset synchronizer released: bea_in_ready is 1 from then on (the checker does not
        time this edge)."""
        self._out("ready", 1, edge)

    def _ev_reset(self, edge, _):
        self.reset(edge)

    def _ev_release(self, edge, _):
        self.release(edge)

    # -------------------------------------------------------------- small pieces
    def push(self, edge, phase, kind, payload=None):
        self.seq += 1
        heapq.heappush(self.heap, (edge, phase, self.seq, kind, payload))

    def ctrl_after(self, edge):
        i = bisect.bisect_right(self.ctrl_hist, (edge, 1 << 40)) - 1
        return self.ctrl_hist[i][1]

    def held(self, c, first, last, source):
        """EN[c], SRC[c] (and TAP_EN for the tap) in every cycle ending at first..last."""
        i = bisect.bisect_right(self.ctrl_hist, (first - 1, 1 << 40)) - 1
        while i < len(self.ctrl_hist) and self.ctrl_hist[i][0] <= last - 1:
            v = self.ctrl_hist[i][1]
            if not (v >> c) & 1:
                return False
            if ((v >> (8 + c)) & 1) != (1 if source == "tap" else 0):
                return False
            if source == "tap" and not (v >> 16) & 1:
                return False
            i += 1
        return True

    def _out(self, name, value, edge):
        if getattr(self, name) != value:
            setattr(self, name, value)
            self.changes[name].append((edge, value))

    def _pins(self, edge):
        warn = alarm = 0
        for c in range(d.NCH):
            for b in range(d.NBANDS):
                warn |= int(self.levels[c][b][0].on) << c
                alarm |= int(self.levels[c][b][1].on) << c
        rise_w = warn & ~self.warn
        rise_a = alarm & ~self.alarm
        self._out("warn", warn, edge)
        self._out("alarm", alarm, edge)
        return rise_w, rise_a

    def _status_changed(self, edge):
        self.push(edge + 1, PH_SAMPLE, "irq")

    # -------------------------------------------------------------- run
    def run(self, events, end_edge):
        """events: iterable of (edge, phase, kind, payload) from the record."""
        for edge, phase, kind, payload in events:
            self.push(edge, phase, kind, payload)
        while self.heap:
            edge, phase, _, kind, payload = heapq.heappop(self.heap)
            if edge > end_edge + 20:
                break
            getattr(self, "_ev_" + kind)(edge, payload)

    # -------------------------------------------------------------- (A) samples
    def _ev_irq(self, edge, _):
        value = 1 if (self.status & self.irq_en & d.STATUS_MASK) else 0
        if value and not self.irq:
            self.fig["irq_rises"] += 1
        self._out("irq", value, edge)

    def _ev_read(self, edge, payload):
        """Setup ends at edge (= a - 1): PRDATA from the state after edge - 1."""
        a, addr, got, got_err = payload
        data, err = self.read_value(addr)
        self.fig["reads"] += 1
        if err:
            self.fig["slverr"] += 1
        self.reads.append((a, addr, data, err, got, got_err))
        reg = d.decode(addr)
        if not err and reg[0] == "BAND_REG" and reg[3] >= d.R_ENERGY:
            self.hi = self._value36(reg[1], reg[2], reg[3]) >> 32

    def _value36(self, c, b, r):
        if not self.primed[c]:
            return 0
        if r == d.R_ENERGY:
            return self.energy[c][b]
        if r == d.R_AVG:
            return self.avg[c][b]
        if self.clr_pending[c][b] is not None:
            return 0
        return self.maxh[c][b]

    def read_value(self, addr):
        reg = d.decode(addr)
        if reg is None:
            return 0, 1
        name, c, b, r = reg
        if name == "ID":
            return d.ID_VALUE, 0
        if name == "CTRL":
            return self.ctrl, 0
        if name == "TAP_BASE":
            return self.tap_base, 0
        if name == "TAP_STRIDE":
            return self.tap_stride, 0
        if name == "TAP_CHANS":
            return self.tap_chans, 0
        if name == "STATUS":
            return self.status, 0
        if name == "IRQ_EN":
            return self.irq_en, 0
        if name == "LIVE":
            return self.warn | (self.alarm << 8), 0
        if name == "TAP_CNT":
            return self.tap_cnt[0] | (self.tap_cnt[1] << 16) | (self.tap_cnt[2] << 24), 0
        if name == "HI":
            return self.hi, 0
        if name == "CNT":
            return self.cnt_frames[c] | (self.cnt_bad[c] << 16), 0
        if name == "LEVELS":
            word = 0
            for band in range(d.NBANDS):
                word |= int(self.levels[c][band][0].on) << band
                word |= int(self.levels[c][band][1].on) << (8 + band)
            return word, 0
        if name == "MAXCLR":
            return 0, 0
        if r == d.R_BAND:
            return self.band[c][b], 0
        if r <= d.R_ALARM_CLR:
            value = self.thr[c][b][r - 1]
            if value is None:
                raise ModelError("read of unwritten threshold 0x%03x" % addr)
            return value, 0
        return self._value36(c, b, r) & 0xFFFFFFFF, 0

    # -------------------------------------------------------------- (B) stream, section 4.2
    def _ev_bin(self, h, payload):
        chan, index, value, last, bad = payload
        p = self.pos
        if p == 0:
            self.in_spec = Spectrum("in", chan, h)
        spec = self.in_spec
        err = (p <= 31 and index != p) or p >= 32 or (last and p != 31) or \
            (p >= 1 and chan != spec.chan)
        if err:
            spec.bad = True
            self.fig["seq_err"] += 1
            self.push(h + 1, PH_PIPE, "status", d.ST_SEQ)
        if bad:
            spec.bad = True
        if p < 32:
            spec.bins[p] = to_signed16(value)
        self.pos = min(p + 1, 32)
        if last:
            self.pos = 0
            self.in_spec = None
            spec.end = h
            self.fig["in_spectra"] += 1
            self._close(spec, h + d.UPD_LAT_IN, h + d.DEC_LAT_IN)

    # -------------------------------------------------------------- (B) tap, section 4.4
    def _tap_event(self, edge, key, payload):
        """The tap's events of one cycle are judged together: whether an opening burst is
        tracked depends on a B in the same cycle, and a W beat of that cycle goes to the burst
        tracked after the open (or, with a B, to the burst the B answers)."""
        cyc = self.tap_cyc.get(edge)
        if cyc is None:
            cyc = self.tap_cyc[edge] = {}
            # pushed while the record's events of this edge are queued: runs after them
            self.push(edge, PH_INPUT, "tapcycle")
        if key in cyc:
            raise ModelError("two tap %s events at edge %d" % (key, edge))
        cyc[key] = payload

    def _ev_open(self, o, payload):
        self._tap_event(o, "open", payload)

    def _ev_beat(self, w, payload):
        self._tap_event(w, "beat", payload)

    def _ev_bresp(self, b, payload):
        self._tap_event(b, "bresp", payload)

    def _ev_tapcycle(self, e, _):
        cyc = self.tap_cyc.pop(e)
        tap_en = (self.ctrl >> 16) & 1
        before = self.out_flag  # outstanding is taken before the cycle
        opened = cyc.get("open")
        bresp = cyc.get("bresp")
        answers = bresp is not None and before
        overlap = opened is not None and before
        if overlap and tap_en:
            self.fig["overlap"] += 1
            self.push(e + 1, PH_PIPE, "status", d.ST_OVERLAP)
            self.push(e + 1, PH_PIPE, "tapcnt", (1, 0xFF))
        if opened is not None and not answers:
            if overlap:
                self._abandon()
            self._track(e, opened, tap_en, overlap)
        if "beat" in cyc:
            self._take_beat(e, cyc["beat"])
        if bresp is not None:
            self.push(e, PH_PIPE, "ready", 0)
            self.push(e + 1, PH_PIPE, "ready", 1)
            if answers:
                self._answer(e, bresp)
            elif tap_en:
                self.fig["stray"] += 1
                self.push(e + 1, PH_PIPE, "status", d.ST_STRAY)
                self.push(e + 1, PH_PIPE, "tapcnt", (2, 0xFF))
        if opened is not None:
            self.out_flag = True
        elif answers:
            self.out_flag = False

    def _abandon(self):
        """An overlap without a B in its cycle: the outstanding burst will get no B; a tracked
        one ends without a spectrum (no result, no decision, nothing counted)."""
        tr = self.tracked
        self.tracked = None
        if tr is not None and not tr["outside"]:
            self.fig["abandoned"] += 1

    def _track(self, o, payload, tap_en, overlap):
        """A tracked burst; a tracked overlap is bad (its W beats may be the older burst's)."""
        addr, length, size, burst, ident = payload
        chan = None
        for c in range(self.tap_chans):
            start = (self.tap_base + c * self.tap_stride) & 0xFFFFFFFF
            if (addr >> 6) == (start >> 6):
                chan = c
                break
        if chan is None:
            self.tracked = {"outside": True}
            if tap_en:
                self.fig["outside"] += 1
                self.push(o + 1, PH_PIPE, "status", d.ST_OUTSIDE)
                self.push(o + 1, PH_PIPE, "tapcnt", (0, 0xFFFF))
            return
        spec = Spectrum("tap", chan, o)
        spec.bad = (length != 15 or size != 2 or burst != 1 or ident != 0
                    or (addr & 0x3F) != 0 or overlap)
        self.tracked = {"outside": False, "spec": spec, "beat": 0, "taking": True,
                        "wlast": None, "nolast15": False}

    def _take_beat(self, w, payload):
        data, strb, wlast = payload
        tr = self.tracked
        if tr is None or tr["outside"] or not tr["taking"]:
            return
        spec = tr["spec"]
        n = tr["beat"]
        if strb != 0xF or (wlast and n != 15):
            spec.bad = True
        if n == 15 and not wlast:
            tr["nolast15"] = True
        if n < 16:
            spec.bins[2 * n] = to_signed16(data)
            spec.bins[2 * n + 1] = to_signed16(data >> 16)
        tr["beat"] = n + 1
        if wlast:
            tr["taking"] = False
            tr["wlast"] = w

    def _answer(self, b, payload):
        """A B that answers the outstanding burst: a tracked one closes (section 7: X = b)."""
        resp, ident = payload
        tr = self.tracked
        self.tracked = None
        if tr is None or tr["outside"]:
            return
        spec = tr["spec"]
        # B before WLAST (a WLAST beat in the B's own cycle counts but the burst is bad)
        if tr["wlast"] is None or tr["wlast"] == b or tr["nolast15"] or resp != 0 or ident != 0:
            spec.bad = True
        spec.end = b
        self.fig["tap_spectra"] += 1
        self._close(spec, b + d.UPD_LAT_TAP, b + d.DEC_LAT_TAP)

    # -------------------------------------------------------------- (C) APB writes
    def write_error(self, addr, merged):
        reg = d.decode(addr)
        if reg is None:
            return 1
        name, c, b, r = reg
        if name in ("ID", "LIVE", "HI", "LEVELS"):
            return 1
        if name == "BAND_REG":
            if r >= d.R_ENERGY:
                return 1
            if (self.ctrl >> c) & 1:
                return 1
            if r == d.R_BAND:
                f = d.band_fields(merged)
                if 0 in f[4:]:
                    return 1
            return 0
        if name in ("TAP_BASE", "TAP_STRIDE", "TAP_CHANS"):
            if (self.ctrl >> 16) & 1:
                return 1
            if name == "TAP_CHANS" and not 1 <= (merged & 0xF) <= 8:
                return 1
        return 0

    def current_word(self, addr):
        """The register's stored word for a strobe merge (0 where it has none)."""
        reg = d.decode(addr)
        if reg is None:
            return 0
        name, c, b, r = reg
        if name == "BAND_REG" and r == d.R_BAND:
            return self.band[c][b]
        if name == "BAND_REG" and r <= d.R_ALARM_CLR:
            value = self.thr[c][b][r - 1]
            return 0 if value is None else value
        if name in ("CTRL", "TAP_BASE", "TAP_STRIDE", "TAP_CHANS", "IRQ_EN"):
            return self.read_value(addr)[0]
        return 0

    def _ev_write(self, a, payload):
        addr, wdata, strb, got_err = payload
        mask = 0
        for i in range(4):
            if (strb >> i) & 1:
                mask |= 0xFF << (8 * i)
        reg = d.decode(addr)
        cur = self.current_word(addr)
        if reg is not None and reg[0] == "BAND_REG" and 1 <= reg[3] <= 4 and \
                self.thr[reg[1]][reg[2]][reg[3] - 1] is None and mask != 0xFFFFFFFF:
            raise ModelError("partial-strobe write of an unwritten threshold 0x%03x" % addr)
        merged = (cur & ~mask) | (wdata & mask)
        err = self.write_error(addr, merged)
        self.fig["writes"] += 1
        if err:
            self.fig["slverr"] += 1
        self.writes.append((a, addr, err, got_err))
        if err:
            return
        name, c, b, r = reg
        if name == "CTRL":
            old = self.ctrl
            self.ctrl = merged & d.CTRL_MASK
            self.ctrl_hist.append((a, self.ctrl))
            for ch in range(d.NCH):
                if (old >> ch) & 1 and not (self.ctrl >> ch) & 1:
                    self.push(a + 1, PH_PIPE, "enclr", ch)
        elif name == "TAP_BASE":
            self.tap_base = merged & d.TAP_SLOT_MASK
        elif name == "TAP_STRIDE":
            self.tap_stride = merged & d.TAP_SLOT_MASK
        elif name == "TAP_CHANS":
            self.tap_chans = merged & 0xF
        elif name == "STATUS":
            # write one to clear: the bits of the written lanes that are 1
            self.status &= ~(wdata & mask)
            self._status_changed(a)
        elif name == "IRQ_EN":
            self.irq_en = merged & d.STATUS_MASK
            self._status_changed(a)
        elif name == "TAP_CNT":
            self.tap_cnt = [0, 0, 0]
        elif name == "CNT":
            self.cnt_frames[c] = 0
            self.cnt_bad[c] = 0
        elif name == "MAXCLR":
            for band in range(d.NBANDS):
                if (merged >> band) & 1:
                    self.clr_pending[c][band] = (self.clr_pending[c][band] or []) + [a]
        elif name == "BAND_REG":
            if r == d.R_BAND:
                self.band[c][b] = merged & d.BAND_MASK
            else:
                self.thr[c][b][r - 1] = merged

    # -------------------------------------------------------------- (D) pipeline
    def _close(self, spec, upd_edge, dec_edge):
        first = spec.start
        if not self.held(spec.chan, first, spec.end, spec.source):
            self.fig["dropped"] += 1
            return
        self.push(upd_edge, PH_PIPE, "update", spec)
        self.push(dec_edge, PH_PIPE, "decide", spec)
        self.push(dec_edge + 1, PH_PIPE, "sticky", spec)

    def _ev_status(self, edge, bit):
        self.status |= 1 << bit
        self._status_changed(edge)

    def _ev_tapcnt(self, edge, payload):
        idx, top = payload
        self.tap_cnt[idx] = min(self.tap_cnt[idx] + 1, top)

    def _ev_ready(self, edge, value):
        self._out("ready", value, edge)

    def _ev_update(self, u, spec):
        """Edge U: ENERGY, AVG, MAX written, PRIMED set (sections 5.2, 5.4)."""
        if spec.bad:
            return
        c = spec.chan
        spec.energies, spec.avgs = [], []
        for b in range(d.NBANDS):
            word = self.band[c][b]
            e = band_energy(spec.bins, word & 0x1F, (word >> 5) & 0x1F)
            if self.primed[c]:
                avg = avg_step(self.avg[c][b], e, (word >> 11) & 7)
            else:
                avg = e
            if not 0 <= avg <= d.E_MASK:
                raise ModelError("average outside 36 bits")
            pend = self.clr_pending[c][b]  # edges of the clears written since the last take
            take = pend is not None and min(pend) <= u - 2
            if not self.primed[c] or take:
                mx = e
            else:
                mx = max(self.maxh[c][b], e)
            if take:
                # a clear written at U - 1 or U acts on the following spectrum
                later = [w for w in pend if w > u - 2]
                self.clr_pending[c][b] = later or None
                self.fig["maxclr_taken"] += 1
            self.energy[c][b] = e
            self.avg[c][b] = avg
            self.maxh[c][b] = mx
            spec.energies.append(e)
            spec.avgs.append(avg)
        # EN low in the cycle ending at U wins over the update
        if (self.ctrl_after(u - 1) >> c) & 1:
            self.primed[c] = True

    def _ev_decide(self, dd, spec):
        """Edge D: levels, pins, decision strobe (sections 5.3, 7)."""
        c = spec.chan
        self.decisions.append((dd, c, int(spec.bad)))
        spec.dec = dd
        self.spectra.append(spec)
        if spec.bad:
            self.fig["bad_" + spec.source] += 1
        if spec.bad:
            self.fig["bad"] += 1
            return
        self.fig["good"] += 1
        if not (self.ctrl_after(dd - 1) >> c) & 1:
            return  # EN low in the cycle ending at D: levels stay cleared
        for b in range(d.NBANDS):
            f = d.band_fields(self.band[c][b])
            for lvl in range(2):
                level = self.levels[c][b][lvl]
                if not f[2]:
                    level.reset()
                    continue
                set_thr, clr_thr = self.thr[c][b][2 * lvl], self.thr[c][b][2 * lvl + 1]
                if set_thr is None or clr_thr is None:
                    raise ModelError("channel %d band %d decided before its thresholds were "
                                     "written" % (c, b))
                v = spec.avgs[b]
                for thr in (set_thr, clr_thr):
                    if v == 16 * thr:
                        self.fig["thr_at"] += 1
                    elif v == 16 * thr - 1:
                        self.fig["thr_below"] += 1
                level.step(v, 16 * set_thr, 16 * clr_thr, f[4 + 2 * lvl], f[5 + 2 * lvl])
        rise_w, rise_a = self._pins(dd)
        for ch in range(d.NCH):
            if (rise_w >> ch) & 1:
                self.fig["warn_rises"] += 1
                self.push(dd + 1, PH_PIPE, "status", d.ST_WARN + ch)
            if (rise_a >> ch) & 1:
                self.fig["alarm_rises"] += 1
                self.push(dd + 1, PH_PIPE, "status", d.ST_ALARM + ch)

    def _ev_sticky(self, e, spec):
        """Edge D + 1: BAD, CNT.FRAMES or CNT.BAD."""
        c = spec.chan
        if spec.bad:
            self.cnt_bad[c] = min(self.cnt_bad[c] + 1, 0xFFFF)
            self._ev_status(e, d.ST_BAD + c)
        else:
            self.cnt_frames[c] = (self.cnt_frames[c] + 1) & 0xFFFF

    def _ev_enclr(self, e, c):
        """An edge that ends a cycle with EN[c] = 0: PRIMED, levels and pins clear."""
        if (self.ctrl_after(e - 1) >> c) & 1:
            return
        self.primed[c] = False
        for b in range(d.NBANDS):
            for level in self.levels[c][b]:
                level.reset()
        self._pins(e)
