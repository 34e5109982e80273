#!/usr/bin/env python3
"""Line and branch coverage report of the RTL from a merged Verilator coverage file.

Reads the merged .dat file written by verilator_coverage, keeps the line and branch points of
the RTL sources, applies the exclusions file, checks the test plan's cover points and exits
non-zero when a goal is missed. Python 3 standard library only.
"""

import argparse
import re
import sys
from collections import defaultdict

SEP_FIELD = "\x01"
SEP_VALUE = "\x02"
KINDS = ("line", "branch")


def parse_dat(path):
    """Return a list of (fields, count) for every point of a Verilator coverage file."""
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for raw in handle:
            match = re.match(r"^C '(.*)' (\d+)\s*$", raw)
            if not match:
                continue
            fields = {}
            for item in match.group(1).split(SEP_FIELD):
                if SEP_VALUE in item:
                    key, value = item.split(SEP_VALUE, 1)
                    fields[key] = value
            points.append((fields, int(match.group(2))))
    return points


def parse_exclusions(path, errors):
    """Exclusion lines: <file> <line>[-<line>][/<arm>] [`anchor`] <reason>; '#' starts a comment.

    The optional anchor is text that the first line of the range must contain, so that an
    exclusion stops matching when the source moves under it.
    """
    rules = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.split("#", 1)[0].strip() if raw.lstrip().startswith("#") else raw.strip()
            if not text:
                continue
            parts = text.split(None, 2)
            where = f"{path}:{number}"
            if len(parts) < 2:
                errors.append(f"{where}: exclusion needs a file, a line or range and a reason")
                continue
            match = re.match(r"^(\d+)(?:-(\d+))?(?:/(\w+))?$", parts[1])
            if not match:
                errors.append(f"{where}: bad line or range '{parts[1]}'")
                continue
            reason = parts[2].strip() if len(parts) > 2 else ""
            anchor = None
            anchor_match = re.match(r"^`([^`]+)`\s*(.*)$", reason)
            if anchor_match:
                anchor, reason = anchor_match.group(1), anchor_match.group(2)
            if len(reason.split()) < 3:
                errors.append(f"{where}: exclusion of {parts[0]} {parts[1]} has no reason")
                continue
            first = int(match.group(1))
            last = int(match.group(2)) if match.group(2) else first
            if anchor is not None and not anchor_in_line(parts[0], first, anchor):
                errors.append(f"{where}: line {first} of {parts[0]} no longer reads `{anchor}`")
                continue
            rules.append({
                "where": where,
                "file": parts[0],
                "first": first,
                "last": last,
                "arm": match.group(3),
                "reason": reason,
                "matched": 0,
            })
    return rules


def anchor_in_line(path, line, anchor):
    """True when source line (1-based) of path contains the anchor text."""
    try:
        with open(path, encoding="utf-8") as handle:
            lines = handle.read().splitlines()
    except OSError:
        return False
    return 0 < line <= len(lines) and anchor in lines[line - 1]


def plan_cover_points(path):
    """Cover point names listed in the test plan: table rows that start with ``c_name``."""
    names = []
    with open(path, encoding="utf-8") as handle:
        for raw in handle:
            match = re.match(r"^``(c_\w+)``", raw)
            if match and match.group(1) not in names:
                names.append(match.group(1))
    return names


def pct(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dat", required=True, help="merged coverage file")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--testplan", help="test plan whose cover points are checked; without "
                        "it the report has line and branch points only")
    parser.add_argument("--rtl", nargs="+", required=True,
                        help="RTL source files to measure, as the simulator names them")
    parser.add_argument("--cover-module", default="usp_top_cover")
    parser.add_argument("--goal", type=float, default=90.0)
    parser.add_argument("--uncovered", help="write the uncovered points to this file")
    args = parser.parse_args()

    errors = []
    points = parse_dat(args.dat)
    if not points:
        print(f"coverage: no points in {args.dat}")
        return 1
    rules = parse_exclusions(args.exclusions, errors)

    # Points of the RTL, one per source location and arm, summed over instances and runs.
    merged = defaultdict(int)
    for fields, count in points:
        kind = fields.get("t", "")
        name = fields.get("f", "")
        if kind not in KINDS or name not in args.rtl:
            continue
        key = (name, int(fields.get("l", "0")), int(fields.get("n", "0")), kind,
               fields.get("o", ""), fields.get("S", ""))
        merged[key] += count

    # Exclusions: each must match at least one point, and none of its points may be hit.
    excluded = set()
    for rule in rules:
        for key, count in merged.items():
            name, line, _col, _kind, arm, _span = key
            if name != rule["file"] or not rule["first"] <= line <= rule["last"]:
                continue
            if rule["arm"] and rule["arm"] != arm:
                continue
            rule["matched"] += 1
            excluded.add(key)
            if count:
                errors.append(f"{rule['where']}: excluded point {name}:{line} {arm} was hit "
                              f"{count} times, so it is reachable")
        if rule["matched"] == 0:
            errors.append(f"{rule['where']}: exclusion {rule['file']} {rule['first']}-"
                          f"{rule['last']} matches no coverage point")

    per_file = defaultdict(lambda: {k: [0, 0] for k in KINDS})
    per_file_excl = defaultdict(int)
    uncovered = []
    for key, count in merged.items():
        name, line, col, kind, arm, span = key
        if key in excluded:
            per_file_excl[name] += 1
            _ = per_file[name]  # listed with its exclusions even when nothing else is left
            continue
        per_file[name][kind][1] += 1
        if count:
            per_file[name][kind][0] += 1
        else:
            uncovered.append(f"{name}:{line}:{col} {kind} {arm} lines {span}")

    # A file without procedural code (continuous assignments only) has no points; the make
    # fragment checks that every RTL file is compiled.
    no_points = [name for name in args.rtl if not any(key[0] == name for key in merged)]
    print(f"{'file':28} {'line':>16} {'branch':>16} {'both':>8} {'excl':>5}")
    total = {k: [0, 0] for k in KINDS}
    for name in sorted(per_file):
        row = per_file[name]
        cells = []
        for kind in KINDS:
            hit, count = row[kind]
            total[kind][0] += hit
            total[kind][1] += count
            cells.append(f"{hit:4}/{count:<4} {pct(hit, count):5.1f}%")
        both = pct(row["line"][0] + row["branch"][0], row["line"][1] + row["branch"][1])
        print(f"{name:28} {cells[0]:>16} {cells[1]:>16} {both:7.1f}% {per_file_excl[name]:5}")
    cells = [f"{total[k][0]:4}/{total[k][1]:<4} {pct(*total[k]):5.1f}%" for k in KINDS]
    both_hit = total["line"][0] + total["branch"][0]
    both_count = total["line"][1] + total["branch"][1]
    print(f"{'total':28} {cells[0]:>16} {cells[1]:>16} {pct(both_hit, both_count):7.1f}% "
          f"{sum(per_file_excl.values()):5}")
    for name in no_points:
        print(f"{name:28} no line or branch points (continuous assignments only)")
    for kind in KINDS:
        if pct(*total[kind]) < args.goal:
            errors.append(f"{kind} coverage {pct(*total[kind]):.1f}% is below {args.goal:g}%")

    if args.uncovered:
        with open(args.uncovered, "w", encoding="utf-8") as handle:
            handle.write("\n".join(sorted(uncovered)) + ("\n" if uncovered else ""))
        print(f"uncovered points: {len(uncovered)} (listed in {args.uncovered})")

    if not args.testplan:
        print("cover points: none (no test plan given)")
        for message in errors:
            print(f"coverage: FAIL: {message}")
        return 1 if errors else 0

    # Cover points of the test plan against the cover properties in the data.
    covers = defaultdict(int)
    for fields, count in points:
        if fields.get("page", "") == f"v_user/{args.cover_module}":
            covers[fields.get("o", "")] += count
    plan = plan_cover_points(args.testplan)
    if not plan:
        errors.append(f"{args.testplan}: no cover points listed")
    print(f"cover points ({len(plan)} in the test plan):")
    for name in plan:
        if name not in covers:
            errors.append(f"cover point {name} of the test plan is not in the coverage data")
            print(f"  MISSING {name}")
        elif covers[name] == 0:
            errors.append(f"cover point {name} never hit")
            print(f"  MISS    {name}")
        else:
            print(f"  hit     {name} ({covers[name]})")
    for name in sorted(set(covers) - set(plan)):
        errors.append(f"cover point {name} is not listed in the test plan")
    hit_count = sum(1 for n in plan if covers.get(n, 0))
    print(f"cover points hit: {hit_count}/{len(plan)}")

    for message in errors:
        print(f"coverage: FAIL: {message}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
