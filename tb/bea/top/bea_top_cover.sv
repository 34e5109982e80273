// Cover points of the bea test plan (Verilator top-level build only), bound in bea_top: each
// names a situation the top-level tests must reach; tb/coverage_report.py checks that every
// one listed in the band-energy alarm test plan was hit.
module bea_top_cover (
    input logic       clk,
    input logic       rst_n,
    input logic       bea_in_valid,
    input logic       bea_in_ready,
    input logic       tap_wvalid,
    input logic       tap_wready,
    input logic       tap_bvalid,
    input logic       tap_bready,
    input logic       tap_tok_valid_q,
    input logic       tap_tok_close_q,
    input logic       tap_tok_ok_q,
    input logic       in_tok_valid_q,
    input logic       en_in_res_valid_q,
    input logic       en_tap_res_valid_q,
    input logic       bea_dec_valid,
    input logic       bea_dec_bad,
    input logic [7:0] bea_warn,
    input logic [7:0] bea_alarm,
    input logic       bea_irq,
    input logic       PSEL,
    input logic       PENABLE,
    input logic       PSLVERR,
    input logic       in_seq_err_q,
    input logic       tap_outside_q,
    input logic       tap_overlap_q,
    input logic       tap_stray_q,
    input logic       regs_maxclr_wr
);
  c_dec_good :
  cover property (@(posedge clk) disable iff (!rst_n) bea_dec_valid && !bea_dec_bad);
  c_dec_bad :
  cover property (@(posedge clk) disable iff (!rst_n) bea_dec_valid && bea_dec_bad);
  c_warn_rise :
  cover property (@(posedge clk) disable iff (!rst_n) bea_warn != 0 && $past(bea_warn) == 0);
  c_warn_fall :
  cover property (@(posedge clk) disable iff (!rst_n) bea_warn == 0 && $past(bea_warn) != 0);
  c_alarm_rise :
  cover property (@(posedge clk) disable iff (!rst_n) bea_alarm != 0 && $past(bea_alarm) == 0);
  c_alarm_fall :
  cover property (@(posedge clk) disable iff (!rst_n) bea_alarm == 0 && $past(bea_alarm) != 0);
  c_irq_rise :
  cover property (@(posedge clk) disable iff (!rst_n) bea_irq && !$past(bea_irq));
  c_stream_stall :
  cover property (@(posedge clk) disable iff (!rst_n) bea_in_valid && !bea_in_ready);
  c_tap_w_b2b :
  cover property (@(posedge clk) disable iff (!rst_n) tap_tok_valid_q && $past(tap_tok_valid_q));
  c_b_then_w :
  cover property (@(posedge clk) disable iff (!rst_n) $past(
      tap_bvalid && tap_bready
  ) && tap_wvalid && tap_wready);
  c_sources_adjacent :
  cover property (@(posedge clk) disable iff (!rst_n) en_in_res_valid_q && $past(
      en_tap_res_valid_q
  ));
  c_both_tokens :
  cover property (@(posedge clk) disable iff (!rst_n) in_tok_valid_q && tap_tok_valid_q);
  c_pslverr :
  cover property (@(posedge clk) disable iff (!rst_n) PSEL && PENABLE && PSLVERR);
  c_seq_err :
  cover property (@(posedge clk) disable iff (!rst_n) in_seq_err_q);
  c_outside :
  cover property (@(posedge clk) disable iff (!rst_n) tap_outside_q);
  c_overlap :
  cover property (@(posedge clk) disable iff (!rst_n) tap_overlap_q);
  // an overlap with no B in its cycle abandons the tracked burst: its close (ok = 0) one edge
  // after the overlap flag, with no B two edges back to have caused it
  c_abandon :
  cover property (@(posedge clk) disable iff (!rst_n) $past(
      tap_overlap_q
  ) && tap_tok_close_q && !tap_tok_ok_q && !$past(
      tap_bvalid && tap_bready, 2
  ));
  c_stray :
  cover property (@(posedge clk) disable iff (!rst_n) tap_stray_q);
  c_maxclr :
  cover property (@(posedge clk) disable iff (!rst_n) regs_maxclr_wr);
endmodule

bind bea_top bea_top_cover u_top_cover (
    .clk               (clk),
    .rst_n             (rsync_rst_n),
    .bea_in_valid      (bea_in_valid),
    .bea_in_ready      (bea_in_ready),
    .tap_wvalid        (tap_wvalid),
    .tap_wready        (tap_wready),
    .tap_bvalid        (tap_bvalid),
    .tap_bready        (tap_bready),
    .tap_tok_valid_q   (tap_tok_valid_q),
    .tap_tok_close_q   (tap_tok_close_q),
    .tap_tok_ok_q      (tap_tok_ok_q),
    .in_tok_valid_q    (in_tok_valid_q),
    .en_in_res_valid_q (en_in_res_valid_q),
    .en_tap_res_valid_q(en_tap_res_valid_q),
    .bea_dec_valid     (bea_dec_valid),
    .bea_dec_bad       (bea_dec_bad),
    .bea_warn          (bea_warn),
    .bea_alarm         (bea_alarm),
    .bea_irq           (bea_irq),
    .PSEL              (PSEL),
    .PENABLE           (PENABLE),
    .PSLVERR           (PSLVERR),
    .in_seq_err_q      (in_seq_err_q),
    .tap_outside_q     (tap_outside_q),
    .tap_overlap_q     (tap_overlap_q),
    .tap_stray_q       (tap_stray_q),
    .regs_maxclr_wr    (regs_maxclr_wr)
);
