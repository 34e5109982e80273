"""Scoreboard of the sdf_top top-level tests: the bench's run record against the model.

Usage: python3 model/sdf/sdf_check.py RECORD [--test NAME] [--expect KEY>=N | KEY<=N ...]

RECORD is the bench's line record (tb/sdf/top/tb_sdf_top.sv writes it):
  X edge level          rst_n: 0 asserted after edge, 1 first edge with rst_n high
  C ch s bit            a bit at the pins by 4.1, 4.2: sample edge s, value (first flop)
  L t ch level          Manchester-mode channel: first synchronizer flop took level at t,
                        the other level at t - 1 (decoded by the model, 4.3)
  W w addr wdata strb err newval    APB write ending at w (hex), register value after it
  R s addr prdata err   APB read, PRDATA loaded at s (hex)
  G g                   sync pin: first synchronizer flop high at g, low at g - 1
  P edge ch data flags  stream sample first presented after edge (data hex)
  T edge                stream handshake at edge
  I edge value          sdf_irq after edge
  F edge ch kind value  live flag (hi, lo, loss, stuck) after edge
  M edge value          sdf_mclk_out after edge
  D edge ch             fifo_drop_q of ch high after edge
  Q edge ch             the FIFO takes a sample of ch at edge (comb_valid_q[ch] high before)
  U edge ch             sup_mderr_q of ch high after edge (decode error t_e = edge - 3)
  E edge                end of the run
Every stream sample, FIFO drop, live flag edge, sdf_irq edge and read of a status-like
register is compared with sdf_timeline.py; every FIFO write must come exactly SDF_DF_LAT = 20
edges after the capture of its window's last bit, every trip at the edge of 6.4 (c_k + 7 + V),
every step trip within the bound of 6.4. Prints one "TEST PASSED" line with the figures, or
the first mismatches and exits 1.
"""

import argparse
import bisect
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import sdf_defs as d  # noqa: E402
import sdf_model as model  # noqa: E402
import sdf_timeline as tl  # noqa: E402

KINDS = ("hi", "lo", "loss", "stuck")
MAX_REPORT = 8
PRESENT_DELAYS = (0,)  # section 8: presented from the write edge when nothing is ahead
FIT_SAMPLES = 400  # presentations that decide the fit; the check then covers all


class Record:
    def __init__(self, path):
        self.header = {}
        self.resets = []  # (edge, level)
        self.captures = [[] for _ in range(d.NCH)]
        self.writes = []
        self.reads = []
        self.sync_edges = []
        self.presents = []
        self.pops = []
        self.irq = []
        self.mclk = []
        self.live = {kind: [[] for _ in range(d.NCH)] for kind in KINDS}
        self.drops = []
        self.lines = [[] for _ in range(d.NCH)]
        self.writes_q = []
        self.mderr = []
        self.end = None
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                fields = line.split()
                if not fields:
                    continue
                try:
                    self._line(fields)
                except (ValueError, IndexError, KeyError) as exc:
                    raise SystemExit("sdf_check: %s:%d: bad line %r (%s)" % (path, number, line, exc))
        if self.end is None:
            raise SystemExit("sdf_check: %s: no end line (run did not finish)" % path)

    def _line(self, f):
        tag = f[0]
        if tag == "H":
            self.header[f[1]] = " ".join(f[2:])
        elif tag == "X":
            self.resets.append((int(f[1]), int(f[2])))
        elif tag == "C":
            self.captures[int(f[1])].append((int(f[2]) + d.CAP_LAT, int(f[3])))
        elif tag == "W":
            self.writes.append(
                (int(f[1]), int(f[2], 16), int(f[3], 16), int(f[4]), int(f[5]), int(f[6], 16))
            )
        elif tag == "R":
            self.reads.append((int(f[1]), int(f[2], 16), int(f[3], 16), int(f[4])))
        elif tag == "G":
            self.sync_edges.append(int(f[1]))
        elif tag == "P":
            self.presents.append((int(f[1]), int(f[2]), int(f[3], 16), int(f[4])))
        elif tag == "T":
            self.pops.append(int(f[1]))
        elif tag == "I":
            self.irq.append((int(f[1]), int(f[2])))
        elif tag == "M":
            self.mclk.append((int(f[1]), int(f[2])))
        elif tag == "F":
            self.live[f[3]][int(f[2])].append((int(f[1]), int(f[4])))
        elif tag == "D":
            self.drops.append((int(f[1]), int(f[2])))
        elif tag == "L":
            self.lines[int(f[2])].append((int(f[1]), int(f[3])))
        elif tag == "Q":
            self.writes_q.append((int(f[1]), int(f[2])))
        elif tag == "U":
            self.mderr.append((int(f[1]), int(f[2])))
        elif tag == "E":
            self.end = int(f[1])
        else:
            raise ValueError("unknown tag")

    def segments(self):
        """(start, end) of every stretch between a reset release and the next assertion."""
        out = []
        start = None
        for edge, level in sorted(self.resets):
            if level and start is None:
                start = edge
            elif not level and start is not None:
                out.append((start, edge))
                start = None
        if start is not None:
            out.append((start, self.end))
        return out


def within(items, start, end, key=lambda item: item[0]):
    return [item for item in items if start <= key(item) <= end]


class Checker:
    def __init__(self, record):
        self.rec = record
        self.errors = []
        self.stats = {
            "samples": 0,
            "drops": 0,
            "trips": 0,
            "loss": 0,
            "stuck": 0,
            "irq_edges": 0,
            "reads": 0,
            "segments": 0,
            "lat_max": 0,
            "gap": 0,
            "sat": 0,
            "first": 0,
            "trip_lat_min": 0,
            "trip_lat_max": 0,
            "trip_irq": 0,
            "aligned": 0,
            "mclk_edges": 0,
            "fifo_writes": 0,
            "lat_fix_min": 0,
            "lat_fix_max": 0,
            "trips_vote": 0,
            "step_trips": 0,
            "step_slack_min": 0,
            "man_bits": 0,
            "man_chans": 0,
            "man_kbps_min": 0,
            "man_errors": 0,
            "staged": 0,
            "pend_reads": 0,
            "meta_holds": 0,
        }
        self.fix_lats = []
        self.step_slacks = []
        self.man_rates = []
        self.trip_lats = []
        self.fits = []

    def error(self, text):
        self.errors.append(text)

    def compare_changes(self, what, model_changes, observed, start, end):
        """Flag changes after reset release (initial 0) against the observed ones."""
        seen = tl.bool_changes([(e, v) for e, v in observed if start <= e <= end])
        expect = [(e, v) for e, v in model_changes if start <= e <= end]
        if seen != expect:
            for i in range(max(len(seen), len(expect))):
                a = expect[i] if i < len(expect) else None
                b = seen[i] if i < len(seen) else None
                if a != b:
                    self.error(
                        "%s: change %d: model %s, design %s (model %s..., design %s...)"
                        % (what, i, a, b, expect[i : i + 3], seen[i : i + 3])
                    )
                    break
            return False
        return True

    # ---------------------------------------------------------------- fitting
    @staticmethod
    def fit_candidates(seg, presents):
        """(phase, delay) pairs whose presentation edges and channels match the design's, best
        prefix first when none matches all."""
        exact = []
        best = None
        until = presents[min(len(presents), FIT_SAMPLES) - 1][0] if presents else seg.end
        head = [obs for obs in presents if obs[0] <= until]
        for delay in PRESENT_DELAYS:
            for phase in range(d.NSLOT):
                accepted, _drops, _level = seg.fifo(phase, delay, until)
                shown = [s for s in accepted if "P" in s and s["P"] <= until]
                match = 0
                for sample, obs in zip(shown, head):
                    if sample["P"] != obs[0] or sample["ch"] != obs[1]:
                        break
                    match += 1
                if match == len(shown) == len(head):
                    exact.append((phase, delay))
                elif best is None or match > best[0]:
                    best = (match, phase, delay)
        return exact if exact else [best[1:]]

    # ---------------------------------------------------------------- one segment
    def segment(self, start, end):
        """Checks one stretch; of the fitting (phase, delay) pairs the first without mismatches
        is taken (they differ only in FIFO-level and drop edges)."""
        seg = self.make_segment(start, end)
        presents = within(self.rec.presents, start, end)
        outer_errors = self.errors
        outer_stats = dict(self.stats)
        chosen = None
        for phase, delay in self.fit_candidates(seg, presents):
            self.errors = []
            self.stats = dict(outer_stats)
            self.check_segment(seg, presents, phase, delay)
            if chosen is None or len(self.errors) < len(chosen[0]):
                chosen = (self.errors, dict(self.stats), phase, delay)
            if not self.errors:
                break
        self.errors = outer_errors + chosen[0]
        self.stats = chosen[1]
        self.fits.append((chosen[2], chosen[3]))

    def make_segment(self, start, end):
        rec = self.rec
        seg = tl.Segment(
            start,
            end,
            [within(c, start, end) for c in rec.captures],
            within(rec.writes, start, end),
            within(rec.sync_edges, start, end, key=lambda g: g),
            within(rec.pops, start, end, key=lambda p: p),
            [within(c, start, end) for c in rec.lines],
        )
        return seg

    def check_segment(self, seg, presents, phase, delay):
        rec = self.rec
        start, end = seg.start, seg.end
        accepted, drops, level = seg.fifo(phase, delay)
        tag = "segment %d..%d" % (start, end)
        shown = [s for s in accepted if "P" in s and s["P"] <= end]
        # stream: every sample in order, exact edge, channel, data and flags
        for i in range(max(len(shown), len(presents))):
            model_s = shown[i] if i < len(shown) else None
            obs = presents[i] if i < len(presents) else None
            if model_s is None or obs is None:
                self.error(
                    "%s: stream sample %d: model %s, design %s"
                    % (tag, i, self.fmt(model_s), obs)
                )
                break
            flags = model_s["sat"] | (model_s["gap"] << 1) | (model_s["first"] << 2)
            data = model_s["data"] & 0xFFFF
            if (model_s["P"], model_s["ch"], data, flags) != obs:
                self.error(
                    "%s: stream sample %d: model %s, design edge %d ch %d data %04x flags %d"
                    % (tag, i, self.fmt(model_s), obs[0], obs[1], obs[2], obs[3])
                )
                break
            if model_s["P"] == model_s["W"] + delay:
                self.stats["lat_max"] = max(self.stats["lat_max"], model_s["P"] - model_s["c_last"])
            self.stats["gap"] += model_s["gap"]
            self.stats["sat"] += model_s["sat"]
            self.stats["first"] += model_s["first"]
        self.stats["samples"] += len(shown)
        if self.stats["lat_max"] > d.DF_LAT_MAX:
            self.error("%s: sample latency %d over the bound %d" % (tag, self.stats["lat_max"], d.DF_LAT_MAX))
        # fixed latency (5.4): every FIFO write of the design, kept or dropped, against the
        # capture edge of its window's last bit; any value but 20 fails
        model_writes = sorted(accepted + drops, key=lambda s: (s["W"], s["ch"]))
        model_writes = [s for s in model_writes if s["W"] <= end]
        seen_writes = sorted(within(rec.writes_q, start, end))
        by_key = {(s["W"], s["ch"]): s for s in model_writes}
        for edge, ch in seen_writes:
            sample = by_key.get((edge, ch))
            if sample is None:
                # the design wrote a sample the model has not at that edge: its latency
                near = [s for s in model_writes if s["ch"] == ch and abs(s["W"] - edge) <= 8]
                lat = (edge - near[0]["c_last"]) if near else None
                self.error("%s: FIFO write of ch %d at edge %d: no model sample there (latency %s)"
                           % (tag, ch, edge, lat))
                break
            self.fix_lats.append(edge - sample["c_last"])
        if len(seen_writes) != len(model_writes):
            missing = [(s["W"], s["ch"]) for s in model_writes if (s["W"], s["ch"]) not in set(seen_writes)]
            self.error("%s: FIFO writes: model %d, design %d (first missing %s)"
                       % (tag, len(model_writes), len(seen_writes), missing[:4]))
        self.stats["fifo_writes"] += len(seen_writes)
        bad = [lat for lat in self.fix_lats if lat != d.DF_LAT]
        if bad:
            self.error("%s: sample latency %d, the fixed latency is %d" % (tag, bad[0], d.DF_LAT))
        # FIFO drops
        model_drops = sorted((s["W"], s["ch"]) for s in drops if s["W"] <= end)
        seen_drops = sorted(within(rec.drops, start, end))
        if model_drops != seen_drops:
            self.error("%s: drops: model %s, design %s" % (tag, model_drops[:MAX_REPORT], seen_drops[:MAX_REPORT]))
        self.stats["drops"] += len(model_drops)
        # live flags
        live = {kind: [] for kind in KINDS}
        for ch in range(d.NCH):
            hi, lo, trips = seg.comparator_flags(ch)
            loss, stuck = seg.supervision_flags(ch)
            for kind, changes in (("hi", hi), ("lo", lo), ("loss", loss), ("stuck", stuck)):
                changes = [(e, v) for e, v in changes if e <= end]
                live[kind].append(changes)
                self.compare_changes("%s: ch %d live %s" % (tag, ch, kind), changes, rec.live[kind][ch], start, end)
            self.stats["trips"] += len([t for t in trips if t[1] <= end])
            # trip latency as the design shows it: its live flag's rise after the output's last
            # capture edge c_k (6.4: c_k + 7 + V), every trip
            rise_edges = {k: sorted(e for e, v in rec.live[k][ch] if v) for k in ("hi", "lo")}
            for kind, edge, c_last, _value, vote in trips:
                if edge > end:
                    continue
                edges_k = rise_edges[kind.lower()]
                pos = bisect.bisect_right(edges_k, c_last)
                rises = edges_k[pos : pos + 1] if pos < len(edges_k) and edges_k[pos] <= end else []
                if rises and rises[0] <= c_last + 2 * d.CMP_LAT:
                    self.trip_lats.append(rises[0] - c_last)
                    if rises[0] - c_last != d.CMP_LAT + vote:
                        self.error("%s: ch %d %s trip latency %d, 6.4 gives %d"
                                   % (tag, ch, kind, rises[0] - c_last, d.CMP_LAT + vote))
                else:
                    self.error("%s: ch %d %s trip of the model at %d not seen" % (tag, ch, kind, edge))
                self.stats["trips_vote"] += vote
            self.step_trips(seg, ch, rec, tag, end)
            # Manchester: decoded bits and rate, decode errors against sup_mderr_q
            self.manchester(seg, ch, rec, tag, start, end)
            self.stats["loss"] += len([c for c in loss if c[1] and c[0] <= end])
            self.stats["stuck"] += len([c for c in stuck if c[1] and c[0] <= end])
        live_sig = {kind: [self.step(live[kind][ch]) for ch in range(d.NCH)] for kind in KINDS}
        status, status2 = seg.status(live, drops)
        irq = [(e, v) for e, v in seg.irq(status, status2, level) if e <= end]
        if self.compare_changes("%s: sdf_irq" % tag, irq, [(e, bool(v)) for e, v in rec.irq], start, end):
            self.stats["irq_edges"] += len(irq)
            # trips whose sdf_irq rise came at c_k + 9 (status enabled, none set before)
            rises = {e for e, v in irq if v}
            for ch in range(d.NCH):
                for kind in ("hi", "lo"):
                    for e, v in live[kind][ch]:
                        if v and e + d.STICKY_LAT + d.IRQ_LAT in rises:
                            self.stats["trip_irq"] += 1
        self.stats["aligned"] += self.aligned(seg, accepted + drops)
        mclk = seg.mclk()
        if self.compare_changes("%s: sdf_mclk_out" % tag, mclk, [(e, bool(v)) for e, v in rec.mclk], start, end):
            self.stats["mclk_edges"] += len(mclk)
        # reads of registers that the bench's register model leaves to this checker
        data_regs = {ch: tl.StepSignal(0) for ch in range(d.NCH)}
        for s in sorted(accepted + drops, key=lambda s: s["W"]):
            data_regs[s["ch"]].set(s["W"], (s["data"] & 0xFFFF) | (int(s["sat"]) << d.F_DATA_SAT))
        for edge, addr, prdata, err in within(rec.reads, start, end):
            if err:
                continue
            before = edge - 1
            expect = None
            if addr == d.A_FIFO_STAT:
                expect = level.value_after(before)
            elif addr == d.A_IRQ_SUM:
                expect = seg.irq_inputs_after(before, status, status2, level)
            elif addr == d.A_STATUS:
                expect = status.value_after(before)
            elif addr == d.A_STATUS2:
                expect = status2.value_after(before)
            elif addr == d.A_LIVE:
                expect = 0
                for lsb, kind in zip((0, 8, 16, 24), KINDS):
                    for ch in range(d.NCH):
                        expect |= int(live_sig[kind][ch].value_after(before)) << (lsb + ch)
            elif d.A_CH_BASE <= addr < d.A_CH_END and (addr - d.A_CH_BASE) % d.A_CH_STRIDE == d.O_DATA:
                expect = data_regs[(addr - d.A_CH_BASE) // d.A_CH_STRIDE].value_after(before)
            elif d.A_CH_BASE <= addr < d.A_CH_END and (addr - d.A_CH_BASE) % d.A_CH_STRIDE in (
                    d.O_DF, d.O_DF_OFS, d.O_CMP, d.O_CMP_THR):
                # the live settings read the set in force (9.4)
                ch = (addr - d.A_CH_BASE) // d.A_CH_STRIDE
                offset = (addr - d.A_CH_BASE) % d.A_CH_STRIDE
                in_force, _pend = seg.df_sets(ch) if offset in (d.O_DF, d.O_DF_OFS) else seg.cmp_sets(ch)
                expect = in_force.value_after(before)[0 if offset in (d.O_DF, d.O_CMP) else 1]
            elif d.A_CH2_BASE <= addr < d.A_CH2_END and (addr - d.A_CH2_BASE) % d.A_CH_STRIDE == d.O2_PEND:
                ch = (addr - d.A_CH2_BASE) // d.A_CH_STRIDE
                expect = int(seg.df_sets(ch)[1].value_after(before)) << d.F_PEND_DF
                expect |= int(seg.cmp_sets(ch)[1].value_after(before)) << d.F_PEND_CMP
                self.stats["pend_reads"] += expect != 0
            elif d.A_CH2_BASE <= addr < d.A_CH2_END and (addr - d.A_CH2_BASE) % d.A_CH_STRIDE == d.O2_MDEC:
                expect = seg.mdec_count((addr - d.A_CH2_BASE) // d.A_CH_STRIDE).value_after(before)
            if expect is None:
                continue
            self.stats["reads"] += 1
            if prdata != expect:
                self.error("%s: read at %d of 0x%03x: model %08x, design %08x" % (tag, edge, addr, expect, prdata))
        # staged sets: pending writes, and outputs whose set differs from the one at their start
        for ch in range(d.NCH):
            for sets in (seg.df_sets(ch), seg.cmp_sets(ch)):
                self.stats["staged"] += len([1 for _e, v in sets[1].changes() if v])
        self.stats["segments"] += 1

    def step_trips(self, seg, ch, rec, tag, end):
        """Trips at clean steps (6.4): bits all -1 for long enough that the last W decisions
        and the window are all under, then all +1 (HI with THR_HI = Rc^Nc, the full window), or
        the mirror for LO with THR_LO = -Rc^Nc. The live flag must rise for the output whose last
        bit is the T-th full window after the step, at most k_trip = j + Nc(Rc - 1) + T Rc - 1,
        on LIVE at c_k + 7 + V."""
        in_force, _pend = seg.cmp_sets(ch)
        for on, off, order, ratio, bits, edges, evf in seg.cmp_runs(ch):
            full = ratio**order
            for kind, pos, level in (("hi", 0, 1), ("lo", 1, 0)):
                rise_edges = sorted(e for e, v in rec.live[kind][ch] if v)
                vote = evf[pos]
                window, threshold = vote if vote else (1, 1)
                need_before = order * (ratio - 1) + 1 + window * ratio
                # last_level[i]: the last index <= i holding `level` (-1: none)
                last_level = []
                seen = -1
                for i, b in enumerate(bits):
                    if b == level:
                        seen = i
                    last_level.append(seen)
                j = 0
                while j < len(bits):
                    if bits[j] != level or j < need_before or last_level[j - 1] >= j - need_before:
                        j += 1
                        continue
                    bound = j + order * (ratio - 1) + threshold * ratio - 1
                    if bound >= len(bits) or bits[j : bound + 1].count(level) != bound + 1 - j:
                        j += 1
                        continue
                    # outputs end at k_m = (m + 1) R - 1: the first full window after the step,
                    # then T - 1 more
                    first_m1 = -(-(j + order * (ratio - 1) + 1) // ratio)
                    k_exact = (first_m1 + threshold - 1) * ratio - 1
                    if k_exact >= len(bits):
                        k_exact = None
                    x_edge = edges[k_exact] + d.CMP_BOUND_LAT if k_exact is not None else None
                    if x_edge is None or x_edge + 1 > min(off, end):
                        break
                    cmp_word, thr_word = in_force.value_after(x_edge - 1)
                    _o, _r, _hyst, thr_hi, thr_lo = model.cmp_fields(cmp_word, thr_word)
                    if (kind == "hi" and thr_hi != full) or (kind == "lo" and thr_lo != -full):
                        break
                    lat = d.CMP_LAT + (d.EVF_LAT if vote else 0)
                    pos = bisect.bisect_right(rise_edges, edges[j])
                    rises = rise_edges[pos : pos + 1] if pos < len(rise_edges) and rise_edges[pos] <= end else []
                    self.stats["step_trips"] += 1
                    self.step_slacks.append(bound - k_exact)
                    if not rises or rises[0] != edges[k_exact] + lat:
                        self.error("%s: ch %d step at bit %d (edge %d): %s rises at %s, 6.4 gives edge %d "
                                   "(bit %d, bound %d)" % (tag, ch, j, edges[j], kind.upper(),
                                                          rises[:1], edges[k_exact] + lat, k_exact, bound))
                    j = bound + 1

    def manchester(self, seg, ch, rec, tag, start, end):
        bits = 0
        first = last = None
        for on, off in seg.run_intervals(ch, d.F_EN, d.F_EN):
            if seg.clk_mode(ch, on)[0] != d.MODE_MAN:
                continue
            caps = [c for c, _b in seg.captured(ch) if on < c < off]
            bits += len(caps)
            if caps:
                first = caps[0] if first is None else first
                last = caps[-1]
        if bits:
            self.stats["man_bits"] += bits
            if bits >= 100:
                self.stats["man_chans"] += 1
                # bits per second at 80 MHz, in kbit/s
                self.man_rates.append(int((bits - 1) * 80000 / (last - first)))
        model_err = [t + 3 for t in seg.decode_errors(ch) if t + 3 <= end]
        seen_err = sorted(e for e, c in rec.mderr if c == ch and start <= e <= end)
        if model_err != seen_err:
            self.error("%s: ch %d decode errors (sup_mderr_q after edge): model %s, design %s"
                       % (tag, ch, model_err[:MAX_REPORT], seen_err[:MAX_REPORT]))
        self.stats["man_errors"] += len(model_err)

    @staticmethod
    def aligned(seg, samples):
        """Sync events after which two or more internal-mode channels with the same order and
        ratio emit their FIRST sample from the same sdf_mclk_out period (section 5.3)."""
        count = 0
        for pulse in seg.sync_pulses:
            periods = {}
            for sample in samples:
                if not sample["first"] or sample["c_last"] < pulse:
                    continue
                ch = sample["ch"]
                clk_word = seg.reg_after(d.ch_addr(ch, d.O_CLK), pulse)
                if clk_word & 1:
                    continue
                key = (seg.reg_after(d.ch_addr(ch, d.O_DF), pulse) & 0xFF07, ch)
                sdly = (clk_word >> d.F_SDLY_LSB) & 0x7F
                rise = sample["c_last"] - d.CAP_LAT - sdly
                periods.setdefault(key, []).append(rise)
            firsts = {}
            for (df_key, _ch), rises in periods.items():
                firsts.setdefault((df_key, min(rises)), 0)
                firsts[(df_key, min(rises))] += 1
            if any(n >= 2 for n in firsts.values()):
                count += 1
        return count

    @staticmethod
    def step(changes):
        signal = tl.StepSignal(False)
        for edge, value in changes:
            signal.set(edge, value)
        return signal

    @staticmethod
    def fmt(sample):
        if sample is None:
            return None
        return "edge %s ch %d data %04x sat %d gap %d first %d (last bit captured at %d, W %d)" % (
            sample.get("P"),
            sample["ch"],
            sample["data"] & 0xFFFF,
            sample["sat"],
            sample.get("gap", 0),
            sample["first"],
            sample["c_last"],
            sample["W"],
        )

    def run(self):
        segments = self.rec.segments()
        if not segments:
            self.error("no reset release in the record")
        for start, end in segments:
            self.segment(start, end)
        if self.trip_lats:
            self.stats["trip_lat_min"] = min(self.trip_lats)
            self.stats["trip_lat_max"] = max(self.trip_lats)
        if self.fix_lats:
            self.stats["lat_fix_min"] = min(self.fix_lats)
            self.stats["lat_fix_max"] = max(self.fix_lats)
        if self.step_slacks:
            self.stats["step_slack_min"] = min(self.step_slacks)
        if self.man_rates:
            self.stats["man_kbps_min"] = min(self.man_rates)
        if "meta_holds" in self.rec.header:
            self.stats["meta_holds"] = int(self.rec.header["meta_holds"])
        delays = {delay for _, delay in self.fits}
        if len(delays) > 1:
            self.error("FIFO presentation delay differs between resets: %s" % sorted(delays))


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("record")
    parser.add_argument("--test", default="")
    parser.add_argument("--expect", action="append", default=[], help="KEY>=N or KEY<=N: a target")
    args = parser.parse_args(argv)
    rec = Record(args.record)
    checker = Checker(rec)
    checker.run()
    for item in args.expect:
        for op in (">=", "<="):
            key, found, bound = item.partition(op)
            if found:
                break
        if not found or key not in checker.stats or not bound.isdigit():
            checker.error("bad figure target %r" % item)
        elif not (checker.stats[key] >= int(bound) if op == ">=" else checker.stats[key] <= int(bound)):
            checker.error("figure %s = %d, the test needs %s%s" % (key, checker.stats[key], op, bound))
    name = args.test or rec.header.get("test", "?")
    figures = " ".join("%s=%d" % item for item in checker.stats.items())
    fits = ",".join("%d/%d" % fit for fit in checker.fits)
    if checker.errors:
        for text in checker.errors[:MAX_REPORT]:
            print("sdf_check: MISMATCH: %s" % text)
        print("TEST FAILED: %s %s (slot phase/delay %s)" % (name, figures, fits))
        return 1
    print("TEST PASSED: %s %s (slot phase/delay %s)" % (name, figures, fits))
    return 0


if __name__ == "__main__":
    sys.exit(main())
