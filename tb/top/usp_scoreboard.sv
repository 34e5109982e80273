// Scoreboard: result n (since arming) is channel n mod C, frame (n div C) mod F. Its flags are
// checked at result_valid against an independent judgment of its fetch (errors, read budget,
// next tick) and flags.hex; its spectrum burst must then be written exactly once to
// cfg_out_base + c * stride with the words of expect.hex, or all zero for a bad frame.
// Drains (specification sections 6.9 and 9): a request that finds one drain active and one
// queued is dropped and its spectrum never written; a drain still open when a later tick hands
// its bank to frame n + 2 is late, and each sample it writes is the bank's value when read:
// frame n's or frame n + 2's. Both set status_wr_err; stray R beats set status_rd_fault.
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
    input logic         status_rd_fault,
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
    input logic         b_err_hs,
    input logic         w_hs,
    input logic         b_hs,
    input logic         rd_stray_hs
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
  logic late_prefix;  // the test stalls a late drain through the whole later frame
  // number of the run's first fetch with an AR: the frames before it are bad (a tick in the
  // frame-0 start cycle cancels fetch 0, specification sections 6.8 and 9)
  integer fetch_first;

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
  integer pend_res[0:PEND_DEPTH-1];  // result number of the drain
  logic pend_late[0:PEND_DEPTH-1];  // its bank went to a later frame before it was written
  integer pend_new_res[0:PEND_DEPTH-1];  // that later frame
  integer r_drain[0:MAX_FRAMES-1];  // per result: 1 queued, 2 written, 3 dropped
  integer r_slot[0:MAX_FRAMES-1];
  integer head_wbeats;  // W beats of the oldest open drain
  logic b_wait;  // a written drain waits for its B response
  integer last_written;  // result number of the last drain written
  // contents of each channel's spectrum slot after the last burst that landed there
  logic slot_known[0:7];
  logic [511:0] slot_data[0:7];
  integer pend_head;
  integer pend_count;
  logic model_sat;
  logic model_wr_err;
  integer wr_err_cycle;
  logic model_rd_fault;
  integer rd_fault_cycle;
  integer check_from;
  // statistics
  integer good_results;
  integer bad_results;
  integer sat_results;
  integer undecided;
  integer spectra;
  integer late_drains;
  integer dropped_drains;
  integer late_new_halves;  // samples of late drains that carried the later frame's value
  integer late_prefix_max;  // most beats of a late drain read before its bank was reused
  integer strays;
  integer checks;

  task automatic clear_run();
    integer i;
    fetch_done_n = fetch_first;
    tick_n = 0;
    result_n = 0;
    pend_head = 0;
    pend_count = 0;
    head_wbeats = 0;
    b_wait = 1'b0;
    last_written = -1;
    for (i = 0; i < MAX_FRAMES; i = i + 1) r_drain[i] = 0;
    model_sat = 1'b0;
    model_wr_err = 1'b0;
    model_rd_fault = 1'b0;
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
    if (status_rd_fault != model_rd_fault)
      $fatal(
          1, "usp_scoreboard: status_rd_fault %0d, expected %0d", status_rd_fault, model_rd_fault
      );
    checks = checks + 1;
  endtask

  initial begin
    integer i;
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
    late_drains = 0;
    dropped_drains = 0;
    late_new_halves = 0;
    late_prefix_max = 0;
    strays = 0;
    late_prefix = 1'b0;
    fetch_first = 0;
    for (i = 0; i < 8; i = i + 1) slot_known[i] = 1'b0;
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
    if (n < fetch_first || n >= fetch_done_n || n >= tick_n) begin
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
    integer half;
    integer later;
    integer later_verdict;
    integer later_ch;
    integer later_fr;
    integer first_new;
    logic bad;
    logic sat;
    logic drop;
    logic [511:0] data;
    logic [511:0] later_data;
    logic [15:0] got_half;
    logic [15:0] old_half;
    logic [15:0] new_half;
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
      // ---------------------------------------------------------- drains and stray beats
      if (w_hs) head_wbeats = head_wbeats + 1;
      if (b_hs) b_wait = 1'b0;
      if (rd_stray_hs) begin
        if (!model_rd_fault) rd_fault_cycle = tb_cycle;
        model_rd_fault = 1'b1;
        strays = strays + 1;
      end
      // The tick of frame m hands the ALU the bank of frame m - 2: late if that drain is open.
      // Two beats of margin, as the bank may be released a cycle before the last W handshake.
      if (acc_tick_valid && tick_n - 1 >= 2 && tick_n - 1 < MAX_FRAMES) begin
        later = tick_n - 1;
        if (r_drain[later-2] == 1) begin
          slot = r_slot[later-2];
          if (slot == pend_head && head_wbeats >= 15)
            $fatal(
                1,
                "usp_scoreboard: drain of result %0d ends at tick %0d: late or not is open",
                later - 2,
                later
            );
          pend_late[slot] = 1'b1;
          pend_new_res[slot] = later;
          late_drains = late_drains + 1;
          if (!model_wr_err) wr_err_cycle = tb_cycle;
          model_wr_err = 1'b1;
        end else if (r_drain[later-2] == 2 && b_wait && last_written == later - 2) begin
          $fatal(1, "usp_scoreboard: drain of result %0d waits for its B at tick %0d: open case",
                 later - 2, later);
        end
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
        // One drain active and one queued: this request is dropped (never written).
        drop = 1'b0;
        if (pend_count >= 2) begin
          if (head_wbeats >= 15)
            $fatal(
                1,
                "usp_scoreboard: result %0d meets a drain ending: dropped or not is open",
                result_n
            );
          drop = 1'b1;
        end else if (pend_count == 1 && b_wait) begin
          $fatal(1, "usp_scoreboard: result %0d meets a drain waiting only for B: open case",
                 result_n);
        end
        if (pend_count == PEND_DEPTH)
          $fatal(1, "usp_scoreboard: %0d spectra waiting to be written", pend_count);
        if (result_n < MAX_FRAMES) r_drain[result_n] = drop ? 3 : 1;
        if (drop) begin
          dropped_drains = dropped_drains + 1;
          if (!model_wr_err) wr_err_cycle = tb_cycle;
          model_wr_err = 1'b1;
        end else begin
          slot = (pend_head + pend_count) % PEND_DEPTH;
          pend_addr[slot] = out_base + ch * stride;
          pend_data[slot] = data;
          pend_ch[slot] = ch;
          pend_fr[slot] = fr;
          pend_bad[slot] = bad;
          pend_res[slot] = result_n;
          pend_late[slot] = 1'b0;
          if (result_n < MAX_FRAMES) r_slot[result_n] = slot;
          pend_count = pend_count + 1;
        end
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
        if (!pend_late[pend_head]) begin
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
        end else begin
          // A late drain: each sample is this frame's or the later frame's (zero if bad).
          later = pend_new_res[pend_head];
          later_verdict = judge_fetch(later);
          if (later_verdict == 2)
            $fatal(1, "usp_scoreboard: later frame %0d of a late drain is undecided", later);
          later_ch = later % channels;
          later_fr = (later / channels) % frames;
          for (i = 0; i < 16; i = i + 1)
          later_data[32*i+:32] = (later_verdict == 1) ? 32'd0 :
              expect_words[(later_ch*frames+later_fr)*16+i];
          first_new = 16;
          for (i = 0; i < 16; i = i + 1) begin
            for (half = 0; half < 2; half = half + 1) begin
              got_half = wr_burst_data[32*i+16*half+:16];
              old_half = pend_data[pend_head][32*i+16*half+:16];
              new_half = later_data[32*i+16*half+:16];
              if (got_half != old_half && got_half != new_half)
                $fatal(
                    1,
                    "usp_scoreboard: late drain of result %0d sample %0d = 0x%04h, neither its own 0x%04h nor result %0d's 0x%04h",
                    pend_res[pend_head],
                    2 * i + half,
                    got_half,
                    old_half,
                    later,
                    new_half
                );
              if (got_half != old_half) late_new_halves = late_new_halves + 1;
            end
            if (first_new == 16 && wr_burst_data[32*i+:32] != pend_data[pend_head][32*i+:32])
              first_new = i;
          end
          // Stalled through the whole later frame: beats read before it are old, the rest new.
          if (late_prefix) begin
            for (i = first_new; i < 16; i = i + 1)
            if (wr_burst_data[32*i+:32] != later_data[32*i+:32])
              $fatal(
                  1,
                  "usp_scoreboard: late drain of result %0d beat %0d = 0x%08h after a new beat, expected result %0d's 0x%08h",
                  pend_res[pend_head],
                  i,
                  wr_burst_data[32*i+:32],
                  later,
                  later_data[32*i+:32]
              );
          end
          if (first_new > late_prefix_max) late_prefix_max = first_new;
        end
        if (head_wbeats != 16)
          $fatal(1, "usp_scoreboard: spectrum burst with %0d W beats counted", head_wbeats);
        head_wbeats = 0;
        b_wait = 1'b1;
        last_written = pend_res[pend_head];
        if (pend_res[pend_head] < MAX_FRAMES) r_drain[pend_res[pend_head]] = 2;
        for (i = 0; i < channels; i = i + 1) begin
          if (out_base + i * stride == wr_burst_addr) begin
            slot_known[i] = 1'b1;
            slot_data[i]  = wr_burst_data;
          end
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
          $fatal(
              1, "usp_scoreboard: status_wr_err not set after the write error at %0d", wr_err_cycle
          );
      end
      // ---------------------------------------------------------- sticky read fault
      if (tb_cycle >= check_from) begin
        if (status_rd_fault && !model_rd_fault)
          $fatal(1, "usp_scoreboard: status_rd_fault at %0d without a stray R beat", tb_cycle);
        if (!status_rd_fault && model_rd_fault && tb_cycle > rd_fault_cycle + 4)
          $fatal(
              1,
              "usp_scoreboard: status_rd_fault not set after the stray beat at %0d",
              rd_fault_cycle
          );
      end
    end
  end

endmodule
