// ubiety-spectra AXI4 write master (specification section 6.9): one 16-beat INCR burst per
// drained output bank, one drain active and one queued, AW and W channels registered.
module usp_axi_wr (
    input  wire        clk,
    input  wire        rst_n,
    // AW channel
    output reg  [31:0] m_axi_awaddr,
    output reg  [ 7:0] m_axi_awlen,
    output reg  [ 2:0] m_axi_awsize,
    output reg  [ 1:0] m_axi_awburst,
    output reg  [ 3:0] m_axi_awid,
    output reg         m_axi_awlock,
    output reg  [ 3:0] m_axi_awcache,
    output reg  [ 2:0] m_axi_awprot,
    output reg         m_axi_awvalid,
    input  wire        m_axi_awready,
    // W channel
    output reg  [31:0] m_axi_wdata,
    output reg  [ 3:0] m_axi_wstrb,
    output reg         m_axi_wlast,
    output reg         m_axi_wvalid,
    input  wire        m_axi_wready,
    // B channel
    input  wire [ 1:0] m_axi_bresp,
    input  wire [ 3:0] m_axi_bid,
    input  wire        m_axi_bvalid,
    output reg         m_axi_bready,
    // drain requests from the controller
    input  wire        ctrl_drain_start,
    input  wire        ctrl_drain_bank,
    input  wire [31:0] ctrl_drain_addr,
    // output bank read port
    output wire        axwr_obank_rd_bank,
    output wire [ 3:0] axwr_obank_rd_beat,
    input  wire [31:0] obank_rd_data,
    // status
    output wire [ 1:0] axwr_bank_busy,
    output reg         axwr_err,
    output wire        axwr_idle
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "usp_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer AXWR_LEN = USP_BEATS - 1;  // spectrum burst AWLEN

  reg         axwr_act_q;  // a drain owns the channels, from its AW until its B
  reg         axwr_act_bank_q;
  reg         axwr_aw_done_q;  // AW of the active drain accepted
  reg         axwr_w_done_q;  // WLAST of the active drain accepted
  reg  [ 4:0] axwr_w_cnt_q;  // beats loaded into the W register so far (0..16)
  reg         axwr_qd_q;  // a drain request waits behind the active one
  reg         axwr_qd_bank_q;
  reg  [31:0] axwr_qd_addr_q;

  wire        axwr_aw_hs;
  wire        axwr_w_hs;
  wire        axwr_b_hs;
  wire        axwr_b_exp;
  wire        axwr_b_bad;
  wire        axwr_done;
  wire        axwr_w_load;
  wire        axwr_start_act;
  wire        axwr_start_qd;
  wire        axwr_qd_act;
  wire        axwr_drop;

  assign axwr_aw_hs = m_axi_awvalid && m_axi_awready;
  assign axwr_w_hs = m_axi_wvalid && m_axi_wready;
  assign axwr_b_hs = m_axi_bvalid && m_axi_bready;

  // The response closes the active drain once its AW and WLAST are (being) accepted.
  assign axwr_b_exp = axwr_act_q && (axwr_aw_done_q || axwr_aw_hs)
      && (axwr_w_done_q || (axwr_w_hs && m_axi_wlast));
  assign axwr_done = axwr_b_hs && axwr_b_exp;
  assign axwr_b_bad = (m_axi_bresp != USP_AXI_RESP_OKAY) || (m_axi_bid != {USP_AXI_ID_W{1'b0}});

  // Request routing: straight to the channels when free (or freed now), else to the queue.
  assign axwr_qd_act = axwr_done && axwr_qd_q;
  assign axwr_start_act = ctrl_drain_start && (!axwr_act_q || (axwr_done && !axwr_qd_q));
  assign axwr_start_qd = ctrl_drain_start && axwr_act_q && (!axwr_qd_q || axwr_done)
      && !axwr_start_act;
  assign axwr_drop = ctrl_drain_start && !axwr_start_act && !axwr_start_qd;

  // The W register takes the next bank beat when it is empty or its beat is being accepted.
  assign axwr_w_load = axwr_act_q && !axwr_done && (axwr_w_cnt_q != USP_BEATS[4:0])
      && (!m_axi_wvalid || m_axi_wready);
  assign axwr_obank_rd_bank = axwr_act_bank_q;
  assign axwr_obank_rd_beat = axwr_w_cnt_q[3:0];

  assign axwr_bank_busy[0] = (axwr_act_q && !axwr_act_bank_q) || (axwr_qd_q && !axwr_qd_bank_q);
  assign axwr_bank_busy[1] = (axwr_act_q && axwr_act_bank_q) || (axwr_qd_q && axwr_qd_bank_q);
  assign axwr_idle = !axwr_act_q && !axwr_qd_q;

  // Active drain, AW and W channels
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_awvalid   <= 1'b0;
      m_axi_awaddr    <= 32'd0;
      m_axi_awlen     <= 8'd0;
      m_axi_awsize    <= 3'd0;
      m_axi_awburst   <= 2'd0;
      m_axi_awid      <= 4'd0;
      m_axi_awlock    <= 1'b0;
      m_axi_awcache   <= 4'd0;
      m_axi_awprot    <= 3'd0;
      m_axi_wvalid    <= 1'b0;
      m_axi_wdata     <= 32'd0;
      m_axi_wstrb     <= 4'd0;
      m_axi_wlast     <= 1'b0;
      m_axi_bready    <= 1'b0;
      axwr_act_q      <= 1'b0;
      axwr_act_bank_q <= 1'b0;
      axwr_aw_done_q  <= 1'b0;
      axwr_w_done_q   <= 1'b0;
      axwr_w_cnt_q    <= 5'd0;
    end else begin
      // Fixed attributes: zero in reset, constant afterwards.
      m_axi_awlen   <= AXWR_LEN[7:0];
      m_axi_awsize  <= USP_AXI_SIZE_4B;
      m_axi_awburst <= USP_AXI_BURST_INCR;
      m_axi_awid    <= {USP_AXI_ID_W{1'b0}};
      m_axi_awlock  <= 1'b0;
      m_axi_awcache <= USP_AXI_CACHE;
      m_axi_awprot  <= USP_AXI_PROT;
      m_axi_wstrb   <= 4'hF;
      m_axi_bready  <= 1'b1;
      if (axwr_qd_act || axwr_start_act) begin
        axwr_act_q      <= 1'b1;
        axwr_act_bank_q <= axwr_qd_act ? axwr_qd_bank_q : ctrl_drain_bank;
        m_axi_awaddr    <= axwr_qd_act ? axwr_qd_addr_q : ctrl_drain_addr;
        m_axi_awvalid   <= 1'b1;
        axwr_aw_done_q  <= 1'b0;
        axwr_w_done_q   <= 1'b0;
        axwr_w_cnt_q    <= 5'd0;
        m_axi_wvalid    <= 1'b0;
      end else if (axwr_done) begin
        axwr_act_q    <= 1'b0;
        m_axi_awvalid <= 1'b0;
        m_axi_wvalid  <= 1'b0;
      end else begin
        if (axwr_aw_hs) begin
          m_axi_awvalid  <= 1'b0;
          axwr_aw_done_q <= 1'b1;
        end
        if (axwr_w_hs && m_axi_wlast) begin
          axwr_w_done_q <= 1'b1;
        end
        if (axwr_w_load) begin
          m_axi_wvalid <= 1'b1;
          m_axi_wdata  <= obank_rd_data;
          m_axi_wlast  <= (axwr_w_cnt_q == AXWR_LEN[4:0]);
          axwr_w_cnt_q <= axwr_w_cnt_q + 5'd1;
        end else if (axwr_w_hs) begin
          m_axi_wvalid <= 1'b0;
        end
      end
    end
  end

  // Queued request and error pulse
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axwr_qd_q      <= 1'b0;
      axwr_qd_bank_q <= 1'b0;
      axwr_qd_addr_q <= 32'd0;
      axwr_err       <= 1'b0;
    end else begin
      if (axwr_start_qd) begin
        axwr_qd_q      <= 1'b1;
        axwr_qd_bank_q <= ctrl_drain_bank;
        axwr_qd_addr_q <= ctrl_drain_addr;
      end else if (axwr_qd_act) begin
        axwr_qd_q <= 1'b0;
      end
      // A response outside a burst is a slave fault and is reported like a bad response.
      axwr_err <= axwr_drop || (axwr_b_hs && (axwr_b_bad || !axwr_b_exp));
    end
  end

endmodule
