// Bound checkers of the system test (Verilator only): the alarm's APB, stream flow-control,
// decision-path and tap checkers on bea_top, the tap checker watching the engine's bus.
bind bea_top bea_apb_chk u_apb_chk (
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

bind bea_top bea_stream_chk u_stream_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .rsync_rst_n (rsync_rst_n),
    .bea_in_valid(bea_in_valid),
    .bea_in_ready(bea_in_ready),
    .bea_in_bin  (bea_in_bin),
    .bea_in_index(bea_in_index),
    .bea_in_chan (bea_in_chan),
    .bea_in_last (bea_in_last),
    .bea_in_bad  (bea_in_bad),
    .tap_bvalid  (tap_bvalid),
    .tap_bready  (tap_bready)
);

bind bea_top bea_core_chk u_core_chk (
    .clk               (clk),
    .rst_n             (rsync_rst_n),
    .en_in_res_valid_q (en_in_res_valid_q),
    .en_in_res_chan_q  (en_in_res_chan_q),
    .en_in_res_bad_q   (en_in_res_bad_q),
    .en_tap_res_valid_q(en_tap_res_valid_q),
    .en_tap_res_chan_q (en_tap_res_chan_q),
    .en_tap_res_bad_q  (en_tap_res_bad_q),
    .bea_dec_valid     (bea_dec_valid),
    .bea_warn          (bea_warn),
    .bea_alarm         (bea_alarm),
    .bea_irq           (bea_irq)
);

bind bea_axitap bea_tap_chk u_tap_chk (.*);
