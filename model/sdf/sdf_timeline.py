"""Edge-exact model of sdf_top from a run's recorded inputs (specification sections 4 to 9).

Input: what the top-level bench drove and saw, edge by edge (sdf_check.py parses it): every
potential bit capture of the internal and external modes (sample edge s_k and bit, by the rules
of 4.1 and 4.2), the first synchronizer flop's transitions of Manchester-mode channels (decoded
here by the rules of 4.3), every APB write with its PSLVERR, every sync pin edge and every
stream pop. Output: everything the design must do with them: stream samples with their FIFO
write edges (c_k + 20) and flags, FIFO drops, DATA, the offset and threshold sets in force and
pending (5.5, 6.5), the comparator (after its event filter) and supervision live flags with
their edges, decode errors, STATUS, STATUS2, MDEC, FIFO level, IRQ_SUM and the sdf_irq pin.

Edges count rising edges of clk; "at edge x" is the value a flop takes at x, "after x" the value
held in the cycle after x. A register written by a transfer that ends at w holds the new value
after w. One figure the specification leaves to the implementation is a parameter: the comb
slot phase (slot = channel in the cycle after edge a when (a + slot_phase) mod 8 = channel),
which decides only which requests a stop drops (5.3). The FIFO's presentation delay d (a sample
written at edge W is first presented after edge W + d when the FIFO is empty) is 0 by section 8
and kept as a parameter for the scoreboard's own tests. sdf_check.py fits the phase once per
reset and checks everything else.
"""

import bisect

import sdf_defs as d
import sdf_model as model

NCH = d.NCH
REG_RESET = {}


def _reset_values():
    values = {
        d.A_GCTRL: d.R_GCTRL,
        d.A_FIFO_CTRL: 0,
        d.A_IRQ_EN: 0,
        d.A_IRQ_EN2: 0,
    }
    for ch in range(NCH):
        for name, (offset, _access, reset, _mask) in d.CHANNEL_REGS.items():
            if name != "DATA":
                values[d.ch_addr(ch, offset)] = reset
        values[d.ch2_addr(ch, d.O2_EVF)] = d.R_EVF
    return values


REG_RESET = _reset_values()


def strobe_mask(strb):
    return sum(0xFF << (8 * lane) for lane in range(4) if (strb >> lane) & 1)


class StepSignal:
    """A value that changes at edges: value_after(x) is the value held after edge x."""

    def __init__(self, initial):
        self.edges = []
        self.values = []
        self.initial = initial

    def set(self, edge, value):
        if self.edges and edge < self.edges[-1]:
            raise ValueError("StepSignal: edges out of order")
        if self.edges and edge == self.edges[-1]:
            self.values[-1] = value
        else:
            self.edges.append(edge)
            self.values.append(value)

    def value_after(self, edge):
        i = bisect.bisect_right(self.edges, edge)
        return self.initial if i == 0 else self.values[i - 1]

    def changes(self):
        """(edge, value) where the value differs from the one before."""
        out = []
        prev = self.initial
        for edge, value in zip(self.edges, self.values):
            if value != prev:
                out.append((edge, value))
                prev = value
        return out


def bool_changes(events, initial=False):
    """(edge, value) changes of a flag from events in any order; at one edge the event listed
    last wins."""
    last = {}
    for edge, value in events:
        last[edge] = bool(value)
    out = []
    prev = initial
    for edge in sorted(last):
        if last[edge] != prev:
            out.append((edge, last[edge]))
            prev = last[edge]
    return out


def intervals(signal, bit, start, end):
    """[on, off) edge intervals in which bit of a StepSignal is 1 after the edge."""
    out = []
    on = None
    if (signal.value_after(start) >> bit) & 1:
        on = start
    for edge, value in zip(signal.edges, signal.values):
        if edge <= start or edge > end:
            continue
        high = (value >> bit) & 1
        if high and on is None:
            on = edge
        elif not high and on is not None:
            out.append((on, edge))
            on = None
    if on is not None:
        out.append((on, end + 1))
    return out


def staged_set(events, initial):
    """The set in force and PEND of one channel's offset or threshold set (5.5, 6.5).
    events: (edge, kind, payload) with kind "write" (payload (index, value, running): the
    field index of the set, the value, whether the filter ran in the cycle before the edge),
    "bound" (an output or compare boundary at this edge) or "idle" (the filter did not run in
    the cycle before this edge). Returns (in_force, pend) StepSignals of tuples and bools."""
    in_force = StepSignal(tuple(initial))
    pend = StepSignal(False)
    nxt = list(initial)
    cur = tuple(initial)
    pending = False
    by_edge = {}
    for edge, kind, payload in events:
        by_edge.setdefault(edge, []).append((kind, payload))
    for edge in sorted(by_edge):
        items = by_edge[edge]
        kinds = {kind for kind, _ in items}
        # commit at this edge with the state before it
        if pending and ("bound" in kinds or "idle" in kinds):
            cur = tuple(nxt)
            pending = False
        for kind, payload in items:
            if kind != "write":
                continue
            index, value, running = payload
            nxt[index] = value
            if running:
                pending = True
            else:
                cur = tuple(nxt)
        in_force.set(edge, cur)
        pend.set(edge, pending)
    return in_force, pend


class Segment:
    """One stretch of a run from a reset release (edge `start`) to the next reset or the end."""

    def __init__(self, start, end, captures, writes, sync_edges, pops, lines=None):
        self.start = start
        self.end = end
        self.raw_captures = captures  # per channel: sorted (capture edge c = s + 3, bit)
        self.lines = lines if lines is not None else [[] for _ in range(NCH)]  # (t, level)
        self.writes = writes  # (w, addr, wdata, strb, err, newval), successful and not
        self.sync_edges = sync_edges  # g: first synchronizer flop high at g, low at g - 1
        self.pops = pops  # stream handshake edges
        self.regs = {addr: StepSignal(value) for addr, value in REG_RESET.items()}
        self.w1c = {d.A_STATUS: [], d.A_STATUS2: []}  # (w, clear mask)
        self.mdec_clears = [[] for _ in range(NCH)]
        self.sync_pulses = [g + d.SYNC_LAT for g in sync_edges]
        for w, addr, wdata, strb, err, newval in writes:
            if err:
                continue
            if addr in self.regs:
                self.regs[addr].set(w, newval)
            elif addr in self.w1c:
                self.w1c[addr].append((w, wdata & strobe_mask(strb)))
            elif addr == d.A_SYNC_CMD and (wdata & strobe_mask(strb)) & 1:
                self.sync_pulses.append(w)
            elif d.A_CH2_BASE <= addr < d.A_CH2_END and addr % d.A_CH_STRIDE == d.O2_MDEC:
                self.mdec_clears[(addr - d.A_CH2_BASE) // d.A_CH_STRIDE].append(w)
        self.sync_pulses.sort()
        self._outputs = {}
        self._caps = {}
        self._errors = {}
        self._sets = {}
        self.captures = [self.all_captures(ch) for ch in range(NCH)]

    # ---------------------------------------------------------------- registers
    def ctrl(self, ch):
        return self.regs[d.ch_addr(ch, d.O_CTRL)]

    def reg_after(self, addr, edge):
        return self.regs[addr].value_after(edge)

    def clk_mode(self, ch, edge):
        return model.clk_fields(self.reg_after(d.ch_addr(ch, d.O_CLK), edge))

    def all_captures(self, ch):
        """Potential captures: the recorded ones of the internal and external modes, and the
        bits the Manchester decoder of 4.3 finds in each EN interval in Manchester mode."""
        if ch in self._caps:
            return self._caps[ch]
        caps = list(self.raw_captures[ch])
        errors = []
        ctrl = self.ctrl(ch)
        for on, off in self.run_intervals(ch, d.F_EN, d.F_EN):
            mode, ckpol, _sdly, mper = self.clk_mode(ch, on)
            if mode != d.MODE_MAN:
                continue
            trans = [(t, v) for t, v in self.lines[ch] if on - 1 <= t < off]
            bits, errs = model.manchester_decode(trans, mper, ckpol, on, off)
            caps.extend((t + d.CAP_LAT, bit) for t, bit in bits)
            # counted while EN = 1 in the cycle after t_e + 2 (7)
            errors.extend(t for t in errs if ctrl.value_after(t + 2) & 1 and t + 3 <= self.end)
        caps.sort()
        self._caps[ch] = caps
        self._errors[ch] = sorted(errors)
        return caps

    def decode_errors(self, ch):
        """Decode-error edges t_e of channel ch that supervision counts (sup_mderr_q after
        t_e + 3, sticky MDERR and MDEC.COUNT at t_e + 4)."""
        self.all_captures(ch)
        return self._errors[ch]

    def mdec_count(self, ch):
        """MDEC.COUNT of channel ch as a StepSignal: +1 at t_e + 4, saturating, cleared by an
        accepted MDEC write (an error at the same edge counts after the clear)."""
        events = [(w, 0) for w in self.mdec_clears[ch]]
        events += [(t + d.MDERR_LAT, 1) for t in self.decode_errors(ch)]
        count = StepSignal(0)
        value = 0
        for edge, kind in sorted(events):
            value = 0 if kind == 0 else min(value + 1, (1 << d.MDERR_W) - 1)
            count.set(edge, value)
        return count

    def captured(self, ch):
        """Captures that happen: EN held in the cycle before the capture edge."""
        ctrl = self.ctrl(ch)
        return [(c, bit) for c, bit in self.captures[ch] if ctrl.value_after(c - 1) & 1]

    def running(self, ch, bit_a, bit_b, edge):
        """CTRL bits a and b both 1 after edge."""
        value = self.ctrl(ch).value_after(edge)
        return bool((value >> bit_a) & (value >> bit_b) & 1)

    def set_timeline(self, ch, which, bounds):
        """In-force and PEND StepSignals of channel ch's offset set (which "df": (DF word,
        DF_OFS word)) or threshold set ("cmp": (CMP word, CMP_THR word)), given the boundary
        edges of every run of its filter."""
        key = (ch, which)
        if key in self._sets:
            return self._sets[key]
        if which == "df":
            addrs = (d.ch_addr(ch, d.O_DF), d.ch_addr(ch, d.O_DF_OFS))
            run_bit = d.F_DF_EN
        else:
            addrs = (d.ch_addr(ch, d.O_CMP), d.ch_addr(ch, d.O_CMP_THR))
            run_bit = d.F_CMP_EN
        events = []
        for w, addr, _wdata, _strb, err, newval in self.writes:
            if not err and addr in addrs:
                running = self.running(ch, d.F_EN, run_bit, w - 1)
                events.append((w, "write", (addrs.index(addr), newval, running)))
        for edge in bounds:
            events.append((edge, "bound", None))
        for _on, off in self.run_intervals(ch, d.F_EN, run_bit):
            if off <= self.end:
                events.append((off + 1, "idle", None))
        initial = tuple(self.regs[a].initial for a in addrs)
        result = staged_set(events, initial)
        self._sets[key] = result
        return result

    def run_intervals(self, ch, bit_a, bit_b):
        """[on, off) intervals with CTRL bits a and b both 1."""
        ctrl = self.ctrl(ch)
        both = StepSignal((ctrl.initial >> bit_a) & (ctrl.initial >> bit_b) & 1)
        for edge, value in zip(ctrl.edges, ctrl.values):
            both.set(edge, (value >> bit_a) & (value >> bit_b) & 1)
        return intervals(both, 0, self.start, self.end)

    # ---------------------------------------------------------------- data filter
    def df_phases(self, ch):
        """Filter phases of channel ch: (on, off, order, ratio, bits, capture edges)."""
        ctrl = self.ctrl(ch)
        caps = self.captured(ch)
        cap_edges = [c for c, _ in caps]
        phases = []
        for on, off in self.run_intervals(ch, d.F_EN, d.F_DF_EN):
            addr = d.ch_addr(ch, d.O_DF)
            order, ratio, _shift = model.df_fields(self.reg_after(addr, on))
            starts = []
            if not (ctrl.value_after(on) >> d.F_SYNC_EN) & 1:
                starts.append(on)
            for pulse in self.sync_pulses:
                if on <= pulse < off and (ctrl.value_after(pulse) >> d.F_SYNC_EN) & 1:
                    starts.append(pulse)
            if not starts or starts[0] != on:
                # waiting for sync: a CTRL write that clears SYNC_EN starts the filter too
                for edge, value in zip(ctrl.edges, ctrl.values):
                    if on < edge < off and not (value >> d.F_SYNC_EN) & 1:
                        if not starts or edge < min(starts):
                            starts.append(edge)
                        break
            starts = sorted(set(starts))
            for i, phase_start in enumerate(starts):
                phase_end = starts[i + 1] if i + 1 < len(starts) else off
                lo = bisect.bisect_left(cap_edges, phase_start)
                hi = bisect.bisect_left(cap_edges, phase_end)
                bits = [bit for _, bit in caps[lo:hi]]
                edges = cap_edges[lo:hi]
                phases.append((on, off, order, ratio, bits, edges))
        return phases

    def df_bounds(self, ch):
        """Output boundary edges b_m = c_{k_m} + 2 of every output of every phase (5.5)."""
        bounds = []
        for _on, _off, _order, ratio, _bits, edges in self.df_phases(ch):
            bounds.extend(edges[k] + d.DF_BOUND_LAT for k in range(ratio - 1, len(edges), ratio))
        return bounds

    def df_sets(self, ch):
        return self.set_timeline(ch, "df", self.df_bounds(ch))

    def data_outputs(self, ch, slot_phase):
        """Emitted samples of channel ch: dicts with the FIFO write edge W = c_k + 20 (5.4),
        the comb service edge, data, flags; each with the offset set in force after its
        boundary b_m (5.5)."""
        in_force, _pend = self.df_sets(ch)
        samples = []
        for _on, off, order, ratio, bits, edges in self.df_phases(ch):

            def offset_set(m, edges=edges, ratio=ratio):
                df_word, ofs_word = in_force.value_after(edges[(m + 1) * ratio - 1] + d.DF_BOUND_LAT)
                return model.to_signed(ofs_word, 32), model.df_fields(df_word)[2]

            for m, data, sat, first, last in model.data_filter(bits, order, ratio, offset_set):
                c_last = edges[last]
                ready = c_last + d.INTEG_LAT
                ack = ready + ((ch - (ready + slot_phase)) % d.NSLOT)
                if ack > off:  # not taken before the stop at off: dropped
                    continue
                samples.append(
                    {
                        "W": c_last + d.DF_LAT,
                        "ack": ack,
                        "ch": ch,
                        "data": data,
                        "sat": sat,
                        "first": first,
                        "c_last": c_last,
                        "m": m,
                    }
                )
        return samples

    # ---------------------------------------------------------------- FIFO and stream
    def fifo(self, slot_phase, present_delay, until=None):
        """Writes, drops, presentations and level, given the observed pops (up to edge until)."""
        if slot_phase not in self._outputs:
            samples = []
            for ch in range(NCH):
                samples.extend(self.data_outputs(ch, slot_phase))
            # samples written at one edge enter in channel order, lowest first (8)
            self._outputs[slot_phase] = sorted(samples, key=lambda s: (s["W"], s["ch"]))
        last = self.end if until is None else min(until, self.end)
        samples = [dict(s) for s in self._outputs[slot_phase] if s["W"] <= last]
        pops = sorted(p for p in self.pops if self.start <= p <= last)
        accepted = []
        drops = []
        gap_pending = [False] * NCH
        level_events = []  # (edge, +1/-1)
        pop_i = 0
        held = 0
        for sample in samples:
            while pop_i < len(pops) and pops[pop_i] < sample["W"]:
                held -= 1
                level_events.append((pops[pop_i], -1))
                pop_i += 1
            if held >= d.FIFO_DEPTH:
                drops.append(sample)
                gap_pending[sample["ch"]] = True
                continue
            sample["gap"] = gap_pending[sample["ch"]]
            gap_pending[sample["ch"]] = False
            accepted.append(sample)
            held += 1
            level_events.append((sample["W"], +1))
        for pop in pops[pop_i:]:
            level_events.append((pop, -1))
        # presentation: after W + d, or after the previous sample left
        previous_pop = None
        for i, sample in enumerate(accepted):
            present = sample["W"] + present_delay
            if previous_pop is not None and previous_pop > present:
                present = previous_pop
            sample["P"] = present
            previous_pop = pops[i] if i < len(pops) else None
            if previous_pop is None:
                break
        level = StepSignal(0)
        total = 0
        for edge, step in sorted(level_events):
            total += step
            level.set(edge, total)
        return accepted, drops, level

    # ---------------------------------------------------------------- comparator
    def cmp_runs(self, ch):
        """Comparator runs of channel ch: (on, off, order, ratio, bits, capture edges, evf)."""
        caps = self.captured(ch)
        cap_edges = [c for c, _ in caps]
        runs = []
        for on, off in self.run_intervals(ch, d.F_EN, d.F_CMP_EN):
            order, ratio, _hyst, _hi, _lo = model.cmp_fields(self.reg_after(d.ch_addr(ch, d.O_CMP), on), 0)
            evf = model.evf_fields(self.reg_after(d.ch2_addr(ch, d.O2_EVF), on))
            lo_i = bisect.bisect_left(cap_edges, on)
            hi_i = bisect.bisect_left(cap_edges, off)
            runs.append((on, off, order, ratio, [b for _, b in caps[lo_i:hi_i]], cap_edges[lo_i:hi_i], evf))
        return runs

    def cmp_bounds(self, ch):
        """Compare edges x_m = c_{k_m} + 7 of every output reaching the compare stage (6.5)."""
        bounds = []
        for _on, off, _order, ratio, _bits, edges, _evf in self.cmp_runs(ch):
            for k in range(ratio - 1, len(edges), ratio):
                if edges[k] + d.CMP_BOUND_LAT <= off:
                    bounds.append(edges[k] + d.CMP_BOUND_LAT)
        return bounds

    def cmp_sets(self, ch):
        return self.set_timeline(ch, "cmp", self.cmp_bounds(ch))

    def comparator_flags(self, ch):
        """Live HI and LO changes [(edge, value)] after the event filters and the trips
        [(kind, edge, c_last, v, V)]; each output's decisions with the threshold set in force
        in the cycle before its compare edge (6.5)."""
        in_force, _pend = self.cmp_sets(ch)
        hi_events = []
        lo_events = []
        trips = []
        for _on, off, order, ratio, bits, edges, evf in self.cmp_runs(ch):

            def thr_set(m, edges=edges, ratio=ratio):
                cmp_word, thr_word = in_force.value_after(edges[(m + 1) * ratio - 1] + d.CMP_BOUND_LAT - 1)
                _o, _r, hyst, thr_hi, thr_lo = model.cmp_fields(cmp_word, thr_word)
                return thr_hi, thr_lo, hyst

            lat = [d.CMP_LAT + (d.EVF_LAT if evf[0] else 0), d.CMP_LAT + (d.EVF_LAT if evf[1] else 0)]
            prev = (False, False)
            for _m, value, hi, lo, last in model.comparator_live(bits, order, ratio, thr_set, evf[0], evf[1]):
                if edges[last] + d.CMP_LAT > off:
                    break
                if hi != prev[0]:
                    hi_events.append((edges[last] + lat[0], hi))
                    if hi:
                        trips.append(("HI", edges[last] + lat[0], edges[last], value, lat[0] - d.CMP_LAT))
                if lo != prev[1]:
                    lo_events.append((edges[last] + lat[1], lo))
                    if lo:
                        trips.append(("LO", edges[last] + lat[1], edges[last], value, lat[1] - d.CMP_LAT))
                prev = (hi, lo)
            if off <= self.end:
                hi_events.append((off + 1, False))
                lo_events.append((off + 1, False))
        return bool_changes(hi_events), bool_changes(lo_events), trips

    # ---------------------------------------------------------------- supervision
    def supervision_flags(self, ch):
        """Live LOSS and STUCK changes [(edge, value)]."""
        caps = self.captured(ch)
        loss_events = []
        stuck_events = []
        for on, off in self.run_intervals(ch, d.F_EN, d.F_EN):
            sup = self.reg_after(d.ch_addr(ch, d.O_SUP), on)
            timeout = sup & 0xFFFF
            stuck_n = (sup >> d.F_STUCK_N_LSB) & 0xFF
            seen = [(c, bit) for c, bit in caps if on < c < off]
            ref = on
            for c, _bit in seen:
                if timeout and c > ref + timeout:
                    loss_events.append((ref + timeout + 1, True))
                    loss_events.append((c + 1, False))
                ref = c
            if timeout and ref + timeout < off:
                loss_events.append((ref + timeout + 1, True))
            for (c, _bit), stuck in zip(seen, model.stuck_runs([b for _, b in seen], stuck_n)):
                stuck_events.append((c + 1, stuck))
            if off <= self.end:
                loss_events.append((off + 1, False))
                stuck_events.append((off + 1, False))
        return bool_changes(loss_events), bool_changes(stuck_events)

    # ---------------------------------------------------------------- modulator clock
    def mclk(self):
        """sdf_mclk_out changes [(edge, value)] (section 4.1): MCLK_EN written 1 at w while
        stopped gives a rising edge at w + 1; a period rising at e falls at e + H and ends at
        e + 2H, H = MCLK_DIV + 2 taken at e; it runs on if MCLK_EN is 1 in the period's last
        cycle, else the output stays low."""
        gctrl = self.regs[d.A_GCTRL]
        events = []
        edge = self.start
        while True:
            # stopped: the first edge after which MCLK_EN is 1
            rise = None
            if gctrl.value_after(edge) & 1:
                rise = edge + 1
            else:
                for w, value in zip(gctrl.edges, gctrl.values):
                    if w > edge and value & 1:
                        rise = w + 1
                        break
            if rise is None or rise > self.end:
                break
            while rise is not None and rise <= self.end:
                half = ((gctrl.value_after(rise - 1) >> d.F_MCLK_DIV_LSB) & 0x3F) + d.MCLK_HALF_OFS
                events.append((rise, True))
                events.append((rise + half, False))
                end = rise + 2 * half
                rise = end if gctrl.value_after(end - 1) & 1 else None
            edge = end - 1
        return bool_changes([e for e in events if e[0] <= self.end])

    # ---------------------------------------------------------------- status, irq
    def status(self, live, drops):
        """STATUS and STATUS2 as StepSignals from the live flag rises, drops and W1C writes."""
        sets = {}  # edge -> bits
        for name, lsb in (("hi", 0), ("lo", 8), ("loss", 16), ("stuck", 24)):
            for ch in range(NCH):
                for edge, value in live[name][ch]:
                    if value:
                        sets[edge + 1] = sets.get(edge + 1, 0) | (1 << (lsb + ch))
        sets2 = {}
        for sample in drops:
            edge = sample["W"] + 1
            sets2[edge] = sets2.get(edge, 0) | (1 << sample["ch"])
        for ch in range(NCH):
            for t_err in self.decode_errors(ch):
                edge = t_err + d.MDERR_LAT
                sets2[edge] = sets2.get(edge, 0) | (1 << (d.F_ST2_MDERR_LSB + ch))
        return self._sticky(sets, self.w1c[d.A_STATUS]), self._sticky(sets2, self.w1c[d.A_STATUS2])

    @staticmethod
    def _sticky(sets, clears):
        events = {}
        for edge, bits in sets.items():
            events.setdefault(edge, [0, 0])[0] |= bits
        for edge, bits in clears:
            events.setdefault(edge, [0, 0])[1] |= bits
        signal = StepSignal(0)
        value = 0
        for edge in sorted(events):
            set_bits, clear_bits = events[edge]
            value = (value & ~clear_bits) | set_bits
            signal.set(edge, value)
        return signal

    def irq_inputs_after(self, edge, status, status2, level):
        st = status.value_after(edge)
        st2 = status2.value_after(edge)
        ie = self.reg_after(d.A_IRQ_EN, edge)
        ie2 = self.reg_after(d.A_IRQ_EN2, edge)
        thr = self.reg_after(d.A_FIFO_CTRL, edge) & 0x1F
        lvl = level.value_after(edge)
        per_channel = 0
        hits = st & ie
        hits2 = st2 & ie2 & d.M_STATUS2
        for ch in range(NCH):
            if (hits >> ch) & 0x01010101 or (hits2 >> ch) & 0x00010001:
                per_channel |= 1 << ch
        fifo_cond = bool((ie2 >> d.F_IE2_FIFO) & 1 and thr != 0 and lvl >= thr)
        return per_channel | (fifo_cond << d.F_SUM_FIFO)

    def irq(self, status, status2, level):
        """sdf_irq changes [(edge, value)]: one edge behind its inputs."""
        edges = set(status.edges) | set(status2.edges) | set(level.edges)
        for addr in (d.A_IRQ_EN, d.A_IRQ_EN2, d.A_FIFO_CTRL):
            edges |= set(self.regs[addr].edges)
        events = []
        for edge in sorted(e for e in edges if e >= self.start):
            value = self.irq_inputs_after(edge, status, status2, level) != 0
            events.append((edge + d.IRQ_LAT, value))
        return bool_changes(events)
