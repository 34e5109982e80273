// Random-stimulus run of the usp_axi_rd formal-property twins (usp_axi_rd_formal_sva, bound):
// a read slave with random AR and R delays and faulty beats, loader requests at page ends,
// fetch starts and closes at random, starts with a close in their own cycle, reset in the
// middle of bursts.
module tb_formal_sva_axi_rd;
  `include "usp_defs.vh"

  localparam integer RUN_CYCLES = 30000;
  localparam integer WATCHDOG_CYCLES = 200000;

  logic        clk;
  logic        rst_n;
  logic [31:0] m_axi_araddr;
  logic [ 7:0] m_axi_arlen;
  logic [ 2:0] m_axi_arsize;
  logic [ 1:0] m_axi_arburst;
  logic [ 3:0] m_axi_arid;
  logic        m_axi_arlock;
  logic [ 3:0] m_axi_arcache;
  logic [ 2:0] m_axi_arprot;
  logic        m_axi_arvalid;
  logic        m_axi_arready;
  logic [31:0] m_axi_rdata;
  logic [ 1:0] m_axi_rresp;
  logic [ 3:0] m_axi_rid;
  logic        m_axi_rlast;
  logic        m_axi_rvalid;
  logic        m_axi_rready;
  logic        ldr_ar_req;
  logic [31:0] ldr_ar_addr;
  logic [ 3:0] ldr_ar_len;
  logic        ldr_r_ready;
  logic        axrd_ldr_ack;
  logic        axrd_ldr_valid;
  logic [31:0] axrd_ldr_data;
  logic        axrd_ldr_err;
  logic        axrd_ldr_last;
  logic        ctrl_fetch_start;
  logic [31:0] ctrl_fetch_addr;
  logic        ctrl_fetch_bank;
  logic        ctrl_fetch_close;
  logic        axrd_fetch_done;
  logic        axrd_fetch_err;
  logic        axrd_ibank_wr_en;
  logic        axrd_ibank_wr_bank;
  logic [ 3:0] axrd_ibank_wr_beat;
  logic [31:0] axrd_ibank_wr_data;
  logic        axrd_idle;
  logic        axrd_stray;

  usp_axi_rd dut (.*);

  bind usp_axi_rd usp_axi_rd_formal_sva u_formal_sva (.*);

  int unsigned seed;
  int unsigned cycle;
  int unsigned bursts_done;
  int unsigned resets_done;

  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: test hung");
  end

  // ------------------------------------------------------------ read slave (AXI4 rules)
  // Takes AR with a random delay, then returns ARLEN + 1 beats with random gaps; RVALID
  // holds until RREADY. Now and then a beat carries SLVERR, a non-zero RID or a wrong RLAST;
  // an early RLAST ends the burst.
  int unsigned slave_busy;
  int unsigned slave_left;
  int unsigned slave_beat;
  int unsigned fault_pct;
  int unsigned ready_pct;
  int unsigned ldr_pct;  // chance of a new loader request per cycle while none is pending
  int unsigned start_close_pct;  // chance of a close with a start

  task automatic slave_reset();
    slave_busy = 0;
    slave_left = 0;
    slave_beat = 0;
    m_axi_arready = 1'b0;
    m_axi_rvalid = 1'b0;
    m_axi_rdata = 32'd0;
    m_axi_rresp = USP_AXI_RESP_OKAY;
    m_axi_rid = 4'd0;
    m_axi_rlast = 1'b0;
  endtask

  // Called after the clock edge with the handshakes of the cycle just ended.
  task automatic slave_step(input bit ar_hs, input bit r_hs, input logic [7:0] arlen);
    if (ar_hs) begin
      slave_busy = 1;
      slave_left = int'(arlen) + 1;
      slave_beat = 0;
    end
    if (r_hs) begin
      slave_left--;
      slave_beat++;
      // an early RLAST ends the burst for the master (section 6.8): the slave sends no more
      if ((slave_left == 0) || m_axi_rlast) begin
        slave_left = 0;
        slave_busy = 0;
        bursts_done++;
      end
    end
    m_axi_arready = ($urandom_range(99) < ready_pct);
    if (!m_axi_rvalid || r_hs) begin
      m_axi_rvalid = 1'b0;
      if ((slave_busy != 0) && (slave_left != 0) && ($urandom_range(99) < ready_pct)) begin
        m_axi_rvalid = 1'b1;
        m_axi_rdata  = $urandom;
        m_axi_rresp  = ($urandom_range(99) < fault_pct) ? USP_AXI_RESP_SLVERR : USP_AXI_RESP_OKAY;
        m_axi_rid    = ($urandom_range(99) < fault_pct) ? 4'd3 : 4'd0;
        m_axi_rlast  = (slave_left == 1);
        if ($urandom_range(99) < fault_pct) m_axi_rlast = !m_axi_rlast;
      end
    end
  endtask

  // ------------------------------------------------------------ loader and fetch clients
  function automatic logic [31:0] page_end_addr(input logic [3:0] len);
    // the last len + 1 words of a random page
    return {20'($urandom_range(255)), 12'd0} + 32'd4096 - ({28'd0, len} + 32'd1) * 32'd4;
  endfunction

  task automatic clients_step(input bit ack, input int unsigned start_pct,
                              input int unsigned close_pct);
    logic [3:0] len;
    if (ack) ldr_ar_req = 1'b0;
    if (!ldr_ar_req && ($urandom_range(99) < ldr_pct)) begin
      len = 4'($urandom_range(15));
      ldr_ar_req = 1'b1;
      ldr_ar_len = len;
      if ($urandom_range(1) == 1) ldr_ar_addr = page_end_addr(len);
      else ldr_ar_addr = {20'($urandom_range(255)), 6'($urandom_range(63) & 6'h30), 6'd0};
    end
    ldr_r_ready = ($urandom_range(99) < 70);
    ctrl_fetch_start = ($urandom_range(999) < start_pct);
    ctrl_fetch_addr = {16'($urandom_range(65535)), 10'($urandom_range(1023)), 6'd0};
    ctrl_fetch_bank = 1'($urandom_range(1));
    // a close comes alone, or with a start in its cycle (section 9: the frame-0 fetch judged by
    // a tick in its start cycle)
    if (ctrl_fetch_start)
      ctrl_fetch_close = (start_close_pct != 0) && ($urandom_range(99) < start_close_pct);
    else ctrl_fetch_close = ($urandom_range(999) < close_pct);
  endtask

  task automatic clients_reset();
    ldr_ar_req = 1'b0;
    ldr_ar_addr = 32'd0;
    ldr_ar_len = 4'd0;
    ldr_r_ready = 1'b0;
    ctrl_fetch_start = 1'b0;
    ctrl_fetch_addr = 32'd0;
    ctrl_fetch_bank = 1'b0;
    ctrl_fetch_close = 1'b0;
  endtask

  task automatic run_cycles(input int unsigned count, input int unsigned start_pct,
                            input int unsigned close_pct, input int unsigned reset_pm);
    bit ar_hs;
    bit r_hs;
    bit ack;
    logic [7:0] arlen;
    repeat (count) begin
      // sample the handshakes of this cycle after the combinational outputs settled
      @(negedge clk);
      ar_hs = m_axi_arvalid && m_axi_arready;
      r_hs  = m_axi_rvalid && m_axi_rready;
      ack   = axrd_ldr_ack;
      arlen = m_axi_arlen;
      @(posedge clk);
      #1;
      if ($urandom_range(9999) < reset_pm) begin
        // reset in the middle of operation: the bus state goes with it
        rst_n = 1'b0;
        slave_reset();
        clients_reset();
        repeat ($urandom_range(3) + 1) @(posedge clk);
        #1;
        rst_n = 1'b1;
        resets_done++;
      end else begin
        slave_step(ar_hs, r_hs, arlen);
        clients_step(ack, start_pct, close_pct);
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
    clients_reset();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    // directed: slow slave, loader only, page-end bursts
    ldr_pct = 20;
    start_close_pct = 0;
    fault_pct = 0;
    ready_pct = 15;
    run_cycles(2000, 0, 0, 0);
    // directed: fetches racing loader bursts on a fast slave, frequent closes
    ready_pct = 90;
    run_cycles(2000, 60, 40, 0);
    // seeded random with faulty beats and resets in the middle of operation
    fault_pct = 5;
    ready_pct = 60;
    run_cycles(RUN_CYCLES, 20, 10, 5);
    // directed: few loader requests, starts with a close in their cycle on a free and on a
    // busy slot, each often followed by a start at once
    ldr_pct = 1;
    start_close_pct = 50;
    fault_pct = 0;
    ready_pct = 70;
    run_cycles(6000, 150, 5, 0);
    if (bursts_done == 0) $fatal(1, "no burst completed");
    if (resets_done == 0) $fatal(1, "no reset in the middle of operation");
    if (dut.u_formal_sva.fsva_hits == 0) $fatal(1, "no property evaluated");
    if (dut.u_formal_sva.fsva_start_close_hits == 0 || dut.u_formal_sva.fsva_at_once_hits == 0 ||
        dut.u_formal_sva.fsva_none_ar_hits == 0)
      $fatal(
          1,
          "P6/P7 not exercised: %0d starts with a close, %0d free starts, %0d fetch ARs",
          dut.u_formal_sva.fsva_start_close_hits,
          dut.u_formal_sva.fsva_at_once_hits,
          dut.u_formal_sva.fsva_none_ar_hits
      );
    $display(
        "TEST PASSED: formal_sva_axi_rd checks=%0d bursts=%0d resets=%0d start_close=%0d at_once=%0d",
        dut.u_formal_sva.fsva_hits, bursts_done, resets_done,
        dut.u_formal_sva.fsva_start_close_hits, dut.u_formal_sva.fsva_at_once_hits);
    $finish;
  end

endmodule
