#!/usr/bin/env bash
# Equivalence of mutant BD04 (reset value of bea_axitap's tap_tok_idx_q): the original and the
# mutant side by side on the same inputs from reset; every output equal, the beat number
# whenever its token is valid (it is read only with it). k-induction with the lemma that every
# other register agrees. Usage: BD04.sh <repository> <mutant copy>.
set -eu
ROOT=$1
MUT=$2
WORK=$MUT/build/eqy_BD04
rm -rf "$WORK"
mkdir -p "$WORK"
sed -e 's/^module bea_axitap (/module bea_axitap_mut (/' "$MUT/rtl/bea/bea_axitap.v" \
    > "$WORK/bea_axitap_mut.v"
grep -q '^module bea_axitap_mut (' "$WORK/bea_axitap_mut.v"
cp "$ROOT/rtl/bea/bea_axitap.v" "$ROOT/rtl/bea/include/bea_defs.vh" "$WORK/"
cat > "$WORK/bea_axitap_equiv.sv" <<'SV'
module bea_axitap_equiv (
    input logic  clk,
    input logic  rst_n,
    input logic [31:0] tap_awaddr,
    input logic [ 7:0] tap_awlen,
    input logic [ 2:0] tap_awsize,
    input logic [ 1:0] tap_awburst,
    input logic [ 3:0] tap_awid,
    input logic  tap_awvalid,
    input logic  tap_awready,
    input logic [31:0] tap_wdata,
    input logic [ 3:0] tap_wstrb,
    input logic  tap_wlast,
    input logic  tap_wvalid,
    input logic  tap_wready,
    input logic [ 1:0] tap_bresp,
    input logic [ 3:0] tap_bid,
    input logic  tap_bvalid,
    input logic  tap_bready,
    input logic [ 7:0] regs_en,
    input logic [ 7:0] regs_src,
    input logic  regs_tap_en,
    input logic [25:0] regs_tap_base,
    input logic [25:0] regs_tap_stride,
    input logic [ 3:0] regs_tap_chans
);
  logic  g_tap_b_hs;
  logic  m_tap_b_hs;
  logic  g_tap_tok_valid_q;
  logic  m_tap_tok_valid_q;
  logic  g_tap_tok_close_q;
  logic  m_tap_tok_close_q;
  logic [ 3:0] g_tap_tok_idx_q;
  logic [ 3:0] m_tap_tok_idx_q;
  logic [15:0] g_tap_tok_x0_q;
  logic [15:0] m_tap_tok_x0_q;
  logic [15:0] g_tap_tok_x1_q;
  logic [15:0] m_tap_tok_x1_q;
  logic [ 2:0] g_tap_tok_chan_q;
  logic [ 2:0] m_tap_tok_chan_q;
  logic  g_tap_tok_bad_q;
  logic  m_tap_tok_bad_q;
  logic  g_tap_tok_ok_q;
  logic  m_tap_tok_ok_q;
  logic  g_tap_outside_q;
  logic  m_tap_outside_q;
  logic  g_tap_overlap_q;
  logic  m_tap_overlap_q;
  logic  g_tap_stray_q;
  logic  m_tap_stray_q;
  bea_axitap u_gold (.clk, .rst_n, .tap_awaddr, .tap_awlen, .tap_awsize, .tap_awburst, .tap_awid, .tap_awvalid, .tap_awready, .tap_wdata, .tap_wstrb, .tap_wlast, .tap_wvalid, .tap_wready, .tap_bresp, .tap_bid, .tap_bvalid, .tap_bready, .regs_en, .regs_src, .regs_tap_en, .regs_tap_base, .regs_tap_stride, .regs_tap_chans, .tap_b_hs(g_tap_b_hs), .tap_tok_valid_q(g_tap_tok_valid_q), .tap_tok_close_q(g_tap_tok_close_q), .tap_tok_idx_q(g_tap_tok_idx_q), .tap_tok_x0_q(g_tap_tok_x0_q), .tap_tok_x1_q(g_tap_tok_x1_q), .tap_tok_chan_q(g_tap_tok_chan_q), .tap_tok_bad_q(g_tap_tok_bad_q), .tap_tok_ok_q(g_tap_tok_ok_q), .tap_outside_q(g_tap_outside_q), .tap_overlap_q(g_tap_overlap_q), .tap_stray_q(g_tap_stray_q));
  bea_axitap_mut u_mut (.clk, .rst_n, .tap_awaddr, .tap_awlen, .tap_awsize, .tap_awburst, .tap_awid, .tap_awvalid, .tap_awready, .tap_wdata, .tap_wstrb, .tap_wlast, .tap_wvalid, .tap_wready, .tap_bresp, .tap_bid, .tap_bvalid, .tap_bready, .regs_en, .regs_src, .regs_tap_en, .regs_tap_base, .regs_tap_stride, .regs_tap_chans, .tap_b_hs(m_tap_b_hs), .tap_tok_valid_q(m_tap_tok_valid_q), .tap_tok_close_q(m_tap_tok_close_q), .tap_tok_idx_q(m_tap_tok_idx_q), .tap_tok_x0_q(m_tap_tok_x0_q), .tap_tok_x1_q(m_tap_tok_x1_q), .tap_tok_chan_q(m_tap_tok_chan_q), .tap_tok_bad_q(m_tap_tok_bad_q), .tap_tok_ok_q(m_tap_tok_ok_q), .tap_outside_q(m_tap_outside_q), .tap_overlap_q(m_tap_overlap_q), .tap_stray_q(m_tap_stray_q));
  logic past_valid;
  initial past_valid = 1'b0;
  always_ff @(posedge clk) past_valid <= 1'b1;
  always_comb if (!past_valid) assume (!rst_n);
  p_outputs :
  assert property (@(posedge clk) {g_tap_b_hs, g_tap_tok_valid_q, g_tap_tok_close_q, g_tap_tok_x0_q, g_tap_tok_x1_q, g_tap_tok_chan_q, g_tap_tok_bad_q, g_tap_tok_ok_q, g_tap_outside_q, g_tap_overlap_q, g_tap_stray_q} == {m_tap_b_hs, m_tap_tok_valid_q, m_tap_tok_close_q, m_tap_tok_x0_q, m_tap_tok_x1_q, m_tap_tok_chan_q, m_tap_tok_bad_q, m_tap_tok_ok_q, m_tap_outside_q, m_tap_overlap_q, m_tap_stray_q});
  // the beat number is read only with its token (section 10.4)
  p_idx :
  assert property (@(posedge clk) !g_tap_tok_valid_q || g_tap_tok_idx_q == m_tap_tok_idx_q);
  // lemma: every register but tap_tok_idx_q agrees
  l_state :
  assert property (@(posedge clk) {u_gold.tap_tok_valid_q, u_gold.tap_tok_close_q, u_gold.tap_tok_x0_q, u_gold.tap_tok_x1_q, u_gold.tap_tok_chan_q, u_gold.tap_tok_bad_q, u_gold.tap_tok_ok_q, u_gold.tap_outside_q, u_gold.tap_overlap_q, u_gold.tap_stray_q, u_gold.tap_slot_q, u_gold.tap_aw_pend_q, u_gold.tap_out_cnt_q, u_gold.tap_trk_q, u_gold.tap_wopen_q, u_gold.tap_use_q, u_gold.tap_chan_q, u_gold.tap_bad_q, u_gold.tap_ok_q, u_gold.tap_beat_q, u_gold.tap_beat_val_q, u_gold.tap_beat_idx_q, u_gold.tap_beat_data_q, u_gold.tap_close_q, u_gold.tap_close_bad_q, u_gold.tap_close_ok_q, u_gold.tap_dec_chan} ==
      {u_mut.tap_tok_valid_q, u_mut.tap_tok_close_q, u_mut.tap_tok_x0_q, u_mut.tap_tok_x1_q, u_mut.tap_tok_chan_q, u_mut.tap_tok_bad_q, u_mut.tap_tok_ok_q, u_mut.tap_outside_q, u_mut.tap_overlap_q, u_mut.tap_stray_q, u_mut.tap_slot_q, u_mut.tap_aw_pend_q, u_mut.tap_out_cnt_q, u_mut.tap_trk_q, u_mut.tap_wopen_q, u_mut.tap_use_q, u_mut.tap_chan_q, u_mut.tap_bad_q, u_mut.tap_ok_q, u_mut.tap_beat_q, u_mut.tap_beat_val_q, u_mut.tap_beat_idx_q, u_mut.tap_beat_data_q, u_mut.tap_close_q, u_mut.tap_close_bad_q, u_mut.tap_close_ok_q, u_mut.tap_dec_chan});
endmodule
SV
cat > "$WORK/equiv.sby" <<'SBY'
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -I . bea_axitap_equiv.sv bea_axitap.v bea_axitap_mut.v --top bea_axitap_equiv
prep -top bea_axitap_equiv
flatten
opt -fast
setundef -anyseq

[files]
bea_axitap_equiv.sv
bea_axitap.v
bea_axitap_mut.v
bea_defs.vh
SBY
cd "$WORK"
sby -f equiv.sby -d run > sby.log 2>&1 || true
tail -5 sby.log
[ "$(awk 'NR==1{print $1}' run/status 2>/dev/null)" = PASS ]
