// Formal property wrapper of usp_axi_wr (specification sections 6.9 and 10): AW and W
// handshake hold, WLAST on the 16th beat, one write burst outstanding, WSTRB all ones.
// Each property is one expression over hand-kept history registers; assumptions constrain
// the inputs only. The concurrent-SVA twin is tb/checkers/usp_axi_wr_formal_sva.sv.
module axi_wr_props (
    input logic        clk,
    input logic        rst_n,
    input logic        m_axi_awready,
    input logic        m_axi_wready,
    input logic [ 1:0] m_axi_bresp,
    input logic [ 3:0] m_axi_bid,
    input logic        m_axi_bvalid,
    input logic        ctrl_drain_start,
    input logic        ctrl_drain_bank,
    input logic [31:0] ctrl_drain_addr,
    input logic [31:0] obank_rd_data
);
  `include "usp_defs.vh"

  logic [31:0] m_axi_awaddr;
  logic [ 7:0] m_axi_awlen;
  logic [ 2:0] m_axi_awsize;
  logic [ 1:0] m_axi_awburst;
  logic [ 3:0] m_axi_awid;
  logic        m_axi_awlock;
  logic [ 3:0] m_axi_awcache;
  logic [ 2:0] m_axi_awprot;
  logic        m_axi_awvalid;
  logic [31:0] m_axi_wdata;
  logic [ 3:0] m_axi_wstrb;
  logic        m_axi_wlast;
  logic        m_axi_wvalid;
  logic        m_axi_bready;
  logic        axwr_obank_rd_bank;
  logic [ 3:0] axwr_obank_rd_beat;
  logic [ 1:0] axwr_bank_busy;
  logic        axwr_err;
  logic        axwr_idle;

  usp_axi_wr u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awlock      (m_axi_awlock),
      .m_axi_awcache     (m_axi_awcache),
      .m_axi_awprot      (m_axi_awprot),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (m_axi_awready),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (m_axi_wready),
      .m_axi_bresp       (m_axi_bresp),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready),
      .ctrl_drain_start  (ctrl_drain_start),
      .ctrl_drain_bank   (ctrl_drain_bank),
      .ctrl_drain_addr   (ctrl_drain_addr),
      .axwr_obank_rd_bank(axwr_obank_rd_bank),
      .axwr_obank_rd_beat(axwr_obank_rd_beat),
      .obank_rd_data     (obank_rd_data),
      .axwr_bank_busy    (axwr_bank_busy),
      .axwr_err          (axwr_err),
      .axwr_idle         (axwr_idle)
  );

  // ------------------------------------------------------------ history
  logic        past_valid;
  logic        prev_rst_n;
  logic        prev_aw_wait;  // AWVALID high and AWREADY low in the previous cycle
  logic        prev_w_wait;  // WVALID high and WREADY low in the previous cycle
  logic [56:0] prev_aw_payload;
  logic [36:0] prev_w_payload;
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

  initial past_valid = 1'b0;
  always_ff @(posedge clk) begin
    past_valid      <= 1'b1;
    prev_rst_n      <= rst_n;
    prev_aw_wait    <= m_axi_awvalid && !m_axi_awready;
    prev_w_wait     <= m_axi_wvalid && !m_axi_wready;
    prev_aw_payload <= aw_payload;
    prev_w_payload  <= w_payload;
  end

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

  // ------------------------------------------------------------ assumptions (inputs only)
  // Verification starts from reset.
  always_comb if (!past_valid) assume (!rst_n);
  // Section 10 (AXI4): the slave gives the write response only after both the AW handshake
  // and the WLAST handshake of the burst.
  always_comb
    assume (!rst_n || !m_axi_bvalid || ((env_aw_cnt_q != 2'd0) && (env_wl_cnt_q != 2'd0)));

  // ------------------------------------------------------------ properties
  // P1 AWVALID stays high with a stable payload until AWREADY.
  p_aw_hold :
  assert property (@(posedge clk)
      !(past_valid && rst_n && prev_rst_n && prev_aw_wait) ||
      (m_axi_awvalid && (aw_payload == prev_aw_payload)));
  // P2 WVALID stays high with stable WDATA, WSTRB and WLAST until WREADY.
  p_w_hold :
  assert property (@(posedge clk)
      !(past_valid && rst_n && prev_rst_n && prev_w_wait) ||
      (m_axi_wvalid && (w_payload == prev_w_payload)));
  // P3 WLAST is high exactly on the 16th beat of every burst.
  p_wlast :
  assert property (@(posedge clk)
      !rst_n || !m_axi_wvalid || (m_axi_wlast == (env_wbeat_q == 4'd15)));
  // P4 At most one write burst outstanding: no AW while a response is due, no data of a
  // second burst before the first one's response.
  p_wr_one :
  assert property (@(posedge clk)
      !rst_n || ((env_aw_cnt_q <= 2'd1) && (env_wl_cnt_q <= 2'd1) &&
                 (!m_axi_awvalid || (env_aw_cnt_q == 2'd0)) &&
                 (!m_axi_wvalid || (env_wl_cnt_q == 2'd0))));
  // P5 WSTRB is all ones while WVALID.
  p_wstrb :
  assert property (@(posedge clk) !rst_n || !m_axi_wvalid || (m_axi_wstrb == 4'hF));

endmodule
