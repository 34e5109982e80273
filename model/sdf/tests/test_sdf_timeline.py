"""Edge-exact timeline model on small hand-made runs, against the edges the specification
states: bit 0 after a start and a sync, the stop rule of 5.3, the comb slots of 5.4, FIFO drops
and GAP (8), comparator and supervision latencies (6.3, 7), sticky status, W1C and sdf_irq
(9.2); and the scoreboard's record parser and fit on a record written here."""

import sdf_check
import sdf_defs as d
import sdf_model as model
import sdf_timeline as tl

CH = 2


def ctrl_write(w, ch, value):
    addr = d.ch_addr(ch, d.O_CTRL)
    return (w, addr, value, 0xF, 0, value & d.M_CTRL)


def reg_write(w, addr, value, strb=0xF):
    return (w, addr, value, strb, 0, value)


def captures_every(period, first, count, bits):
    return [(first + period * k, bits[k % len(bits)]) for k in range(count)]


def segment(captures_by_ch, writes, syncs=(), pops=(), end=5000):
    caps = [[] for _ in range(d.NCH)]
    for ch, caps_ch in captures_by_ch.items():
        caps[ch] = caps_ch
    return tl.Segment(0, end, caps, sorted(writes), list(syncs), list(pops))


def df_setup(ch, order, ratio, shift=0, offset=0):
    return [
        reg_write(10, d.ch_addr(ch, d.O_DF), (shift << 16) | ((ratio - 1) << 8) | order),
        reg_write(12, d.ch_addr(ch, d.O_DF_OFS), offset & 0xFFFFFFFF),
    ]


def test_start_bit0_and_first_sample():
    """EN and DF_EN written at w = 100: bit 0 is the first capture with c > w (the capture
    itself starts at w + 1); the comb serves it at the first slot of the channel at or after
    c + 5, and the FIFO takes it at c + 20 whatever the slot (5.4)."""
    bits = [1, 0, 1, 1, 0, 0, 1, 0] * 10
    caps = captures_every(4, 98, 60, bits)  # capture edges 98, 102, ...
    writes = df_setup(CH, 1, 4) + [ctrl_write(100, CH, 0b0011)]
    seg = segment({CH: caps}, writes)
    for phase in range(8):
        out = seg.data_outputs(CH, phase)
        first = out[0]
        # bit 0 is captured at 102 (98 is before EN); 4 bits per output, last bit at 114
        assert first["c_last"] == 114 and first["first"] and first["m"] == 0
        expect = sum(2 * b - 1 for b in bits[1:5])
        assert first["data"] == expect
        assert first["ack"] >= 114 + d.INTEG_LAT and first["ack"] <= 114 + 12
        assert (first["ack"] + phase) % 8 == CH
        assert first["W"] == first["c_last"] + d.DF_LAT == 134
        assert all(not s["first"] for s in out[1:])


def test_df_en_later_counts_capture_at_w():
    """EN already 1, DF_EN written at w: a capture at c = w is bit 0."""
    caps = captures_every(4, 200, 40, [1])
    writes = df_setup(CH, 2, 4) + [ctrl_write(100, CH, 0b0001), ctrl_write(200, CH, 0b0011)]
    out = segment({CH: caps}, writes).data_outputs(CH, 0)
    # order 2: first emitted output m = 1, last bit 7 -> capture 200 + 28
    assert out[0]["c_last"] == 228 and out[0]["m"] == 1 and out[0]["data"] == 16


def test_sync_wait_and_restart():
    """SYNC_EN at the start waits; a pin sync at g restarts from the first bit with c >= g + 2;
    a SYNC_CMD write at w from c >= w."""
    caps = captures_every(3, 101, 200, [1, 1, 0])
    writes = df_setup(CH, 1, 6) + [ctrl_write(100, CH, 0b1011), reg_write(250, d.A_SYNC_CMD, 1)]
    seg = segment({CH: caps}, writes, syncs=[149])
    out = seg.data_outputs(CH, 0)
    # pin edge g = 149: bit 0 is the first capture >= 151 -> 152; outputs every 6 bits
    assert out[0]["c_last"] == 152 + 5 * 3 and out[0]["first"]
    # software sync at 250: bit 0 is capture 251; the output in progress is dropped
    restarted = [s for s in out if s["first"]]
    assert [s["c_last"] for s in restarted] == [167, 251 + 15]
    before = [s for s in out if s["c_last"] < 250]
    assert before[-1]["c_last"] == 152 + 15 + 4 * 6 * 3


def test_sync_wait_ended_by_clearing_sync_en():
    """A CTRL write ending at w that clears SYNC_EN while the filter waits starts it (c >= w)."""
    caps = captures_every(3, 101, 100, [1, 0])
    writes = df_setup(CH, 1, 4) + [ctrl_write(100, CH, 0b1011), ctrl_write(200, CH, 0b0011)]
    out = segment({CH: caps}, writes).data_outputs(CH, 0)
    assert out[0]["first"] and out[0]["c_last"] == 200 + 9
    assert len([s for s in out if s["first"]]) == 1


def test_stop_rule():
    """A stop at w delivers an output whose last bit was captured at c <= w - 12, drops one at
    c >= w - 4; in between the slot decides: delivered if the comb takes it by edge w."""
    for c_last in range(180, 200):
        first_cap = c_last - 3 * 4  # order 1, ratio 4, captures 4 apart ending at c_last
        caps = captures_every(4, first_cap, 4, [1])
        stop = 200
        writes = df_setup(CH, 1, 4) + [ctrl_write(first_cap - 1, CH, 0b0011), ctrl_write(stop, CH, 0)]
        for phase in range(8):
            out = segment({CH: caps}, writes).data_outputs(CH, phase)
            if c_last <= stop - 12:
                assert len(out) == 1
            elif c_last >= stop - 4:
                assert out == []
            else:
                ready = c_last + d.INTEG_LAT
                ack = ready + (CH - ready - phase) % 8
                assert len(out) == (1 if ack <= stop else 0)


def test_fifo_drop_gap_level():
    """Sixteen held: a seventeenth offered is dropped even if the head leaves at that edge;
    the next sample of that channel carries GAP."""
    seg = segment({}, [])
    samples = [{"W": 100 + 2 * k, "ch": k % 2, "data": k, "sat": False, "first": False, "c_last": 0, "m": k, "ack": 0} for k in range(20)]
    seg._outputs[0] = samples
    # pops: the first at edge 132 (the edge of the 17th offer), then one every 2 edges
    pops = [132 + 2 * k for k in range(19)]
    seg.pops = pops
    accepted, drops, level = seg.fifo(0, 1)
    assert [s["m"] for s in drops] == [16]
    assert [s["m"] for s in accepted if s["gap"]] == [18]
    assert level.value_after(131) == 16 and level.value_after(132) == 15
    assert accepted[0]["P"] == 101 and accepted[1]["P"] == 132


def test_comparator_latency_and_supervision():
    """Live HI at c_k + 7 of the compared output's last bit; LOSS at c + T + 1 and cleared at
    c' + 1; STUCK at c_k + 1; all flags 0 the edge after EN falls."""
    bits = [0] * 40 + [1] * 40
    caps = captures_every(4, 101, 80, bits)
    writes = [
        reg_write(20, d.ch_addr(CH, d.O_CMP), (2 << 16) | (3 << 8) | 1),  # Nc 1, Rc 4, hyst 2
        reg_write(22, d.ch_addr(CH, d.O_CMP_THR), (4 << 16) | (0xFFFC)),  # HI 4, LO -4
        reg_write(24, d.ch_addr(CH, d.O_SUP), (30 << 16) | 9),
        ctrl_write(100, CH, 0b0101),
    ]
    caps = caps[:50] + caps[52:]  # two missing captures: a gap of 12 edges
    seg = segment({CH: caps}, writes + [ctrl_write(500, CH, 0)])
    hi, lo, trips = seg.comparator_flags(CH)
    kinds = [(k, e - c) for k, e, c, _v, _vote in trips]
    assert all(lat == d.CMP_LAT for _, lat in kinds)
    assert lo[0] == (101 + 3 * 4 + 7, True)  # first output: bits 0..3 all -1
    assert hi[-1] == (501, False) and lo[-1][1] is False
    loss, stuck = seg.supervision_flags(CH)
    gap_start = caps[49][0]
    assert loss[0] == (gap_start + 9 + 1, True) and loss[1] == (gap_start + 12 + 1, False)
    assert stuck[0] == (caps[29][0] + 1, True)
    assert loss[-1][1] is False or loss[-1][0] == 501


def test_status_w1c_and_irq():
    """Sticky one edge after the live rise, sdf_irq one edge after that; a W1C at the edge a
    bit sets keeps it set; the FIFO level condition needs its enable and THR != 0."""
    seg = segment({}, [reg_write(50, d.A_IRQ_EN, 0x1), reg_write(400, d.A_IRQ_EN2, 0x100), reg_write(402, d.A_FIFO_CTRL, 2)])
    seg.w1c[d.A_STATUS] = [(201, 0x1), (300, 0x1)]
    live = {kind: [[] for _ in range(d.NCH)] for kind in ("hi", "lo", "loss", "stuck")}
    live["hi"][0] = [(100, True), (150, False), (200, True), (250, False)]
    status, status2 = seg.status(live, [])
    assert status.value_after(100) == 0 and status.value_after(101) == 1
    assert status.value_after(201) == 1  # set at 201 by the second rise, W1C at 201 too
    assert status.value_after(300) == 0
    level = tl.StepSignal(0)
    level.set(500, 2)
    level.set(510, 1)
    irq = seg.irq(status, status2, level)
    assert irq == [(102, True), (301, False), (501, True), (511, False)]
    assert seg.irq_inputs_after(505, status, status2, level) == 1 << d.F_SUM_FIFO


def test_scoreboard_on_a_record(tmp_path):
    """The parser, the fit of the slot phase, the fixed latency of every FIFO write, and a
    mismatch found."""
    caps = captures_every(4, 102, 40, [1, 0, 1, 1])
    lines = ["H test unit", "X 0 0", "X 5 1"]
    for w, addr, wdata, strb, err, new in df_setup(CH, 1, 4) + [ctrl_write(100, CH, 0b0011)]:
        lines.append("W %d %03x %08x %d %d %08x" % (w, addr, wdata, strb, err, new))
    for c, bit in caps:
        lines.append("C %d %d %d" % (CH, c - d.CAP_LAT, bit))
    seg = segment({CH: caps}, df_setup(CH, 1, 4) + [ctrl_write(100, CH, 0b0011)], end=400)
    outs = seg.data_outputs(CH, 3)
    for s in outs:
        flags = int(s["sat"]) | int(s["first"]) << 2
        lines.append("Q %d %d" % (s["W"], CH))
        lines.append("P %d %d %04x %d" % (s["W"], CH, s["data"] & 0xFFFF, flags))
        lines.append("T %d" % (s["W"] + 2))
    lines.append("E 400")
    path = tmp_path / "run.rec"
    path.write_text("\n".join(lines) + "\n")
    rec = sdf_check.Record(str(path))
    checker = sdf_check.Checker(rec)
    checker.run()
    # without stops every slot phase presents alike: the fit takes the first
    assert not checker.errors and checker.fits == [(0, 0)]
    assert checker.stats["samples"] == len(outs) == 10
    assert checker.stats["lat_fix_min"] == checker.stats["lat_fix_max"] == d.DF_LAT
    # a FIFO write one edge late is found
    first_q = next(i for i, x in enumerate(lines) if x.startswith("Q"))
    late = [("Q %d %d" % (int(x.split()[1]) + 1, CH)) if i == first_q else x for i, x in enumerate(lines)]
    path.write_text("\n".join(late) + "\n")
    checker = sdf_check.Checker(sdf_check.Record(str(path)))
    checker.run()
    assert any("FIFO write" in e for e in checker.errors)
    # one sample's data changed: found
    bad = [line if not line.startswith("P") else line for line in lines]
    index = next(i for i, line in enumerate(bad) if line.startswith("P"))
    fields = bad[index].split()
    fields[3] = "%04x" % ((int(fields[3], 16) + 1) & 0xFFFF)
    bad[index] = " ".join(fields)
    path.write_text("\n".join(bad) + "\n")
    checker = sdf_check.Checker(sdf_check.Record(str(path)))
    checker.run()
    assert checker.errors and "stream sample 0" in checker.errors[0]
    assert model.df_fields(0x00000304) == (4, 4, 0)


def test_mclk_out():
    """sdf_mclk_out: first rise at w + 1, H taken at each rise, the period finishes after
    MCLK_EN falls, seamless when set again before its end."""
    writes = [
        reg_write(10, d.A_GCTRL, 0x001),
        reg_write(20, d.A_GCTRL, 0x301),  # H = 5 from the next rising edge
        reg_write(40, d.A_GCTRL, 0x300),  # stop: the period from 33 ends at 43
        reg_write(50, d.A_GCTRL, 0x001),  # H = 2 again, first rise at 51
        reg_write(52, d.A_GCTRL, 0x000),
        reg_write(54, d.A_GCTRL, 0x001),  # set again within the period: runs on
    ]
    seg = segment({}, writes, end=70)
    rises = [e for e, v in seg.mclk() if v]
    falls = [e for e, v in seg.mclk() if not v]
    assert rises == [11, 15, 19, 23, 33, 51, 55, 59, 63, 67]
    assert falls == [13, 17, 21, 28, 38, 53, 57, 61, 65, 69]


def test_offset_set_staged_at_boundary():
    """DF_OFS and DF.SHIFT written while the filter runs are used from the first output whose
    boundary b_m = c_k + 2 comes after the write; a write ending at a boundary waits for the
    next; PEND is set from the write to the commit; a stop commits at w + 1 (5.5)."""
    caps = captures_every(4, 102, 200, [1, 1, 1, 0])
    base = df_setup(CH, 1, 4) + [ctrl_write(100, CH, 0b0011)]
    # output m's last bit k = 4m + 3 is captured at 102 + 4 (4m + 3), boundary 2 later
    bound = [102 + 4 * (4 * m + 3) + 2 for m in range(40)]
    w1 = bound[3] - 1  # before boundary 3: output 3 uses it
    w2 = bound[6]  # at boundary 6: output 7 uses it
    writes = base + [reg_write(w1, d.ch_addr(CH, d.O_DF_OFS), 100), reg_write(w2, d.ch_addr(CH, d.O_DF), (2 << 16) | (3 << 8) | 1)]
    seg = segment({CH: caps}, writes + [ctrl_write(bound[12] + 5, CH, 0)])
    out = seg.data_outputs(CH, 0)
    raw = 2  # +1 +1 +1 -1
    assert [s["data"] for s in out[:3]] == [raw] * 3
    assert [s["data"] for s in out[3:7]] == [raw - 100] * 4
    assert [s["data"] for s in out[7:12]] == [(raw - 100) >> 2] * 5
    in_force, pend = seg.df_sets(CH)
    assert not pend.value_after(w1 - 1) and pend.value_after(w1) and not pend.value_after(bound[3])
    assert pend.value_after(w2) and not pend.value_after(bound[7])
    # a write after the last boundary: committed at the stop edge + 1
    stop = bound[12] + 5
    seg = segment({CH: caps}, writes + [reg_write(bound[12] + 1, d.ch_addr(CH, d.O_DF_OFS), 7), ctrl_write(stop, CH, 0)])
    in_force, pend = seg.df_sets(CH)
    assert pend.value_after(stop) and not pend.value_after(stop + 1)
    assert in_force.value_after(stop)[1] == 100 and in_force.value_after(stop + 1)[1] == 7
    # written while stopped: in force at once, nothing pending
    seg = segment({CH: caps}, writes + [ctrl_write(stop, CH, 0), reg_write(stop + 9, d.ch_addr(CH, d.O_DF_OFS), 9)])
    in_force, pend = seg.df_sets(CH)
    assert in_force.value_after(stop + 9)[1] == 9 and not pend.value_after(stop + 9)


def test_threshold_set_staged_at_compare_edge():
    """CMP_THR written while the comparator runs is used from the output after the first
    compare edge x_m > w; outputs never mix sets (6.5)."""
    bits = [1] * 400
    caps = captures_every(4, 101, 400, bits)
    writes = [
        reg_write(20, d.ch_addr(CH, d.O_CMP), (0 << 16) | (3 << 8) | 1),  # Nc 1, Rc 4
        reg_write(22, d.ch_addr(CH, d.O_CMP_THR), (5 << 16) | 0x8000),  # HI 5: never
        ctrl_write(100, CH, 0b0101),
    ]
    x = [101 + 4 * (4 * m + 3) + 7 for m in range(90)]  # capture of bit k at 101 + 4k
    w = x[10] - 3
    seg = segment({CH: caps}, writes + [reg_write(w, d.ch_addr(CH, d.O_CMP_THR), (4 << 16) | 0x8000)], end=3000)
    hi, _lo, trips = seg.comparator_flags(CH)
    # committed at x[10]; output 11 is the first to use THR_HI 4: v = 4 sets HI at x[11]
    assert hi[0] == (x[11], True) and trips[0][1] == x[11]
    in_force, pend = seg.cmp_sets(CH)
    assert pend.value_after(w) and not pend.value_after(x[10])
    assert in_force.value_after(x[10] - 1)[1] >> 16 == 5 and in_force.value_after(x[10])[1] >> 16 == 4


def test_event_filter_latency_and_vote():
    """With the vote on, the live flag moves one edge after the compare edge (6.3, 6.4) and
    only after T of the last W decisions."""
    bits = ([0] * 8 + [1] * 4) * 30  # Rc 4: outputs -4, -4, +4 repeating
    caps = captures_every(4, 101, len(bits), bits)
    evf_word = (1 << d.F_EVF_HI_EN) | (2 << d.F_EVF_HI_W_LSB) | (1 << d.F_EVF_HI_T_LSB)  # W 3, T 2
    writes = [
        reg_write(20, d.ch_addr(CH, d.O_CMP), (0 << 16) | (3 << 8) | 1),
        reg_write(22, d.ch_addr(CH, d.O_CMP_THR), (4 << 16) | 0xFFFC),
        reg_write(24, d.ch2_addr(CH, d.O2_EVF), evf_word),
        ctrl_write(100, CH, 0b0101),
    ]
    seg = segment({CH: caps}, writes, end=6000)
    hi, lo, trips = seg.comparator_flags(CH)
    # HI: one over in any three decisions: never; LO in bypass: sets at the first output
    assert hi == [] and lo[0] == (101 + 12 + 7, True)
    evf_word |= 0 << d.F_EVF_HI_T_LSB  # T 1 of W 3: every over sets, then two unders clear
    writes[2] = reg_write(24, d.ch2_addr(CH, d.O2_EVF), (1 << d.F_EVF_HI_EN) | (2 << d.F_EVF_HI_W_LSB))
    seg = segment({CH: caps}, writes, end=6000)
    hi, _lo, trips = seg.comparator_flags(CH)
    first_over = 101 + 4 * 11  # last bit of output 2
    assert hi[0] == (first_over + d.CMP_LAT + d.EVF_LAT, True)
    assert [t[4] for t in trips if t[0] == "HI"][0] == 1


def test_manchester_in_timeline():
    """A Manchester channel's first-flop transitions are decoded per EN interval (4.3): bits
    captured at s_k + 3, a missing mid-bit transition a decode error counted at t_e + 4 in
    STATUS2.MDERR and MDEC, cleared by a write of MDEC."""
    import numpy as np
    import sdf_mod2 as mod2

    period = 8
    bits = np.array([1, 0, 1, 1, 0, 0, 0, 1] * 20, dtype=np.uint8)
    levels = mod2.manchester(bits, skip=(90,))
    # half-bit of 4 edges from edge 200
    trans = []
    prev = 0
    for i, level in enumerate(levels):
        if level != prev:
            trans.append((200 + 4 * i, int(level)))
            prev = level
    clk_word = (1 << d.F_MAN) | (period << d.F_MPER_LSB)
    writes = [reg_write(10, d.ch_addr(CH, d.O_CLK), clk_word), reg_write(12, d.ch_addr(CH, d.O_SUP), 1 << 16), ctrl_write(150, CH, 0b0001)]
    writes.append(reg_write(1100, d.ch2_addr(CH, d.O2_MDEC), 0))
    lines = [[] for _ in range(d.NCH)]
    lines[CH] = trans
    seg = tl.Segment(0, 2000, [[] for _ in range(d.NCH)], writes, [], [], lines)
    caps = seg.captured(CH)
    assert len(caps) >= 150
    # the bits of the source at their mid-bit edges
    for c, bit in caps:
        index = (c - d.CAP_LAT - 200 - 4) // 8
        assert bits[index] == bit
    errors = seg.decode_errors(CH)
    # the skipped transition, and the line going quiet at its end while EN is still 1
    last_mid = max(c for c, _b in caps) - d.CAP_LAT
    assert len(errors) == 2 and errors[1] == last_mid + (5 * period) // 4 + 1
    t_err = errors[0]
    count = seg.mdec_count(CH)
    assert count.value_after(t_err + 3) == 0 and count.value_after(t_err + 4) == 1
    assert count.value_after(1100) == 0
    status, status2 = seg.status({k: [[] for _ in range(d.NCH)] for k in ("hi", "lo", "loss", "stuck")}, [])
    assert status2.value_after(t_err + 4) == 1 << (d.F_ST2_MDERR_LSB + CH)


def test_fifo_writes_at_one_edge():
    """Samples offered at one edge enter in channel order; the i-th is kept while
    level + i < 16 (8)."""
    seg = segment({}, [])
    samples = []
    for k in range(14):
        samples.append({"W": 100 + k, "ch": 0, "data": k, "sat": False, "first": False, "c_last": 0, "m": k, "ack": 0})
    for ch in (5, 1, 3, 7):
        samples.append({"W": 200, "ch": ch, "data": ch, "sat": False, "first": False, "c_last": 0, "m": 0, "ack": 0})
    seg._outputs[0] = sorted(samples, key=lambda s: (s["W"], s["ch"]))
    seg.pops = [200]  # the head leaves at the same edge: no room made
    accepted, drops, level = seg.fifo(0, 0)
    assert [s["ch"] for s in accepted[14:]] == [1, 3]
    assert [s["ch"] for s in drops] == [5, 7]
    assert level.value_after(200) == 15
