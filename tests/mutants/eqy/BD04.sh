#!/usr/bin/env bash
# Equivalence of mutant BD04 (reset value of bea_avg's avg_diff_a1_q): the original and the
# mutant side by side on the same inputs from reset; every output equal, the row data whenever
# a write select is set and the average whenever it is valid (they are read only then).
# k-induction with the lemmas that every other register agrees and the difference register
# from the first edge after reset (it is loaded every cycle). Usage: BD04.sh <repository>
# <mutant copy>.
set -eu
ROOT=$1
MUT=$2
WORK=$MUT/build/eqy_BD04
rm -rf "$WORK"
mkdir -p "$WORK"
sed -e 's/^module bea_avg (/module bea_avg_mut (/' "$MUT/rtl/bea/bea_avg.v" > "$WORK/bea_avg_mut.v"
grep -q '^module bea_avg_mut (' "$WORK/bea_avg_mut.v"
cp "$ROOT/rtl/bea/bea_avg.v" "$ROOT/rtl/bea/include/bea_defs.vh" "$WORK/"
cat > "$WORK/bea_avg_equiv.sv" <<'SV'
module bea_avg_equiv (
    input logic  clk,
    input logic  rst_n,
    input logic  top_frm_valid,
    input logic [   2:0] top_frm_chan,
    input logic  top_frm_bad,
    input logic [ 287:0] top_frm_energy,
    input logic [  63:0] top_frm_row,
    input logic [   7:0] regs_en,
    input logic  regs_maxclr_wr,
    input logic [   2:0] regs_maxclr_chan,
    input logic [   7:0] regs_maxclr_mask,
    input logic [2047:0] mem_band_cfg,
    input logic [ 287:0] mem_avg_row,
    input logic [ 287:0] mem_max_row
);
  logic [  63:0] g_avg_wr_sel;
  logic [  63:0] m_avg_wr_sel;
  logic [ 287:0] g_avg_wr_e;
  logic [ 287:0] m_avg_wr_e;
  logic [ 287:0] g_avg_wr_avg;
  logic [ 287:0] m_avg_wr_avg;
  logic [ 287:0] g_avg_wr_max;
  logic [ 287:0] m_avg_wr_max;
  logic [   7:0] g_avg_primed_q;
  logic [   7:0] m_avg_primed_q;
  logic [  63:0] g_avg_clr_q;
  logic [  63:0] m_avg_clr_q;
  logic  g_avg_out_valid_q;
  logic  m_avg_out_valid_q;
  logic [   2:0] g_avg_out_chan_q;
  logic [   2:0] m_avg_out_chan_q;
  logic  g_avg_out_bad_q;
  logic  m_avg_out_bad_q;
  logic [ 287:0] g_avg_out_avg_q;
  logic [ 287:0] m_avg_out_avg_q;
  logic [ 127:0] g_avg_out_sel;
  logic [ 127:0] m_avg_out_sel;
  bea_avg u_gold (.clk, .rst_n, .top_frm_valid, .top_frm_chan, .top_frm_bad, .top_frm_energy, .top_frm_row, .regs_en, .regs_maxclr_wr, .regs_maxclr_chan, .regs_maxclr_mask, .mem_band_cfg, .mem_avg_row, .mem_max_row, .avg_wr_sel(g_avg_wr_sel), .avg_wr_e(g_avg_wr_e), .avg_wr_avg(g_avg_wr_avg), .avg_wr_max(g_avg_wr_max), .avg_primed_q(g_avg_primed_q), .avg_clr_q(g_avg_clr_q), .avg_out_valid_q(g_avg_out_valid_q), .avg_out_chan_q(g_avg_out_chan_q), .avg_out_bad_q(g_avg_out_bad_q), .avg_out_avg_q(g_avg_out_avg_q), .avg_out_sel(g_avg_out_sel));
  bea_avg_mut u_mut (.clk, .rst_n, .top_frm_valid, .top_frm_chan, .top_frm_bad, .top_frm_energy, .top_frm_row, .regs_en, .regs_maxclr_wr, .regs_maxclr_chan, .regs_maxclr_mask, .mem_band_cfg, .mem_avg_row, .mem_max_row, .avg_wr_sel(m_avg_wr_sel), .avg_wr_e(m_avg_wr_e), .avg_wr_avg(m_avg_wr_avg), .avg_wr_max(m_avg_wr_max), .avg_primed_q(m_avg_primed_q), .avg_clr_q(m_avg_clr_q), .avg_out_valid_q(m_avg_out_valid_q), .avg_out_chan_q(m_avg_out_chan_q), .avg_out_bad_q(m_avg_out_bad_q), .avg_out_avg_q(m_avg_out_avg_q), .avg_out_sel(m_avg_out_sel));
  logic past_valid;
  logic past_rst_n;
  initial past_valid = 1'b0;
  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
    past_rst_n <= rst_n;
  end
  always_comb if (!past_valid) assume (!rst_n);
  p_outputs :
  assert property (@(posedge clk) {g_avg_wr_sel, g_avg_primed_q, g_avg_clr_q, g_avg_out_valid_q, g_avg_out_chan_q, g_avg_out_bad_q, g_avg_out_sel} == {m_avg_wr_sel, m_avg_primed_q, m_avg_clr_q, m_avg_out_valid_q, m_avg_out_chan_q, m_avg_out_bad_q, m_avg_out_sel});
  // row data are read only with their write selects, the average only with its valid
  p_avg_wr_avg :
  assert property (@(posedge clk) !(g_avg_wr_sel != 0) || g_avg_wr_avg == m_avg_wr_avg);
  p_avg_wr_max :
  assert property (@(posedge clk) !(g_avg_wr_sel != 0) || g_avg_wr_max == m_avg_wr_max);
  p_avg_wr_e :
  assert property (@(posedge clk) !(g_avg_wr_sel != 0) || g_avg_wr_e == m_avg_wr_e);
  p_avg_out_avg_q :
  assert property (@(posedge clk) !(g_avg_out_valid_q) || g_avg_out_avg_q == m_avg_out_avg_q);
  // lemmas: every other register agrees; the difference register agrees from the first edge
  // out of reset on (it is loaded every cycle)
  l_state :
  assert property (@(posedge clk) {u_gold.avg_bad_a1_q, u_gold.avg_chan_a1_q, u_gold.avg_clr_a1_q, u_gold.avg_clr_q, u_gold.avg_e_a1_q, u_gold.avg_max_a1_q, u_gold.avg_old_a1_q, u_gold.avg_out_bad_q, u_gold.avg_out_chan_q, u_gold.avg_out_row_q, u_gold.avg_out_valid_q, u_gold.avg_primed_a1_q, u_gold.avg_primed_q, u_gold.avg_shift_a1_q, u_gold.avg_valid_a1_q, u_gold.avg_wr_sel_q} ==
      {u_mut.avg_bad_a1_q, u_mut.avg_chan_a1_q, u_mut.avg_clr_a1_q, u_mut.avg_clr_q, u_mut.avg_e_a1_q, u_mut.avg_max_a1_q, u_mut.avg_old_a1_q, u_mut.avg_out_bad_q, u_mut.avg_out_chan_q, u_mut.avg_out_row_q, u_mut.avg_out_valid_q, u_mut.avg_primed_a1_q, u_mut.avg_primed_q, u_mut.avg_shift_a1_q, u_mut.avg_valid_a1_q, u_mut.avg_wr_sel_q});
  l_diff :
  assert property (@(posedge clk) !rst_n || !past_rst_n || u_gold.avg_diff_a1_q == u_mut.avg_diff_a1_q);
  l_out :
  assert property (@(posedge clk) !rst_n || !past_rst_n || u_gold.avg_out_avg_q == u_mut.avg_out_avg_q || !u_gold.avg_out_valid_q);
endmodule
SV
cat > "$WORK/equiv.sby" <<'SBY'
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -I . bea_avg_equiv.sv bea_avg.v bea_avg_mut.v --top bea_avg_equiv
prep -top bea_avg_equiv
flatten
opt -fast
setundef -anyseq

[files]
bea_avg_equiv.sv
bea_avg.v
bea_avg_mut.v
bea_defs.vh
SBY
cd "$WORK"
sby -f equiv.sby -d run > sby.log 2>&1 || true
tail -5 sby.log
[ "$(awk 'NR==1{print $1}' run/status 2>/dev/null)" = PASS ]
