// Unit bench of lsc_err: random tree results (mostly a valid two-rail code, sometimes a
// disagreement), enable and mask copies (mostly complementary), compare enable and evaluation
// flags; every output against the model in every cycle, the live counter to within one sample;
// the counter's saturation from a deposited value near 2^32 - 1.
`timescale 1ns / 1ps
module tb_lsc_err;
  `include "lsc_unit_common.svh"

  localparam integer G = 7;

  logic lsc_cmp_en;
  logic regs_en;
  logic regs_en_n;
  logic [G-1:0] regs_gmask;
  logic [G-1:0] regs_gmask_n;
  logic [G-1:0] cmp_mis_a_q;
  logic [G-1:0] cmp_eq_b_q;
  logic [G-1:0] cmp_dis;
  logic st_eval_a_q;
  logic st_eval_b_q;
  logic dut_act, dut_p, dut_n, dut_fatal, dut_mis, dut_fault;
  logic [G-1:0] dut_grp;
  logic [31:0] dut_cyc, dut_cnt;
  logic dut_mis_st, ref_mis_st;
  logic [G-1:0] dut_gst, ref_gst, dut_fgrp, ref_fgrp;
  logic [31:0] dut_fcyc, ref_fcyc;
  logic mis_clr;
  logic [G-1:0] gst_clr;
  logic dut_dis_any, ref_dis_any;
  logic ref_act, ref_p, ref_n, ref_fatal, ref_mis, ref_fault;
  logic [G-1:0] ref_grp;
  logic [31:0] ref_cyc, ref_cnt;
  integer fault_pct;
  integer mis_pct;
  integer en_pct;

  assign cmp_dis = ~(cmp_mis_a_q ^ cmp_eq_b_q);
  // the internal mismatch pulse, its groups and count (specification, section 6)
  assign dut_mis = u_dut.err_mis_q;
  assign dut_grp = u_dut.err_grp_q;
  assign dut_cyc = u_dut.err_cyc_q;
  assign ref_mis = u_ref.err_mis_q;
  assign ref_grp = u_ref.err_grp_q;
  assign ref_cyc = u_ref.err_cyc_q;

  lsc_err #(
      .G(G)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .lsc_cmp_en      (lsc_cmp_en),
      .regs_en         (regs_en),
      .regs_en_n       (regs_en_n),
      .regs_gmask      (regs_gmask),
      .regs_gmask_n    (regs_gmask_n),
      .cmp_mis_a_q     (cmp_mis_a_q),
      .cmp_eq_b_q      (cmp_eq_b_q),
      .cmp_dis         (cmp_dis),
      .st_eval_a_q     (st_eval_a_q),
      .st_eval_b_q     (st_eval_b_q),
      .err_act_q       (dut_act),
      .err_p_q         (dut_p),
      .err_n_q         (dut_n),
      .err_fatal_q     (dut_fatal),
      .regs_mis_clr    (mis_clr),
      .regs_gsticky_clr(gst_clr),
      .err_fault_q     (dut_fault),
      .err_cnt_q       (dut_cnt),
      .err_dis_any     (dut_dis_any),
      .err_mis_st_q    (dut_mis_st),
      .err_gsticky_q   (dut_gst),
      .err_first_grp_q (dut_fgrp),
      .err_first_cyc_q (dut_fcyc)
  );
  lsc_ref_err #(
      .G(G)
  ) u_ref (
      .clk             (clk),
      .rst_n           (rst_n),
      .lsc_cmp_en      (lsc_cmp_en),
      .regs_en         (regs_en),
      .regs_en_n       (regs_en_n),
      .regs_gmask      (regs_gmask),
      .regs_gmask_n    (regs_gmask_n),
      .cmp_mis_a_q     (cmp_mis_a_q),
      .cmp_eq_b_q      (cmp_eq_b_q),
      .cmp_dis         (cmp_dis),
      .st_eval_a_q     (st_eval_a_q),
      .st_eval_b_q     (st_eval_b_q),
      .err_act_q       (ref_act),
      .err_p_q         (ref_p),
      .err_n_q         (ref_n),
      .err_fatal_q     (ref_fatal),
      .regs_mis_clr    (mis_clr),
      .regs_gsticky_clr(gst_clr),
      .err_fault_q     (ref_fault),
      .err_cnt_q       (ref_cnt),
      .err_dis_any     (ref_dis_any),
      .err_mis_st_q    (ref_mis_st),
      .err_gsticky_q   (ref_gst),
      .err_first_grp_q (ref_fgrp),
      .err_first_cyc_q (ref_fcyc)
  );

  function automatic logic near(input logic [31:0] a, input logic [31:0] b);
    near = (a == b) || (a + 32'd1 == b) || (a == b + 32'd1);
  endfunction

  integer faults_seen;
  integer mis_seen;
  always @(negedge clk) begin
    logic [G-1:0] mis;
    logic [G-1:0] bad;
    check(
        {dut_act, dut_p, dut_n, dut_fatal, dut_mis, dut_grp, dut_fault} ===
          {ref_act, ref_p, ref_n, ref_fatal, ref_mis, ref_grp, ref_fault},
        $sformatf(
        "act/p/n/fatal/mis/grp/fault %b %b %b %b %b %b %b, model %b %b %b %b %b %b %b",
        dut_act,
        dut_p,
        dut_n,
        dut_fatal,
        dut_mis,
        dut_grp,
        dut_fault,
        ref_act,
        ref_p,
        ref_n,
        ref_fatal,
        ref_mis,
        ref_grp,
        ref_fault
        ));
    check(dut_dis_any === ref_dis_any, "err_dis_any differs from the model");
    if (dut_mis)
      check(dut_cyc === ref_cyc, $sformatf("err_cyc_q %0d, model %0d", dut_cyc, ref_cyc));
    check({dut_mis_st, dut_gst, dut_fgrp, dut_fcyc} === {ref_mis_st, ref_gst, ref_fgrp, ref_fcyc},
          $sformatf(
          "sticky %b gsticky %b first %b %0d, model %b %b %b %0d",
          dut_mis_st,
          dut_gst,
          dut_fgrp,
          dut_fcyc,
          ref_mis_st,
          ref_gst,
          ref_fgrp,
          ref_fcyc
          ));
    // the register bank's W1C pulses, now and then, also with a mismatch arriving
    mis_clr <= ($urandom % 12) == 0;
    gst_clr <= (($urandom % 12) == 0) ? G'($urandom) : '0;
    check(near(dut_cnt, ref_cnt), $sformatf("err_cnt_q %0d, model %0d", dut_cnt, ref_cnt));
    faults_seen += dut_fault;
    mis_seen += dut_mis;
    // next inputs
    mis = '0;
    for (int g = 0; g < G; g++) mis[g] = (int'($urandom % 100) < mis_pct);
    bad = '0;
    for (int g = 0; g < G; g++) bad[g] = (int'($urandom % 1000) < fault_pct);
    cmp_mis_a_q <= mis ^ (bad & 7'($urandom));
    cmp_eq_b_q  <= ~mis ^ (bad & 7'($urandom));
    if (int'($urandom % 100) < en_pct) begin
      lsc_cmp_en <= ($urandom % 16) != 0;
    end
    if (int'($urandom % 1000) < fault_pct) regs_en_n <= ~regs_en_n;
    else if (($urandom % 50) == 0 && en_pct != 0) begin
      regs_en   <= ~regs_en;
      regs_en_n <= regs_en;
    end else regs_en_n <= ~regs_en;
    begin
      logic [G-1:0] mask;
      mask = regs_gmask;
      if (($urandom % 40) == 0) mask = 7'($urandom);
      regs_gmask   <= mask;
      // the complement copy, with a one-cycle disagreement now and then
      regs_gmask_n <= ~mask;
      if (int'($urandom % 1000) < fault_pct)
        regs_gmask_n <= ~mask ^ (G'(1) << rand_range(0, G - 1));
    end
    st_eval_a_q <= 1'b0;
    st_eval_b_q <= 1'b0;
    if (($urandom % 30) == 0) st_eval_a_q <= 1'b1;
    else if (($urandom % 30) == 0) st_eval_b_q <= 1'b1;
  end

  initial begin
    integer k;
    unit_start("tb_lsc_err");
    faults_seen = 0;
    mis_seen = 0;
    lsc_cmp_en = 1'b1;
    regs_en = 1'b1;
    regs_en_n = 1'b0;
    regs_gmask = '1;
    regs_gmask_n = '0;
    cmp_mis_a_q = '0;
    cmp_eq_b_q = '1;
    st_eval_a_q = 1'b0;
    st_eval_b_q = 1'b0;
    mis_clr = 1'b0;
    gst_clr = '0;
    fault_pct = 0;
    mis_pct = 0;
    en_pct = 5;
    rst_n = 1'b0;
    cycles(3);
    for (k = 0; k < 40; k = k + 1) begin
      @(negedge clk);
      rst_n = 1'b1;
      fault_pct = (k % 3 == 0) ? 0 : rand_range(0, 20);
      mis_pct = rand_range(0, 10);
      cycles(rand_range(20, 300));
      #2 rst_n = 1'b0;
      cycles(rand_range(1, 3));
    end
    // saturation: a long active run from a value near the top
    @(negedge clk);
    rst_n = 1'b1;
    fault_pct = 0;
    mis_pct = 0;
    en_pct = 0;
    lsc_cmp_en = 1'b1;
    regs_en = 1'b1;
    regs_en_n = 1'b0;
    cycles(4);
    @(negedge clk);
    u_dut.err_cnt_q = 32'hFFFF_FFF0;
    u_ref.err_cnt_q = 32'hFFFF_FFF0;
    cycles(40);
    check(dut_cnt == 32'hFFFF_FFFF, "counter does not saturate");
    check(faults_seen > 10 && mis_seen > 10, "too few faults or mismatches drawn");
    unit_pass("tb_lsc_err");
  end
endmodule
