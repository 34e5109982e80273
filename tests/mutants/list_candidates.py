#!/usr/bin/env python3
"""Mutation candidates: every RTL line that holds a statement or expression, tagged control or
datapath. Output: a header, then one line per candidate, "<file>:<line>\t<class>\t<text>", in
file order. Without --block: rtl/*.v and rtl/sdf/*.v (candidates.txt); with --block NAME: the
files of rtl/NAME/*.v of one companion block (candidates_NAME.txt), classified by its rules in
BLOCK_RULES.
Usage: list_candidates.py [--block NAME] [control|datapath] (no class: both classes)."""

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

# Sigma-delta front end: the same split. Control units, except their data-word moves (sample,
# payload, read and write words, the settings registers' values).
SDF_CONTROL_UNITS = {"sdf_regs", "sdf_fifo", "sdf_capture", "sdf_clkgen", "sdf_supervise",
                     "sdf_sync", "sdf_rst_sync", "sdf_top"}
SDF_DATA_WORD = re.compile(
    r"(_data\b|_data_|_data_q|_word|_flags\b|_chan\b|_w\b|_new\b|_rd_global|_prdata|_merged|"
    r"regs_new_|regs_df_ofs|regs_thr_|regs_cmp_hyst|regs_timeout|regs_stuck_n|regs_sdly|"
    r"regs_df_ratio|regs_df_shift|regs_df_ord|regs_cmp_ord|regs_cmp_ratio|regs_mclk_div|"
    r"regs_wmask|regs_w1c|regs_live\b|fmem_)")
# Valid, request, phase, window, slot, restart and flag logic inside the filter units.
SDF_CONTROL_WORD = re.compile(
    r"(_vld|valid|_req|_ack|_en\b|_en_|_run|_restart|_phase|_outs|_last\b|_slot|_emit|_first|"
    r"_fresh|_hi_q|_lo_q|_compare|_take|_cmpd|_mzero|_bit0|_evt|_started|rst_n|^if\b|"
    r"_tag_(vld|bit0|last|mzero|emit|first|cmpd))")
# Companion blocks: name -> (control units, data-word pattern inside them, control-word pattern
# inside the other units). Each block adds its own entry.
BLOCK_RULES = {}
# Lockstep comparator: the error rails, self-test, register bank, reset synchronizer and pair
# wiring are control, except their data-word moves (counter, captured count and groups, read
# and write words, bit offsets, the delayed input and output vectors); in the delay line and
# the trees, resets, enables, flips and the cross-check are control.
BLOCK_RULES["lsc"] = (
    {"lsc_err", "lsc_selftest", "lsc_regs", "lsc_rst_sync", "lsc_usp_pair"},
    re.compile(r"(_cnt_q|_cyc_q|_cyc\b|PRDATA|_rdata|_merged|_wmask|_w1c|_w\b|st_bit|first_cyc|"
               r"_grp_q|_in_dly|pair_in\b|_out\b|_vec)"),
    re.compile(r"(rst_n|rsync|_en\b|_en_|_flip|_dis\b|_dis_|_sel\b)"))
# Band-energy alarm: the stream, tap, level and register units are control, except their
# data-word moves (bins, beat data, read and write words, slot addresses); energy, average,
# storage and wrapper are datapath, except their valid, enable, close, flag and clear logic.
BLOCK_RULES["bea"] = (
    {"bea_in", "bea_axitap", "bea_level", "bea_regs", "bea_rst_sync", "bea_top"},
    re.compile(r"(_x0|_x1|_bin\b|_data|_wdata|prdata|_idx|_slot|_base|_stride|_merged|_word|"
               r"_energy|_avg_q|_rd_data)"),
    re.compile(r"(_valid|_vld|_en\b|_en_|_wr_en|_close|_ok\b|_ok_|_bad|_primed|_clr|_take|"
               r"rst_n|^if\b|_upd)"))
# Envelope demodulator: the sequencer, register bank, FIFOs, reset synchronizer and top are
# control units except their data-word moves (samples, payload words, read data, settings
# values); in the arithmetic and memory units, valid, strobe, first/last, phase, restart,
# saturation-flag and write-enable logic is control.
BLOCK_RULES["env"] = (
    {"env_seq", "env_regs", "env_in", "env_out", "env_rst_sync", "env_top"},
    re.compile(r"(_data\b|_data_|_data_q|_word|_flags_q|_x_q|_fhold|_prdata|_merged|_new\b|"
               r"_coef_new|_wr_data|_cfg_new|_dec_new|regs_mode|regs_prof|regs_nbp|regs_nlp|"
               r"regs_dm1|regs_shift|fmem_)"),
    re.compile(r"(valid|_en\b|_en_|_first|_last|_restart|_phase|_sat|_ld_|_go|_rd_q|rst_n|"
               r"_wr_q|_wr\b|_clamp|_hit|_gap|_cnt|_done)"))
# Branch conditions of a control unit are control whatever they test.
BRANCH = re.compile(r"^(if|else if|end else if)\b")

SKIP_START = re.compile(
    r"^((module|endmodule|input|output|inout|wire|reg|integer|genvar|localparam|parameter|"
    r"function|endfunction|generate|endgenerate|endcase|always)\b|`|\.|\)|//)")
SKIP_WHOLE = re.compile(r"^(begin|end|end else|end else begin|else begin|\};|\);|\(|"
                        r"end else begin : \w+|[\w']+: begin|default: begin|\w+ #\(|"
                        r"\w+ \w+ \()$")
CASE_LABEL = re.compile(r"^[\w']+:\s+(?!begin)")
OPENS = re.compile(r"^(if|else|end|case|for)\b")
ASSIGN_LHS = re.compile(r"^(?:assign\s+)?([A-Za-z_][\w\[\]{}:+\-*, ']*?)\s*(<=|=)(?!=)")


def classify(unit, subject):
    prefix = unit.split("_")[0]
    if prefix in BLOCK_RULES:
        control_units, data_word, control_word = BLOCK_RULES[prefix]
        if unit in control_units:
            data = data_word.search(subject) and not BRANCH.match(subject)
            return "datapath" if data else "control"
        return "control" if control_word.search(subject) else "datapath"
    if unit.startswith("sdf_"):
        if unit in SDF_CONTROL_UNITS:
            data = SDF_DATA_WORD.search(subject) and not BRANCH.match(subject)
            return "datapath" if data else "control"
        return "control" if SDF_CONTROL_WORD.search(subject) else "datapath"
    if unit in CONTROL_UNITS:
        return "datapath" if DATA_WORD.search(subject) else "control"
    return "control" if CONTROL_WORD.search(subject) else "datapath"


def candidates(block=None):
    if block is None:
        paths = sorted(glob.glob("rtl/*.v")) + sorted(glob.glob("rtl/sdf/*.v"))
    else:
        paths = sorted(glob.glob(f"rtl/{block}/*.v"))
    for path in paths:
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
                yield f"{path}:{num}", classify(unit, subject), text


HEADER = """# Generated by tests/mutants/list_candidates.py (list_candidates.py > candidates.txt); not to
# be edited by hand. The draws of tests/mutants/mutants.tsv were taken from it: the engine rows
# from an earlier run (their lines re-anchored in the table since), the sdf rows from this one."""


BLOCK_HEADER = """# Generated by tests/mutants/list_candidates.py (list_candidates.py --block {0} >
# candidates_{0}.txt); not to be edited by hand. The {0} rows of tests/mutants/mutants.tsv are
# drawn from it."""


def main():
    args = sys.argv[1:]
    block = None
    if args[:1] == ["--block"]:
        if len(args) < 2 or args[1] not in BLOCK_RULES:
            sys.exit(f"list_candidates.py: unknown block {args[1:2]}; known: {sorted(BLOCK_RULES)}")
        block = args[1]
        args = args[2:]
    want = args[0] if args else None
    print(HEADER if block is None else BLOCK_HEADER.format(block))
    for where, cls, text in candidates(block):
        if want is None or cls == want:
            print(f"{where}\t{cls}\t{text}")


if __name__ == "__main__":
    main()
