// Formal wrapper of the self-test (lockstep comparator specification, section 7): while the
// shadow vector equals the delayed main one (no real mismatch), self-tests started at any time
// with any in-range bit offsets never raise lsc_fatal, never move the error pair off (0, 1) and
// always end with every group passing. Twin: tb/checkers/lsc_selftest_formal_sva.sv.
module lsc_selftest_props (
    input logic           clk,
    input logic           rst_n,
    input logic [    5:0] lsc_main,
    input logic           lsc_cmp_en,
    input logic           regs_en,
    input logic [    2:0] regs_gmask,
    input logic           regs_st_start,
    input logic [8*3-1:0] regs_st_bit
);
  logic [5:0] lsc_shadow;
  `include "lsc_core.svh"

  // the shadow side is the main one DELAY samples later
  assign lsc_shadow = own_dly_q[DELAY-1];

  always @(posedge clk) begin
    if (rsync_rst_n) begin
      assert (!err_fatal_q);
      assert (!err_p_q && err_n_q);
      assert (!st_done_q || st_fail_q == '0);
    end
  end
endmodule
