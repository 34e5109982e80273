// Concurrent-SVA twins of the usp_axi_rd formal properties (formal/axi_rd_props.sv, P1..P5),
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
    input logic [31:0] ctrl_fetch_addr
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

  // ------------------------------------------------------------ non-vacuous evaluations
  int unsigned fsva_hits = 0;
  logic        prev_ar_wait_q;
  always_ff @(posedge clk) begin
    prev_ar_wait_q <= rst_n && m_axi_arvalid && !m_axi_arready;
    if (rst_n) begin
      fsva_hits <= fsva_hits + 32'(prev_ar_wait_q) + 32'd1 + 32'(m_axi_arvalid) * 32'd2 +
          32'(env_rd_cnt_q == 2'd0);
    end
  end

endmodule
