// Concurrent-SVA twins of the usp_ctrl formal properties (formal/ctrl_props.sv, C1..C6), with
// the abstract sequencer of the formal environment as assume properties (simulation checks
// that the stimulus obeys them). Bound to usp_ctrl; fsva_hits counts non-vacuous evaluations.
module usp_ctrl_formal_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       enable,
    input logic       frame_tick,
    input logic       result_valid,
    input logic       ctrl_fetch_start,
    input logic       ctrl_fetch_bank,
    input logic       ctrl_fetch_close,
    input logic       ctrl_ibank_sel,
    input logic       ctrl_seq_start,
    input logic       seq_end_d,
    input logic       seq_busy,
    input logic [2:0] ctrl_state
);
  `include "usp_defs.vh"

  // ------------------------------------------------------------ environment models
  // Sequencer (section 6.5): busy from the cycle after the start pulse through END in D.
  logic env_seq_busy_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      env_seq_busy_q <= 1'b0;
    end else if (ctrl_seq_start) begin
      env_seq_busy_q <= 1'b1;
    end else if (seq_end_d) begin
      env_seq_busy_q <= 1'b0;
    end
  end

  // Live fetch (sections 6.8 and 9): from ctrl_fetch_start until ctrl_fetch_close or the
  // next start; a close in the start cycle cancels that fetch, so it is never live. Beats in
  // a close or start cycle are dropped by usp_axi_rd.
  logic env_fetch_live_q;
  logic env_fetch_bank_q;
  logic env_fetch_writes;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      env_fetch_live_q <= 1'b0;
      env_fetch_bank_q <= 1'b0;
    end else begin
      if (ctrl_fetch_start) begin
        env_fetch_bank_q <= ctrl_fetch_bank;
      end
      if (ctrl_fetch_close) begin
        env_fetch_live_q <= 1'b0;
      end else if (ctrl_fetch_start) begin
        env_fetch_live_q <= 1'b1;
      end
    end
  end
  assign env_fetch_writes = env_fetch_live_q && !ctrl_fetch_start && !ctrl_fetch_close;

  // ------------------------------------------------------------ environment assumptions
  // Section 6.5: seq_busy from the cycle after ctrl_seq_start through END in D.
  m_seq_busy :
  assume property (@(posedge clk) disable iff (!rst_n) seq_busy == env_seq_busy_q)
  else $fatal(1, "ctrl formal env: seq_busy differs from the sequencer model");
  // Section 6.5: END in D only while the sequencer is busy.
  m_seq_end_busy :
  assume property (@(posedge clk) disable iff (!rst_n) seq_end_d |-> env_seq_busy_q)
  else $fatal(1, "ctrl formal env: seq_end_d while the sequencer is idle");

  // ------------------------------------------------------------ properties
  // C1 Section 9: a frame starts (ctrl_seq_start at T+1) only for a tick edge in a cycle T
  // that is ARMED with enable high. The tick history restarts with reset, as the
  // controller's does.
  logic tick_q;
  logic armed_edge;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_q <= 1'b0;
    end else begin
      tick_q <= frame_tick;
    end
  end
  assign armed_edge = (ctrl_state == USP_ST_ARMED) && enable && frame_tick && !tick_q;
  a_accept_armed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!armed_edge |=> !ctrl_seq_start) and (ctrl_seq_start |-> (ctrl_state == USP_ST_RUN)))
  else $fatal(1, "ctrl: frame started without a tick edge in ARMED");
  // C2 result_valid is a single-cycle pulse.
  a_result_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |=> !result_valid)
  else $fatal(1, "ctrl: result_valid longer than one cycle");
  // C3 The fill bank of a live fetch differs from the input compute bank.
  a_fill_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ctrl_fetch_start |-> (ctrl_fetch_bank != ctrl_ibank_sel)) and
      (env_fetch_writes |-> (env_fetch_bank_q != ctrl_ibank_sel)))
  else $fatal(1, "ctrl: live fetch fills the input compute bank");
  // C4 The state register holds only the seven USP_ST_* codes.
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_state <= USP_ST_STOPPING)
  else $fatal(1, "ctrl: illegal state code");
  // C5 No sequencer start while the sequencer is busy.
  a_seq_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_seq_start |-> !seq_busy)
  else $fatal(1, "ctrl: sequencer started while busy");

  // C6 Section 9: a tick accepted while a fetch is open or starting closes it in that cycle;
  // in the frame-0 start cycle the close comes with the start pulse.
  a_close_on_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
      (armed_edge && (ctrl_fetch_start || env_fetch_live_q)) |-> ctrl_fetch_close)
  else $fatal(1, "ctrl: accepted tick did not close the open fetch in its cycle");

  // ------------------------------------------------------------ non-vacuous evaluations
  // fsva_close_hits counts C6 antecedents, fsva_start_close_hits those in a fetch start
  // cycle (the frame-0 tick in its start cycle).
  int unsigned fsva_hits = 0;
  int unsigned fsva_close_hits = 0;
  int unsigned fsva_start_close_hits = 0;
  logic        prev_result_q;
  always_ff @(posedge clk) begin
    prev_result_q <= rst_n && result_valid;
    if (rst_n) begin
      fsva_hits <= fsva_hits + 32'd1 + 32'(ctrl_seq_start) * 32'd2 + 32'(prev_result_q) +
          32'(ctrl_fetch_start) + 32'(env_fetch_writes);
      fsva_close_hits <= fsva_close_hits + 32'(armed_edge && (ctrl_fetch_start || env_fetch_live_q));
      fsva_start_close_hits <= fsva_start_close_hits + 32'(armed_edge && ctrl_fetch_start);
    end
  end

endmodule
