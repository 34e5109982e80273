// Reference model of lsc_top (lockstep comparator specification, sections 4 to 8): the unit
// models of lsc_ref_units.sv wired as section 2 describes. The benches compare every pin of
// the design with it in every cycle and read its state by hierarchical reference; CYCLE reads
// only to within one sample. The counter's edge (section 5) is checked exactly through the
// count a mismatch records (err_cyc_q, FIRST_CYC) and by the register bank's unit bench.
`timescale 1ns / 1ps
module lsc_ref_top #(
    parameter integer W = 181,
    parameter integer G = 7,
    parameter integer DELAY = 2,
    parameter logic [G*16-1:0] GROUP_END = '0
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [W-1:0] lsc_main,
    input  logic [W-1:0] lsc_shadow,
    input  logic         lsc_cmp_en,
    input  logic         psel,
    input  logic         penable,
    input  logic         pwrite,
    input  logic [ 11:0] paddr,
    input  logic [ 31:0] pwdata,
    input  logic [  3:0] pstrb,
    output logic [ 31:0] prdata,
    output logic         pready,
    output logic         pslverr,
    output logic         lsc_err_p,
    output logic         lsc_err_n,
    output logic         lsc_fatal,
    output logic         lsc_irq
);
  logic rsync_rst_n;
  logic [W-1:0] dly_main;
  logic [G-1:0] cmp_mis_a_q;
  logic [G-1:0] cmp_eq_b_q;
  logic [G-1:0] cmp_dis;
  logic err_act_q;
  logic err_p_q;
  logic err_n_q;
  logic err_fatal_q;
  logic err_fault_q;
  logic err_mis_st_q;
  logic [G-1:0] err_gsticky_q;
  logic [G-1:0] err_first_grp_q;
  logic [31:0] err_first_cyc_q;
  logic regs_mis_clr;
  logic [G-1:0] regs_gsticky_clr;
  logic [31:0] err_cnt_q;
  logic err_dis_any;
  logic [W-1:0] st_flip_a;
  logic [W-1:0] st_flip_b;
  logic st_eval_a_q;
  logic st_eval_b_q;
  logic st_busy_q;
  logic st_done_q;
  logic [G-1:0] st_fail_q;
  logic regs_en;
  logic regs_en_n;
  logic [G-1:0] regs_gmask;
  logic [G-1:0] regs_gmask_n;
  logic regs_st_start;
  logic [8*G-1:0] regs_st_bit;

  lsc_ref_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_n      (rst_n),
      .rsync_rst_n(rsync_rst_n)
  );

  lsc_ref_delay #(
      .W    (W),
      .DELAY(DELAY)
  ) u_delay (
      .clk    (clk),
      .rst_n  (rsync_rst_n),
      .dly_in (lsc_main),
      .dly_out(dly_main)
  );

  lsc_ref_cmp #(
      .W        (W),
      .G        (G),
      .GROUP_END(GROUP_END)
  ) u_cmp (
      .clk        (clk),
      .rst_n      (rsync_rst_n),
      .dly_main   (dly_main),
      .lsc_shadow (lsc_shadow),
      .st_flip_a  (st_flip_a),
      .st_flip_b  (st_flip_b),
      .cmp_mis_a_q(cmp_mis_a_q),
      .cmp_eq_b_q (cmp_eq_b_q),
      .cmp_dis    (cmp_dis)
  );

  lsc_ref_err #(
      .G(G)
  ) u_err (
      .clk             (clk),
      .rst_n           (rsync_rst_n),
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
      .regs_mis_clr    (regs_mis_clr),
      .regs_gsticky_clr(regs_gsticky_clr),
      .err_act_q       (err_act_q),
      .err_p_q         (err_p_q),
      .err_n_q         (err_n_q),
      .err_fatal_q     (err_fatal_q),
      .err_fault_q     (err_fault_q),
      .err_cnt_q       (err_cnt_q),
      .err_dis_any     (err_dis_any),
      .err_mis_st_q    (err_mis_st_q),
      .err_gsticky_q   (err_gsticky_q),
      .err_first_grp_q (err_first_grp_q),
      .err_first_cyc_q (err_first_cyc_q)
  );

  lsc_ref_selftest #(
      .W        (W),
      .G        (G),
      .GROUP_END(GROUP_END)
  ) u_selftest (
      .clk          (clk),
      .rst_n        (rsync_rst_n),
      .regs_st_start(regs_st_start),
      .regs_st_bit  (regs_st_bit),
      .cmp_mis_a_q  (cmp_mis_a_q),
      .cmp_eq_b_q   (cmp_eq_b_q),
      .cmp_dis      (cmp_dis),
      .err_dis_any  (err_dis_any),
      .st_flip_a    (st_flip_a),
      .st_flip_b    (st_flip_b),
      .st_eval_a_q  (st_eval_a_q),
      .st_eval_b_q  (st_eval_b_q),
      .st_busy_q    (st_busy_q),
      .st_done_q    (st_done_q),
      .st_fail_q    (st_fail_q)
  );

  lsc_ref_regs #(
      .W        (W),
      .G        (G),
      .DELAY    (DELAY),
      .GROUP_END(GROUP_END)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rsync_rst_n),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .err_act_q       (err_act_q),
      .err_p_q         (err_p_q),
      .err_n_q         (err_n_q),
      .err_fatal_q     (err_fatal_q),
      .err_fault_q     (err_fault_q),
      .err_cnt_q       (err_cnt_q),
      .err_mis_st_q    (err_mis_st_q),
      .err_gsticky_q   (err_gsticky_q),
      .err_first_grp_q (err_first_grp_q),
      .err_first_cyc_q (err_first_cyc_q),
      .st_busy_q       (st_busy_q),
      .st_done_q       (st_done_q),
      .st_fail_q       (st_fail_q),
      .regs_irq_q      (lsc_irq),
      .regs_en         (regs_en),
      .regs_en_n       (regs_en_n),
      .regs_gmask      (regs_gmask),
      .regs_gmask_n    (regs_gmask_n),
      .regs_st_start   (regs_st_start),
      .regs_st_bit     (regs_st_bit),
      .regs_mis_clr    (regs_mis_clr),
      .regs_gsticky_clr(regs_gsticky_clr)
  );

  assign lsc_err_p = err_p_q;
  assign lsc_err_n = err_n_q;
  assign lsc_fatal = err_fatal_q;

endmodule
