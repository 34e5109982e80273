// Concurrent-SVA twins of the usp_axi_rd formal properties (formal/axi_rd_props.sv, P1..P7),
// with the formal environment assumptions as assume properties (simulation checks that the
// stimulus obeys them). Bound to usp_axi_rd; fsva_hits counts non-vacuous evaluations.
module usp_axi_rd_formal_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] m_axi_araddr,
    input logic [ 7:0] m_axi_arlen,
    input logic [ 2:0] m_axi_arsize,
    input logic [ 1:0] m_axi_arburst,
    input logic [ 3:0] m_axi_arid,
    input logic        m_axi_arlock,
    input logic [ 3:0] m_axi_arcache,
    input logic [ 2:0] m_axi_arprot,
    input logic        m_axi_arvalid,
    input logic        m_axi_arready,
    input logic        m_axi_rvalid,
    input logic        m_axi_rlast,
    input logic        m_axi_rready,
    input logic        ldr_ar_req,
    input logic [31:0] ldr_ar_addr,
    input logic [ 3:0] ldr_ar_len,
    input logic        ctrl_fetch_start,
    input logic [31:0] ctrl_fetch_addr,
    input logic        ctrl_fetch_close
);
  `include "usp_defs.vh"

  logic [56:0] ar_payload;
  assign ar_payload = {
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arid,
    m_axi_arlock,
    m_axi_arcache,
    m_axi_arprot
  };

  // ------------------------------------------------------------ bus model
  // Read bursts issued (AR handshakes) minus bursts completed (section 6.8: at the first beat
  // with RLAST or the ARLEN + 1 -th beat, whichever comes first).
  logic       ar_hs;
  logic       r_hs;
  logic       env_rd_done;
  logic [1:0] env_rd_cnt_q;
  logic [3:0] env_rd_len_q;
  logic [3:0] env_rd_beat_q;

  assign ar_hs = m_axi_arvalid && m_axi_arready;
  assign r_hs = m_axi_rvalid && m_axi_rready;
  assign env_rd_done = r_hs && (env_rd_cnt_q != 2'd0) &&
      ((env_rd_beat_q == env_rd_len_q) || m_axi_rlast);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      env_rd_cnt_q  <= 2'd0;
      env_rd_len_q  <= 4'd0;
      env_rd_beat_q <= 4'd0;
    end else begin
      if (ar_hs && !env_rd_done && (env_rd_cnt_q != 2'd3)) begin
        env_rd_cnt_q <= env_rd_cnt_q + 2'd1;
      end else if (env_rd_done && !ar_hs) begin
        env_rd_cnt_q <= env_rd_cnt_q - 2'd1;
      end
      if (ar_hs && ((env_rd_cnt_q == 2'd0) || env_rd_done)) begin
        env_rd_len_q  <= m_axi_arlen[3:0];
        env_rd_beat_q <= 4'd0;
      end else if (r_hs && (env_rd_cnt_q != 2'd0)) begin
        env_rd_beat_q <= env_rd_done ? 4'd0 : env_rd_beat_q + 4'd1;
      end
    end
  end

  // Fetch requests (sections 6.8 and 9): from a close (a close in a start cycle included)
  // until the next start without a close no fetch AR may be presented. A new AR in a cycle
  // with a loader request in it or in the cycle before may be the loader's and is left out.
  logic env_fetch_none_q;
  logic prev_ldr_req_q;
  logic prev_ar_wait_hist_q;
  logic new_ar;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      env_fetch_none_q    <= 1'b1;
      prev_ldr_req_q      <= 1'b0;
      prev_ar_wait_hist_q <= 1'b0;
    end else begin
      if (ctrl_fetch_close) env_fetch_none_q <= 1'b1;
      else if (ctrl_fetch_start) env_fetch_none_q <= 1'b0;
      prev_ldr_req_q      <= ldr_ar_req;
      prev_ar_wait_hist_q <= m_axi_arvalid && !m_axi_arready;
    end
  end
  assign new_ar = m_axi_arvalid && !prev_ar_wait_hist_q;

  // A start without a close while no AR is presented, no burst is outstanding and the loader
  // does not request: the slot is free for it.
  logic start_free;
  assign start_free = ctrl_fetch_start && !ctrl_fetch_close && !ldr_ar_req && !m_axi_arvalid &&
      (env_rd_cnt_q == 2'd0);

  // ------------------------------------------------------------ environment assumptions
  // Section 10: R beats only for a handshaken AR.
  m_r_after_ar :
  assume property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> (env_rd_cnt_q != 2'd0))
  else $fatal(1, "axi_rd formal env: R beat without an outstanding burst");
  // Sections 9 and 10: frame fetches are 64-byte aligned.
  m_fetch_aligned :
  assume property (@(posedge clk) disable iff (!rst_n)
      ctrl_fetch_start |-> (ctrl_fetch_addr[5:0] == 6'd0))
  else $fatal(1, "axi_rd formal env: fetch address not 64-byte aligned");
  // Section 7: loader requests word aligned and inside one 4 KB page.
  m_ldr_in_page :
  assume property (@(posedge clk) disable iff (!rst_n)
      ldr_ar_req |-> ((ldr_ar_addr[1:0] == 2'd0) &&
                      (({1'b0, ldr_ar_addr[11:2]} + {7'd0, ldr_ar_len}) <= 11'd1023)))
  else $fatal(1, "axi_rd formal env: loader request crosses a 4 KB page");

  // ------------------------------------------------------------ properties
  // P1 ARVALID stays high with a stable payload until ARREADY.
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_axi_arvalid && !m_axi_arready) |=> (m_axi_arvalid && $stable(
      ar_payload
  )))
  else $fatal(1, "axi_rd: AR valid or payload changed before ARREADY");
  // P2 At most one read burst outstanding; no AR presented while one is.
  a_rd_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      (env_rd_cnt_q <= 2'd1) and (m_axi_arvalid |-> (env_rd_cnt_q == 2'd0)))
  else $fatal(1, "axi_rd: more than one read burst outstanding");
  // P3 ARLEN at most 15.
  a_arlen :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> (m_axi_arlen <= 8'd15))
  else $fatal(1, "axi_rd: ARLEN above 15");
  // P4 No burst crosses a 4 KB boundary.
  a_no_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> (({1'b0, m_axi_araddr[11:2]} + {3'd0, m_axi_arlen}) <= 11'd1023))
  else $fatal(1, "axi_rd: burst crosses a 4 KB boundary");
  // P5 Section 6.8: from the second cycle out of reset RREADY is high while no burst is
  // outstanding, so a stray beat is taken.
  logic out_of_reset_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end
  a_rready :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_of_reset_q && (env_rd_cnt_q == 2'd0)) |-> m_axi_rready)
  else $fatal(1, "axi_rd: RREADY low with no burst outstanding");
  // P6 Sections 6.8 and 9: no AR for a fetch closed before its AR was presented, nor for a
  // start with a close in its own cycle, whether the slot was free or busy at that start.
  a_no_ar_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(env_fetch_none_q && new_ar && !ldr_ar_req && !prev_ldr_req_q))
  else $fatal(1, "axi_rd: fetch AR presented after its close");
  // P7 Sections 6.8 and 9: a start without a close and the slot free presents its 16-beat AR
  // at its address in the next cycle.
  a_ar_at_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_free |=> (m_axi_arvalid && (m_axi_araddr == $past(
      ctrl_fetch_addr
  )) && (m_axi_arlen == 8'd15)))
  else $fatal(1, "axi_rd: start with the slot free did not present its AR in the next cycle");

  // ------------------------------------------------------------ non-vacuous evaluations
  // fsva_start_close_hits counts starts with a close in their cycle (P6), fsva_at_once_hits
  // the starts P7 judges, fsva_none_ar_hits new ARs P6 judges.
  int unsigned fsva_hits = 0;
  int unsigned fsva_start_close_hits = 0;
  int unsigned fsva_at_once_hits = 0;
  int unsigned fsva_none_ar_hits = 0;
  logic        prev_ar_wait_q;
  always_ff @(posedge clk) begin
    prev_ar_wait_q <= rst_n && m_axi_arvalid && !m_axi_arready;
    if (rst_n) begin
      fsva_hits <= fsva_hits + 32'(prev_ar_wait_q) + 32'd1 + 32'(m_axi_arvalid) * 32'd2 +
          32'(env_rd_cnt_q == 2'd0);
      fsva_start_close_hits <= fsva_start_close_hits + 32'(ctrl_fetch_start && ctrl_fetch_close);
      fsva_at_once_hits <= fsva_at_once_hits + 32'(start_free);
      fsva_none_ar_hits <= fsva_none_ar_hits + 32'(new_ar && !ldr_ar_req && !prev_ldr_req_q);
    end
  end

endmodule
