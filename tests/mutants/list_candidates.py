#!/usr/bin/env python3
"""Mutation candidates: every RTL line that holds a statement or expression, tagged control or
datapath. Output: one line per candidate, "<file>:<line>\t<class>\t<text>", in file order.
Usage: list_candidates.py [control|datapath] (no argument: both classes)."""

import glob
import re
import sys

# Units whose statements are control (FSMs, handshakes, counters, flags), except data-word moves.
CONTROL_UNITS = {"usp_ctrl", "usp_loader", "usp_validate", "usp_seq", "usp_axi_rd", "usp_axi_wr"}
DATA_WORD = re.compile(r"(_data\b|_data_|_wdata|_rdata|seq_ir_q|ldr_asm_q|ldr_buf[01]_q)")
# Enable, valid, pointer, flag and pipeline-control logic inside the datapath units.
CONTROL_WORD = re.compile(
    r"(_en\b|_en_|_we\b|_ptr|_vld|valid|_sat_q|_cap_|_acc_e\d|_src_e|_op_e1|_wr_e1|_clamp_e1|"
    r"_hit|rsync|rst_n|_meta|_shift_e|_is_ld|_is_st|_acc_d|_src_d|_cap_d|_op_d|_am_d|"
    r"_sel_d|_wsrc_d|imem_en|coef_en)")

SKIP_START = re.compile(
    r"^(module|endmodule|input|output|inout|wire|reg|integer|genvar|localparam|parameter|"
    r"function|endfunction|generate|endgenerate|endcase|always|`|\.|\)|//)")
SKIP_WHOLE = re.compile(r"^(begin|end|end else|end else begin|else begin|\};|\);|\(|"
                        r"end else begin : \w+|[\w']+: begin|default: begin|\w+ #\(|"
                        r"\w+ \w+ \()$")
CASE_LABEL = re.compile(r"^[\w']+:\s+(?!begin)")
OPENS = re.compile(r"^(if|else|end|case|for)\b")
ASSIGN_LHS = re.compile(r"^(?:assign\s+)?([A-Za-z_][\w\[\]{}:+\-*, ']*?)\s*(<=|=)(?!=)")


def candidates():
    for path in sorted(glob.glob("rtl/*.v")):
        unit = path.split("/")[-1][:-2]
        in_macro = False
        subject = ""
        pending = False  # inside a statement that spans lines
        with open(path) as src:
            for num, raw in enumerate(src, 1):
                text = raw.rstrip("\n")
                line = text.strip()
                if line.startswith("`ifdef USP_SRAM_MACRO"):
                    in_macro = True
                elif line.startswith("`else") or line.startswith("`endif"):
                    in_macro = False
                code = line.split("//")[0].strip()
                if in_macro or not code or SKIP_START.match(code) or SKIP_WHOLE.match(code):
                    pending = pending and not code.endswith(";")
                    continue
                if not pending:
                    stmt = CASE_LABEL.sub("", code)
                    lhs = ASSIGN_LHS.match(stmt)
                    subject = lhs.group(1) if lhs else stmt
                    pending = not OPENS.match(stmt) and not stmt.endswith(";")
                else:
                    pending = not code.endswith(";")
                if unit in CONTROL_UNITS:
                    cls = "datapath" if DATA_WORD.search(subject) else "control"
                else:
                    cls = "control" if CONTROL_WORD.search(subject) else "datapath"
                yield f"{path}:{num}", cls, text


def main():
    want = sys.argv[1] if len(sys.argv) > 1 else None
    for where, cls, text in candidates():
        if want is None or cls == want:
            print(f"{where}\t{cls}\t{text}")


if __name__ == "__main__":
    main()
