// Reset from unknown state on the gate-level netlist of usp_top (Icarus, no initial values):
// rst_n low for a few cycles, then released with enable low. Every cycle from the second
// reset cycle on, each status, result and AXI handshake output and each AXI address, length
// and control field must be 0 or 1; write data and strobes are checked while WVALID is high.
module tb_gl_xreset;
  localparam integer RESET_CYCLES = 6;
  localparam integer RUN_CYCLES = 48;
  localparam integer WATCHDOG_CYCLES = 1000;

  reg            clk;
  reg            rst_n;
  integer        cycle;
  integer        checks;
  integer        errors;

  wire           result_valid;
  wire           result_frame_bad;
  wire    [ 2:0] result_channel;
  wire           result_sat;
  wire           status_ready;
  wire           status_busy;
  wire    [ 3:0] status_err_code;
  wire    [ 8:0] status_err_index;
  wire           status_overrun;
  wire           status_sat;
  wire           status_wr_err;
  wire    [31:0] m_axi_araddr;
  wire    [ 7:0] m_axi_arlen;
  wire    [ 2:0] m_axi_arsize;
  wire    [ 1:0] m_axi_arburst;
  wire    [ 3:0] m_axi_arid;
  wire           m_axi_arlock;
  wire    [ 3:0] m_axi_arcache;
  wire    [ 2:0] m_axi_arprot;
  wire           m_axi_arvalid;
  wire           m_axi_rready;
  wire    [31:0] m_axi_awaddr;
  wire    [ 7:0] m_axi_awlen;
  wire    [ 2:0] m_axi_awsize;
  wire    [ 1:0] m_axi_awburst;
  wire    [ 3:0] m_axi_awid;
  wire           m_axi_awlock;
  wire    [ 3:0] m_axi_awcache;
  wire    [ 2:0] m_axi_awprot;
  wire           m_axi_awvalid;
  wire    [31:0] m_axi_wdata;
  wire    [ 3:0] m_axi_wstrb;
  wire           m_axi_wlast;
  wire           m_axi_wvalid;
  wire           m_axi_bready;

  // Inputs are known and idle: enable low, no tick, the slave never ready or valid.
  usp_top u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (1'b0),
      .frame_tick      (1'b0),
      .cfg_prog_base   (32'h0000_3f34),
      .cfg_in_base     (32'h0001_0000),
      .cfg_out_base    (32'h0002_0000),
      .cfg_frame_stride(32'h0000_0040),
      .cfg_channels    (4'd8),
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
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (m_axi_arsize),
      .m_axi_arburst   (m_axi_arburst),
      .m_axi_arid      (m_axi_arid),
      .m_axi_arlock    (m_axi_arlock),
      .m_axi_arcache   (m_axi_arcache),
      .m_axi_arprot    (m_axi_arprot),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (1'b0),
      .m_axi_rdata     (32'd0),
      .m_axi_rresp     (2'd0),
      .m_axi_rid       (4'd0),
      .m_axi_rlast     (1'b0),
      .m_axi_rvalid    (1'b0),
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
      .m_axi_awready   (1'b0),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (1'b0),
      .m_axi_bresp     (2'd0),
      .m_axi_bid       (4'd0),
      .m_axi_bvalid    (1'b0),
      .m_axi_bready    (m_axi_bready)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_gl_xreset: watchdog, %0d cycles", cycle);
  end

  task automatic known(input [63:0] value, input integer width, input [8*20-1:0] name);
    integer bit_i;
    begin
      checks = checks + 1;
      for (bit_i = 0; bit_i < width; bit_i = bit_i + 1) begin
        if (value[bit_i] !== 1'b0 && value[bit_i] !== 1'b1) begin
          errors = errors + 1;
          $display("tb_gl_xreset: cycle %0d (%s): %0s[%0d] is %b", cycle,
                   rst_n ? "after reset" : "in reset", name, bit_i, value[bit_i]);
        end
      end
    end
  endtask

  task automatic check_outputs;
    begin
      known(result_valid, 1, "result_valid");
      known(result_frame_bad, 1, "result_frame_bad");
      known(result_channel, 3, "result_channel");
      known(result_sat, 1, "result_sat");
      known(status_ready, 1, "status_ready");
      known(status_busy, 1, "status_busy");
      known(status_err_code, 4, "status_err_code");
      known(status_err_index, 9, "status_err_index");
      known(status_overrun, 1, "status_overrun");
      known(status_sat, 1, "status_sat");
      known(status_wr_err, 1, "status_wr_err");
      known(m_axi_arvalid, 1, "m_axi_arvalid");
      known(m_axi_rready, 1, "m_axi_rready");
      known(m_axi_awvalid, 1, "m_axi_awvalid");
      known(m_axi_wvalid, 1, "m_axi_wvalid");
      known(m_axi_bready, 1, "m_axi_bready");
      known(m_axi_araddr, 32, "m_axi_araddr");
      known(m_axi_arlen, 8, "m_axi_arlen");
      known(m_axi_arsize, 3, "m_axi_arsize");
      known(m_axi_arburst, 2, "m_axi_arburst");
      known(m_axi_arid, 4, "m_axi_arid");
      known(m_axi_arlock, 1, "m_axi_arlock");
      known(m_axi_arcache, 4, "m_axi_arcache");
      known(m_axi_arprot, 3, "m_axi_arprot");
      known(m_axi_awaddr, 32, "m_axi_awaddr");
      known(m_axi_awlen, 8, "m_axi_awlen");
      known(m_axi_awsize, 3, "m_axi_awsize");
      known(m_axi_awburst, 2, "m_axi_awburst");
      known(m_axi_awid, 4, "m_axi_awid");
      known(m_axi_awlock, 1, "m_axi_awlock");
      known(m_axi_awcache, 4, "m_axi_awcache");
      known(m_axi_awprot, 3, "m_axi_awprot");
      known(m_axi_wlast, 1, "m_axi_wlast");
      // write data and strobes matter only with WVALID (which must be low here)
      if (m_axi_wvalid !== 1'b0) begin
        known(m_axi_wdata, 32, "m_axi_wdata");
        known(m_axi_wstrb, 4, "m_axi_wstrb");
      end
      // with enable low nothing may start
      checks = checks + 1;
      if (m_axi_arvalid === 1'b1 || m_axi_awvalid === 1'b1 || m_axi_wvalid === 1'b1 ||
          result_valid === 1'b1 || status_busy === 1'b1) begin
        errors = errors + 1;
        $display("tb_gl_xreset: cycle %0d: activity with enable low", cycle);
      end
    end
  endtask

  initial begin
    cycle  = 0;
    checks = 0;
    errors = 0;
    rst_n  = 1'b0;
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      cycle = cycle + 1;
      if (cycle >= 2) check_outputs();
    end
    rst_n = 1'b1;
    repeat (RUN_CYCLES) begin
      @(negedge clk);
      cycle = cycle + 1;
      check_outputs();
    end
    if (errors != 0) begin
      $display("TEST FAILED: gl_xreset, %0d unknown or wrong output bits in %0d checks", errors,
               checks);
      $fatal(1, "tb_gl_xreset: FAIL");
    end
    $display("TEST PASSED: gl_xreset checks=%0d", checks);
    $finish;
  end
endmodule
