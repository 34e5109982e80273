// Bound checkers of the sdf_top top-level test that only the Verilator build compiles: APB4
// and stream on the sdf_top pins, the FIFO on sdf_fifo, the comb schedule on every sdf_integ.
bind sdf_top sdf_apb_chk u_apb_chk (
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

bind sdf_top sdf_stream_chk u_stream_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .sdf_out_valid(sdf_out_valid),
    .sdf_out_ready(sdf_out_ready),
    .sdf_out_data (sdf_out_data),
    .sdf_out_chan (sdf_out_chan),
    .sdf_out_flags(sdf_out_flags)
);

bind sdf_fifo sdf_fifo_chk u_fifo_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .comb_valid_q (comb_valid_q),
    .comb_data_q  (comb_data_q),
    .comb_sat_q   (comb_sat_q),
    .comb_first_q (comb_first_q),
    .sdf_out_valid(sdf_out_valid),
    .sdf_out_ready(sdf_out_ready),
    .sdf_out_data (sdf_out_data),
    .sdf_out_chan (sdf_out_chan),
    .sdf_out_flags(sdf_out_flags),
    .fifo_drop_q  (fifo_drop_q),
    .fifo_level_q (fifo_level_q)
);

bind sdf_integ sdf_comb_chk u_comb_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .regs_run      (regs_run),
    .comb_ack      (comb_ack),
    .integ_req_q   (integ_req_q),
    .integ_age_q   (integ_age_q),
    .integ_snap_q  (integ_snap_q),
    .integ_newest_q(integ_newest_q)
);

// Functional cover points of the test plan (Verilator only).
bind sdf_top sdf_top_cover u_cover (
    .clk(clk),
    .rsync_rst_n(rsync_rst_n),
    .comb_valid_q(comb_valid_q),
    .comb_ack(comb_ack),
    .integ_age_q(integ_age_q),
    .integ_bound_q(integ_bound_q),
    .cmp_bound_q(cmp_bound_q),
    .regs_df_run(regs_df_run),
    .regs_cmp_run(regs_cmp_run),
    .df_pend({
      u_regs.g_ch[7].regs_df_pend_q,
      u_regs.g_ch[6].regs_df_pend_q,
      u_regs.g_ch[5].regs_df_pend_q,
      u_regs.g_ch[4].regs_df_pend_q,
      u_regs.g_ch[3].regs_df_pend_q,
      u_regs.g_ch[2].regs_df_pend_q,
      u_regs.g_ch[1].regs_df_pend_q,
      u_regs.g_ch[0].regs_df_pend_q
    }),
    .cmp_pend({
      u_regs.g_ch[7].regs_cmp_pend_q,
      u_regs.g_ch[6].regs_cmp_pend_q,
      u_regs.g_ch[5].regs_cmp_pend_q,
      u_regs.g_ch[4].regs_cmp_pend_q,
      u_regs.g_ch[3].regs_cmp_pend_q,
      u_regs.g_ch[2].regs_cmp_pend_q,
      u_regs.g_ch[1].regs_cmp_pend_q,
      u_regs.g_ch[0].regs_cmp_pend_q
    }),
    .evf_hi(evf_hi),
    .evf_lo(evf_lo),
    .regs_evf_hi_en(regs_evf_hi_en),
    .regs_evf_lo_en(regs_evf_lo_en),
    .mdec_take_q(mdec_take_q),
    .mdec_err_q(mdec_err_q),
    .fifo_drop_q(fifo_drop_q),
    .sync_held_q(u_sync.sync_held_q)
);
