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
