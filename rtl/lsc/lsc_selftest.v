// Lockstep comparator self-test (lockstep comparator specification, sections 7 and 9.5): flips
// the chosen bit of every group in tree A's operand, then in tree B's, and checks that each
// tree and the cross-check saw it; the result is a FAIL bit per group.
module lsc_selftest #(
    parameter integer W = 181,
    parameter integer G = 7,
    // field g (16 bits, LSC_GEND_W) is the last bit of group g
    parameter [16*G-1:0] GROUP_END = {16'd180, 16'd161, 16'd155, 16'd154, 16'd96, 16'd95, 16'd57}
) (
    input  wire           clk,
    input  wire           rst_n,
    input  wire           regs_st_start,
    input  wire [8*G-1:0] regs_st_bit,
    input  wire [  G-1:0] cmp_mis_a_q,
    input  wire [  G-1:0] cmp_eq_b_q,
    input  wire [  G-1:0] cmp_dis,
    input  wire           err_dis_any,
    output wire [  W-1:0] st_flip_a,
    output wire [  W-1:0] st_flip_b,
    output wire           st_eval_a_q,
    output wire           st_eval_b_q,
    output reg            st_busy_q,
    output wire           st_done_q,
    output reg  [  G-1:0] st_fail_q
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "lsc_defs.vh"
  // verilator lint_on UNUSEDPARAM

  reg  [LSC_SEQ_W-1:0] st_seq_q;  // one-hot step, LSC_SEQ_INJ_A .. LSC_SEQ_DONE
  reg  [        G-1:0] st_pass_a_q;  // tree A and the cross-check saw the injection
  wire [        W-1:0] st_sel;  // the chosen bit of every group

  genvar grp;
  genvar bit_i;
  generate
    for (grp = 0; grp < G; grp = grp + 1) begin : g_grp
      localparam integer ST_HI = {16'd0, GROUP_END[LSC_GEND_W*grp+:LSC_GEND_W]};
      localparam integer ST_LO = (grp == 0) ? 0
          : {16'd0, GROUP_END[LSC_GEND_W*((grp == 0) ? 0 : grp - 1)+:LSC_GEND_W]} + 1;
      for (bit_i = ST_LO; bit_i <= ST_HI; bit_i = bit_i + 1) begin : g_bit
        localparam integer ST_OFS_I = bit_i - ST_LO;
        localparam [LSC_BIT_W-1:0] ST_OFS = ST_OFS_I[LSC_BIT_W-1:0];
        assign st_sel[bit_i] = (regs_st_bit[LSC_BIT_W*grp+:LSC_BIT_W] == ST_OFS);
      end
    end
  endgenerate

  // each tree has its own flip gates, so a stuck flip line shows as a tree disagreement
  assign st_flip_a   = {W{st_seq_q[LSC_SEQ_INJ_A]}} & st_sel;
  assign st_flip_b   = {W{st_seq_q[LSC_SEQ_INJ_B]}} & st_sel;

  // the tree flops hold the injection one step after it
  assign st_eval_a_q = st_seq_q[LSC_SEQ_INJ_B];
  assign st_eval_b_q = st_seq_q[LSC_SEQ_EVAL_B];
  assign st_done_q   = st_seq_q[LSC_SEQ_DONE];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_seq_q    <= {LSC_SEQ_W{1'b0}};
      st_busy_q   <= 1'b0;
      st_pass_a_q <= {G{1'b0}};
      st_fail_q   <= {G{1'b0}};
    end else begin
      st_seq_q  <= {st_seq_q[LSC_SEQ_W-2:0], regs_st_start};
      st_busy_q <= regs_st_start || st_seq_q[LSC_SEQ_INJ_A] || st_seq_q[LSC_SEQ_INJ_B];
      if (st_eval_a_q) begin
        st_pass_a_q <= cmp_mis_a_q & cmp_dis & {G{err_dis_any}};
      end
      if (st_eval_b_q) begin
        st_fail_q <= ~(st_pass_a_q & ~cmp_eq_b_q & cmp_dis &{G{err_dis_any}});
      end
    end
  end

endmodule
