// Lockstep comparator top level (lockstep comparator specification, sections 2 to 4): pins,
// reset synchronizer and unit wiring. The defaults are the engine pair's configuration.
module lsc_top #(
    parameter integer W = 181,
    parameter integer G = 7,
    parameter integer DELAY = 2,
    // field g (16 bits, LSC_GEND_W) is the last bit of group g
    parameter [16*G-1:0] GROUP_END = {16'd180, 16'd161, 16'd155, 16'd154, 16'd96, 16'd95, 16'd57}
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [W-1:0] lsc_main,
    input  wire [W-1:0] lsc_shadow,
    input  wire         lsc_cmp_en,
    // APB4 slave
    input  wire         PSEL,
    input  wire         PENABLE,
    input  wire         PWRITE,
    input  wire [ 11:0] PADDR,
    input  wire [ 31:0] PWDATA,
    input  wire [  3:0] PSTRB,
    input  wire [  2:0] PPROT,
    output wire [ 31:0] PRDATA,
    output wire         PREADY,
    output wire         PSLVERR,
    // errors
    output wire         lsc_err_p,
    output wire         lsc_err_n,
    output wire         lsc_fatal,
    output wire         lsc_irq
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "lsc_defs.vh"
  // verilator lint_on UNUSEDPARAM

  // ------------------------------------------------------------ nets
  wire           rsync_rst_n;
  wire [  W-1:0] dly_main;
  wire [  G-1:0] cmp_mis_a_q;
  wire [  G-1:0] cmp_eq_b_q;
  wire [  G-1:0] cmp_dis;
  wire           err_act_q;
  wire           err_p_q;
  wire           err_n_q;
  wire           err_fatal_q;
  wire           err_fault_q;
  wire [   31:0] err_cnt_q;
  wire           err_dis_any;
  wire           err_mis_st_q;
  wire [  G-1:0] err_gsticky_q;
  wire [  G-1:0] err_first_grp_q;
  wire [   31:0] err_first_cyc_q;
  wire [  W-1:0] st_flip_a;
  wire [  W-1:0] st_flip_b;
  wire           st_eval_a_q;
  wire           st_eval_b_q;
  wire           st_busy_q;
  wire           st_done_q;
  wire [  G-1:0] st_fail_q;
  wire           regs_irq_q;
  wire           regs_en;
  wire           regs_en_n;
  wire [  G-1:0] regs_gmask;
  wire [  G-1:0] regs_gmask_n;
  wire           regs_st_start;
  wire [8*G-1:0] regs_st_bit;
  wire           regs_mis_clr;
  wire [  G-1:0] regs_gsticky_clr;

  // ------------------------------------------------------------ reset
  lsc_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_n      (rst_n),
      .rsync_rst_n(rsync_rst_n)
  );

  // ------------------------------------------------------------ main-side delay and compare
  lsc_delay #(
      .W    (W),
      .DELAY(DELAY)
  ) u_delay (
      .clk    (clk),
      .rst_n  (rsync_rst_n),
      .dly_in (lsc_main),
      .dly_out(dly_main)
  );

  lsc_cmp #(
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

  // ------------------------------------------------------------ error rails and self-test
  lsc_err #(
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

  lsc_selftest #(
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

  // ------------------------------------------------------------ registers
  lsc_regs #(
      .W        (W),
      .G        (G),
      .DELAY    (DELAY),
      .GROUP_END(GROUP_END)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rsync_rst_n),
      .PSEL            (PSEL),
      .PENABLE         (PENABLE),
      .PWRITE          (PWRITE),
      .PADDR           (PADDR),
      .PWDATA          (PWDATA),
      .PSTRB           (PSTRB),
      .PPROT           (PPROT),
      .PRDATA          (PRDATA),
      .PREADY          (PREADY),
      .PSLVERR         (PSLVERR),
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
      .regs_irq_q      (regs_irq_q),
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
  assign lsc_irq   = regs_irq_q;

endmodule
