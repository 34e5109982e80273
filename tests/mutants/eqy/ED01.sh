#!/usr/bin/env bash
# Equivalence of mutant ED01 (reset value of the env_hilbert centre-tap latch hil_i_q): the
# original and the mutant env_hilbert, each feeding its env_cordic (dem_cor_i is hil_i_q through
# env_demod), side by side on the same inputs from reset; the CORDIC outputs are equal in every
# cycle and hil_i_q once loaded, for every sequence the sequencer gives (envelope demodulator
# specification, 6.2: the CORDIC operands of a sample, cycle 12, follow its centre read, cycle
# 8). Every other env_hilbert output is combinational from the shared inputs. Proved by
# k-induction with the lemma that each CORDIC stage agrees while its valid bit is set.
# Usage: ED01.sh <repository> <mutant copy>.
set -eu
ROOT=$1
MUT=$2
WORK=$MUT/build/eqy_ED01
rm -rf "$WORK"
mkdir -p "$WORK"
sed -e 's/^module env_hilbert (/module env_hilbert_mut (/' "$MUT/rtl/env/env_hilbert.v" \
    > "$WORK/env_hilbert_mut.v"
grep -q '^module env_hilbert_mut (' "$WORK/env_hilbert_mut.v"
cp "$ROOT/rtl/env/env_hilbert.v" "$ROOT/rtl/env/env_cordic.v" "$ROOT/rtl/env/include/env_defs.vh" \
    "$WORK/"
cat > "$WORK/env_hil_equiv.sv" <<'SV'
module env_hil_equiv (
    input logic        clk,
    input logic        rst_n,
    input logic        seq_hil_rd_q,
    input logic [ 2:0] seq_hil_idx_q,
    input logic        seq_hil_i_rd_q,
    input logic [ 2:0] seq_chan_q,
    input logic [ 4:0] seq_wp_q,
    input logic [ 4:0] seq_cnt_q,
    input logic [15:0] smem_dl_data_a,
    input logic [15:0] smem_dl_data_b,
    input logic        dem_cor_valid,
    input logic [15:0] dem_cor_q
);
  logic [15:0] i_gold, i_mut;
  logic [64:0] comb_gold, comb_mut;
  logic [21:0] cor_gold, cor_mut;
  env_hilbert u_gold (
      .clk, .rst_n, .seq_hil_rd_q, .seq_hil_idx_q, .seq_hil_i_rd_q, .seq_chan_q, .seq_wp_q,
      .seq_cnt_q, .smem_dl_data_a, .smem_dl_data_b, .hil_rd_addr_a(comb_gold[7:0]),
      .hil_rd_addr_b(comb_gold[15:8]), .hil_dl_waddr(comb_gold[23:16]),
      .hil_diff(comb_gold[40:24]), .hil_coef(comb_gold[64:41]), .hil_i_q(i_gold));
  env_hilbert_mut u_mut (
      .clk, .rst_n, .seq_hil_rd_q, .seq_hil_idx_q, .seq_hil_i_rd_q, .seq_chan_q, .seq_wp_q,
      .seq_cnt_q, .smem_dl_data_a, .smem_dl_data_b, .hil_rd_addr_a(comb_mut[7:0]),
      .hil_rd_addr_b(comb_mut[15:8]), .hil_dl_waddr(comb_mut[23:16]),
      .hil_diff(comb_mut[40:24]), .hil_coef(comb_mut[64:41]), .hil_i_q(i_mut));
  env_cordic c_gold (
      .clk, .rst_n, .dem_cor_valid, .dem_cor_i(i_gold), .dem_cor_q, .cor_valid_q(cor_gold[0]),
      .cor_mag_q(cor_gold[20:1]), .cor_sat_q(cor_gold[21]));
  env_cordic c_mut (
      .clk, .rst_n, .dem_cor_valid, .dem_cor_i(i_mut), .dem_cor_q, .cor_valid_q(cor_mut[0]),
      .cor_mag_q(cor_mut[20:1]), .cor_sat_q(cor_mut[21]));
  logic past_valid, loaded_q;
  initial past_valid = 1'b0;
  always_ff @(posedge clk) past_valid <= 1'b1;
  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) loaded_q <= 1'b0;
    else if (seq_hil_i_rd_q) loaded_q <= 1'b1;
  always_comb begin
    if (!past_valid) assume (!rst_n);
    if (dem_cor_valid) assume (loaded_q);
  end
  p_equal :
  assert property (@(posedge clk) comb_gold == comb_mut && cor_gold == cor_mut &&
      (!loaded_q || i_gold == i_mut));
  logic [12:0] stage_ok;
  for (genvar s = 0; s <= 12; s++) begin : g_s
    if (s < 12) begin : g_y
      assign stage_ok[s] = !c_gold.cor_v_q[s] ||
          (c_gold.cor_x_q[s*24+:24] == c_mut.cor_x_q[s*24+:24] &&
           c_gold.cor_y_q[s*24+:24] == c_mut.cor_y_q[s*24+:24]);
    end else begin : g_x
      assign stage_ok[s] = !c_gold.cor_v_q[s] ||
          (c_gold.cor_x_q[s*24+:24] == c_mut.cor_x_q[s*24+:24]);
    end
  end
  l_state :
  assert property (@(posedge clk) !rst_n || (stage_ok == 13'h1FFF &&
      c_gold.cor_v_q == c_mut.cor_v_q && c_gold.cor_v_m1_q == c_mut.cor_v_m1_q &&
      c_gold.cor_v_m2_q == c_mut.cor_v_m2_q &&
      (!c_gold.cor_v_m1_q || (c_gold.cor_pp_lo_q == c_mut.cor_pp_lo_q &&
                               c_gold.cor_pp_hi_q == c_mut.cor_pp_hi_q)) &&
      (!c_gold.cor_v_m2_q || c_gold.cor_prod_q == c_mut.cor_prod_q)));
endmodule
SV
cat > "$WORK/equiv.sby" <<'SBY'
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -I . env_hil_equiv.sv env_hilbert.v env_hilbert_mut.v env_cordic.v --top env_hil_equiv
prep -top env_hil_equiv

[files]
env_hil_equiv.sv
env_hilbert.v
env_hilbert_mut.v
env_cordic.v
env_defs.vh
SBY
cd "$WORK"
sby -f equiv.sby -d run > sby.log 2>&1 || true
tail -5 sby.log
[ "$(awk 'NR==1{print $1}' run/status 2>/dev/null)" = PASS ]
