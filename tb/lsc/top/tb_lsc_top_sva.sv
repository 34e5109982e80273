// Bound checkers of the lsc_top bench, compiled by the Verilator build only: APB4 on the pins,
// the error outputs with the unit wires they follow.
bind lsc_top lsc_apb_chk u_apb_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .PSEL   (PSEL),
    .PENABLE(PENABLE),
    .PWRITE (PWRITE),
    .PADDR  (PADDR),
    .PWDATA (PWDATA),
    .PSTRB  (PSTRB),
    .PRDATA (PRDATA),
    .PREADY (PREADY),
    .PSLVERR(PSLVERR)
);

bind lsc_top lsc_err_chk u_err_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .rsync_rst_n(rsync_rst_n),
    .lsc_err_p  (lsc_err_p),
    .lsc_err_n  (lsc_err_n),
    .lsc_fatal  (lsc_fatal),
    .err_mis_q  (u_err.err_mis_q),
    .err_fault_q(err_fault_q)
);

bind lsc_top lsc_top_cover #(
    .G(G)
) u_cover (
    .clk          (clk),
    .rsync_rst_n  (rsync_rst_n),
    .lsc_err_p    (lsc_err_p),
    .lsc_err_n    (lsc_err_n),
    .lsc_fatal    (lsc_fatal),
    .lsc_irq      (lsc_irq),
    .err_mis_q    (u_err.err_mis_q),
    .err_grp_q    (u_err.err_grp_q),
    .err_fault_q  (err_fault_q),
    .err_act_q    (err_act_q),
    .err_cnt_q    (err_cnt_q),
    .st_busy_q    (st_busy_q),
    .st_done_q    (st_done_q),
    .st_fail_q    (st_fail_q),
    .st_eval_a_q  (st_eval_a_q),
    .st_eval_b_q  (st_eval_b_q),
    .regs_st_start(regs_st_start),
    .PSEL         (PSEL),
    .PENABLE      (PENABLE),
    .PSLVERR      (PSLVERR)
);
