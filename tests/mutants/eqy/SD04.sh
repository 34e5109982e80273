#!/usr/bin/env bash
# Equivalence of mutant SD04 (reset value of the sdf_cmp comb registers): the original and the
# mutant sdf_cmp side by side on the same inputs from reset, every output (flags, compare
# boundary, decisions) equal in every cycle; proved
# by k-induction with the lemma that every register agrees except a comb register whose valid
# bit is 0 (it is read only with it). Usage: SD04.sh <repository> <mutant copy>.
set -eu
ROOT=$1
MUT=$2
WORK=$MUT/build/eqy_SD04
rm -rf "$WORK"
mkdir -p "$WORK"
sed -e 's/^module sdf_cmp (/module sdf_cmp_mut (/' "$MUT/rtl/sdf/sdf_cmp.v" > "$WORK/sdf_cmp_mut.v"
grep -q '^module sdf_cmp_mut (' "$WORK/sdf_cmp_mut.v"
cp "$ROOT/rtl/sdf/sdf_cmp.v" "$ROOT/rtl/sdf/include/sdf_defs.vh" "$WORK/"
cat > "$WORK/sdf_cmp_equiv.sv" <<'SV'
module sdf_cmp_equiv (
    input logic        clk,
    input logic        rst_n,
    input logic        regs_run,
    input logic [ 1:0] regs_ord,
    input logic [ 4:0] regs_ratio_m1,
    input logic [15:0] regs_thr_hi,
    input logic [15:0] regs_thr_lo,
    input logic [15:0] regs_hyst,
    input logic        cap_valid_q,
    input logic        cap_bit_q
);
  logic [7:0] flags_gold;
  logic [7:0] flags_mut;
  sdf_cmp u_gold (
      .clk, .rst_n, .regs_run, .regs_ord, .regs_ratio_m1, .regs_thr_hi, .regs_thr_lo,
      .regs_hyst, .cap_valid_q, .cap_bit_q, .cmp_hi_q(flags_gold[1]), .cmp_lo_q(flags_gold[0]),
      .cmp_bound_q(flags_gold[2]), .cmp_dec_q(flags_gold[3]), .cmp_hi_over_q(flags_gold[4]),
      .cmp_hi_under_q(flags_gold[5]), .cmp_lo_over_q(flags_gold[6]),
      .cmp_lo_under_q(flags_gold[7]));
  sdf_cmp_mut u_mut (
      .clk, .rst_n, .regs_run, .regs_ord, .regs_ratio_m1, .regs_thr_hi, .regs_thr_lo,
      .regs_hyst, .cap_valid_q, .cap_bit_q, .cmp_hi_q(flags_mut[1]), .cmp_lo_q(flags_mut[0]),
      .cmp_bound_q(flags_mut[2]), .cmp_dec_q(flags_mut[3]), .cmp_hi_over_q(flags_mut[4]),
      .cmp_hi_under_q(flags_mut[5]), .cmp_lo_over_q(flags_mut[6]),
      .cmp_lo_under_q(flags_mut[7]));
  logic past_valid;
  initial past_valid = 1'b0;
  always_ff @(posedge clk) past_valid <= 1'b1;
  // both start from reset; inputs, reset included, are free afterwards
  always_comb if (!past_valid) assume (!rst_n);
  p_equal :
  assert property (@(posedge clk) flags_gold == flags_mut);
  // lemma: the state agrees, except comb register st while its valid bit is 0
  logic [2:0] comb_agree;
  for (genvar st = 0; st < 3; st++) begin : g_st
    assign comb_agree[st] = !u_gold.cmp_c_vld_q[st] ||
        (u_gold.cmp_c_d_q[st*16+:16] == u_mut.cmp_c_d_q[st*16+:16]);
  end
  l_state :
  assert property (@(posedge clk)
      !rst_n || ((comb_agree == 3'b111) &&
                 ({u_gold.cmp_restart_q, u_gold.cmp_phase_q, u_gold.cmp_outs_q, u_gold.cmp_acc_q,
                   u_gold.cmp_tag_vld_q, u_gold.cmp_tag_bit0_q, u_gold.cmp_tag_bit_q,
                   u_gold.cmp_tag_last_q, u_gold.cmp_tag_mzero_q, u_gold.cmp_tag_cmpd_q,
                   u_gold.cmp_c_vld_q, u_gold.cmp_c_bit_q, u_gold.cmp_c_mzero_q,
                   u_gold.cmp_c_cmpd_q, u_gold.cmp_hist_q} ==
                  {u_mut.cmp_restart_q, u_mut.cmp_phase_q, u_mut.cmp_outs_q, u_mut.cmp_acc_q,
                   u_mut.cmp_tag_vld_q, u_mut.cmp_tag_bit0_q, u_mut.cmp_tag_bit_q,
                   u_mut.cmp_tag_last_q, u_mut.cmp_tag_mzero_q, u_mut.cmp_tag_cmpd_q,
                   u_mut.cmp_c_vld_q, u_mut.cmp_c_bit_q, u_mut.cmp_c_mzero_q,
                   u_mut.cmp_c_cmpd_q, u_mut.cmp_hist_q})));
endmodule
SV
cat > "$WORK/equiv.sby" <<'SBY'
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -I . sdf_cmp_equiv.sv sdf_cmp.v sdf_cmp_mut.v --top sdf_cmp_equiv
prep -top sdf_cmp_equiv

[files]
sdf_cmp_equiv.sv
sdf_cmp.v
sdf_cmp_mut.v
sdf_defs.vh
SBY
cd "$WORK"
sby -f equiv.sby -d run > sby.log 2>&1 || true
tail -5 sby.log
[ "$(awk 'NR==1{print $1}' run/status 2>/dev/null)" = PASS ]
