// Bound checkers of the env_top top-level tests that only the Verilator build compiles: APB4
// and both streams on the env_top pins, the FIFOs on env_in and env_out, the sequencer rules
// on env_seq.
bind env_top env_apb_chk u_apb_chk (
    .clk    (clk),
    .rst_n  (rsync_rst_n),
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
bind env_top env_stream_chk u_in_chk (
    .clk  (clk),
    .rst_n(rsync_rst_n),
    .valid(env_in_valid),
    .ready(env_in_ready),
    .data (env_in_data),
    .chan (env_in_chan),
    .flags(env_in_flags)
);
bind env_top env_stream_chk u_out_chk (
    .clk  (clk),
    .rst_n(rsync_rst_n),
    .valid(env_out_valid),
    .ready(env_out_ready),
    .data (env_out_data),
    .chan (env_out_chan),
    .flags(env_out_flags)
);
bind env_in env_infifo_chk u_infifo_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .env_in_valid(env_in_valid),
    .env_in_ready(env_in_ready),
    .seq_pop     (seq_pop),
    .in_valid_q  (in_valid_q),
    .in_level_q  (in_level_q)
);
bind env_out env_outfifo_chk u_outfifo_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .dec_valid_q  (dec_valid_q),
    .dec_chan_q   (dec_chan_q),
    .env_out_valid(env_out_valid),
    .env_out_ready(env_out_ready),
    .out_drop_q   (out_drop_q),
    .out_level_q  (out_level_q)
);
bind env_seq env_seq_chk u_seq_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .seq_pop       (seq_pop),
    .in_valid_q    (in_valid_q),
    .seq_op_valid_q(seq_op_valid_q),
    .seq_op_first_q(seq_op_first_q),
    .seq_op_last_q (seq_op_last_q),
    .seq_op_wr_q   (seq_op_wr_q),
    .seq_busy_q    (seq_busy_q)
);
