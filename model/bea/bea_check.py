"""Scoreboard of the bea top-level and system tests: a bench's run record against the model.

Usage: python3 model/bea/bea_check.py RECORD [--test NAME] [--expect KEY>=N | KEY<=N ...]
       [--engine CASE_DIR]

RECORD lines (tb/bea/top/tb_bea_top.sv and tb/sys/tb_sys.sv write them; edges count rising clk
edges, "after e" is a flop's value from edge e on):
  S h ch idx bin last bad          stream bin handshake at edge h (bin hex)
  AO o addr len size burst id      a burst opens: first AWVALID cycle ends at o (addr hex)
  WB w data strb last              W handshake at w (data hex)
  B b resp id                      B handshake at b
  W a addr wdata strb err          APB write, access phase ends at a (hex)
  R a addr rdata err               APB read, access phase ends at a (hex)
  DV e ch bad                      bea_dec_valid high after e
  O e warn alarm irq ready         outputs after e (hex pins), written when one changes
  X e                              rst_n asserted after e
  Y e                              reset over: the block runs from e on
  EW b addr w0 .. w15              system test: an engine spectrum write, all beats in by b
                                   (hex words)
  XE e                             system test: the engine side (engine and its memory, not
                                   the alarm) reset after e
  YE e                             its reset over: the engine side runs from e on
  E e                              end of the run
Every decision strobe, pin, bea_irq and bea_in_ready edge and every APB read and PSLVERR is
compared with model/bea/bea_model.py. With --engine, every spectrum the engine wrote must be
the engine model's (expect.hex of the case) in the engine's frame order, so that the alarm
model runs on the engine model's spectra; an engine-side reset starts the engine over at its
frame 0. And, independently of the alarm model, every engine write that got its B (the k-th B
of an engine run answers its k-th write, channel k mod channels) must be decided at B + 10 with
its channel, bad when BRESP or BID is not 0 or when it is the overlap after a cut drain, and
nothing else decided: a write cut by an engine-side reset is never decided, and every write
after it is. Prints "TEST PASSED" with the figures, or the first mismatches and "TEST FAILED"
and exits 1.
"""

import argparse
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import bea_model as m  # noqa: E402

MAX_REPORT = 10


class Record:
    def __init__(self, path):
        self.events = []
        self.dv = []
        self.outs = []  # (e, warn, alarm, irq, ready)
        self.resets = []  # (X, Y)
        self.engine_writes = []
        self.eng_resets = []  # (XE, YE)
        self.end = None
        self.counts = {}
        pending_x = None
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                f = line.split()
                if not f:
                    continue
                tag = f[0]
                self.counts[tag] = self.counts.get(tag, 0) + 1
                try:
                    if tag == "S":
                        h = int(f[1])
                        self.events.append((h, m.PH_INPUT, "bin", (
                            int(f[2]), int(f[3]), int(f[4], 16), int(f[5]), int(f[6]))))
                    elif tag == "AO":
                        self.events.append((int(f[1]), m.PH_INPUT, "open", (
                            int(f[2], 16), int(f[3]), int(f[4]), int(f[5]), int(f[6]))))
                    elif tag == "WB":
                        self.events.append((int(f[1]), m.PH_INPUT, "beat", (
                            int(f[2], 16), int(f[3]), int(f[4]))))
                    elif tag == "B":
                        self.events.append((int(f[1]), m.PH_INPUT, "bresp",
                                            (int(f[2]), int(f[3]))))
                    elif tag == "W":
                        self.events.append((int(f[1]), m.PH_APB, "write", (
                            int(f[2], 16), int(f[3], 16), int(f[4]), int(f[5]))))
                    elif tag == "R":
                        a = int(f[1])
                        self.events.append((a - 1, m.PH_SAMPLE, "read", (
                            a, int(f[2], 16), int(f[3], 16), int(f[4]))))
                    elif tag == "DV":
                        self.dv.append((int(f[1]), int(f[2]), int(f[3])))
                    elif tag == "O":
                        self.outs.append((int(f[1]), int(f[2], 16), int(f[3], 16), int(f[4]),
                                          int(f[5])))
                    elif tag == "X":
                        pending_x = int(f[1])
                        self.events.append((pending_x, m.PH_PIPE + 1, "reset", None))
                    elif tag == "Y":
                        self.resets.append((pending_x, int(f[1])))
                        self.events.append((int(f[1]), m.PH_PIPE + 1, "release", None))
                    elif tag == "EW":
                        self.engine_writes.append((int(f[1]), int(f[2], 16),
                                                   [int(w, 16) for w in f[3:19]]))
                    elif tag == "XE":
                        self.eng_resets.append([int(f[1]), None])
                    elif tag == "YE":
                        self.eng_resets[-1][1] = int(f[1])
                    elif tag == "E":
                        self.end = int(f[1])
                    else:
                        raise ValueError("unknown tag")
                except (ValueError, IndexError) as exc:
                    raise SystemExit("bea_check: %s:%d: unparsed line %r (%s)"
                                     % (path, number, line.strip(), exc))
        if self.end is None:
            raise SystemExit("bea_check: %s has no end line (the run did not finish)" % path)


def value_track(changes, initial=0):
    """Compresses (edge, value) changes: the value after each edge, only real changes."""
    after = {}
    for edge, value in changes:
        after[edge] = value
    out, cur = [], initial
    for edge in sorted(after):
        if after[edge] != cur:
            out.append((edge, after[edge]))
            cur = after[edge]
    return out


def in_masks(edge, masks):
    return any(lo <= edge <= hi for lo, hi in masks)


def compare(rec, blk, errors):
    # decision strobes
    want = sorted(blk.decisions)
    got = sorted(rec.dv)
    if want != got:
        wset, gset = set(want), set(got)
        for item in sorted(wset - gset)[:MAX_REPORT]:
            errors.append("decision %s (edge D, chan, bad) expected, not seen" % (item,))
        for item in sorted(gset - wset)[:MAX_REPORT]:
            errors.append("decision %s seen, not expected" % (item,))
        if not errors:
            errors.append("decision strobes differ in count: %d seen, %d expected"
                          % (len(got), len(want)))
    # pins, irq, ready
    names = ("warn", "alarm", "irq", "ready")
    masks = [(x, y + 1) for x, y in rec.resets]
    for i, name in enumerate(names):
        got_changes = value_track([(o[0], o[1 + i]) for o in rec.outs])
        want_changes = value_track(blk.changes[name])
        if name == "ready":
            got_changes = [c for c in got_changes if not in_masks(c[0], masks)]
            want_changes = [c for c in want_changes if not in_masks(c[0], masks)]
        if got_changes != want_changes:
            for j, (g, w) in enumerate(zip(got_changes + [None] * len(want_changes),
                                           want_changes + [None] * len(got_changes))):
                if g != w:
                    errors.append("%s: change %d is %s (edge, value), model %s"
                                  % (name, j, g, w))
                    break
    # APB
    bad = 0
    for a, addr, data, err, got, got_err in blk.reads:
        if data != got or err != got_err:
            bad += 1
            if bad <= MAX_REPORT:
                errors.append("read 0x%03x ending at %d: 0x%08x err %d, model 0x%08x err %d"
                              % (addr, a, got, got_err, data, err))
    for a, addr, err, got_err in blk.writes:
        if err != got_err:
            bad += 1
            if bad <= MAX_REPORT:
                errors.append("write 0x%03x ending at %d: PSLVERR %d, model %d"
                              % (addr, a, got_err, err))


def latencies(rec, blk):
    """Decision latency measured on the design: for every processed spectrum (end edge X),
    the design's first strobe of its channel at or after X, minus X."""
    strobes = sorted(rec.dv)
    used = set()
    lat = {"in": [], "tap": []}
    for spec in sorted(blk.spectra, key=lambda s: s.end):
        for i, (e, c, bad) in enumerate(strobes):
            if i not in used and e >= spec.end and c == spec.chan and bad == int(spec.bad):
                used.add(i)
                lat[spec.source].append(e - spec.end)
                break
    return lat


def engine_run(rec, edge):
    """Engine run of a bus event at edge: 0 before the first engine-side reset, r after the
    r-th reset's release."""
    run = 0
    for x, y in rec.eng_resets:
        if edge > x:
            run += 1
    return run


def engine_channels(case_dir):
    info = {}
    with open(os.path.join(case_dir, "case.txt")) as handle:
        for line in handle:
            key, value = line.split()
            info[key] = value
    return int(info["channels"]), int(info["frames"])


def check_engine(rec, case_dir, errors):
    """System test: each engine write is the engine model's spectrum of its frame (each
    engine run starts over at frame 0 of channel 0)."""
    channels, frames = engine_channels(case_dir)
    with open(os.path.join(case_dir, "expect.hex")) as handle:
        words = [int(x, 16) for x in handle.read().split()]
    if len(words) != channels * frames * 16:
        errors.append("expect.hex has %d words" % len(words))
        return 0
    for x, y in rec.eng_resets:
        if y is None or y <= x:
            errors.append("engine-side reset after %s has no release" % x)
    seen = {}
    for b, addr, data in rec.engine_writes:
        run = engine_run(rec, b)
        n = seen.get(run, 0)
        seen[run] = n + 1
        c, f = n % channels, (n // channels) % frames
        want = words[(c * frames + f) * 16:(c * frames + f + 1) * 16]
        if data != want:
            errors.append("engine run %d write %d (channel %d frame %d, beats in by %d) differs "
                          "from the engine model" % (run, n, c, f, b))
            if len(errors) > MAX_REPORT:
                break
    return len(rec.engine_writes)


def check_engine_decisions(rec, case_dir, errors):
    """System test, independent of the alarm model: with every channel on the tap, the k-th B
    of an engine run answers its k-th spectrum write (channel k mod channels), decided at
    B + DEC_LAT_TAP, bad when BRESP or BID is not 0 and, after an engine-side reset that cut a
    drain (an AW without its B), for the run's first write: its AW opens while the cut burst is
    outstanding, an overlap, tracked as a bad burst. No other decision. Returns the writes
    decided as specified, all and those after an engine-side reset."""
    channels, _ = engine_channels(case_dir)
    writes, opens, answered = {}, {}, {}
    for b, _addr, _data in rec.engine_writes:
        run = engine_run(rec, b)
        writes[run] = writes.get(run, 0) + 1
    for edge, _phase, kind, _payload in rec.events:
        if kind in ("open", "bresp"):
            count = opens if kind == "open" else answered
            run = engine_run(rec, edge)
            count[run] = count.get(run, 0) + 1
    cut = {}
    for run in range(len(rec.eng_resets) + 1):
        w, o, a = writes.get(run, 0), opens.get(run, 0), answered.get(run, 0)
        cut[run] = o - a
        if w != a:
            errors.append("engine run %d: %d spectrum writes, %d B handshakes" % (run, w, a))
        if cut[run] not in ((0, 1) if run < len(rec.eng_resets) else (0,)):
            errors.append("engine run %d: %d bursts opened, %d answered" % (run, o, a))
    answers = {}
    want = {}
    for edge, _phase, kind, payload in rec.events:
        if kind != "bresp":
            continue
        run = engine_run(rec, edge)
        k = answers.get(run, 0)
        answers[run] = k + 1
        resp, ident = payload
        overlap = run >= 1 and k == 0 and cut.get(run - 1, 0) > 0
        bad = int(resp != 0 or ident != 0 or overlap)
        want[(edge + m.d.DEC_LAT_TAP, k % channels, bad)] = (run, k, edge)
    got = set(rec.dv)
    done = done_after = 0
    missed = 0
    for key in sorted(want, key=lambda k: want[k][2]):
        run, k, b = want[key]
        if key in got:
            done += 1
            done_after += run >= 1
        else:
            missed += 1
            if missed <= MAX_REPORT:
                errors.append("engine run %d write %d (channel %d, B at %d%s) not decided at "
                              "B + %d with bad %d" % (run, k, key[1], b, ", after the engine-side"
                                                      " reset" if run else "", m.d.DEC_LAT_TAP,
                                                      key[2]))
    extra = sorted(got - set(want))
    for e, c, bad in extra[:MAX_REPORT]:
        errors.append("decision at %d (channel %d, bad %d) decides no answered engine write"
                      % (e, c, bad))
    return done, done_after


def main(argv):
    ap = argparse.ArgumentParser()
    ap.add_argument("record")
    ap.add_argument("--test", default="")
    ap.add_argument("--expect", action="append", default=[])
    ap.add_argument("--engine", default=None)
    args = ap.parse_args(argv[1:])
    rec = Record(args.record)
    blk = m.Block()
    try:
        blk.run(sorted(rec.events, key=lambda ev: (ev[0], ev[1])), rec.end)
    except m.ModelError as exc:
        print("bea_check %s: model cannot decide the run: %s" % (args.test, exc))
        print("TEST FAILED: %s (undecided)" % args.test)
        return 1
    errors = []
    compare(rec, blk, errors)
    figs = dict(blk.fig)
    if args.engine:
        figs["engine_spectra"] = check_engine(rec, args.engine, errors)
        figs["eng_decided"], figs["reset_decided"] = check_engine_decisions(rec, args.engine,
                                                                            errors)
        figs["eng_resets"] = len(rec.eng_resets)
    lat = latencies(rec, blk)
    figs["decisions"] = len(rec.dv)
    figs["lat_in_n"] = len(lat["in"])
    figs["lat_tap_n"] = len(lat["tap"])
    figs["tap_beats"] = rec.counts.get("WB", 0)
    # longest run of W beats on consecutive edges (one beat, two bins, per cycle)
    run = best = 0
    prev = None
    for edge in sorted(ev[0] for ev in rec.events if ev[2] == "beat"):
        run = run + 1 if prev is not None and edge == prev + 1 else 1
        best = max(best, run)
        prev = edge
    figs["w_run"] = best
    # W beats per 100 cycles from the first beat to the last (two bins per beat)
    beat_edges = sorted(ev[0] for ev in rec.events if ev[2] == "beat")
    figs["w_per_100"] = (100 * len(beat_edges) // (beat_edges[-1] - beat_edges[0] + 1)
                         if beat_edges else 0)
    figs["bins"] = rec.counts.get("S", 0)
    figs["apb"] = rec.counts.get("R", 0) + rec.counts.get("W", 0)
    # every processed spectrum decided at X + 9 (stream) or X + 10 (tap), measured
    for source, want in (("in", m.d.DEC_LAT_IN), ("tap", m.d.DEC_LAT_TAP)):
        bad_lat = [x for x in lat[source] if x != want]
        if bad_lat:
            errors.append("%s decision latency %s, specified %d" % (source, sorted(set(bad_lat)),
                                                                     want))
    if figs["lat_in_n"] + figs["lat_tap_n"] != len(blk.spectra):
        errors.append("%d processed spectra, %d strobes matched"
                      % (len(blk.spectra), figs["lat_in_n"] + figs["lat_tap_n"]))
    for spec in args.expect:
        for op in (">=", "<="):
            if op in spec:
                key, value = spec.split(op)
                if key not in figs:
                    errors.append("figure %s unknown" % key)
                elif op == ">=" and figs[key] < int(value):
                    errors.append("figure %s = %d, target >= %s" % (key, figs[key], value))
                elif op == "<=" and figs[key] > int(value):
                    errors.append("figure %s = %d, target <= %s" % (key, figs[key], value))
                break
        else:
            errors.append("unparsed target %s" % spec)
    keys = ("decisions", "good", "bad", "dropped", "lat_in_n", "lat_tap_n", "warn_rises",
            "alarm_rises", "thr_at", "thr_below", "seq_err", "outside", "overlap", "stray",
            "abandoned", "maxclr_taken", "reads", "writes", "slverr", "resets", "tap_beats",
            "w_run", "w_per_100", "bins", "bad_in", "bad_tap", "irq_rises")
    text = " ".join("%s=%d" % (k, figs[k]) for k in keys)
    if args.engine:
        text += " engine_spectra=%d eng_decided=%d eng_resets=%d reset_decided=%d" % (
            figs["engine_spectra"], figs["eng_decided"], figs["eng_resets"],
            figs["reset_decided"])
    if errors:
        # the test's figure targets are always shown, after the first mismatches
        shown = errors[:MAX_REPORT * 2] + [
            e for e in errors[MAX_REPORT * 2:] if e.startswith(("figure ", "unparsed target"))]
        for line in shown:
            print("bea_check %s: %s" % (args.test, line))
        print("bea_check %s: %s" % (args.test, text))
        print("TEST FAILED: %s" % args.test)
        return 1
    lat_text = ""
    for source in ("in", "tap"):
        if lat[source]:
            lat_text += " latency_%s=%d..%d" % (source, min(lat[source]), max(lat[source]))
    print("TEST PASSED: %s %s%s" % (args.test, text, lat_text))
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
