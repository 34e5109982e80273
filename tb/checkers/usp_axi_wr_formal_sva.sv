// Concurrent-SVA twins of the usp_axi_wr formal properties (formal/axi_wr_props.sv, P1..P5),
// with the formal environment assumption as an assume property (simulation checks that the
// stimulus obeys it). Bound to usp_axi_wr; fsva_hits counts non-vacuous evaluations.
module usp_axi_wr_formal_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] m_axi_awaddr,
    input logic [ 7:0] m_axi_awlen,
    input logic [ 2:0] m_axi_awsize,
    input logic [ 1:0] m_axi_awburst,
    input logic [ 3:0] m_axi_awid,
    input logic        m_axi_awlock,
    input logic [ 3:0] m_axi_awcache,
    input logic [ 2:0] m_axi_awprot,
    input logic        m_axi_awvalid,
    input logic        m_axi_awready,
    input logic [31:0] m_axi_wdata,
    input logic [ 3:0] m_axi_wstrb,
    input logic        m_axi_wlast,
    input logic        m_axi_wvalid,
    input logic        m_axi_wready,
    input logic        m_axi_bvalid,
    input logic        m_axi_bready
);
  `include "usp_defs.vh"

  logic [56:0] aw_payload;
  logic [36:0] w_payload;
  assign aw_payload = {
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awid,
    m_axi_awlock,
    m_axi_awcache,
    m_axi_awprot
  };
  assign w_payload = {m_axi_wdata, m_axi_wstrb, m_axi_wlast};

  // ------------------------------------------------------------ bus model
  // Bursts with AW handshaken and without B, bursts with WLAST handshaken and without B, and
  // the W beat index inside the current burst.
  logic       aw_hs;
  logic       w_hs;
  logic       b_hs;
  logic [1:0] env_aw_cnt_q;
  logic [1:0] env_wl_cnt_q;
  logic [3:0] env_wbeat_q;

  assign aw_hs = m_axi_awvalid && m_axi_awready;
  assign w_hs  = m_axi_wvalid && m_axi_wready;
  assign b_hs  = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      env_aw_cnt_q <= 2'd0;
      env_wl_cnt_q <= 2'd0;
      env_wbeat_q  <= 4'd0;
    end else begin
      if (aw_hs && !b_hs && (env_aw_cnt_q != 2'd3)) begin
        env_aw_cnt_q <= env_aw_cnt_q + 2'd1;
      end else if (b_hs && !aw_hs) begin
        env_aw_cnt_q <= env_aw_cnt_q - 2'd1;
      end
      if (w_hs && m_axi_wlast && !b_hs && (env_wl_cnt_q != 2'd3)) begin
        env_wl_cnt_q <= env_wl_cnt_q + 2'd1;
      end else if (b_hs && !(w_hs && m_axi_wlast)) begin
        env_wl_cnt_q <= env_wl_cnt_q - 2'd1;
      end
      if (w_hs) begin
        env_wbeat_q <= env_wbeat_q + 4'd1;
      end
    end
  end

  // ------------------------------------------------------------ environment assumption
  // Section 10: the write response comes only after the AW and WLAST handshakes.
  m_b_after_aw_wlast :
  assume property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid |-> ((env_aw_cnt_q != 2'd0) && (env_wl_cnt_q != 2'd0)))
  else $fatal(1, "axi_wr formal env: B before AW and WLAST");

  // ------------------------------------------------------------ properties
  // P1 AWVALID stays high with a stable payload until AWREADY.
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_axi_awvalid && !m_axi_awready) |=> (m_axi_awvalid && $stable(
      aw_payload
  )))
  else $fatal(1, "axi_wr: AW valid or payload changed before AWREADY");
  // P2 WVALID stays high with stable WDATA, WSTRB and WLAST until WREADY.
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_axi_wvalid && !m_axi_wready) |=> (m_axi_wvalid && $stable(
      w_payload
  )))
  else $fatal(1, "axi_wr: W valid or payload changed before WREADY");
  // P3 WLAST exactly on the 16th beat.
  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid |-> (m_axi_wlast == (env_wbeat_q == 4'd15)))
  else $fatal(1, "axi_wr: WLAST not on the 16th beat");
  // P4 At most one write burst outstanding.
  a_wr_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((env_aw_cnt_q <= 2'd1) && (env_wl_cnt_q <= 2'd1)) and
      (m_axi_awvalid |-> (env_aw_cnt_q == 2'd0)) and (m_axi_wvalid |-> (env_wl_cnt_q == 2'd0)))
  else $fatal(1, "axi_wr: more than one write burst outstanding");
  // P5 WSTRB all ones while WVALID.
  a_wstrb :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> (m_axi_wstrb == 4'hF))
  else $fatal(1, "axi_wr: WSTRB not all ones");

  // ------------------------------------------------------------ non-vacuous evaluations
  int unsigned fsva_hits = 0;
  logic        prev_aw_wait_q;
  logic        prev_w_wait_q;
  always_ff @(posedge clk) begin
    prev_aw_wait_q <= rst_n && m_axi_awvalid && !m_axi_awready;
    prev_w_wait_q  <= rst_n && m_axi_wvalid && !m_axi_wready;
    if (rst_n) begin
      fsva_hits <= fsva_hits + 32'(prev_aw_wait_q) + 32'(prev_w_wait_q) + 32'd1 +
          32'(m_axi_awvalid) + 32'(m_axi_wvalid) * 32'd3;
    end
  end

endmodule
