// Formal wrapper of the two-rail error pair (lockstep comparator specification, section 6): on
// the fault-free comparator, with any vectors, compare enables, masks and self-tests, the pair
// is always a code word and no comparator fault is ever reported; a mismatch shown on the pair
// always comes with lsc_fatal. Twin: tb/checkers/lsc_tworail_formal_sva.sv.
module lsc_tworail_props (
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

  always @(posedge clk) begin
    if (rsync_rst_n) begin
      assert (err_p_q != err_n_q);
      assert (!err_fault_q);
      assert (!err_p_q || err_fatal_q);
      assert (u_err.err_mis_q == err_p_q);
    end
  end
endmodule
