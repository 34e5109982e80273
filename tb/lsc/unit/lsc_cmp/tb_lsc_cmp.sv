// Unit bench of lsc_cmp: both trees and the cross-check for random operands with sparse
// differences and independent flips of each tree, in two configurations, against the model.
`timescale 1ns / 1ps
module tb_lsc_cmp;
  `include "lsc_unit_common.svh"
  `include "lsc_cmp_stim.svh"

  logic [G1-1:0] dut_mis1, dut_eq1, dut_dis1, ref_mis1, ref_eq1, ref_dis1;
  logic [G2-1:0] dut_mis2, dut_eq2, dut_dis2, ref_mis2, ref_eq2, ref_dis2;

  lsc_cmp #(
      .W(W1),
      .G(G1),
      .GROUP_END(GEND1)
  ) u_dut1 (
      .clk        (clk),
      .rst_n      (rst_n),
      .dly_main   (op_main[W1-1:0]),
      .lsc_shadow (op_shadow[W1-1:0]),
      .st_flip_a  (op_flip_a[W1-1:0]),
      .st_flip_b  (op_flip_b[W1-1:0]),
      .cmp_mis_a_q(dut_mis1),
      .cmp_eq_b_q (dut_eq1),
      .cmp_dis    (dut_dis1)
  );
  lsc_cmp #(
      .W(W2),
      .G(G2),
      .GROUP_END(GEND2)
  ) u_dut2 (
      .clk        (clk),
      .rst_n      (rst_n),
      .dly_main   (op_main),
      .lsc_shadow (op_shadow),
      .st_flip_a  (op_flip_a),
      .st_flip_b  (op_flip_b),
      .cmp_mis_a_q(dut_mis2),
      .cmp_eq_b_q (dut_eq2),
      .cmp_dis    (dut_dis2)
  );
  lsc_ref_cmp #(
      .W(W1),
      .G(G1),
      .GROUP_END(GEND1)
  ) u_ref1 (
      .clk        (clk),
      .rst_n      (rst_n),
      .dly_main   (op_main[W1-1:0]),
      .lsc_shadow (op_shadow[W1-1:0]),
      .st_flip_a  (op_flip_a[W1-1:0]),
      .st_flip_b  (op_flip_b[W1-1:0]),
      .cmp_mis_a_q(ref_mis1),
      .cmp_eq_b_q (ref_eq1),
      .cmp_dis    (ref_dis1)
  );
  lsc_ref_cmp #(
      .W(W2),
      .G(G2),
      .GROUP_END(GEND2)
  ) u_ref2 (
      .clk        (clk),
      .rst_n      (rst_n),
      .dly_main   (op_main),
      .lsc_shadow (op_shadow),
      .st_flip_a  (op_flip_a),
      .st_flip_b  (op_flip_b),
      .cmp_mis_a_q(ref_mis2),
      .cmp_eq_b_q (ref_eq2),
      .cmp_dis    (ref_dis2)
  );

  integer dis_seen;
  always @(negedge clk) begin
    check({dut_mis1, dut_eq1, dut_dis1} === {ref_mis1, ref_eq1, ref_dis1},
          "pair configuration differs from the model");
    check({dut_mis2, dut_eq2, dut_dis2} === {ref_mis2, ref_eq2, ref_dis2},
          "32-group configuration differs from the model");
    if (!rst_n)
      check(dut_dis2 == '0 && dut_mis2 == '0 && dut_eq2 == '1, "not a valid code in reset");
    dis_seen = dis_seen + $countones(dut_dis2);
  end

  initial begin
    integer k;
    unit_start("tb_lsc_cmp");
    dis_seen = 0;
    diff_pct = 30;
    rst_n = 1'b0;
    cycles(3);
    for (k = 0; k < 20; k = k + 1) begin
      @(negedge clk);
      rst_n = 1'b1;
      diff_pct = rand_range(0, 100);
      cycles(rand_range(50, 400));
      #2 rst_n = 1'b0;
      cycles(2);
    end
    check(dis_seen > 50, "too few tree disagreements drawn");
    unit_pass("tb_lsc_cmp");
  end
endmodule
