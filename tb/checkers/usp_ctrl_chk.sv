// Frame controller checker (spec sections 6.11 and 9): legal states and transitions, tick
// acceptance only from ARMED, result_valid timing against seq_end_d, one-cycle pulses, input
// bank roles (the compute bank is never the bank a running fetch fills) and the judgment of
// an open fetch at an accepted tick, in the frame-0 fetch's start cycle too.
module usp_ctrl_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       enable,
    input logic       frame_tick,
    input logic [2:0] ctrl_state,
    input logic       result_valid,
    input logic       ctrl_seq_start,
    input logic       seq_busy,
    input logic       seq_end_d,
    input logic       ctrl_fetch_start,
    input logic       ctrl_fetch_bank,
    input logic       ctrl_fetch_close,
    input logic       axrd_fetch_done,
    input logic       ctrl_ibank_sel,
    input logic       ctrl_drain_start,
    input logic       ctrl_load_start
);
  `include "usp_defs.vh"

  // Cycles since reset release, so that look-back checks never reach into a reset.
  logic [3:0] chk_up_cnt_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_up_cnt_q <= 4'd0;
    else if (chk_up_cnt_q != 4'hF) chk_up_cnt_q <= chk_up_cnt_q + 4'd1;
  end

  // Fill bank of the fetch in flight, from its start through the cycle of its close. A close
  // in the start cycle judges that fetch at once (section 9: a tick in the frame-0 start
  // cycle); the read master cancels it, so it is not in flight afterwards.
  logic chk_fetch_act_q;
  logic chk_fill_bank_q;
  logic fill_bank_now;
  assign fill_bank_now = ctrl_fetch_start ? ctrl_fetch_bank : chk_fill_bank_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_fetch_act_q <= 1'b0;
      chk_fill_bank_q <= 1'b0;
    end else begin
      if (ctrl_fetch_start) chk_fill_bank_q <= ctrl_fetch_bank;
      if (ctrl_fetch_close) chk_fetch_act_q <= 1'b0;
      else if (ctrl_fetch_start) chk_fetch_act_q <= 1'b1;
    end
  end

  // Accepted tick (section 9): a tick edge while ARMED with enable high; the tick history
  // restarts with reset, as the controller's does.
  logic chk_tick_q;
  logic chk_accept;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_tick_q <= 1'b0;
    else chk_tick_q <= frame_tick;
  end
  assign chk_accept = ctrl_state == USP_ST_ARMED && enable && frame_tick && !chk_tick_q;

  function automatic logic legal_step(input logic [2:0] prev, input logic [2:0] cur);
    if (prev == cur) legal_step = (cur != USP_ST_CONFIG);
    else begin
      case (prev)
        USP_ST_IDLE: legal_step = (cur == USP_ST_CONFIG);
        USP_ST_CONFIG: legal_step = (cur == USP_ST_LOAD) || (cur == USP_ST_ERROR);
        USP_ST_LOAD:
        legal_step = (cur == USP_ST_ARMED) || (cur == USP_ST_ERROR) || (cur == USP_ST_STOPPING);
        USP_ST_ARMED: legal_step = (cur == USP_ST_RUN) || (cur == USP_ST_STOPPING);
        USP_ST_RUN: legal_step = (cur == USP_ST_ARMED) || (cur == USP_ST_STOPPING);
        USP_ST_STOPPING: legal_step = (cur == USP_ST_IDLE);
        USP_ST_ERROR: legal_step = (cur == USP_ST_IDLE);
        default: legal_step = 1'b0;
      endcase
    end
  endfunction

  a_state_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {ctrl_state, result_valid, ctrl_seq_start, ctrl_fetch_start, ctrl_drain_start}
  ))
  else $error("CTRL: state or a pulse output is X");

  a_state_range :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_state <= USP_ST_STOPPING)
  else $error("CTRL: state code outside the table of section 9");

  a_state_step :
  assert property (@(posedge clk) disable iff (!rst_n) chk_up_cnt_q != 4'd0 |-> legal_step(
      $past(ctrl_state), ctrl_state
  ))
  else $error("CTRL: state transition not in the table of section 9");

  a_idle_after_reset :
  assert property (@(posedge clk) !rst_n |-> ctrl_state == USP_ST_IDLE)
  else $error("CTRL: state not IDLE in reset");

  a_seq_start_from_armed :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_seq_start |-> chk_up_cnt_q != 4'd0 && $past(
      ctrl_state
  ) == USP_ST_ARMED && ctrl_state == USP_ST_RUN)
  else $error("CTRL: sequencer start not in the first RUN cycle after ARMED");

  a_run_entry_starts :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_state == USP_ST_RUN && $past(
      ctrl_state
  ) != USP_ST_RUN |-> ctrl_seq_start)
  else $error("CTRL: RUN entered without a sequencer start");

  a_seq_start_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_seq_start |-> !seq_busy)
  else $error("CTRL: sequencer start while the sequencer is busy");

  a_result_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |=> !result_valid)
  else $error("CTRL: result_valid longer than one cycle");

  // END in D at T+2+n_exec, result_valid at T+L = T+8+n_exec: USP_RESULT_DELAY cycles later.
  a_result_after_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_up_cnt_q > 4'(USP_RESULT_DELAY) |-> result_valid == $past(
      seq_end_d, USP_RESULT_DELAY
  ))
  else $error("CTRL: result_valid not exactly USP_RESULT_DELAY cycles after END in D");

  a_result_leaves_run :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> $past(
      ctrl_state
  ) == USP_ST_RUN && (ctrl_state == USP_ST_ARMED || ctrl_state == USP_ST_STOPPING))
  else $error("CTRL: result_valid not in the cycle after the last RUN cycle");

  a_drain_with_result :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_drain_start == result_valid)
  else $error("CTRL: drain start not with result_valid");

  a_fill_not_compute :
  assert property (@(posedge clk) disable iff (!rst_n)
      (chk_fetch_act_q || ctrl_fetch_start) && !axrd_fetch_done |-> ctrl_ibank_sel != fill_bank_now)
  else $error("CTRL: the input compute bank is the bank being filled");

  // Section 9: the judgment is taken at the next accepted tick, so an accepted tick closes the
  // fetch in flight in its own cycle, the frame-0 fetch in its start cycle included.
  a_close_on_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_accept && (chk_fetch_act_q || ctrl_fetch_start) |-> ctrl_fetch_close)
  else $error("CTRL: accepted tick without ctrl_fetch_close of the fetch in flight");

  a_fetch_start_armed :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_fetch_start |-> ctrl_state == USP_ST_RUN || ctrl_state == USP_ST_ARMED)
  else $error("CTRL: fetch start outside ARMED and RUN");

  a_load_start_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_load_start |-> ctrl_state == USP_ST_LOAD || ctrl_state == USP_ST_CONFIG)
  else $error("CTRL: loader start outside CONFIG and LOAD");

endmodule
