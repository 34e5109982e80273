// Formal wrapper of the detection latency (lockstep comparator specification, sections 5 and
// 6): an active shadow sample of edge s that differs from the main sample of s - DELAY in a
// group enabled in the cycle after s sets lsc_fatal and the error pair to (1, 0) at s + 1
// (LSC_DET_LAT), whatever the self-test does. Twin: tb/checkers/lsc_latency_formal_sva.sv.
module lsc_latency_props (
    input logic           clk,
    input logic           rst_n,
    input logic [    5:0] lsc_main,
    input logic [    5:0] lsc_shadow,
    input logic           lsc_cmp_en,
    input logic           regs_en,
    input logic [    2:0] regs_gmask,
    input logic           regs_st_start,
    input logic [8*3-1:0] regs_st_bit
);
  `include "lsc_core.svh"

  // sample of edge s: its per-group difference and activity, flopped at s
  logic [G-1:0] diff_q;
  logic act_q;
  logic expect_q;  // at s + 1: the sample of s must show
  logic [G-1:0] diff_d;
  always @(*) begin
    diff_d[0] = (own_dly_q[DELAY-1][1:0] != lsc_shadow[1:0]);
    diff_d[1] = (own_dly_q[DELAY-1][3:2] != lsc_shadow[3:2]);
    diff_d[2] = (own_dly_q[DELAY-1][5:4] != lsc_shadow[5:4]);
  end
  always @(posedge clk or negedge rsync_rst_n) begin
    if (!rsync_rst_n) begin
      diff_q <= '0;
      act_q <= 1'b0;
      expect_q <= 1'b0;
    end else begin
      diff_q <= diff_d;
      act_q <= lsc_cmp_en && regs_en;
      expect_q <= act_q && |(diff_q & regs_gmask);
    end
  end

  always @(posedge clk) begin
    if (rsync_rst_n) begin
      assert (!expect_q || (err_fatal_q && err_p_q && !err_n_q));
      // a fatal latch, once set, holds
      assert (!$past(err_fatal_q) || err_fatal_q || !$past(rsync_rst_n));
    end
  end
endmodule
