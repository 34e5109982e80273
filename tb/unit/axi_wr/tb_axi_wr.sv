// Unit test of usp_axi_wr (spec sections 6.9, 9 and 10) against an AXI write slave model with
// random AWREADY, WREADY and B delays and B faults, and an output bank model: every drain's
// address and 16 beats, one active plus one queued drain, the third dropped with axwr_err,
// axwr_bank_busy, axwr_idle, reset in the middle of a burst.
module tb_axi_wr;
  `include "usp_defs.vh"

  localparam integer WATCHDOG_CYCLES = 2000000;
  localparam integer PHASE_TIMEOUT = 5000;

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

  typedef struct {
    logic        bank;
    logic [31:0] addr;
    int          w_beats;          // W beats seen
    bit          aw_seen;
    logic [31:0] data[USP_BEATS];
  } drain_t;

  int unsigned        seed;
  int unsigned        check_count;
  longint             cycle;
  bit                 verbose;

  // Output bank model, read combinationally by the DUT.
  logic        [31:0] obank_mem   [2][USP_BEATS];
  assign obank_rd_data = obank_mem[axwr_obank_rd_bank][axwr_obank_rd_beat];

  // Slave knobs.
  int unsigned awready_pct;
  int unsigned wready_pct;
  int unsigned b_delay_max;
  int unsigned b_err_pct;
  int unsigned bid_err_pct;

  // Slave state.
  int slv_aw_pending;  // AW accepted, B not yet sent
  int slv_w_done;  // last W beat of the current burst seen
  int slv_b_wait;
  bit slv_b_counting;

  // Model state (monitor only, and the reset).
  drain_t drains[$];  // accepted drains, oldest first, until their B
  longint err_events[$];  // cycles of events that must raise axwr_err
  int drains_done;
  int drains_dropped;
  int quiet_cycles;
  logic [1:0] busy_need_prev;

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

  bind usp_axi_wr usp_axi_chk u_axi_chk (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_araddr (32'd0),
      .m_axi_arlen  (8'd0),
      .m_axi_arsize (3'd2),
      .m_axi_arburst(2'd1),
      .m_axi_arid   (4'd0),
      .m_axi_arlock (1'b0),
      .m_axi_arcache(4'b0011),
      .m_axi_arprot (3'd0),
      .m_axi_arvalid(1'b0),
      .m_axi_arready(1'b0),
      .m_axi_rdata  (32'd0),
      .m_axi_rresp  (2'd0),
      .m_axi_rid    (4'd0),
      .m_axi_rlast  (1'b0),
      .m_axi_rvalid (1'b0),
      .m_axi_rready (1'b0),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: test hung");
  end

  // ------------------------------------------------------------ write slave
  always @(posedge clk or negedge rst_n) begin
    bit bad_resp;
    bit bad_id;
    if (!rst_n) begin
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
      m_axi_bvalid  <= 1'b0;
      m_axi_bresp   <= 2'd0;
      m_axi_bid     <= 4'd0;
      slv_aw_pending = 0;
      slv_w_done     = 0;
      slv_b_wait     = 0;
      slv_b_counting = 1'b0;
    end else begin
      if (m_axi_bvalid && m_axi_bready) begin
        m_axi_bvalid <= 1'b0;
        m_axi_bresp  <= 2'($urandom);
        m_axi_bid    <= 4'($urandom);
        slv_aw_pending--;
        slv_w_done     = 0;
        slv_b_counting = 1'b0;
      end
      if (m_axi_awvalid && m_axi_awready) slv_aw_pending++;
      if (m_axi_wvalid && m_axi_wready && m_axi_wlast) slv_w_done = 1;
      // B only after the AW and the last W beat, after a random delay.
      if (!m_axi_bvalid && slv_aw_pending > 0 && slv_w_done == 1 && !slv_b_counting) begin
        slv_b_counting = 1'b1;
        slv_b_wait     = $urandom % (b_delay_max + 1);
      end else if (slv_b_counting && !m_axi_bvalid) begin
        if (slv_b_wait == 0) begin
          bad_resp = ($urandom % 100) < b_err_pct;
          bad_id   = ($urandom % 100) < bid_err_pct;
          m_axi_bvalid <= 1'b1;
          m_axi_bresp  <= bad_resp ? 2'(1 + $urandom % 3) : USP_AXI_RESP_OKAY;
          m_axi_bid    <= bad_id ? 4'(1 + $urandom % 15) : 4'd0;
        end else begin
          slv_b_wait--;
        end
      end
      m_axi_awready <= ($urandom % 100) < awready_pct;
      m_axi_wready  <= ($urandom % 100) < wready_pct;
    end
  end

  // ------------------------------------------------------------ monitor
  // Index of the first drain whose W beats are not complete, or -1.
  function automatic int w_drain_index();
    for (int index = 0; index < drains.size(); index++)
    if (drains[index].w_beats < USP_BEATS) return index;
    return -1;
  endfunction

  function automatic int aw_drain_index();
    for (int index = 0; index < drains.size(); index++) if (!drains[index].aw_seen) return index;
    return -1;
  endfunction

  // Drains still holding their bank: requested and W not complete.
  function automatic int open_drains();
    int count;
    count = 0;
    for (int index = 0; index < drains.size(); index++)
    if (drains[index].w_beats < USP_BEATS) count++;
    return count;
  endfunction

  task automatic clear_model;
    drains.delete();
    err_events.delete();
    quiet_cycles   = 0;
    busy_need_prev = 2'b00;
  endtask

  always @(posedge clk) begin
    int           index;
    drain_t       drain;
    logic   [1:0] busy_need;
    logic   [1:0] busy_any;
    cycle = cycle + 1;
    if (!rst_n) begin
      clear_model();
    end else begin
      if (verbose)
        $display(
            "%0d aw %b/%b %h w %b/%b %h last %b b %b/%b %0d/%0d busy %b err %b idle %b drains %0d start %b/%0d",
            cycle,
            m_axi_awvalid,
            m_axi_awready,
            m_axi_awaddr,
            m_axi_wvalid,
            m_axi_wready,
            m_axi_wdata,
            m_axi_wlast,
            m_axi_bvalid,
            m_axi_bready,
            m_axi_bresp,
            m_axi_bid,
            axwr_bank_busy,
            axwr_err,
            axwr_idle,
            drains.size(),
            ctrl_drain_start,
            ctrl_drain_bank
        );

      // Bank busy: high for a drain requested before this cycle and not through its W beats;
      // low one cycle after the bank has no drain left (until its B, either is allowed).
      busy_need = 2'b00;
      busy_any  = 2'b00;
      for (index = 0; index < drains.size(); index++) begin
        if (drains[index].w_beats < USP_BEATS) busy_need[drains[index].bank] = 1'b1;
        busy_any[drains[index].bank] = 1'b1;
      end
      for (int bank = 0; bank < 2; bank++) begin
        if (busy_need[bank] && axwr_bank_busy[bank] !== 1'b1)
          $fatal(1, "cycle %0d: axwr_bank_busy[%0d] low with a drain of it open", cycle, bank);
        if (!busy_any[bank] && !busy_need_prev[bank] && axwr_bank_busy[bank] !== 1'b0)
          $fatal(1, "cycle %0d: axwr_bank_busy[%0d] high with no drain of it", cycle, bank);
      end
      busy_need_prev = busy_any;
      check_count++;

      // Idle: low while a drain is open or its B outstanding, high after two quiet cycles.
      if (drains.size() > 0 && axwr_idle !== 1'b0)
        $fatal(1, "cycle %0d: axwr_idle high with %0d drains open", cycle, drains.size());
      if (drains.size() == 0 && quiet_cycles >= 2 && !ctrl_drain_start && axwr_idle !== 1'b1)
        $fatal(1, "cycle %0d: axwr_idle low with nothing to do", cycle);
      quiet_cycles = (drains.size() == 0) ? quiet_cycles + 1 : 0;

      // AW: drains in request order.
      if (m_axi_awvalid && m_axi_awready) begin
        index = aw_drain_index();
        if (index < 0) $fatal(1, "cycle %0d: AW without a drain request", cycle);
        if (m_axi_awaddr !== drains[index].addr || m_axi_awlen !== 8'd15)
          $fatal(
              1,
              "cycle %0d: AW addr %h len %0d expected %h len 15",
              cycle,
              m_axi_awaddr,
              m_axi_awlen,
              drains[index].addr
          );
        drains[index].aw_seen = 1'b1;
        check_count++;
      end

      // W: the bank contents, beat by beat.
      if (m_axi_wvalid && m_axi_wready) begin
        index = w_drain_index();
        if (index < 0) $fatal(1, "cycle %0d: W beat without a drain request", cycle);
        if (m_axi_wdata !== drains[index].data[drains[index].w_beats])
          $fatal(
              1,
              "cycle %0d: drain of bank %0d beat %0d data %h expected %h",
              cycle,
              drains[index].bank,
              drains[index].w_beats,
              m_axi_wdata,
              drains[index].data[drains[index].w_beats]
          );
        drains[index].w_beats++;
        check_count++;
      end

      // B: completes the oldest drain; a fault must raise axwr_err.
      if (m_axi_bvalid && m_axi_bready) begin
        if (drains.size() == 0 || drains[0].w_beats != USP_BEATS)
          $fatal(1, "cycle %0d: B with no complete drain", cycle);
        void'(drains.pop_front());
        drains_done++;
        if (m_axi_bresp != USP_AXI_RESP_OKAY || m_axi_bid != 4'd0) err_events.push_back(cycle);
        check_count++;
      end

      // New request: accepted while fewer than two drains hold a slot, else dropped.
      if (ctrl_drain_start) begin
        if (open_drains() >= 2) begin
          err_events.push_back(cycle);
          drains_dropped++;
        end else begin
          drain.bank    = ctrl_drain_bank;
          drain.addr    = ctrl_drain_addr;
          drain.w_beats = 0;
          drain.aw_seen = 1'b0;
          for (int beat = 0; beat < USP_BEATS; beat++)
          drain.data[beat] = obank_mem[ctrl_drain_bank][beat];
          drains.push_back(drain);
        end
      end

      // axwr_err: one pulse per event, within two cycles of it.
      if (axwr_err === 1'b1) begin
        if (err_events.size() == 0 || err_events[0] < cycle - 2)
          $fatal(1, "cycle %0d: axwr_err without a fault", cycle);
        void'(err_events.pop_front());
        check_count++;
      end
      if (err_events.size() > 0 && err_events[0] < cycle - 2)
        $fatal(1, "cycle %0d: fault of cycle %0d raised no axwr_err", cycle, err_events[0]);
      if (axwr_err === 1'bx) $fatal(1, "cycle %0d: axwr_err is X", cycle);
    end
  end

  // ------------------------------------------------------------ stimulus
  task automatic step;
    @(posedge clk);
    #1;
  endtask

  task automatic drive_idle;
    ctrl_drain_start = 1'b0;
    ctrl_drain_bank  = 1'($urandom);
    ctrl_drain_addr  = $urandom;
  endtask

  // Refill a bank the DUT does not hold, as the ALU would between drains.
  task automatic refill(input logic bank);
    bit held;
    held = 1'b0;
    for (int index = 0; index < drains.size(); index++)
      if (drains[index].bank == bank && drains[index].w_beats < USP_BEATS) held = 1'b1;
    if (!held) for (int beat = 0; beat < USP_BEATS; beat++) obank_mem[bank][beat] = $urandom;
  endtask

  task automatic drain(input logic bank);
    ctrl_drain_start = 1'b1;
    ctrl_drain_bank  = bank;
    ctrl_drain_addr  = $urandom & 32'hFFFF_FFC0;
    step();
    drive_idle();
  endtask

  // The queue state is unambiguous unless the older of two drains waits only for its B.
  function automatic bit request_safe();
    int oldest;
    if (drains.size() < 2) return 1'b1;
    if (open_drains() < 2) return 1'b0;
    // Both open: full, unless the active one sends its last beat in this very cycle.
    oldest = w_drain_index();
    return drains[oldest].w_beats < USP_BEATS - 1;
  endfunction

  task automatic wait_quiet(input string what);
    int waited;
    waited = 0;
    while (!(drains.size() == 0 && axwr_idle === 1'b1 && !m_axi_bvalid)) begin
      step();
      waited++;
      if (waited > PHASE_TIMEOUT) $fatal(1, "%s: drains never completed", what);
    end
    repeat (3) step();
  endtask

  task automatic set_slave(input int aw_pct, input int w_pct, input int b_delay, input int b_err,
                           input int bid_err);
    awready_pct = aw_pct;
    wready_pct  = w_pct;
    b_delay_max = b_delay;
    b_err_pct   = b_err;
    bid_err_pct = bid_err;
  endtask

  task automatic do_reset(input int cycles);
    rst_n = 1'b0;
    drive_idle();
    repeat (cycles) step();
    rst_n = 1'b1;
    step();
  endtask

  initial begin
    int gap;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    verbose = $test$plusargs("verbose");
    check_count = 0;
    cycle = 0;
    drains_done = 0;
    drains_dropped = 0;
    for (int bank = 0; bank < 2; bank++)
    for (int beat = 0; beat < USP_BEATS; beat++) obank_mem[bank][beat] = $urandom;
    set_slave(100, 100, 0, 0, 0);
    rst_n = 1'b1;
    drive_idle();
    #1 rst_n = 1'b0;
    repeat (3) step();
    rst_n = 1'b1;
    step();
    if (m_axi_awvalid !== 1'b0 || m_axi_wvalid !== 1'b0 || axwr_bank_busy !== 2'b00)
      $fatal(1, "outputs not cleared by reset");

    // Directed: one drain of each bank with an ideal slave, then with a slow one.
    drain(1'b0);
    wait_quiet("bank 0");
    drain(1'b1);
    wait_quiet("bank 1");
    set_slave(20, 20, 12, 0, 0);
    refill(1'b0);
    drain(1'b0);
    wait_quiet("slow bank 0");
    // Queue of one: two back to back, then a third while both are open is dropped.
    refill(1'b1);
    drain(1'b1);
    drain(1'b0);
    if (request_safe()) drain(1'b1);
    wait_quiet("queue");
    if (drains_dropped == 0) $fatal(1, "the third request was not exercised");
    // B faults, one of each kind.
    set_slave(70, 70, 4, 100, 0);
    drain(1'b0);
    wait_quiet("bresp fault");
    set_slave(70, 70, 4, 0, 100);
    drain(1'b1);
    wait_quiet("bid fault");

    // Seeded random: ping-pong drains as the controller issues them, random gaps, faults.
    for (int iteration = 0; iteration < 600; iteration++) begin
      if (iteration % 50 == 0)
        set_slave(10 + $urandom % 91, 10 + $urandom % 91, $urandom % 16, $urandom % 20,
                  $urandom % 10);
      refill(1'($urandom));
      gap = ($urandom % 4 == 0) ? 0 : $urandom % 40;
      repeat (gap) step();
      if (request_safe()) drain(1'(iteration));
    end
    wait_quiet("random");

    // Reset in the middle of a burst, then clean drains.
    set_slave(60, 60, 3, 0, 0);
    drain(1'b0);
    drain(1'b1);
    repeat (5 + $urandom % 20) step();
    do_reset(1 + $urandom % 3);
    if (m_axi_awvalid !== 1'b0 || m_axi_wvalid !== 1'b0 || axwr_bank_busy !== 2'b00)
      $fatal(1, "outputs not cleared by a reset mid-burst");
    wait_quiet("after reset");
    refill(1'b0);
    drain(1'b0);
    drain(1'b1);
    wait_quiet("end");

    if (drains_done == 0 || check_count == 0) $fatal(1, "no checks ran");
    $display("TEST PASSED: axi_wr checks=%0d drains=%0d dropped=%0d", check_count, drains_done,
             drains_dropped);
    $finish;
  end

endmodule
