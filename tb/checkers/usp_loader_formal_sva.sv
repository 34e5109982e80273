// Concurrent-SVA twins of the usp_loader formal properties (formal/loader_props.sv, L1..L5),
// with the abstract read master of the formal environment as assume properties (simulation
// checks that the stimulus obeys them). Bound to usp_loader; fsva_hits counts non-vacuous
// evaluations.
module usp_loader_formal_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        ldr_ar_req,
    input logic [31:0] ldr_ar_addr,
    input logic [ 3:0] ldr_ar_len,
    input logic        axrd_ldr_ack,
    input logic        axrd_ldr_valid,
    input logic        axrd_ldr_last,
    input logic        ldr_imem_wr_en,
    input logic        ldr_coef0_wr_en,
    input logic        ldr_coef1_wr_en,
    input logic        ldr_done,
    input logic        ldr_fail,
    input logic        ldr_busy
);
  `include "usp_defs.vh"

  logic [35:0] req_payload;
  assign req_payload = {ldr_ar_addr, ldr_ar_len};

  // ------------------------------------------------------------ environment model
  // A loader burst is outstanding from its acknowledge until its last expected beat.
  logic env_out_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      env_out_q <= 1'b0;
    end else if (axrd_ldr_ack) begin
      env_out_q <= 1'b1;
    end else if (axrd_ldr_valid && axrd_ldr_last) begin
      env_out_q <= 1'b0;
    end
  end

  // ------------------------------------------------------------ environment assumptions
  // Section 6.8: an acknowledge takes a pending request.
  m_ack_req :
  assume property (@(posedge clk) disable iff (!rst_n) axrd_ldr_ack |-> ldr_ar_req)
  else $fatal(1, "loader formal env: acknowledge without a request");
  // Section 6.8: loader beats belong to an acknowledged burst, after its acknowledge.
  m_beat_in_burst :
  assume property (@(posedge clk) disable iff (!rst_n)
      axrd_ldr_valid |-> (env_out_q && !axrd_ldr_ack))
  else $fatal(1, "loader formal env: beat outside an acknowledged burst");

  // ------------------------------------------------------------ properties
  // L1 ldr_done and ldr_fail never in the same cycle.
  a_done_fail :
  assert property (@(posedge clk) disable iff (!rst_n) !(ldr_done && ldr_fail))
  else $fatal(1, "loader: done and fail together");
  // L2 IMEM and coefficient writes only while busy.
  a_wr_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ldr_imem_wr_en || ldr_coef0_wr_en || ldr_coef1_wr_en) |-> ldr_busy)
  else $fatal(1, "loader: memory write while not busy");
  // L3 No request while a burst is in flight.
  a_one_req :
  assert property (@(posedge clk) disable iff (!rst_n) ldr_ar_req |-> !env_out_q)
  else $fatal(1, "loader: second request while a burst is outstanding");
  // L4 A request holds with a stable payload until acknowledged.
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ldr_ar_req && !axrd_ldr_ack) |=> (ldr_ar_req && $stable(
      req_payload
  )))
  else $fatal(1, "loader: request dropped or changed before its acknowledge");
  // L5 A request is word aligned and never crosses a 4 KB page.
  a_req_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldr_ar_req |-> ((ldr_ar_addr[1:0] == 2'd0) &&
                      (({1'b0, ldr_ar_addr[11:2]} + {7'd0, ldr_ar_len}) <= 11'd1023)))
  else $fatal(1, "loader: request crosses a 4 KB page");

  // ------------------------------------------------------------ non-vacuous evaluations
  int unsigned fsva_hits = 0;
  logic        prev_req_wait_q;
  always_ff @(posedge clk) begin
    prev_req_wait_q <= rst_n && ldr_ar_req && !axrd_ldr_ack;
    if (rst_n) begin
      fsva_hits <= fsva_hits + 32'd1 + 32'(ldr_imem_wr_en || ldr_coef0_wr_en || ldr_coef1_wr_en)
          + 32'(ldr_ar_req) * 32'd2 + 32'(prev_req_wait_q);
    end
  end

endmodule
