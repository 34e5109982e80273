#!/usr/bin/env python3
"""Sign-off figures of a make pnr run (arguments: run folder, default build/pnr; design name).
Fails on a missing report or section, an unrouted net, a router DRC violation, or negative
setup or hold slack at either corner (all paths, and the port paths apart); prints the figures
the README quotes."""
import glob
import re
import sys

CORNERS = ("slow", "fast")
# all paths, then the paths from the inputs and to the outputs (their minimum port delays)
CHECKS = ("setup", "hold", "in_setup", "in_hold", "out_setup", "out_hold")


def fail(msg):
    sys.exit(f"report_pnr: FAIL: {msg}")


def read(path):
    try:
        return open(path, encoding="utf-8", errors="replace").read()
    except OSError as err:
        fail(str(err))


def main(run, design):
    base = f"ihp-sg13g2/{design}/base"
    signoff = read(f"{run}/reports/{base}/6_usp_signoff.rpt")
    if not signoff.rstrip().endswith("end"):
        fail("6_usp_signoff.rpt is cut short")
    fig = {}
    for line in signoff.splitlines():
        words = line.split()
        if words[:1] == ["slack"] and len(words) == 4:
            # the sign is read from the text: a slack printed as -0.000 is negative
            fig[(words[1], words[2])] = (float(words[3]), words[3].startswith("-"))
        elif words[:1] == ["port_delays"] and len(words) == 2:
            fig["port_delays"] = words[1]
        elif len(words) >= 2 and words[0] in ("unrouted", "cells", "macros", "area", "die"):
            fig[words[0]] = [float(w) for w in words[1:]]
        elif words and words[0] != "end":
            fail(f"unparsed line in 6_usp_signoff.rpt: {line!r}")
    need = [(c, k) for c in CORNERS for k in CHECKS]
    need += ["port_delays", "unrouted", "cells", "macros", "area", "die"]
    missing = [str(k) for k in need if k not in fig]
    if missing:
        fail(f"6_usp_signoff.rpt lacks {', '.join(missing)}")

    # Router DRC: the violation list of the last detailed route and the router's own count.
    drc_text = read(f"{run}/reports/{base}/5_route_drc.rpt")
    drc = len(re.findall(r"^\s*violation type:", drc_text, re.M))
    route_log = read(f"{run}/logs/{base}/5_2_route.log")
    counts = re.findall(r"Number of violations = (\d+)", route_log)
    if not counts:
        fail("5_2_route.log has no router violation count")
    if int(counts[-1]) != drc:
        fail(f"router reports {counts[-1]} violations, 5_route_drc.rpt lists {drc}")
    util = re.findall(r"Design area ([\d.]+) um\^2 ([\d.]+)% utilization",
                      read(f"{run}/logs/{base}/6_report.log"))
    if not util:
        fail("6_report.log has no design area")
    runtime = 0.0
    for log in sorted(glob.glob(f"{run}/logs/{base}/[0-9]_*.log")):
        for stamp in re.findall(r"Elapsed time: ([\d:.]+)\[h:\]min:sec", read(log)):
            parts = [float(p) for p in stamp.split(":")]
            runtime += sum(v * 60 ** i for i, v in enumerate(reversed(parts)))
    grt_log = read(f"{run}/logs/{base}/5_1_grt.log")
    macro = re.findall(r"hold_macro: ([^,]+, [^,]+), worst hold at (\d+) macro inputs ([-\d.]+) ns",
                       grt_log)

    print(f"{'corner':8} {'setup WNS (ns)':>15} {'hold WNS (ns)':>14}   after detailed route,"
          " extracted")
    for corner in CORNERS:
        print(f"{corner:8} {fig[(corner, 'setup')][0]:+15.3f} {fig[(corner, 'hold')][0]:+14.3f}")
    for port, name in (("in", "from the inputs"), ("out", "to the outputs")):
        for corner in CORNERS:
            print(f"{corner:8} {fig[(corner, port + '_setup')][0]:+15.3f} "
                  f"{fig[(corner, port + '_hold')][0]:+14.3f}   paths {name}")
    for when, count, slack in macro:
        print(f"macro hold repair after global route, {when}: worst hold at {count} macro "
              f"inputs {float(slack):+.3f} ns (estimate, both corners)")
    die_x, die_y = fig["die"]
    print(f"cells {int(fig['cells'][0])} + {int(fig['macros'][0])} macros, "
          f"cell area {fig['area'][0]:.0f} um2, design area {float(util[-1][0]):.0f} um2 "
          f"({util[-1][1]} % utilization), die {die_x / 1000:.2f} x {die_y / 1000:.2f} mm")
    print(f"router DRC violations {drc}, unrouted nets {int(fig['unrouted'][0])}, "
          f"flow steps {runtime / 60:.0f} min")

    errors = []
    for corner in CORNERS:
        for check in CHECKS:
            slack, negative = fig[(corner, check)]
            if negative:
                errors.append(f"{check} slack {slack:+.3f} ns at {corner}")
    if fig["port_delays"] != "complete":
        errors.append("a port lacks its input or output delay")
    if drc:
        errors.append(f"{drc} router DRC violations")
    if fig["unrouted"][0]:
        errors.append(f"{int(fig['unrouted'][0])} unrouted nets")
    if errors:
        fail("; ".join(errors))
    print("report_pnr: PASS")


if __name__ == "__main__":
    main(sys.argv[1] if len(sys.argv) > 1 else "build/pnr",
         sys.argv[2] if len(sys.argv) > 2 else "usp_top")
