// Concurrent-SVA twin of the frame latency proof (formal/latency_props.sv, F1..F4), bound to
// usp_ctrl in the top-level Verilator build. The counter-based form takes L from the case
// (exp_latency, set by the test for the image at cfg_prog_base; 0 leaves the checker off) and
// holds it through each load, as the proof holds its program. The counts are reported at the
// end.
module usp_latency_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       enable,
    input logic       frame_tick,
    input logic       result_valid,
    input logic       status_overrun,
    input logic [2:0] ctrl_state
);
  `include "usp_defs.vh"

  integer exp_latency;  // L of the image at cfg_prog_base (set by the test)
  initial exp_latency = 0;

  // L is a property of the image loaded (sections 4.8 and 9), and every enable rise leaves IDLE
  // to load again: lat_l_q follows exp_latency in IDLE (and in reset) and holds from the moment
  // the controller leaves IDLE until it is back, so each load is held to its own L.
  integer lat_l_q;
  always_ff @(posedge clk) begin
    if (!rst_n || ctrl_state == USP_ST_IDLE) lat_l_q <= exp_latency;
  end

  // Accepted tick (section 9): a rising frame_tick while ARMED with enable high; the tick
  // history restarts with reset, as the controller's does. lat_since_q counts the cycles since
  // the last accepted tick T (1 in T+1) up to T+L.
  logic   lat_tick_q;
  logic   lat_enable_q;
  logic   lat_drop_q;  // a tick edge inside the frame in the previous cycle
  logic   lat_overrun_q;
  logic   lat_frame_q;
  integer lat_since_q;
  logic   lat_tick_edge;
  logic   lat_accept;
  logic   lat_in_frame;  // cycles T+1 .. T+L-1
  logic   lat_due;  // cycle T+L
  assign lat_tick_edge = frame_tick && !lat_tick_q;
  assign lat_accept = (ctrl_state == USP_ST_ARMED) && enable && lat_tick_edge;
  assign lat_in_frame = lat_frame_q && (lat_since_q < lat_l_q);
  assign lat_due = lat_frame_q && (lat_since_q == lat_l_q);
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lat_tick_q <= 1'b0;
      lat_enable_q <= 1'b0;
      lat_drop_q <= 1'b0;
      lat_overrun_q <= 1'b0;
      lat_frame_q <= 1'b0;
      lat_since_q <= 0;
    end else begin
      lat_tick_q <= frame_tick;
      lat_enable_q <= enable;
      lat_drop_q <= lat_in_frame && lat_tick_edge;
      lat_overrun_q <= status_overrun;
      if (lat_accept) begin
        lat_frame_q <= 1'b1;
        lat_since_q <= 1;
      end else if (lat_due) begin
        lat_frame_q <= 1'b0;
      end else if (lat_frame_q) begin
        lat_since_q <= lat_since_q + 1;
      end
    end
  end

  // F1 result_valid rises in T+L for an accepted tick at T, and in no other cycle.
  a_result_at_l :
  assert property (@(posedge clk) disable iff (!rst_n || lat_l_q == 0)
      (lat_due |-> result_valid) and (result_valid |-> lat_due))
  else $error("latency: result_valid %0d in T+%0d, L = %0d", result_valid, lat_since_q, lat_l_q);
  // F2 In T+1 .. T+L-1 the controller is in RUN, so a tick edge there is not accepted.
  a_run_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n || lat_l_q == 0)
      lat_in_frame |-> (ctrl_state == USP_ST_RUN))
  else $error("latency: state %0d in cycle T+%0d of a frame", ctrl_state, lat_since_q);
  // F3 A tick edge dropped in T+1 .. T+L-1 sets status_overrun, and nothing else sets it.
  a_drop_overrun :
  assert property (@(posedge clk) disable iff (!rst_n || lat_l_q == 0)
      (lat_drop_q |-> status_overrun) and ((status_overrun && !lat_overrun_q) |-> lat_drop_q))
  else $error("latency: status_overrun %0d after a dropped tick %0d", status_overrun, lat_drop_q);
  // F4 In T+L the controller is ARMED again if enable was high in T+L-1.
  a_armed_at_l :
  assert property (@(posedge clk) disable iff (!rst_n || lat_l_q == 0)
      (result_valid && lat_enable_q) |-> (ctrl_state == USP_ST_ARMED))
  else $error("latency: state %0d at result_valid with enable high", ctrl_state);

  // Non-vacuous evaluations: results checked at T+L, ticks dropped inside a frame, ticks
  // accepted in the result cycle itself.
  int unsigned lat_results = 0;
  int unsigned lat_drops = 0;
  int unsigned lat_at_l_accepts = 0;
  always_ff @(posedge clk) begin
    if (rst_n && lat_l_q != 0) begin
      if (lat_due && result_valid) lat_results <= lat_results + 1;
      if (lat_in_frame && lat_tick_edge) lat_drops <= lat_drops + 1;
      if (lat_due && lat_accept) lat_at_l_accepts <= lat_at_l_accepts + 1;
    end
  end
  final begin
    $display("latency check: %0d results at T+L, L = %0d", lat_results, lat_l_q);
    $display("latency check: %0d ticks dropped in a frame, %0d accepted at T+L", lat_drops,
             lat_at_l_accepts);
  end

endmodule

bind usp_ctrl usp_latency_chk u_latency_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .enable        (enable),
    .frame_tick    (frame_tick),
    .result_valid  (result_valid),
    .status_overrun(status_overrun),
    .ctrl_state    (ctrl_state)
);
