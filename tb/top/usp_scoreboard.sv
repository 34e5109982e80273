// Scoreboard: result n (since arming) is channel n mod C, frame (n div C) mod F. Its flags are
// checked at result_valid against an independent judgment of its fetch (errors, read budget,
// next tick) and flags.hex; its spectrum burst must then be written exactly once to
// cfg_out_base + c * stride with the words of expect.hex, or all zero for a bad frame.
module usp_scoreboard #(
    parameter integer MAX_FRAMES = 4096,
    parameter integer MAX_WORDS  = 8 * 64 * 16,
    parameter integer PEND_DEPTH = 8
) (
    input logic         clk,
    input logic         rst_n,
    input logic [ 31:0] tb_cycle,
    input logic         result_valid,
    input logic         result_frame_bad,
    input logic [  2:0] result_channel,
    input logic         result_sat,
    input logic         status_sat,
    input logic         status_wr_err,
    input logic         rd_burst_done,
    input logic         rd_burst_is_fetch,
    input logic         rd_burst_err,
    input logic [ 31:0] rd_burst_ar_cycle,
    input logic [ 31:0] rd_burst_last_cycle,
    input logic         acc_tick_valid,
    input logic [ 31:0] acc_tick_cycle,
    input logic         wr_burst_done,
    input logic [ 31:0] wr_burst_addr,
    input logic [511:0] wr_burst_data,
    input logic         b_err_hs
);
  `include "usp_defs.vh"

  // ------------------------------------------------------------ configuration
  logic [31:0] out_base;
  logic [31:0] stride;
  integer channels;
  integer frames;
  logic [31:0] expect_words[0:MAX_WORDS-1];
  logic flags[0:MAX_WORDS/16-1];
  integer dump_fd;
  logic wr_err_late_ok;  // a late drain may set status_wr_err too

  // ------------------------------------------------------------ state
  integer fetch_done_n;
  logic f_err[0:MAX_FRAMES-1];
  integer f_ar[0:MAX_FRAMES-1];
  integer f_last[0:MAX_FRAMES-1];
  integer tick_n;
  integer tick_at[0:MAX_FRAMES-1];
  integer result_n;
  logic [31:0] pend_addr[0:PEND_DEPTH-1];
  logic [511:0] pend_data[0:PEND_DEPTH-1];
  integer pend_ch[0:PEND_DEPTH-1];
  integer pend_fr[0:PEND_DEPTH-1];
  logic pend_bad[0:PEND_DEPTH-1];
  integer pend_head;
  integer pend_count;
  logic model_sat;
  logic model_wr_err;
  integer wr_err_cycle;
  integer check_from;
  // statistics
  integer good_results;
  integer bad_results;
  integer sat_results;
  integer undecided;
  integer spectra;
  integer checks;

  task automatic clear_run();
    fetch_done_n = 0;
    tick_n = 0;
    result_n = 0;
    pend_head = 0;
    pend_count = 0;
    model_sat = 1'b0;
    model_wr_err = 1'b0;
    check_from = tb_cycle + 8;
  endtask

  // Enable rise: the previous run has written every spectrum.
  task automatic restart();
    if (pend_count != 0)
      $fatal(
          1,
          "usp_scoreboard: %0d spectra never written, first channel %0d frame %0d",
          pend_count,
          pend_ch[pend_head],
          pend_fr[pend_head]
      );
    clear_run();
  endtask

  task automatic final_check();
    if (pend_count != 0)
      $fatal(
          1,
          "usp_scoreboard: %0d spectra never written, first channel %0d frame %0d",
          pend_count,
          pend_ch[pend_head],
          pend_fr[pend_head]
      );
    if (status_sat != model_sat)
      $fatal(1, "usp_scoreboard: status_sat %0d, expected %0d", status_sat, model_sat);
    if (status_wr_err != model_wr_err && !wr_err_late_ok)
      $fatal(1, "usp_scoreboard: status_wr_err %0d, expected %0d", status_wr_err, model_wr_err);
    checks = checks + 1;
  endtask

  initial begin
    out_base = 0;
    stride = 0;
    channels = 1;
    frames = 1;
    dump_fd = 0;
    wr_err_late_ok = 1'b0;
    good_results = 0;
    bad_results = 0;
    sat_results = 0;
    undecided = 0;
    spectra = 0;
    checks = 0;
    fetch_done_n = 0;
    tick_n = 0;
    result_n = 0;
    pend_head = 0;
    pend_count = 0;
    model_sat = 1'b0;
    model_wr_err = 1'b0;
    check_from = 0;
  end

  // Judgment of fetch n (section 9): 0 good, 1 bad, 2 on an edge the specification leaves open.
  function automatic integer judge_fetch(input integer n);
    integer verdict;
    verdict = 0;
    if (n >= fetch_done_n || n >= tick_n) begin
      verdict = 1;
    end else if (f_err[n]) begin
      verdict = 1;
    end else begin
      if (n == 0) begin
        // frame 0 starts at arming, before its AR: only a clear margin is judged
        if (f_last[0] - f_ar[0] > USP_READ_BUDGET - 56) verdict = 2;
      end else if (f_last[n] > tick_at[n-1] + USP_READ_BUDGET) begin
        verdict = 1;
      end
      if (verdict == 0 && f_last[n] > tick_at[n]) verdict = 1;
      else if (verdict == 0 && f_last[n] == tick_at[n]) verdict = 2;
    end
    judge_fetch = verdict;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    integer verdict;
    integer ch;
    integer fr;
    integer slot;
    integer i;
    logic bad;
    logic sat;
    logic [511:0] data;
    if (!rst_n) begin
      clear_run();
    end else begin
      if (rd_burst_done && rd_burst_is_fetch) begin
        if (fetch_done_n < MAX_FRAMES) begin
          f_err[fetch_done_n]  = rd_burst_err;
          f_ar[fetch_done_n]   = rd_burst_ar_cycle;
          f_last[fetch_done_n] = rd_burst_last_cycle;
        end
        fetch_done_n = fetch_done_n + 1;
      end
      if (acc_tick_valid) begin
        if (tick_n < MAX_FRAMES) tick_at[tick_n] = acc_tick_cycle;
        tick_n = tick_n + 1;
      end
      // ---------------------------------------------------------- result flags
      if (result_valid) begin
        ch = result_n % channels;
        fr = (result_n / channels) % frames;
        verdict = judge_fetch(result_n);
        if (result_channel != ch[2:0])
          $fatal(
              1,
              "usp_scoreboard: result %0d on channel %0d, expected %0d",
              result_n,
              result_channel,
              ch
          );
        if (verdict == 2) undecided = undecided + 1;
        else if (result_frame_bad != (verdict == 1))
          $fatal(
              1,
              "usp_scoreboard: result %0d (channel %0d frame %0d) frame_bad %0d, expected %0d",
              result_n,
              ch,
              fr,
              result_frame_bad,
              verdict
          );
        bad = (verdict == 2) ? result_frame_bad : (verdict == 1);
        sat = bad ? 1'b0 : flags[ch*frames+fr];
        if (result_sat != sat)
          $fatal(
              1,
              "usp_scoreboard: result %0d (channel %0d frame %0d) sat %0d, expected %0d",
              result_n,
              ch,
              fr,
              result_sat,
              sat
          );
        // sticky status_sat: set by earlier frames, and never without a saturating frame
        if (model_sat && !status_sat)
          $fatal(1, "usp_scoreboard: status_sat low after a saturating frame");
        if (!model_sat && !sat && status_sat)
          $fatal(1, "usp_scoreboard: status_sat high without a saturating frame");
        model_sat = model_sat | sat;
        for (i = 0; i < 16; i = i + 1)
        data[32*i+:32] = bad ? 32'd0 : expect_words[(ch*frames+fr)*16+i];
        if (pend_count == PEND_DEPTH)
          $fatal(1, "usp_scoreboard: %0d spectra waiting to be written", pend_count);
        slot = (pend_head + pend_count) % PEND_DEPTH;
        pend_addr[slot] = out_base + ch * stride;
        pend_data[slot] = data;
        pend_ch[slot] = ch;
        pend_fr[slot] = fr;
        pend_bad[slot] = bad;
        pend_count = pend_count + 1;
        if (bad) bad_results = bad_results + 1;
        else good_results = good_results + 1;
        if (sat) sat_results = sat_results + 1;
        result_n = result_n + 1;
        checks   = checks + 1;
      end
      // ---------------------------------------------------------- spectrum bursts
      if (wr_burst_done) begin
        if (pend_count == 0)
          $fatal(
              1, "usp_scoreboard: spectrum burst to 0x%08h with no frame to write", wr_burst_addr
          );
        if (wr_burst_addr != pend_addr[pend_head])
          $fatal(
              1,
              "usp_scoreboard: channel %0d frame %0d written to 0x%08h, slot is 0x%08h",
              pend_ch[pend_head],
              pend_fr[pend_head],
              wr_burst_addr,
              pend_addr[pend_head]
          );
        for (i = 0; i < 16; i = i + 1) begin
          if (wr_burst_data[32*i+:32] != pend_data[pend_head][32*i+:32])
            $fatal(
                1,
                "usp_scoreboard: channel %0d frame %0d beat %0d = 0x%08h, expected 0x%08h%s",
                pend_ch[pend_head],
                pend_fr[pend_head],
                i,
                wr_burst_data[32*i+:32],
                pend_data[pend_head][32*i+:32],
                pend_bad[pend_head] ? " (bad frame)" : ""
            );
        end
        if (dump_fd != 0) begin
          $fwrite(dump_fd, "S %0d %0d %0d", pend_ch[pend_head], pend_fr[pend_head],
                  pend_bad[pend_head]);
          for (i = 0; i < 16; i = i + 1) $fwrite(dump_fd, " %08h", wr_burst_data[32*i+:32]);
          $fwrite(dump_fd, "\n");
        end
        pend_head  = (pend_head + 1) % PEND_DEPTH;
        pend_count = pend_count - 1;
        spectra    = spectra + 1;
        checks     = checks + 1;
      end
      // ---------------------------------------------------------- sticky write error
      if (b_err_hs) begin
        if (!model_wr_err) wr_err_cycle = tb_cycle;
        model_wr_err = 1'b1;
      end
      if (tb_cycle >= check_from && !wr_err_late_ok) begin
        if (status_wr_err && !model_wr_err)
          $fatal(1, "usp_scoreboard: status_wr_err at %0d without a write error", tb_cycle);
        if (!status_wr_err && model_wr_err && tb_cycle > wr_err_cycle + 4)
          $fatal(1, "usp_scoreboard: status_wr_err not set after the B error at %0d", wr_err_cycle);
      end
    end
  end

endmodule
