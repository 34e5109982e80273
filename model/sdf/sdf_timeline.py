"""Edge-exact model of sdf_top from a run's recorded inputs (specification sections 4 to 9).

Input: what the top-level bench drove and saw, edge by edge (sdf_log.py parses it): every
potential bit capture (sample edge s_k and bit, by the rules of section 4), every APB write with
its PSLVERR, every sync pin edge and every stream pop. Output: everything the design must do
with them: stream samples with their FIFO write edges and flags, FIFO drops, DATA, the
comparator and supervision live flags with their edges, STATUS, STATUS2, FIFO level, IRQ_SUM and
the sdf_irq pin.

Edges count rising edges of clk; "at edge x" is the value a flop takes at x, "after x" the value
held in the cycle after x. A register written by a transfer that ends at w holds the new value
after w. Two figures the specification leaves to the implementation are parameters: the comb
slot phase (slot = channel in the cycle after edge a when (a + slot_phase) mod 8 = channel) and
the FIFO's presentation delay (a sample written at edge W is first presented after edge W + d
when the FIFO is empty). sdf_check.py fits both once per run and checks everything else.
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


class Segment:
    """One stretch of a run from a reset release (edge `start`) to the next reset or the end."""

    def __init__(self, start, end, captures, writes, sync_edges, pops):
        self.start = start
        self.end = end
        self.captures = captures  # per channel: sorted (capture edge c = s + 3, bit)
        self.writes = writes  # (w, addr, wdata, strb, err, newval), successful and not
        self.sync_edges = sync_edges  # g: first synchronizer flop high at g, low at g - 1
        self.pops = pops  # stream handshake edges
        self.regs = {addr: StepSignal(value) for addr, value in REG_RESET.items()}
        self.w1c = {d.A_STATUS: [], d.A_STATUS2: []}  # (w, clear mask)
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
        self.sync_pulses.sort()
        self._outputs = {}

    # ---------------------------------------------------------------- registers
    def ctrl(self, ch):
        return self.regs[d.ch_addr(ch, d.O_CTRL)]

    def reg_after(self, addr, edge):
        return self.regs[addr].value_after(edge)

    def captured(self, ch):
        """Captures that happen: EN held in the cycle before the capture edge."""
        ctrl = self.ctrl(ch)
        return [(c, bit) for c, bit in self.captures[ch] if ctrl.value_after(c - 1) & 1]

    def run_intervals(self, ch, bit_a, bit_b):
        """[on, off) intervals with CTRL bits a and b both 1."""
        ctrl = self.ctrl(ch)
        both = StepSignal((ctrl.initial >> bit_a) & (ctrl.initial >> bit_b) & 1)
        for edge, value in zip(ctrl.edges, ctrl.values):
            both.set(edge, (value >> bit_a) & (value >> bit_b) & 1)
        return intervals(both, 0, self.start, self.end)

    # ---------------------------------------------------------------- data filter
    def data_outputs(self, ch, slot_phase):
        """Emitted samples of channel ch: dicts with the FIFO write edge W, data, flags."""
        ctrl = self.ctrl(ch)
        caps = self.captured(ch)
        cap_edges = [c for c, _ in caps]
        samples = []
        for on, off in self.run_intervals(ch, d.F_EN, d.F_DF_EN):
            addr = d.ch_addr(ch, d.O_DF)
            order, ratio, shift = model.df_fields(self.reg_after(addr, on))
            offset = model.to_signed(self.reg_after(d.ch_addr(ch, d.O_DF_OFS), on), 32)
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
                for m, data, sat, first, last in model.data_filter(bits, order, ratio, offset, shift):
                    c_last = edges[last]
                    ready = c_last + d.INTEG_LAT
                    ack = ready + ((ch - (ready + slot_phase)) % d.NSLOT)
                    if ack > off:  # not taken before the stop at off: dropped
                        continue
                    samples.append(
                        {
                            "W": ack + 8,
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
            self._outputs[slot_phase] = sorted(samples, key=lambda s: s["W"])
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
    def comparator_flags(self, ch):
        """Live HI and LO changes [(edge, value)] and the trips [(kind, edge, c_last, v)]."""
        caps = self.captured(ch)
        cap_edges = [c for c, _ in caps]
        hi_events = []
        lo_events = []
        trips = []
        for on, off in self.run_intervals(ch, d.F_EN, d.F_CMP_EN):
            cmp_word = self.reg_after(d.ch_addr(ch, d.O_CMP), on)
            thr_word = self.reg_after(d.ch_addr(ch, d.O_CMP_THR), on)
            order, ratio, hyst, thr_hi, thr_lo = model.cmp_fields(cmp_word, thr_word)
            lo_i = bisect.bisect_left(cap_edges, on)
            hi_i = bisect.bisect_left(cap_edges, off)
            bits = [bit for _, bit in caps[lo_i:hi_i]]
            edges = cap_edges[lo_i:hi_i]
            prev = (False, False)
            for _m, value, hi, lo, last in model.comparator(bits, order, ratio, thr_hi, thr_lo, hyst):
                edge = edges[last] + d.CMP_LAT
                if edge > off:
                    break
                if hi != prev[0]:
                    hi_events.append((edge, hi))
                    if hi:
                        trips.append(("HI", edge, edges[last], value))
                if lo != prev[1]:
                    lo_events.append((edge, lo))
                    if lo:
                        trips.append(("LO", edge, edges[last], value))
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
        for ch in range(NCH):
            if (hits >> ch) & 0x01010101 or ((st2 & ie2) >> ch) & 1:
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
