"""Scoreboard of the env_top top-level tests: the bench's run record against the model.

Usage: python3 model/env/env_check.py RECORD --case DIR [--expect KEY>=N | KEY<=N ...]

RECORD (tb/env/top/tb_env_top.sv writes it; an edge is seen with the values of the cycle
before it):
  X e v                 rst_n seen at edge e (0 in reset, 1 released)
  I e ch data flags     input handshake at edge e (data hex)
  Y e v                 env_in_ready seen at e, when it changes
  Q e v                 env_irq seen at e, when it changes
  O e first ch data fl  output handshake at e; first: first edge the payload was seen
  W e addr wdata strb err    APB write ending at e (hex fields)
  R e addr rdata err    APB read ending at e
  S gen qmax overrun    source summary; E e: end of the run
The model (env_model.py) runs every taken sample bit-exact; the timing of section 6.4 and the
FIFO rules of section 10 give the edge of every take, every env_in_ready change and every
output's first edge; the register model of section 11 gives every PSLVERR and read value
(STATUS, IRQ_SUM and env_irq within the window an event may take to reach them). Prints one
"TEST PASSED" line with the figures, or the first mismatches and exits 1.
"""

import argparse
import collections
import json
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import env_defs as d  # noqa: E402
import env_model as m  # noqa: E402

INF = float("inf")
MAX_REPORT = 10
SAT_WIN = (3, 9)    # STATUS.SAT visible between t + E + 3 and t + E + 9
OVF_WIN = (1, 4)    # STATUS.OVF visible between o + 1 and o + 4


class Fail(Exception):
    pass


def parse(path):
    lines = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            f = line.split()
            if not f:
                continue
            try:
                k = f[0]
                if k == "H":
                    rec = (k, f[1:])
                elif k in "XYQ":
                    rec = (k, int(f[1]), int(f[2]))
                elif k == "I":
                    rec = (k, int(f[1]), int(f[2]), m.sext(int(f[3], 16), 16), int(f[4]))
                elif k == "O":
                    rec = (k, int(f[1]), int(f[2]), int(f[3]), m.sext(int(f[4], 16), 16),
                           int(f[5]))
                elif k == "W":
                    rec = (k, int(f[1]), int(f[2], 16), int(f[3], 16), int(f[4], 16), int(f[5]))
                elif k == "R":
                    rec = (k, int(f[1]), int(f[2], 16), int(f[3], 16), int(f[4]))
                elif k == "S":
                    rec = (k, int(f[1]), int(f[2]), int(f[3]))
                elif k == "E":
                    rec = (k, int(f[1]), f[2:] if len(f) > 2 else [])
                else:
                    raise ValueError(k)
            except (ValueError, IndexError):
                raise Fail("record line %d not understood: %r" % (number, line.strip()))
            lines.append(rec)
    return lines


class StatusBit:
    """Set events with a visibility window and exact W1C clears (11.2)."""

    def __init__(self):
        self.events = []
        self.clears = []

    def possible(self, n):
        c = max([x for x in self.clears if x <= n], default=-INF)
        can1 = any(lo <= n and hi >= c for lo, hi in self.events)
        sure1 = any(hi <= n and lo >= c for lo, hi in self.events)
        return {1} if sure1 else ({0, 1} if can1 else {0})


class Segment:
    """One stretch between reset releases: registers, input FIFO, sequencer, channels."""

    def __init__(self, start, end, coef):
        self.start, self.end = start, end
        self.coef = coef                        # 120 words, not reset (11.4)
        self.en = [0] * 8
        self.cfg = [0] * 8
        self.dec = [d.R_DEC] * 8
        self.irq_en = 0
        self.irq_en_hist = [(-INF, 0)]
        self.status = [StatusBit() for _ in range(16)]
        self.restart = [False] * 8
        self.runs = [None] * 8
        self.busy = []                          # (t + 1, t + T, prof) of taken samples
        self.held = collections.Counter()       # input FIFO level deltas per edge
        self.offers = []                        # outputs of env_dec: dict
        self.takes = []                         # (t, sample, kind, settings)
        self.reads = []                         # (r, addr, rdata, err, snapshot or None)


def coef_index(addr):
    ofs = addr - d.A_COEF_BASE
    p, w = ofs // 0x80, (ofs % 0x80) // 4
    if w >= 30:
        return None
    return 30 * p + w


def decode(addr):
    """(kind, channel or index) of an address, kind None when outside the map."""
    if addr & 3:
        return None, None
    if addr in (d.A_ID, d.A_FIFO_STAT, d.A_IRQ_SUM, d.A_STATUS, d.A_IRQ_EN):
        return {d.A_ID: "ID", d.A_FIFO_STAT: "FIFO_STAT", d.A_IRQ_SUM: "IRQ_SUM",
                d.A_STATUS: "STATUS", d.A_IRQ_EN: "IRQ_EN"}[addr], None
    if d.A_CH_BASE <= addr < d.A_CH_BASE + 8 * d.A_CH_STRIDE:
        c, ofs = (addr - d.A_CH_BASE) // d.A_CH_STRIDE, (addr - d.A_CH_BASE) % d.A_CH_STRIDE
        return {d.O_CTRL: "CTRL", d.O_CFG: "CFG", d.O_DEC: "DEC"}.get(ofs), c
    if d.A_COEF_BASE <= addr < d.A_COEF_BASE + 0x200:
        i = coef_index(addr)
        return ("COEF", i) if i is not None else (None, None)
    return None, None


def strobe_mask(strb):
    return sum(0xFF << (8 * b) for b in range(4) if strb >> b & 1)


class Checker:
    def __init__(self, rec, meta):
        self.rec = rec
        self.meta = meta
        self.errors = []
        self.fig = collections.Counter()
        self.coef = [0] * 120
        self.lat_idle = {}
        self.t_meas = collections.defaultdict(collections.Counter)
        self.outputs_by_ch = collections.defaultdict(list)
        self.seg_index = 0
        self.defect_lines = []

    def err(self, msg):
        self.errors.append(msg)

    # ---------------------------------------------------------------- top
    def run(self):
        rec = self.rec
        end = [r for r in rec if r[0] == "E"]
        if not end:
            raise Fail("no end line: the run did not finish")
        if end[0][2]:
            self.err("run ended by the bench's watchdog at edge %d" % end[0][1])
        self.end = end[0][1]
        summary = [r for r in rec if r[0] == "S"]
        if not summary:
            raise Fail("no source summary line")
        self.fig["generated"] = summary[0][1]
        self.fig["overrun"] = summary[0][3]
        resets = [(r[1], r[2]) for r in rec if r[0] == "X"]
        bounds = []
        for i, (e, v) in enumerate(resets):
            if v == 1:
                nxt = [x for x, y in resets[i + 1:] if y == 0]
                bounds.append((e, nxt[0] if nxt else self.end + 1))
        if not bounds:
            raise Fail("reset never released")
        self.fig["segments"] = len(bounds)
        accepted = 0
        for k, (s, e) in enumerate(bounds):
            seg_recs = [r for r in rec if r[0] in "IYQOWR" and s <= r[1] < e]
            accepted += sum(1 for r in seg_recs if r[0] == "I")
            self.segment(Segment(s, e, self.coef), seg_recs, last=(k == len(bounds) - 1))
        stray = [r for r in rec if r[0] in "IOW" and not any(s <= r[1] < e for s, e in bounds)]
        if stray:
            self.err("%d handshakes or writes during reset, first %r" % (len(stray), stray[0]))
        self.fig["samples"] = accepted
        # no sample lost: every sample the sources made was taken by env_in (outside resets)
        self.fig["lost"] = self.fig["generated"] - accepted - self.fig["overrun"]
        self.defect()

    # ---------------------------------------------------------------- one segment
    def segment(self, sg, recs, last):
        evs = sorted((r for r in recs if r[0] in "IWR"), key=lambda r: r[1])
        inq = collections.deque()
        next_free = -INF
        i = 0
        while True:
            t = INF
            if inq:
                t = max(inq[0]["head"] + 1, next_free)
            ev = evs[i] if i < len(evs) else None
            if ev is None and t == INF:
                break
            if ev is None or t <= ev[1]:
                if t >= sg.end:
                    break
                s = inq.popleft()
                sg.held[t] -= 1
                if inq:
                    inq[0]["head"] = max(inq[0]["e"], t)
                next_free = t + self.take(sg, t, s)
                continue
            i += 1
            if ev[0] == "I":
                s = dict(e=ev[1], ch=ev[2], x=ev[3], flags=ev[4], head=ev[1])
                inq.append(s)
                sg.held[ev[1]] += 1
                if len(inq) > d.IN_DEPTH:
                    self.err("edge %d: input handshake with %d samples held" % (ev[1], len(inq) - 1))
            elif ev[0] == "W":
                self.write(sg, *ev[1:])
            else:
                self.read_early(sg, *ev[1:])
        self.fig["lost_reset"] += len(inq)
        self.check_ready(sg, [r for r in recs if r[0] == "Y"])
        self.outputs(sg, [r for r in recs if r[0] == "O"], last)
        self.check_reads(sg)
        self.check_irq(sg, [r for r in recs if r[0] == "Q"], [r[1] for r in recs if r[0] in "WR"])

    # ---------------------------------------------------------------- sequencer (6, 8.2)
    def take(self, sg, t, s):
        ch = s["ch"]
        if not sg.en[ch]:
            self.fig["dropped_off"] += 1
            sg.takes.append((t, s, "drop", None))
            return 1
        st = m.ChannelSettings.from_words(sg.cfg[ch], sg.dec[ch])
        if sg.restart[ch] or sg.runs[ch] is None:
            sg.runs[ch] = m.ChannelRun()
            sg.restart[ch] = False
        sch = m.schedule(st.mode, st.nbp, st.nlp)
        coefs = [[sg.coef[30 * st.prof + 5 * sec + k] for k in range(5)] for sec in range(6)]
        coefs = [[m.sext(c, 24) for c in row] for row in coefs]
        f, satev, _ = sg.runs[ch].sample(s["x"], st, coefs)
        run = sg.runs[ch]
        o = run.decimate(f, satev, bool(s["flags"] & d.F_GAP), st)
        e_ = sch["E"]
        if satev:
            sg.status[ch].events.append((t + e_ + SAT_WIN[0], t + e_ + SAT_WIN[1]))
            self.fig["sat_events"] += 1
        if o is not None:
            y, flags, clamp = o
            if clamp:
                sg.status[ch].events.append((t + e_ + SAT_WIN[0], t + e_ + SAT_WIN[1]))
            sg.offers.append(dict(o=t + e_ + 6, ch=ch, y=y, flags=flags, e_in=s["e"], t=t,
                                  key=st.key(), head=s["head"], L=sch["L"]))
        sg.busy.append((t + 1, t + sch["T"], st.prof))
        sg.takes.append((t, s, "run", st))
        self.fig["taken"] += 1
        return sch["T"]

    def busy_prof(self, sg, n):
        return {p for lo, hi, p in sg.busy[-4:] if lo <= n <= hi}

    # ---------------------------------------------------------------- registers (11)
    def expect_write_err(self, sg, w, addr, wdata, strb):
        kind, idx = decode(addr)
        if kind is None or kind in ("ID", "FIFO_STAT", "IRQ_SUM"):
            return 1, None
        mask = strobe_mask(strb)
        if kind == "CFG" or kind == "DEC":
            if sg.en[idx]:
                return 1, None
            old = sg.cfg[idx] if kind == "CFG" else sg.dec[idx]
            new = (old & ~mask | wdata & mask) & (d.M_CFG if kind == "CFG" else d.M_DEC)
            if kind == "CFG":
                f = d.cfg_fields(new)
                if f["mode"] == 3 or f["nbp"] > 4 or f["nlp"] == 3:
                    return 1, None
            elif d.dec_fields(new)["shift"] > 25:
                return 1, None
            return 0, None
        if kind == "COEF":
            p = idx // 30
            if any(sg.en[c] and d.cfg_fields(sg.cfg[c])["prof"] == p for c in range(8)):
                return 1, None
            states = [p in self.busy_prof(sg, n) for n in (w - 2, w - 1, w)]
            if len(set(states)) > 1:
                return None, "busy"
            return (1 if states[1] else 0), None
        return 0, None

    def write(self, sg, w, addr, wdata, strb, err):
        self.fig["writes"] += 1
        exp, amb = self.expect_write_err(sg, w, addr, wdata, strb)
        if exp is None:
            self.fig["ambiguous"] += 1
        elif exp != err:
            self.err("edge %d: write %03x data %08x strb %x: PSLVERR %d, model %d"
                     % (w, addr, wdata, strb, err, exp))
        if err:
            self.fig["slverr"] += 1
            return
        kind, idx = decode(addr)
        mask = strobe_mask(strb)
        if kind == "CTRL":
            new = (sg.en[idx] & ~mask | wdata & mask) & 1
            if new and not sg.en[idx]:
                sg.restart[idx] = True
            sg.en[idx] = new
        elif kind == "CFG":
            sg.cfg[idx] = (sg.cfg[idx] & ~mask | wdata & mask) & d.M_CFG
        elif kind == "DEC":
            sg.dec[idx] = (sg.dec[idx] & ~mask | wdata & mask) & d.M_DEC
        elif kind == "COEF":
            sg.coef[idx] = (sg.coef[idx] & ~mask | wdata & mask) & d.M_COEF
        elif kind == "IRQ_EN":
            sg.irq_en = (sg.irq_en & ~mask | wdata & mask) & d.M_IRQ_EN
            sg.irq_en_hist.append((w + 1, sg.irq_en))
        elif kind == "STATUS":
            clr = wdata & mask & d.M_STATUS
            for b in range(16):
                if clr >> b & 1:
                    sg.status[b].clears.append(w + 1)

    def read_early(self, sg, r, addr, rdata, err):
        """Registers whose value the write sequence fixes are captured now."""
        kind, idx = decode(addr)
        snap = None
        if kind == "ID":
            snap = d.ID_VALUE
        elif kind == "IRQ_EN":
            snap = sg.irq_en
        elif kind == "CTRL":
            snap = sg.en[idx]
        elif kind == "CFG":
            snap = sg.cfg[idx]
        elif kind == "DEC":
            snap = sg.dec[idx]
        elif kind == "COEF":
            snap = sg.coef[idx]
        sg.reads.append((r, addr, rdata, err, kind, snap))

    def irq_en_at(self, sg, n):
        return [v for e, v in sg.irq_en_hist if e <= n][-1]

    def check_reads(self, sg):
        for r, addr, rdata, err, kind, snap in sg.reads:
            self.fig["reads"] += 1
            if kind is None:
                if err != 1 or rdata != 0:
                    self.err("edge %d: read %03x outside the map: PRDATA %08x PSLVERR %d"
                             % (r, addr, rdata, err))
                continue
            if err:
                self.err("edge %d: read %03x: PSLVERR 1" % (r, addr))
                continue
            n = r - 1  # PRDATA is loaded at the edge that ends the setup phase
            if snap is not None:
                ok = {snap}
            elif kind == "FIFO_STAT":
                ok = {self.level_in(sg, n - 1) | (self.level_out(sg, n - 1) << 8)}
            elif kind == "STATUS":
                ok = self.status_values(sg, n, lambda b: True)
            else:  # IRQ_SUM
                ok = self.irq_sum_values(sg, n)
            if rdata not in ok:
                self.err("edge %d: read %s (%03x) = %08x, model %s"
                         % (r, kind, addr, rdata, " or ".join("%08x" % v for v in sorted(ok))))
            if len(ok) > 1:
                self.fig["ambiguous"] += 1

    def status_values(self, sg, n, use):
        vals = {0}
        for b in range(16):
            p = sg.status[b].possible(n) if use(b) else {0}
            vals = {v | (x << b) for v in vals for x in p}
            if len(vals) > 64:
                break
        return vals

    def irq_sum_values(self, sg, n):
        ie = self.irq_en_at(sg, n)
        vals = {0}
        for c in range(8):
            p = set()
            for a in sg.status[c].possible(n) if ie >> c & 1 else {0}:
                for b in sg.status[8 + c].possible(n) if ie >> (8 + c) & 1 else {0}:
                    p.add(a | b)
            vals = {v | (x << c) for v in vals for x in p}
        return vals

    def irq_values(self, sg, n):
        ie = self.irq_en_at(sg, n - 1)
        can = set()
        sure = False
        for b in range(16):
            if ie >> b & 1:
                p = sg.status[b].possible(n - 1)
                if p == {1}:
                    sure = True
                can |= p
        if sure:
            return {1}
        return {0, 1} if 1 in can else {0}

    def check_irq(self, sg, qs, probe_edges):
        val = 0
        for e, v in [(r[1], r[2]) for r in qs]:
            if v not in self.irq_values(sg, e) or val not in self.irq_values(sg, e - 1):
                self.err("edge %d: env_irq %d -> %d, model %s then %s"
                         % (e, val, v, self.irq_values(sg, e - 1), self.irq_values(sg, e)))
            val = v
        self.fig["irq_edges"] += len(qs)
        for n in probe_edges[::4]:
            cur = ([0] + [v for e, v in [(r[1], r[2]) for r in qs] if e <= n])[-1]
            if cur not in self.irq_values(sg, n):
                self.err("edge %d: env_irq %d, model %s" % (n, cur, self.irq_values(sg, n)))

    # ---------------------------------------------------------------- FIFOs (10, 12.2)
    def level_in(self, sg, n):
        if not hasattr(sg, "_lvl_in"):
            edges = sorted(sg.held)
            sg._lvl_in = (np.array(edges, dtype=np.int64),
                          np.cumsum([sg.held[e] for e in edges]))
        edges, cum = sg._lvl_in
        k = np.searchsorted(edges, n, side="right")
        return int(cum[k - 1]) if k else 0

    def level_out(self, sg, n):
        written = sum(1 for w in sg.written if w["o"] <= n)
        taken = sum(1 for h in sg.hs_edges if h <= n)
        return written - taken

    def check_ready(self, sg, ys):
        ones = [e for e, v in [(r[1], r[2]) for r in ys] if v == 1]
        if not ones:
            self.err("segment at %d: env_in_ready never rose" % sg.start)
            return
        r0 = ones[0]
        rec = [(r[1], r[2]) for r in ys if r[1] > r0]
        self.fig["ready_low"] += sum(1 for e, v in rec if v == 0)
        pred = []
        level = self.level_in(sg, r0 - 1)
        cur = 1 if level < d.IN_DEPTH else 0
        if cur != 1:
            self.err("edge %d: env_in_ready rose with %d held" % (r0, level))
        for e in sorted(x for x in sg.held if x >= r0 - 1):
            lv = self.level_in(sg, e)
            v = 1 if lv < d.IN_DEPTH else 0
            if v != cur and e + 1 < sg.end:
                pred.append((e + 1, v))
                cur = v
        if pred != rec:
            bad = [(a, b) for a, b in zip(pred, rec) if a != b]
            self.err("env_in_ready: %d changes recorded, %d predicted; first difference %s"
                     % (len(rec), len(pred), bad[0] if bad else "(length)"))

    def outputs(self, sg, orecs, last):
        sg.hs_edges = [r[1] for r in orecs]
        sg.written = []
        pend_gap = [False] * 8
        nrec = 0
        for off in sg.offers:
            o = off["o"]
            if o >= sg.end:
                break
            while nrec < len(sg.hs_edges) and sg.hs_edges[nrec] < o:
                nrec += 1
            held = len(sg.written) - nrec
            if held >= d.OUT_DEPTH:
                pend_gap[off["ch"]] = True
                sg.status[8 + off["ch"]].events.append((o + OVF_WIN[0], o + OVF_WIN[1]))
                self.fig["out_drops"] += 1
                continue
            flags = off["flags"] | (d.F_GAP if pend_gap[off["ch"]] else 0)
            pend_gap[off["ch"]] = False
            prev = sg.hs_edges[len(sg.written) - 1] if sg.written and \
                len(sg.written) - 1 < len(sg.hs_edges) else -INF
            if sg.written and len(sg.written) - 1 >= len(sg.hs_edges):
                prev = INF
            first = max(o, prev) + 1
            sg.written.append(dict(off, flags=flags, first=first))
        bad = 0
        for k, (w, r) in enumerate(zip(sg.written, orecs)):
            got = (r[3], r[4], r[5], r[2])
            exp = (w["ch"], w["y"], w["flags"], w["first"])
            if got != exp:
                bad += 1
                if bad <= MAX_REPORT:
                    self.err("output %d (handshake at %d): ch %d data %d flags %d first %d; "
                             "model ch %d data %d flags %d first %s (input at %d, %s)"
                             % (k, r[1], *got, *exp, w["e_in"], w["key"]))
                continue
            self.fig["outputs"] += 1
            self.fig["gap_flags"] += bool(w["flags"] & d.F_GAP)
            self.fig["sat_flags"] += bool(w["flags"] & d.F_SAT)
            self.fig["first_flags"] += bool(w["flags"] & d.F_FIRST)
            lat = r[2] - 1 - w["e_in"]
            if w["t"] == w["e_in"] + 1 and w["first"] == w["o"] + 1:
                self.lat_idle.setdefault(w["key"], set()).add(lat)
            self.outputs_by_ch[(self.seg_index, w["ch"])].append(w["y"])
        self.seg_index += 1
        if bad > MAX_REPORT:
            self.err("... %d output mismatches in all" % bad)
        if len(orecs) > len(sg.written):
            self.err("%d outputs recorded beyond the %d the model writes"
                     % (len(orecs) - len(sg.written), len(sg.written)))
        if last and len(sg.written) > len(orecs):
            self.err("%d outputs the model writes were not delivered (first at edge %s)"
                     % (len(sg.written) - len(orecs), sg.written[len(orecs)]["o"]))
        self.measure_t(sg)

    def measure_t(self, sg):
        """Cycles per sample from the pins: spacing of input handshakes that each waited for a
        full input FIFO (env_in_ready low before them)."""
        take_at = {t: st for t, s, kind, st in sg.takes if kind == "run"}
        ins = sorted(s["e"] for t, s, kind, st in sg.takes)
        # spacing of two such handshakes = T of the sample taken just before the first
        full = set(e for e in ins if self.level_in(sg, e - 1) >= d.IN_DEPTH - 1 and
                   self.level_in(sg, e - 2) >= d.IN_DEPTH)
        prev = None
        for e in ins:
            if e in full and prev is not None and prev in full:
                st = take_at.get(prev - 1)
                if st is not None and (e - 1) in take_at:
                    self.t_meas[st.key()][e - prev] += 1
            prev = e

    # ---------------------------------------------------------------- end to end
    def defect(self):
        fs_out = self.meta.get("fs_out")
        for ch, f_def in self.meta.get("defect", {}).items():
            ys = []
            for (seg, c), v in self.outputs_by_ch.items():
                if c == int(ch):
                    ys = v
            if len(ys) < 64:
                self.err("channel %s: %d outputs, too few for the spectrum" % (ch, len(ys)))
                continue
            f_peak, bin_w = m.peak_frequency(ys[8:], fs_out)
            self.fig["defect_ch"] += 1
            line = "ch %s: peak %.1f Hz, defect %.1f Hz, bin %.1f Hz" % (ch, f_peak, f_def, bin_w)
            self.defect_lines.append(line)
            if abs(f_peak - f_def) > bin_w:
                self.fig["defect_bad"] += 1
                self.err("end to end " + line)


def main(argv=None):
    ap = argparse.ArgumentParser()
    ap.add_argument("record")
    ap.add_argument("--case", required=True)
    ap.add_argument("--test", default="")
    ap.add_argument("--expect", action="append", default=[])
    a = ap.parse_args(argv)
    try:
        with open(os.path.join(a.case, "meta.json")) as handle:
            meta = json.load(handle)
        chk = Checker(parse(a.record), meta)
        chk.run()
    except Fail as exc:
        print("TEST FAILED: " + str(exc))
        return 1
    except (OSError, json.JSONDecodeError) as exc:
        print("TEST FAILED: " + str(exc))
        return 1
    fig = chk.fig
    for key, lats in sorted(chk.lat_idle.items()):
        want = m.latency(*key)
        fig["lat_configs"] += 1
        if lats != {want}:
            fig["lat_bad"] += 1
            chk.err("latency of %s from an idle block: %s, specification %d"
                    % (key, sorted(lats), want))
    measure_cps = any(x.startswith("cps_") for x in a.expect)
    for key, spacing in sorted(chk.t_meas.items() if measure_cps else []):
        t_meas = spacing.most_common(1)[0][0]
        fig["cps_configs"] += 1
        if t_meas != m.cycles_per_sample(*key):
            fig["cps_bad"] += 1
            chk.err("cycles per sample of %s measured %d (%s), specification %d"
                    % (key, t_meas, dict(spacing), m.cycles_per_sample(*key)))
    for exp in a.expect:
        op = ">=" if ">=" in exp else "<="
        key, val = exp.split(op)
        have = fig.get(key, 0)
        if (op == ">=" and have < int(val)) or (op == "<=" and have > int(val)):
            chk.err("figure %s = %d, target %s%s" % (key, have, op, val))
    for line in getattr(chk, "defect_lines", []):
        print("defect line " + line)
    if chk.lat_idle:
        print("latency from an idle block (mode, NBP, NLP): " + ", ".join(
            "%s%d%d=%s" % (d.MODE_NAMES[k[0]], k[1], k[2], "/".join(map(str, sorted(v))))
            for k, v in sorted(chk.lat_idle.items())))
    if chk.t_meas and measure_cps:
        print("cycles per sample measured (mode, NBP, NLP): " + ", ".join(
            "%s%d%d=%d" % (d.MODE_NAMES[k[0]], k[1], k[2], v.most_common(1)[0][0])
            for k, v in sorted(chk.t_meas.items())))
    figs = " ".join("%s=%d" % (k, v) for k, v in sorted(fig.items())
                    if isinstance(v, (int, np.integer)))
    if chk.errors:
        for e in chk.errors[:3 * MAX_REPORT]:
            print("MISMATCH " + e)
        print("TEST FAILED %s: %d problems; %s" % (a.test, len(chk.errors), figs))
        return 1
    print("TEST PASSED %s %s" % (a.test, figs))
    return 0


if __name__ == "__main__":
    sys.exit(main())
