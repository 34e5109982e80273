// Unit bench of lsc_selftest: start pulses (never while the model is busy, as the register bank
// guarantees) with random in-range bit offsets and random tree results; flips, evaluation flags,
// busy, done and FAIL against the model in every cycle, in two configurations.
`timescale 1ns / 1ps
module tb_lsc_selftest;
  `include "lsc_unit_common.svh"
  `include "lsc_cmp_stim.svh"

  logic start;
  logic [8*G2-1:0] st_bit;
  logic [G2-1:0] mis_a;
  logic [G2-1:0] eq_b;
  logic [G2-1:0] dis;
  logic [W1-1:0] dut_fa1, dut_fb1, ref_fa1, ref_fb1;
  logic [W2-1:0] dut_fa2, dut_fb2, ref_fa2, ref_fb2;
  logic [G1-1:0] dut_fail1, ref_fail1;
  logic [G2-1:0] dut_fail2, ref_fail2;
  logic [4:0] dut_ctl1, ref_ctl1, dut_ctl2, ref_ctl2;  // eval_a, eval_b, busy, done, 0

  logic dis_any_bad;  // the OR input of the self-test disagrees with the groups now and then
  logic dis_any1;
  logic dis_any2;
  assign dis = ~(mis_a ^ eq_b);
  assign dis_any1 = (|dis[G1-1:0]) ^ dis_any_bad;
  assign dis_any2 = (|dis) ^ dis_any_bad;

  lsc_selftest #(
      .W(W1),
      .G(G1),
      .GROUP_END(GEND1)
  ) u_dut1 (
      .clk          (clk),
      .rst_n        (rst_n),
      .regs_st_start(start),
      .regs_st_bit  (st_bit[8*G1-1:0]),
      .cmp_mis_a_q  (mis_a[G1-1:0]),
      .cmp_eq_b_q   (eq_b[G1-1:0]),
      .cmp_dis      (dis[G1-1:0]),
      .err_dis_any  (dis_any1),
      .st_flip_a    (dut_fa1),
      .st_flip_b    (dut_fb1),
      .st_eval_a_q  (dut_ctl1[4]),
      .st_eval_b_q  (dut_ctl1[3]),
      .st_busy_q    (dut_ctl1[2]),
      .st_done_q    (dut_ctl1[1]),
      .st_fail_q    (dut_fail1)
  );
  lsc_ref_selftest #(
      .W(W1),
      .G(G1),
      .GROUP_END(GEND1)
  ) u_ref1 (
      .clk          (clk),
      .rst_n        (rst_n),
      .regs_st_start(start),
      .regs_st_bit  (st_bit[8*G1-1:0]),
      .cmp_mis_a_q  (mis_a[G1-1:0]),
      .cmp_eq_b_q   (eq_b[G1-1:0]),
      .cmp_dis      (dis[G1-1:0]),
      .err_dis_any  (dis_any1),
      .st_flip_a    (ref_fa1),
      .st_flip_b    (ref_fb1),
      .st_eval_a_q  (ref_ctl1[4]),
      .st_eval_b_q  (ref_ctl1[3]),
      .st_busy_q    (ref_ctl1[2]),
      .st_done_q    (ref_ctl1[1]),
      .st_fail_q    (ref_fail1)
  );
  lsc_selftest #(
      .W(W2),
      .G(G2),
      .GROUP_END(GEND2)
  ) u_dut2 (
      .clk          (clk),
      .rst_n        (rst_n),
      .regs_st_start(start),
      .regs_st_bit  (st_bit),
      .cmp_mis_a_q  (mis_a),
      .cmp_eq_b_q   (eq_b),
      .cmp_dis      (dis),
      .err_dis_any  (dis_any2),
      .st_flip_a    (dut_fa2),
      .st_flip_b    (dut_fb2),
      .st_eval_a_q  (dut_ctl2[4]),
      .st_eval_b_q  (dut_ctl2[3]),
      .st_busy_q    (dut_ctl2[2]),
      .st_done_q    (dut_ctl2[1]),
      .st_fail_q    (dut_fail2)
  );
  lsc_ref_selftest #(
      .W(W2),
      .G(G2),
      .GROUP_END(GEND2)
  ) u_ref2 (
      .clk          (clk),
      .rst_n        (rst_n),
      .regs_st_start(start),
      .regs_st_bit  (st_bit),
      .cmp_mis_a_q  (mis_a),
      .cmp_eq_b_q   (eq_b),
      .cmp_dis      (dis),
      .err_dis_any  (dis_any2),
      .st_flip_a    (ref_fa2),
      .st_flip_b    (ref_fb2),
      .st_eval_a_q  (ref_ctl2[4]),
      .st_eval_b_q  (ref_ctl2[3]),
      .st_busy_q    (ref_ctl2[2]),
      .st_done_q    (ref_ctl2[1]),
      .st_fail_q    (ref_fail2)
  );
  assign dut_ctl1[0] = 1'b0;
  assign ref_ctl1[0] = 1'b0;
  assign dut_ctl2[0] = 1'b0;
  assign ref_ctl2[0] = 1'b0;

  function automatic integer gsize(input integer g, input logic [G2*16-1:0] gend);
    gsize = int'(gend[16*g+:16]) + 1 - ((g == 0) ? 0 : int'(gend[16*(g-1)+:16]) + 1);
  endfunction

  integer starts;
  integer fails;
  integer pass_pct;
  always @(negedge clk) begin
    integer g;
    check({dut_fa1, dut_fb1, dut_ctl1, dut_fail1} === {ref_fa1, ref_fb1, ref_ctl1, ref_fail1},
          "pair configuration differs from the model");
    check({dut_fa2, dut_fb2, dut_ctl2, dut_fail2} === {ref_fa2, ref_fb2, ref_ctl2, ref_fail2},
          "32-group configuration differs from the model");
    if (ref_ctl2[1]) fails = fails + (|ref_fail2);
    // tree results: mostly what a sound comparator shows for the injections, else random
    for (g = 0; g < G2; g = g + 1) begin
      if (int'($urandom % 100) < pass_pct) begin
        mis_a[g] <= |ref_fa2 ? 1'b1 : 1'b0;
        eq_b[g]  <= |ref_fb2 ? 1'b0 : ~(|ref_fa2);
      end else begin
        mis_a[g] <= 1'($urandom);
        eq_b[g]  <= 1'($urandom);
      end
    end
    dis_any_bad <= ($urandom % 20) == 0;
    // start only while the model is idle; offsets stay between starts
    start <= 1'b0;
    if (!ref_ctl2[2] && !start && rst_n && ($urandom % 6) == 0) begin
      start <= 1'b1;
      starts = starts + 1;
    end else if (!ref_ctl2[2] && !start) begin
      for (g = 0; g < G2; g = g + 1)
      st_bit[8*g+:8] <= 8'(rand_range(
          0,
          ((g < G1) ? ((gsize(
              g, GEND1
          ) < gsize(
              g, GEND2
          )) ? gsize(
              g, GEND1
          ) : gsize(
              g, GEND2
          )) : gsize(
              g, GEND2)) - 1
      ));
    end
  end

  initial begin
    integer k;
    unit_start("tb_lsc_selftest");
    starts = 0;
    fails = 0;
    pass_pct = 90;
    start = 1'b0;
    dis_any_bad = 1'b0;
    st_bit = '0;
    mis_a = '0;
    eq_b = '1;
    rst_n = 1'b0;
    cycles(3);
    for (k = 0; k < 30; k = k + 1) begin
      @(negedge clk);
      rst_n = 1'b1;
      pass_pct = rand_range(50, 100);
      cycles(rand_range(20, 200));
      #2 rst_n = 1'b0;
      cycles(rand_range(1, 3));
    end
    check(starts > 100 && fails > 10, "too few self-tests or failing ones drawn");
    unit_pass("tb_lsc_selftest");
  end
endmodule
