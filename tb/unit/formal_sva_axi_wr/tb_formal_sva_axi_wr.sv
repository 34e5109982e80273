// Random-stimulus run of the usp_axi_wr formal-property twins (usp_axi_wr_formal_sva, bound):
// a write slave with random AW, W and B delays and faulty responses, drain requests at random
// (queue overflow included), reset in the middle of bursts.
module tb_formal_sva_axi_wr;
  `include "usp_defs.vh"

  localparam integer RUN_CYCLES = 30000;
  localparam integer WATCHDOG_CYCLES = 200000;

  logic        clk;
  logic        rst_n;
  logic [31:0] m_axi_awaddr;
  logic [ 7:0] m_axi_awlen;
  logic [ 2:0] m_axi_awsize;
  logic [ 1:0] m_axi_awburst;
  logic [ 3:0] m_axi_awid;
  logic        m_axi_awlock;
  logic [ 3:0] m_axi_awcache;
  logic [ 2:0] m_axi_awprot;
  logic        m_axi_awvalid;
  logic        m_axi_awready;
  logic [31:0] m_axi_wdata;
  logic [ 3:0] m_axi_wstrb;
  logic        m_axi_wlast;
  logic        m_axi_wvalid;
  logic        m_axi_wready;
  logic [ 1:0] m_axi_bresp;
  logic [ 3:0] m_axi_bid;
  logic        m_axi_bvalid;
  logic        m_axi_bready;
  logic        ctrl_drain_start;
  logic        ctrl_drain_bank;
  logic [31:0] ctrl_drain_addr;
  logic        axwr_obank_rd_bank;
  logic [ 3:0] axwr_obank_rd_beat;
  logic [31:0] obank_rd_data;
  logic [ 1:0] axwr_bank_busy;
  logic        axwr_err;
  logic        axwr_idle;

  usp_axi_wr dut (.*);

  bind usp_axi_wr usp_axi_wr_formal_sva u_formal_sva (.*);

  int unsigned seed;
  int unsigned cycle;
  int unsigned bursts_done;
  int unsigned resets_done;
  int unsigned fault_pct;
  int unsigned ready_pct;
  int unsigned start_pm;

  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: test hung");
  end

  // ------------------------------------------------------------ write slave (AXI4 rules)
  // Counts AW and WLAST handshakes; answers each burst with B once both arrived, after a
  // random delay; BVALID holds until BREADY.
  int unsigned slave_aw;
  int unsigned slave_wl;

  task automatic slave_reset();
    slave_aw = 0;
    slave_wl = 0;
    m_axi_awready = 1'b0;
    m_axi_wready = 1'b0;
    m_axi_bvalid = 1'b0;
    m_axi_bresp = USP_AXI_RESP_OKAY;
    m_axi_bid = 4'd0;
  endtask

  task automatic slave_step(input bit aw_hs, input bit wl_hs, input bit b_hs);
    if (aw_hs) slave_aw++;
    if (wl_hs) slave_wl++;
    if (b_hs) begin
      slave_aw--;
      slave_wl--;
      bursts_done++;
    end
    m_axi_awready = ($urandom_range(99) < ready_pct);
    m_axi_wready  = ($urandom_range(99) < ready_pct);
    if (!m_axi_bvalid || b_hs) begin
      m_axi_bvalid = 1'b0;
      if ((slave_aw != 0) && (slave_wl != 0) && ($urandom_range(99) < ready_pct)) begin
        m_axi_bvalid = 1'b1;
        m_axi_bresp  = ($urandom_range(99) < fault_pct) ? USP_AXI_RESP_SLVERR : USP_AXI_RESP_OKAY;
        m_axi_bid    = ($urandom_range(99) < fault_pct) ? 4'd5 : 4'd0;
      end
    end
  endtask

  task automatic client_step();
    ctrl_drain_start = ($urandom_range(999) < start_pm);
    ctrl_drain_bank = 1'($urandom_range(1));
    ctrl_drain_addr = {20'($urandom_range(1048575)), 6'($urandom_range(63)), 6'd0};
    obank_rd_data = $urandom;
  endtask

  task automatic client_reset();
    ctrl_drain_start = 1'b0;
    ctrl_drain_bank = 1'b0;
    ctrl_drain_addr = 32'd0;
    obank_rd_data = 32'd0;
  endtask

  task automatic run_cycles(input int unsigned count, input int unsigned reset_pm);
    bit aw_hs;
    bit wl_hs;
    bit b_hs;
    repeat (count) begin
      // sample the handshakes of this cycle after the combinational outputs settled
      @(negedge clk);
      aw_hs = m_axi_awvalid && m_axi_awready;
      wl_hs = m_axi_wvalid && m_axi_wready && m_axi_wlast;
      b_hs  = m_axi_bvalid && m_axi_bready;
      @(posedge clk);
      #1;
      if ($urandom_range(9999) < reset_pm) begin
        rst_n = 1'b0;
        slave_reset();
        client_reset();
        repeat ($urandom_range(3) + 1) @(posedge clk);
        #1;
        rst_n = 1'b1;
        resets_done++;
      end else begin
        slave_step(aw_hs, wl_hs, b_hs);
        client_step();
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    bursts_done = 0;
    resets_done = 0;
    rst_n = 1'b0;
    slave_reset();
    client_reset();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    // directed: slow slave, sparse drains
    fault_pct = 0;
    ready_pct = 10;
    start_pm = 5;
    run_cycles(3000, 0);
    // directed: fast slave, back-to-back drains overflowing the queue
    ready_pct = 95;
    start_pm  = 300;
    run_cycles(2000, 0);
    // seeded random with faulty responses and resets in the middle of operation
    fault_pct = 5;
    ready_pct = 60;
    start_pm  = 40;
    run_cycles(RUN_CYCLES, 5);
    if (bursts_done == 0) $fatal(1, "no burst completed");
    if (resets_done == 0) $fatal(1, "no reset in the middle of operation");
    if (dut.u_formal_sva.fsva_hits == 0) $fatal(1, "no property evaluated");
    $display("TEST PASSED: formal_sva_axi_wr checks=%0d bursts=%0d resets=%0d",
             dut.u_formal_sva.fsva_hits, bursts_done, resets_done);
    $finish;
  end

endmodule
