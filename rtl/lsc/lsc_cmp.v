// Lockstep comparator compare stage (lockstep comparator specification, sections 6 and 9.3):
// the two trees of every group and their cross-check. The trees share only the operand nets.
module lsc_cmp #(
    parameter integer W = 181,
    parameter integer G = 7,
    // field g (16 bits, LSC_GEND_W) is the last bit of group g
    parameter [16*G-1:0] GROUP_END = {16'd180, 16'd161, 16'd155, 16'd154, 16'd96, 16'd95, 16'd57}
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [W-1:0] dly_main,
    input  wire [W-1:0] lsc_shadow,
    input  wire [W-1:0] st_flip_a,
    input  wire [W-1:0] st_flip_b,
    output wire [G-1:0] cmp_mis_a_q,
    output wire [G-1:0] cmp_eq_b_q,
    output wire [G-1:0] cmp_dis
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "lsc_defs.vh"
  // verilator lint_on UNUSEDPARAM

  lsc_tree_xor #(
      .W        (W),
      .G        (G),
      .GROUP_END(GROUP_END)
  ) u_tree_xor (
      .clk       (clk),
      .rst_n     (rst_n),
      .dly_main  (dly_main),
      .lsc_shadow(lsc_shadow),
      .st_flip_a (st_flip_a),
      .txor_mis_q(cmp_mis_a_q)
  );

  lsc_tree_eq #(
      .W        (W),
      .G        (G),
      .GROUP_END(GROUP_END)
  ) u_tree_eq (
      .clk       (clk),
      .rst_n     (rst_n),
      .dly_main  (dly_main),
      .lsc_shadow(lsc_shadow),
      .st_flip_b (st_flip_b),
      .teq_eq_q  (cmp_eq_b_q)
  );

  // (mismatch A, equal B) is a two-rail pair per group: equal values mean the trees disagree.
  assign cmp_dis = cmp_mis_a_q ~^ cmp_eq_b_q;

endmodule
