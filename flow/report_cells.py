#!/usr/bin/env python3
"""Cell-count report of the trimmed and all-ones builds and of the sigma-delta front end from the
Yosys stat files of make elab. Prints the flattened totals and the two crossbars per build; a
missing section is an error."""
import re
import sys

def cells(path):
    try:
        text = open(path, encoding="utf-8").read()
    except OSError as err:
        sys.exit(f"report_cells: {err}")
    match = re.search(r"^\s+(\d+) cells$", text, re.M)
    if not match:
        sys.exit(f"report_cells: no cell count in {path}")
    return int(match.group(1))

def main(build):
    print(f"{'build':8} {'usp_top (flat)':>15} {'usp_xbar_rd':>12} {'usp_xbar_wr':>12}")
    for mask in ("trimmed", "full"):
        top = cells(f"{build}/{mask}.cells.txt")
        xrd = cells(f"{build}/{mask}.usp_xbar_rd.cells.txt")
        xwr = cells(f"{build}/{mask}.usp_xbar_wr.cells.txt")
        print(f"{mask:8} {top:15d} {xrd:12d} {xwr:12d}")
    print(f"{'sdf':8} {cells(f'{build}/sdf.cells.txt'):15d}   (sdf_top, flat)")

if __name__ == "__main__":
    main(sys.argv[1] if len(sys.argv) > 1 else "build/elab")
