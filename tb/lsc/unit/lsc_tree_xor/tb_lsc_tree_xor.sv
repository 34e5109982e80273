// Unit bench of lsc_tree_xor: group flops of tree A for random operands with sparse differences
// and flips, in the pair's configuration and a 32-group one, against the model; reset value 0.
`timescale 1ns / 1ps
module tb_lsc_tree_xor;
  `include "lsc_unit_common.svh"
  `include "lsc_cmp_stim.svh"

  logic [G1-1:0] dut1;
  logic [G2-1:0] dut2;
  logic [G1-1:0] ref1;
  logic [G2-1:0] ref2;
  logic [G1-1:0] unused_eq1;
  logic [G2-1:0] unused_eq2;
  logic [G1-1:0] unused_dis1;
  logic [G2-1:0] unused_dis2;

  lsc_tree_xor #(
      .W(W1),
      .G(G1),
      .GROUP_END(GEND1)
  ) u_dut1 (
      .clk       (clk),
      .rst_n     (rst_n),
      .dly_main  (op_main[W1-1:0]),
      .lsc_shadow(op_shadow[W1-1:0]),
      .st_flip_a (op_flip_a[W1-1:0]),
      .txor_mis_q(dut1)
  );
  lsc_tree_xor #(
      .W(W2),
      .G(G2),
      .GROUP_END(GEND2)
  ) u_dut2 (
      .clk       (clk),
      .rst_n     (rst_n),
      .dly_main  (op_main),
      .lsc_shadow(op_shadow),
      .st_flip_a (op_flip_a),
      .txor_mis_q(dut2)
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
      .st_flip_b  ('0),
      .cmp_mis_a_q(ref1),
      .cmp_eq_b_q (unused_eq1),
      .cmp_dis    (unused_dis1)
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
      .st_flip_b  ('0),
      .cmp_mis_a_q(ref2),
      .cmp_eq_b_q (unused_eq2),
      .cmp_dis    (unused_dis2)
  );

  integer hits;
  always @(negedge clk) begin
    check(dut1 === ref1 && dut2 === ref2, $sformatf(
          "tree A %h %h, model %h %h", dut1, dut2, ref1, ref2));
    if (!rst_n) check(dut1 == '0 && dut2 == '0, "tree A flops not 0 in reset");
    hits = hits + $countones(dut2);
  end

  initial begin
    integer k;
    unit_start("tb_lsc_tree_xor");
    hits = 0;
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
    check(hits > 100, "too few group mismatches drawn");
    unit_pass("tb_lsc_tree_xor");
  end
endmodule
