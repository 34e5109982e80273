// Engine-pair wrapper of the lockstep tests: usp_top's pins around lsc_usp_pair, so that the
// engine's top-level bench (tb_top, its DUT swapped for this module by the build) runs every one
// of its scenarios through the pair. It enables comparison over APB after every reset, polls
// STATUS and CYCLE, stops the run on any error output or comparator status, and compares the two
// engines' outputs at full width itself (main delayed by DELAY against shadow, once in step).
`timescale 1ns / 1ps
module lsc_tb_pair_dut #(
    parameter integer DELAY = 2
) (

    input  logic        clk,
    input  logic        rst_n,
    input  logic        enable,
    input  logic        frame_tick,
    input  logic [31:0] cfg_prog_base,
    input  logic [31:0] cfg_in_base,
    input  logic [31:0] cfg_out_base,
    input  logic [31:0] cfg_frame_stride,
    input  logic [ 3:0] cfg_channels,
    output logic        result_valid,
    output logic        result_frame_bad,
    output logic [ 2:0] result_channel,
    output logic        result_sat,
    output logic        status_ready,
    output logic        status_busy,
    output logic [ 3:0] status_err_code,
    output logic [ 8:0] status_err_index,
    output logic        status_overrun,
    output logic        status_sat,
    output logic        status_wr_err,
    output logic        status_rd_fault,
    // AXI4 read address and data
    output logic [31:0] m_axi_araddr,
    output logic [ 7:0] m_axi_arlen,
    output logic [ 2:0] m_axi_arsize,
    output logic [ 1:0] m_axi_arburst,
    output logic [ 3:0] m_axi_arid,
    output logic        m_axi_arlock,
    output logic [ 3:0] m_axi_arcache,
    output logic [ 2:0] m_axi_arprot,
    output logic        m_axi_arvalid,
    input  logic        m_axi_arready,
    input  logic [31:0] m_axi_rdata,
    input  logic [ 1:0] m_axi_rresp,
    input  logic [ 3:0] m_axi_rid,
    input  logic        m_axi_rlast,
    input  logic        m_axi_rvalid,
    output logic        m_axi_rready,
    // AXI4 write address, data and response
    output logic [31:0] m_axi_awaddr,
    output logic [ 7:0] m_axi_awlen,
    output logic [ 2:0] m_axi_awsize,
    output logic [ 1:0] m_axi_awburst,
    output logic [ 3:0] m_axi_awid,
    output logic        m_axi_awlock,
    output logic [ 3:0] m_axi_awcache,
    output logic [ 2:0] m_axi_awprot,
    output logic        m_axi_awvalid,
    input  logic        m_axi_awready,
    output logic [31:0] m_axi_wdata,
    output logic [ 3:0] m_axi_wstrb,
    output logic        m_axi_wlast,
    output logic        m_axi_wvalid,
    input  logic        m_axi_wready,
    input  logic [ 1:0] m_axi_bresp,
    input  logic [ 3:0] m_axi_bid,
    input  logic        m_axi_bvalid,
    output logic        m_axi_bready
);
  `include "lsc_defs.vh"
  `include "lsc_tb_pair_hier.svh"

  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic lsc_err_p;
  logic lsc_err_n;
  logic lsc_fatal;
  logic lsc_irq;

  lsc_usp_pair #(
      .DELAY(DELAY)
  ) u_pair (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (enable),
      .frame_tick      (frame_tick),
      .cfg_prog_base   (cfg_prog_base),
      .cfg_in_base     (cfg_in_base),
      .cfg_out_base    (cfg_out_base),
      .cfg_frame_stride(cfg_frame_stride),
      .cfg_channels    (cfg_channels),
      .result_valid    (result_valid),
      .result_frame_bad(result_frame_bad),
      .result_channel  (result_channel),
      .result_sat      (result_sat),
      .status_ready    (status_ready),
      .status_busy     (status_busy),
      .status_err_code (status_err_code),
      .status_err_index(status_err_index),
      .status_overrun  (status_overrun),
      .status_sat      (status_sat),
      .status_wr_err   (status_wr_err),
      .status_rd_fault (status_rd_fault),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (m_axi_arsize),
      .m_axi_arburst   (m_axi_arburst),
      .m_axi_arid      (m_axi_arid),
      .m_axi_arlock    (m_axi_arlock),
      .m_axi_arcache   (m_axi_arcache),
      .m_axi_arprot    (m_axi_arprot),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rid       (m_axi_rid),
      .m_axi_rlast     (m_axi_rlast),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awlock    (m_axi_awlock),
      .m_axi_awcache   (m_axi_awcache),
      .m_axi_awprot    (m_axi_awprot),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .PSEL            (psel),
      .PENABLE         (penable),
      .PWRITE          (pwrite),
      .PADDR           (paddr),
      .PWDATA          (pwdata),
      .PSTRB           (pstrb),
      .PPROT           (pprot),
      .PRDATA          (prdata),
      .PREADY          (pready),
      .PSLVERR         (pslverr),
      .lsc_err_p       (lsc_err_p),
      .lsc_err_n       (lsc_err_n),
      .lsc_fatal       (lsc_fatal),
      .lsc_irq         (lsc_irq)
  );

  lsc_tb_apb u_apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  // ------------------------------------------------------------ bench-side comparison
  localparam integer OUT_W = 181;
  wire [OUT_W-1:0] main_out = `LSC_ENGINE_OUT(u_pair.u_main);
  wire [OUT_W-1:0] shadow_out = `LSC_ENGINE_OUT(u_pair.u_shadow);
  logic [OUT_W-1:0] main_hist[0:4];
  logic [OUT_W-1:0] main_late;
  integer compared;  // samples compared by the bench while the pair is in step
  integer active;  // samples the comparator counted as active
  integer polls;
  integer resets;
  logic enabled;  // CTRL.EN written since the last reset

  assign main_late = (DELAY == 0) ? main_out : main_hist[(DELAY==0)?0 : DELAY-1];

  always @(posedge clk) begin
    integer k;
    main_hist[0] <= main_out;
    for (k = 1; k < 5; k = k + 1) main_hist[k] <= main_hist[k-1];
    if (rst_n && u_pair.pair_in_step_q) begin
      if (main_late !== shadow_out)
        $fatal(
            1,
            "lsc_tb_pair_dut: the engines' outputs differ: main %h, shadow %h",
            main_late,
            shadow_out
        );
      compared <= compared + 1;
    end
    if (rst_n && u_pair.u_lsc.err_act_q) active <= active + 1;
    // every error output stops the run at once
    if (rst_n && u_pair.u_lsc.rsync_rst_n && (lsc_fatal || lsc_err_p || !lsc_err_n || lsc_irq))
      $fatal(
          1,
          "lsc_tb_pair_dut: comparator error: fatal %b pair (%b, %b) irq %b",
          lsc_fatal,
          lsc_err_p,
          lsc_err_n,
          lsc_irq
      );
  end

  always @(negedge rst_n) begin
    resets  <= resets + 1;
    enabled <= 1'b0;
  end

  // Random power-up state: the comparator's checkers start once its reset has been applied.
  initial begin
    $assertoff(0, u_pair.u_lsc);
    repeat (3) @(posedge clk);
    #1 $asserton(0, u_pair.u_lsc);
  end

  // After each reset: CTRL.EN and all interrupt enables, then STATUS 0 and CYCLE growing on
  // every poll. A transfer that a reset cuts is not judged.
  initial begin
    integer at_reset;
    logic [31:0] data;
    logic [31:0] last_cycle;
    logic err;
    compared = 0;
    active = 0;
    polls = 0;
    resets = 0;
    enabled = 1'b0;
    last_cycle = 0;
    forever begin
      @(posedge clk);
      if (!rst_n || !u_pair.u_lsc.rsync_rst_n) continue;
      at_reset = resets;
      if (!enabled) begin
        u_apb.write(LSC_A_IRQ_EN, 32'hF, err);
        u_apb.write(LSC_A_CTRL, 32'd1, err);
        if (resets == at_reset) begin
          enabled = 1'b1;
          last_cycle = 0;
        end
      end else begin
        repeat (300) @(posedge clk);
        if (resets != at_reset || !rst_n) continue;
        u_apb.read(LSC_A_STATUS, data, err);
        if (resets == at_reset && rst_n && (err || data != 0))
          $fatal(1, "lsc_tb_pair_dut: STATUS 0x%0h (PSLVERR %b)", data, err);
        u_apb.read(LSC_A_CYCLE, data, err);
        if (resets == at_reset && rst_n) begin
          if (u_pair.pair_in_step_q && data <= last_cycle)
            $fatal(1, "lsc_tb_pair_dut: CYCLE %0d did not grow from %0d", data, last_cycle);
          last_cycle = data;
          polls = polls + 1;
        end
      end
    end
  end

  final
    $display(
        "lsc pair: DELAY %0d, %0d samples compared by the bench, %0d active in the comparator, %0d polls, %0d resets, 0 differing",
        DELAY,
        compared,
        active,
        polls,
        resets
    );

endmodule
