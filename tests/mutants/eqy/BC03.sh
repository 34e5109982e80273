#!/usr/bin/env bash
# Equivalence of mutant BC03 (reset value of bea_energy's en_res_ok_q): the original and the
# mutant side by side on the same inputs from reset; the result valid and every result field
# equal whenever the result is valid (ok is read only with valid, section 10.1). k-induction
# with the lemma that every other register agrees. Usage: BC03.sh <repository> <mutant copy>.
set -eu
ROOT=$1
MUT=$2
WORK=$MUT/build/eqy_BC03
rm -rf "$WORK"
mkdir -p "$WORK"
sed -e 's/^module bea_energy (/module bea_energy_mut (/' "$MUT/rtl/bea/bea_energy.v" \
    > "$WORK/bea_energy_mut.v"
grep -q '^module bea_energy_mut (' "$WORK/bea_energy_mut.v"
cp "$ROOT/rtl/bea/bea_energy.v" "$ROOT/rtl/bea/include/bea_defs.vh" "$WORK/"
cat > "$WORK/bea_energy_equiv.sv" <<'SV'
module bea_energy_equiv (
    input logic          clk,
    input logic          rst_n,
    input logic          tok_valid,
    input logic          tok_close,
    input logic [   3:0] tok_idx,
    input logic [  15:0] tok_x0,
    input logic [  15:0] tok_x1,
    input logic [   2:0] tok_chan,
    input logic          tok_bad,
    input logic          tok_ok,
    input logic [2047:0] mem_band_cfg
);
  logic [292:0] gold;
  logic [292:0] mut;
  bea_energy u_gold (
      .clk, .rst_n, .tok_valid, .tok_close, .tok_idx, .tok_x0, .tok_x1, .tok_chan, .tok_bad,
      .tok_ok, .mem_band_cfg, .en_res_valid_q(gold[292]), .en_res_chan_q(gold[291:289]),
      .en_res_bad_q(gold[288]), .en_res_ok_q(gold[287]), .en_res_energy_q());
  bea_energy_mut u_mut (
      .clk, .rst_n, .tok_valid, .tok_close, .tok_idx, .tok_x0, .tok_x1, .tok_chan, .tok_bad,
      .tok_ok, .mem_band_cfg, .en_res_valid_q(mut[292]), .en_res_chan_q(mut[291:289]),
      .en_res_bad_q(mut[288]), .en_res_ok_q(mut[287]), .en_res_energy_q());
  logic past_valid;
  initial past_valid = 1'b0;
  always_ff @(posedge clk) past_valid <= 1'b1;
  always_comb if (!past_valid) assume (!rst_n);
  p_valid :
  assert property (@(posedge clk) gold[292] == mut[292]);
  p_fields :
  assert property (@(posedge clk) !gold[292] || gold[292:287] == mut[292:287]);
  p_energy :
  assert property (@(posedge clk) u_gold.en_res_energy_q == u_mut.en_res_energy_q);
  // lemma: every register but en_res_ok_q agrees
  l_state :
  assert property (@(posedge clk) {u_gold.en_res_valid_q, u_gold.en_res_chan_q, u_gold.en_res_bad_q, u_gold.en_res_energy_q, u_gold.en_mag0_e1_q, u_gold.en_mag1_e1_q, u_gold.en_in0_e1_q, u_gold.en_in1_e1_q, u_gold.en_hh0_e2_q, u_gold.en_hl0_e2_q, u_gold.en_ll0_e2_q, u_gold.en_hh1_e2_q, u_gold.en_hl1_e2_q, u_gold.en_ll1_e2_q, u_gold.en_in0_e2_q, u_gold.en_in1_e2_q, u_gold.en_sq0_e3_q, u_gold.en_sq1_e3_q, u_gold.en_in0_e3_q, u_gold.en_in1_e3_q, u_gold.en_part_e4_q, u_gold.en_acc_q, u_gold.en_close_q, u_gold.en_chan_q, u_gold.en_bad_q, u_gold.en_ok_q} ==
      {u_mut.en_res_valid_q, u_mut.en_res_chan_q, u_mut.en_res_bad_q, u_mut.en_res_energy_q, u_mut.en_mag0_e1_q, u_mut.en_mag1_e1_q, u_mut.en_in0_e1_q, u_mut.en_in1_e1_q, u_mut.en_hh0_e2_q, u_mut.en_hl0_e2_q, u_mut.en_ll0_e2_q, u_mut.en_hh1_e2_q, u_mut.en_hl1_e2_q, u_mut.en_ll1_e2_q, u_mut.en_in0_e2_q, u_mut.en_in1_e2_q, u_mut.en_sq0_e3_q, u_mut.en_sq1_e3_q, u_mut.en_in0_e3_q, u_mut.en_in1_e3_q, u_mut.en_part_e4_q, u_mut.en_acc_q, u_mut.en_close_q, u_mut.en_chan_q, u_mut.en_bad_q, u_mut.en_ok_q});
endmodule
SV
cat > "$WORK/equiv.sby" <<'SBY'
[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -I . bea_energy_equiv.sv bea_energy.v bea_energy_mut.v --top bea_energy_equiv
prep -top bea_energy_equiv
flatten
opt -fast
setundef -anyseq

[files]
bea_energy_equiv.sv
bea_energy.v
bea_energy_mut.v
bea_defs.vh
SBY
cd "$WORK"
sby -f equiv.sby -d run > sby.log 2>&1 || true
tail -5 sby.log
[ "$(awk 'NR==1{print $1}' run/status 2>/dev/null)" = PASS ]
