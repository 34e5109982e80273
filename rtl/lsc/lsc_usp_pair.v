// Lockstep engine pair (lockstep comparator specification, section 10): two engines, the main
// one on the AXI bus, the shadow one fed with the main's inputs and reset DELAY cycles later,
// and lsc_top comparing their outputs. The shadow's bus outputs are compared and otherwise unused.
module lsc_usp_pair #(
    parameter integer DELAY = 2
) (
    // the main engine's pins (engine specification, section 3)
    input  wire        clk,
    input  wire        rst_n,
    input  wire        enable,
    input  wire        frame_tick,
    input  wire [31:0] cfg_prog_base,
    input  wire [31:0] cfg_in_base,
    input  wire [31:0] cfg_out_base,
    input  wire [31:0] cfg_frame_stride,
    input  wire [ 3:0] cfg_channels,
    output wire        result_valid,
    output wire        result_frame_bad,
    output wire [ 2:0] result_channel,
    output wire        result_sat,
    output wire        status_ready,
    output wire        status_busy,
    output wire [ 3:0] status_err_code,
    output wire [ 8:0] status_err_index,
    output wire        status_overrun,
    output wire        status_sat,
    output wire        status_wr_err,
    output wire        status_rd_fault,
    output wire [31:0] m_axi_araddr,
    output wire [ 7:0] m_axi_arlen,
    output wire [ 2:0] m_axi_arsize,
    output wire [ 1:0] m_axi_arburst,
    output wire [ 3:0] m_axi_arid,
    output wire        m_axi_arlock,
    output wire [ 3:0] m_axi_arcache,
    output wire [ 2:0] m_axi_arprot,
    output wire        m_axi_arvalid,
    input  wire        m_axi_arready,
    input  wire [31:0] m_axi_rdata,
    input  wire [ 1:0] m_axi_rresp,
    input  wire [ 3:0] m_axi_rid,
    input  wire        m_axi_rlast,
    input  wire        m_axi_rvalid,
    output wire        m_axi_rready,
    output wire [31:0] m_axi_awaddr,
    output wire [ 7:0] m_axi_awlen,
    output wire [ 2:0] m_axi_awsize,
    output wire [ 1:0] m_axi_awburst,
    output wire [ 3:0] m_axi_awid,
    output wire        m_axi_awlock,
    output wire [ 3:0] m_axi_awcache,
    output wire [ 2:0] m_axi_awprot,
    output wire        m_axi_awvalid,
    input  wire        m_axi_awready,
    output wire [31:0] m_axi_wdata,
    output wire [ 3:0] m_axi_wstrb,
    output wire        m_axi_wlast,
    output wire        m_axi_wvalid,
    input  wire        m_axi_wready,
    input  wire [ 1:0] m_axi_bresp,
    input  wire [ 3:0] m_axi_bid,
    input  wire        m_axi_bvalid,
    output wire        m_axi_bready,
    // lockstep comparator: APB4 slave and errors
    input  wire        PSEL,
    input  wire        PENABLE,
    input  wire        PWRITE,
    input  wire [11:0] PADDR,
    input  wire [31:0] PWDATA,
    input  wire [ 3:0] PSTRB,
    input  wire [ 2:0] PPROT,
    output wire [31:0] PRDATA,
    output wire        PREADY,
    output wire        PSLVERR,
    output wire        lsc_err_p,
    output wire        lsc_err_n,
    output wire        lsc_fatal,
    output wire        lsc_irq
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "lsc_defs.vh"
  // verilator lint_on UNUSEDPARAM

  // ------------------------------------------------------------ nets
  wire                     pair_rst_n;
  wire                     pair_shadow_rst_n;
  reg                      pair_in_step_q;  // compare enable
  wire [LSC_PAIR_IN_W-1:0] pair_in;  // the main's inputs
  wire [LSC_PAIR_IN_W-1:0] pair_in_dly;  // the same, DELAY cycles later, for the shadow
  wire [   LSC_PAIR_W-1:0] pair_main_vec;
  wire [   LSC_PAIR_W-1:0] pair_shadow_vec;
  // shadow outputs: compared only
  wire [             31:0] shadow_m_axi_awaddr;
  wire [              7:0] shadow_m_axi_awlen;
  wire [              2:0] shadow_m_axi_awsize;
  wire [              1:0] shadow_m_axi_awburst;
  wire [              3:0] shadow_m_axi_awid;
  wire                     shadow_m_axi_awlock;
  wire [              3:0] shadow_m_axi_awcache;
  wire [              2:0] shadow_m_axi_awprot;
  wire                     shadow_m_axi_awvalid;
  wire [             31:0] shadow_m_axi_wdata;
  wire [              3:0] shadow_m_axi_wstrb;
  wire                     shadow_m_axi_wlast;
  wire                     shadow_m_axi_wvalid;
  wire                     shadow_m_axi_bready;
  wire [             31:0] shadow_m_axi_araddr;
  wire [              7:0] shadow_m_axi_arlen;
  wire [              2:0] shadow_m_axi_arsize;
  wire [              1:0] shadow_m_axi_arburst;
  wire [              3:0] shadow_m_axi_arid;
  wire                     shadow_m_axi_arlock;
  wire [              3:0] shadow_m_axi_arcache;
  wire [              2:0] shadow_m_axi_arprot;
  wire                     shadow_m_axi_arvalid;
  wire                     shadow_m_axi_rready;
  wire                     shadow_result_valid;
  wire                     shadow_result_frame_bad;
  wire [              2:0] shadow_result_channel;
  wire                     shadow_result_sat;
  wire                     shadow_status_ready;
  wire                     shadow_status_busy;
  wire [              3:0] shadow_status_err_code;
  wire [              8:0] shadow_status_err_index;
  wire                     shadow_status_overrun;
  wire                     shadow_status_sat;
  wire                     shadow_status_wr_err;
  wire                     shadow_status_rd_fault;

  // ------------------------------------------------------------ reset
  // The main leaves reset with pair_rst_n, the shadow DELAY edges later; both assert at once.
  lsc_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_n      (rst_n),
      .rsync_rst_n(pair_rst_n)
  );

  // DELAY flops cleared by pair_rst_n and filled with ones: DELAY - 1 in a delay line, the last
  // one used only as the shadow's reset
  generate
    if (DELAY == 0) begin : g_rst_now
      assign pair_shadow_rst_n = pair_rst_n;
    end else begin : g_rst_dly
      wire pair_rst_pre_n;
      reg  pair_shadow_rst_q;

      lsc_delay #(
          .W    (1),
          .DELAY(DELAY - 1)
      ) u_rst_dly (
          .clk    (clk),
          .rst_n  (pair_rst_n),
          .dly_in (1'b1),
          .dly_out(pair_rst_pre_n)
      );

      always @(posedge clk or negedge pair_rst_n) begin
        if (!pair_rst_n) begin
          pair_shadow_rst_q <= 1'b0;
        end else begin
          pair_shadow_rst_q <= pair_rst_pre_n;
        end
      end

      assign pair_shadow_rst_n = pair_shadow_rst_q;
    end
  endgenerate

  // The engines are in step from the edge after the shadow's reset release on.
  always @(posedge clk or negedge pair_shadow_rst_n) begin
    if (!pair_shadow_rst_n) begin
      pair_in_step_q <= 1'b0;
    end else begin
      pair_in_step_q <= 1'b1;
    end
  end

  // ------------------------------------------------------------ shadow inputs
  assign pair_in[LSC_I_ENABLE] = enable;
  assign pair_in[LSC_I_FRAME_TICK] = frame_tick;
  assign pair_in[LSC_I_PROG_BASE+:32] = cfg_prog_base;
  assign pair_in[LSC_I_IN_BASE+:32] = cfg_in_base;
  assign pair_in[LSC_I_OUT_BASE+:32] = cfg_out_base;
  assign pair_in[LSC_I_STRIDE+:32] = cfg_frame_stride;
  assign pair_in[LSC_I_CHANNELS+:4] = cfg_channels;
  assign pair_in[LSC_I_ARREADY] = m_axi_arready;
  assign pair_in[LSC_I_RDATA+:32] = m_axi_rdata;
  assign pair_in[LSC_I_RRESP+:2] = m_axi_rresp;
  assign pair_in[LSC_I_RID+:4] = m_axi_rid;
  assign pair_in[LSC_I_RLAST] = m_axi_rlast;
  assign pair_in[LSC_I_RVALID] = m_axi_rvalid;
  assign pair_in[LSC_I_AWREADY] = m_axi_awready;
  assign pair_in[LSC_I_WREADY] = m_axi_wready;
  assign pair_in[LSC_I_BRESP+:2] = m_axi_bresp;
  assign pair_in[LSC_I_BID+:4] = m_axi_bid;
  assign pair_in[LSC_I_BVALID] = m_axi_bvalid;

  lsc_delay #(
      .W    (LSC_PAIR_IN_W),
      .DELAY(DELAY)
  ) u_in_dly (
      .clk    (clk),
      .rst_n  (pair_rst_n),
      .dly_in (pair_in),
      .dly_out(pair_in_dly)
  );

  // ------------------------------------------------------------ engines
  usp_top u_main (
      .clk(clk),
      .rst_n(pair_rst_n),
      .enable(enable),
      .frame_tick(frame_tick),
      .cfg_prog_base(cfg_prog_base),
      .cfg_in_base(cfg_in_base),
      .cfg_out_base(cfg_out_base),
      .cfg_frame_stride(cfg_frame_stride),
      .cfg_channels(cfg_channels),
      .result_valid(result_valid),
      .result_frame_bad(result_frame_bad),
      .result_channel(result_channel),
      .result_sat(result_sat),
      .status_ready(status_ready),
      .status_busy(status_busy),
      .status_err_code(status_err_code),
      .status_err_index(status_err_index),
      .status_overrun(status_overrun),
      .status_sat(status_sat),
      .status_wr_err(status_wr_err),
      .status_rd_fault(status_rd_fault),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arid(m_axi_arid),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rid(m_axi_rid),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awid(m_axi_awid),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bid(m_axi_bid),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready)
  );

  usp_top u_shadow (
      .clk(clk),
      .rst_n(pair_shadow_rst_n),
      .enable(pair_in_dly[LSC_I_ENABLE]),
      .frame_tick(pair_in_dly[LSC_I_FRAME_TICK]),
      .cfg_prog_base(pair_in_dly[LSC_I_PROG_BASE+:32]),
      .cfg_in_base(pair_in_dly[LSC_I_IN_BASE+:32]),
      .cfg_out_base(pair_in_dly[LSC_I_OUT_BASE+:32]),
      .cfg_frame_stride(pair_in_dly[LSC_I_STRIDE+:32]),
      .cfg_channels(pair_in_dly[LSC_I_CHANNELS+:4]),
      .result_valid(shadow_result_valid),
      .result_frame_bad(shadow_result_frame_bad),
      .result_channel(shadow_result_channel),
      .result_sat(shadow_result_sat),
      .status_ready(shadow_status_ready),
      .status_busy(shadow_status_busy),
      .status_err_code(shadow_status_err_code),
      .status_err_index(shadow_status_err_index),
      .status_overrun(shadow_status_overrun),
      .status_sat(shadow_status_sat),
      .status_wr_err(shadow_status_wr_err),
      .status_rd_fault(shadow_status_rd_fault),
      .m_axi_araddr(shadow_m_axi_araddr),
      .m_axi_arlen(shadow_m_axi_arlen),
      .m_axi_arsize(shadow_m_axi_arsize),
      .m_axi_arburst(shadow_m_axi_arburst),
      .m_axi_arid(shadow_m_axi_arid),
      .m_axi_arlock(shadow_m_axi_arlock),
      .m_axi_arcache(shadow_m_axi_arcache),
      .m_axi_arprot(shadow_m_axi_arprot),
      .m_axi_arvalid(shadow_m_axi_arvalid),
      .m_axi_arready(pair_in_dly[LSC_I_ARREADY]),
      .m_axi_rdata(pair_in_dly[LSC_I_RDATA+:32]),
      .m_axi_rresp(pair_in_dly[LSC_I_RRESP+:2]),
      .m_axi_rid(pair_in_dly[LSC_I_RID+:4]),
      .m_axi_rlast(pair_in_dly[LSC_I_RLAST]),
      .m_axi_rvalid(pair_in_dly[LSC_I_RVALID]),
      .m_axi_rready(shadow_m_axi_rready),
      .m_axi_awaddr(shadow_m_axi_awaddr),
      .m_axi_awlen(shadow_m_axi_awlen),
      .m_axi_awsize(shadow_m_axi_awsize),
      .m_axi_awburst(shadow_m_axi_awburst),
      .m_axi_awid(shadow_m_axi_awid),
      .m_axi_awlock(shadow_m_axi_awlock),
      .m_axi_awcache(shadow_m_axi_awcache),
      .m_axi_awprot(shadow_m_axi_awprot),
      .m_axi_awvalid(shadow_m_axi_awvalid),
      .m_axi_awready(pair_in_dly[LSC_I_AWREADY]),
      .m_axi_wdata(shadow_m_axi_wdata),
      .m_axi_wstrb(shadow_m_axi_wstrb),
      .m_axi_wlast(shadow_m_axi_wlast),
      .m_axi_wvalid(shadow_m_axi_wvalid),
      .m_axi_wready(pair_in_dly[LSC_I_WREADY]),
      .m_axi_bresp(pair_in_dly[LSC_I_BRESP+:2]),
      .m_axi_bid(pair_in_dly[LSC_I_BID+:4]),
      .m_axi_bvalid(pair_in_dly[LSC_I_BVALID]),
      .m_axi_bready(shadow_m_axi_bready)
  );

  // ------------------------------------------------------------ compared vectors (group map)
  assign pair_main_vec[LSC_V_AWADDR+:32] = m_axi_awaddr;
  assign pair_main_vec[LSC_V_AWLEN+:8] = m_axi_awlen;
  assign pair_main_vec[LSC_V_AWSIZE+:3] = m_axi_awsize;
  assign pair_main_vec[LSC_V_AWBURST+:2] = m_axi_awburst;
  assign pair_main_vec[LSC_V_AWID+:4] = m_axi_awid;
  assign pair_main_vec[LSC_V_AWLOCK] = m_axi_awlock;
  assign pair_main_vec[LSC_V_AWCACHE+:4] = m_axi_awcache;
  assign pair_main_vec[LSC_V_AWPROT+:3] = m_axi_awprot;
  assign pair_main_vec[LSC_V_AWVALID] = m_axi_awvalid;
  assign pair_main_vec[LSC_V_WDATA+:32] = m_axi_wdata;
  assign pair_main_vec[LSC_V_WSTRB+:4] = m_axi_wstrb;
  assign pair_main_vec[LSC_V_WLAST] = m_axi_wlast;
  assign pair_main_vec[LSC_V_WVALID] = m_axi_wvalid;
  assign pair_main_vec[LSC_V_BREADY] = m_axi_bready;
  assign pair_main_vec[LSC_V_ARADDR+:32] = m_axi_araddr;
  assign pair_main_vec[LSC_V_ARLEN+:8] = m_axi_arlen;
  assign pair_main_vec[LSC_V_ARSIZE+:3] = m_axi_arsize;
  assign pair_main_vec[LSC_V_ARBURST+:2] = m_axi_arburst;
  assign pair_main_vec[LSC_V_ARID+:4] = m_axi_arid;
  assign pair_main_vec[LSC_V_ARLOCK] = m_axi_arlock;
  assign pair_main_vec[LSC_V_ARCACHE+:4] = m_axi_arcache;
  assign pair_main_vec[LSC_V_ARPROT+:3] = m_axi_arprot;
  assign pair_main_vec[LSC_V_ARVALID] = m_axi_arvalid;
  assign pair_main_vec[LSC_V_RREADY] = m_axi_rready;
  assign pair_main_vec[LSC_V_RESULT_VALID] = result_valid;
  assign pair_main_vec[LSC_V_RESULT_BAD] = result_frame_bad;
  assign pair_main_vec[LSC_V_RESULT_CHANNEL+:3] = result_channel;
  assign pair_main_vec[LSC_V_RESULT_SAT] = result_sat;
  assign pair_main_vec[LSC_V_STATUS_READY] = status_ready;
  assign pair_main_vec[LSC_V_STATUS_BUSY] = status_busy;
  assign pair_main_vec[LSC_V_STATUS_ERR_CODE+:4] = status_err_code;
  assign pair_main_vec[LSC_V_STATUS_ERR_INDEX+:9] = status_err_index;
  assign pair_main_vec[LSC_V_STATUS_OVERRUN] = status_overrun;
  assign pair_main_vec[LSC_V_STATUS_SAT] = status_sat;
  assign pair_main_vec[LSC_V_STATUS_WR_ERR] = status_wr_err;
  assign pair_main_vec[LSC_V_STATUS_RD_FAULT] = status_rd_fault;
  assign pair_shadow_vec[LSC_V_AWADDR+:32] = shadow_m_axi_awaddr;
  assign pair_shadow_vec[LSC_V_AWLEN+:8] = shadow_m_axi_awlen;
  assign pair_shadow_vec[LSC_V_AWSIZE+:3] = shadow_m_axi_awsize;
  assign pair_shadow_vec[LSC_V_AWBURST+:2] = shadow_m_axi_awburst;
  assign pair_shadow_vec[LSC_V_AWID+:4] = shadow_m_axi_awid;
  assign pair_shadow_vec[LSC_V_AWLOCK] = shadow_m_axi_awlock;
  assign pair_shadow_vec[LSC_V_AWCACHE+:4] = shadow_m_axi_awcache;
  assign pair_shadow_vec[LSC_V_AWPROT+:3] = shadow_m_axi_awprot;
  assign pair_shadow_vec[LSC_V_AWVALID] = shadow_m_axi_awvalid;
  assign pair_shadow_vec[LSC_V_WDATA+:32] = shadow_m_axi_wdata;
  assign pair_shadow_vec[LSC_V_WSTRB+:4] = shadow_m_axi_wstrb;
  assign pair_shadow_vec[LSC_V_WLAST] = shadow_m_axi_wlast;
  assign pair_shadow_vec[LSC_V_WVALID] = shadow_m_axi_wvalid;
  assign pair_shadow_vec[LSC_V_BREADY] = shadow_m_axi_bready;
  assign pair_shadow_vec[LSC_V_ARADDR+:32] = shadow_m_axi_araddr;
  assign pair_shadow_vec[LSC_V_ARLEN+:8] = shadow_m_axi_arlen;
  assign pair_shadow_vec[LSC_V_ARSIZE+:3] = shadow_m_axi_arsize;
  assign pair_shadow_vec[LSC_V_ARBURST+:2] = shadow_m_axi_arburst;
  assign pair_shadow_vec[LSC_V_ARID+:4] = shadow_m_axi_arid;
  assign pair_shadow_vec[LSC_V_ARLOCK] = shadow_m_axi_arlock;
  assign pair_shadow_vec[LSC_V_ARCACHE+:4] = shadow_m_axi_arcache;
  assign pair_shadow_vec[LSC_V_ARPROT+:3] = shadow_m_axi_arprot;
  assign pair_shadow_vec[LSC_V_ARVALID] = shadow_m_axi_arvalid;
  assign pair_shadow_vec[LSC_V_RREADY] = shadow_m_axi_rready;
  assign pair_shadow_vec[LSC_V_RESULT_VALID] = shadow_result_valid;
  assign pair_shadow_vec[LSC_V_RESULT_BAD] = shadow_result_frame_bad;
  assign pair_shadow_vec[LSC_V_RESULT_CHANNEL+:3] = shadow_result_channel;
  assign pair_shadow_vec[LSC_V_RESULT_SAT] = shadow_result_sat;
  assign pair_shadow_vec[LSC_V_STATUS_READY] = shadow_status_ready;
  assign pair_shadow_vec[LSC_V_STATUS_BUSY] = shadow_status_busy;
  assign pair_shadow_vec[LSC_V_STATUS_ERR_CODE+:4] = shadow_status_err_code;
  assign pair_shadow_vec[LSC_V_STATUS_ERR_INDEX+:9] = shadow_status_err_index;
  assign pair_shadow_vec[LSC_V_STATUS_OVERRUN] = shadow_status_overrun;
  assign pair_shadow_vec[LSC_V_STATUS_SAT] = shadow_status_sat;
  assign pair_shadow_vec[LSC_V_STATUS_WR_ERR] = shadow_status_wr_err;
  assign pair_shadow_vec[LSC_V_STATUS_RD_FAULT] = shadow_status_rd_fault;

  // ------------------------------------------------------------ comparator
  // Comparison is possible once the engines are in step; CTRL.EN starts it.
  lsc_top #(
      .W        (LSC_PAIR_W),
      .G        (LSC_PAIR_G),
      .DELAY    (DELAY),
      .GROUP_END(LSC_PAIR_GROUP_END)
  ) u_lsc (
      .clk       (clk),
      .rst_n     (rst_n),
      .lsc_main  (pair_main_vec),
      .lsc_shadow(pair_shadow_vec),
      .lsc_cmp_en(pair_in_step_q),
      .PSEL      (PSEL),
      .PENABLE   (PENABLE),
      .PWRITE    (PWRITE),
      .PADDR     (PADDR),
      .PWDATA    (PWDATA),
      .PSTRB     (PSTRB),
      .PPROT     (PPROT),
      .PRDATA    (PRDATA),
      .PREADY    (PREADY),
      .PSLVERR   (PSLVERR),
      .lsc_err_p (lsc_err_p),
      .lsc_err_n (lsc_err_n),
      .lsc_fatal (lsc_fatal),
      .lsc_irq   (lsc_irq)
  );

endmodule
