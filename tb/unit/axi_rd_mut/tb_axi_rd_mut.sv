// Directed and random test of usp_axi_rd fetch close (spec 6.8, 9): a close drops every later
// beat of the judged fetch, also when that fetch still waits behind an older burst and the close
// comes in the very cycle the slot frees; a close before the AR, or in the cycle of the start,
// cancels the fetch (no AR); a start with the slot free presents its AR in the next cycle; flags
// clear at a start. Reset mid-burst, error beats.
module tb_axi_rd_mut;
  `include "usp_defs.vh"

  localparam integer WATCHDOG_CYCLES = 600000;
  localparam integer RANDOM_OPS = 3000;
  localparam [31:0] FETCH_BASE = 32'h0004_0000;

  logic               clk;
  logic               rst_n;
  wire         [31:0] m_axi_araddr;
  wire         [ 7:0] m_axi_arlen;
  wire         [ 2:0] m_axi_arsize;
  wire         [ 1:0] m_axi_arburst;
  wire         [ 3:0] m_axi_arid;
  wire                m_axi_arlock;
  wire         [ 3:0] m_axi_arcache;
  wire         [ 2:0] m_axi_arprot;
  wire                m_axi_arvalid;
  logic               m_axi_arready;
  logic        [31:0] m_axi_rdata;
  logic        [ 1:0] m_axi_rresp;
  logic        [ 3:0] m_axi_rid;
  logic               m_axi_rlast;
  logic               m_axi_rvalid;
  wire                m_axi_rready;
  wire                axrd_ldr_ack;
  wire                axrd_ldr_valid;
  wire         [31:0] axrd_ldr_data;
  wire                axrd_ldr_err;
  wire                axrd_ldr_last;
  logic               ctrl_fetch_start;
  logic        [31:0] ctrl_fetch_addr;
  logic               ctrl_fetch_bank;
  logic               ctrl_fetch_close;
  wire                axrd_fetch_done;
  wire                axrd_fetch_err;
  wire                axrd_ibank_wr_en;
  wire                axrd_ibank_wr_bank;
  wire         [ 3:0] axrd_ibank_wr_beat;
  wire         [31:0] axrd_ibank_wr_data;
  wire                axrd_idle;

  int unsigned        seed;
  int unsigned        check_count;
  int unsigned        cycle_count;
  int unsigned        live_beats;
  int unsigned        dropped_beats;

  usp_axi_rd u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (m_axi_arsize),
      .m_axi_arburst     (m_axi_arburst),
      .m_axi_arid        (m_axi_arid),
      .m_axi_arlock      (m_axi_arlock),
      .m_axi_arcache     (m_axi_arcache),
      .m_axi_arprot      (m_axi_arprot),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (m_axi_arready),
      .m_axi_rdata       (m_axi_rdata),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rid         (m_axi_rid),
      .m_axi_rlast       (m_axi_rlast),
      .m_axi_rvalid      (m_axi_rvalid),
      .m_axi_rready      (m_axi_rready),
      .ldr_ar_req        (1'b0),
      .ldr_ar_addr       (32'd0),
      .ldr_ar_len        (4'd0),
      .ldr_r_ready       (1'b1),
      .axrd_ldr_ack      (axrd_ldr_ack),
      .axrd_ldr_valid    (axrd_ldr_valid),
      .axrd_ldr_data     (axrd_ldr_data),
      .axrd_ldr_err      (axrd_ldr_err),
      .axrd_ldr_last     (axrd_ldr_last),
      .ctrl_fetch_start  (ctrl_fetch_start),
      .ctrl_fetch_addr   (ctrl_fetch_addr),
      .ctrl_fetch_bank   (ctrl_fetch_bank),
      .ctrl_fetch_close  (ctrl_fetch_close),
      .axrd_fetch_done   (axrd_fetch_done),
      .axrd_fetch_err    (axrd_fetch_err),
      .axrd_ibank_wr_en  (axrd_ibank_wr_en),
      .axrd_ibank_wr_bank(axrd_ibank_wr_bank),
      .axrd_ibank_wr_beat(axrd_ibank_wr_beat),
      .axrd_ibank_wr_data(axrd_ibank_wr_data),
      .axrd_idle         (axrd_idle),
      .axrd_stray        ()
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle_count++;
    if (cycle_count > WATCHDOG_CYCLES)
      $fatal(1, "tb_axi_rd_mut: watchdog after %0d cycles", cycle_count);
  end

  // ------------------------------------------------------------ slave: random AR ready, beats in
  // AR order with random waits, an error response on a few beats
  int unsigned        arready_pct;
  int unsigned        wait_max;
  int unsigned        err_pct;
  logic        [31:0] burst_addr_q                                                           [$];
  int                 slave_beat;
  int                 slave_wait;
  int unsigned        last_hs_count;  // last beats handshaken, for the directed close timing

  function automatic logic [31:0] word_at(input logic [31:0] addr);
    return (addr * 32'h9E37_79B1) ^ 32'h0BAD_F00D;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_arready <= 1'b0;
      m_axi_rvalid  <= 1'b0;
      m_axi_rdata   <= 32'd0;
      m_axi_rresp   <= USP_AXI_RESP_OKAY;
      m_axi_rid     <= 4'd0;
      m_axi_rlast   <= 1'b0;
      burst_addr_q.delete();
      slave_beat = 0;
      slave_wait = 0;
    end else begin
      if (m_axi_rvalid && m_axi_rready) begin
        if (m_axi_rlast) begin
          void'(burst_addr_q.pop_front());
          slave_beat = 0;
          last_hs_count++;
        end else begin
          slave_beat++;
        end
        slave_wait = $urandom % (wait_max + 1);
        m_axi_rvalid <= 1'b0;
      end
      if (m_axi_arvalid && m_axi_arready) begin
        if (m_axi_arlen != 8'd15) $fatal(1, "tb_axi_rd_mut: fetch ARLEN %0d", m_axi_arlen);
        burst_addr_q.push_back(m_axi_araddr);
      end
      m_axi_arready <= ($urandom % 100) < arready_pct;
      if (!(m_axi_rvalid && !m_axi_rready) && burst_addr_q.size() > 0) begin
        if (slave_wait == 0) begin
          m_axi_rvalid <= 1'b1;
          m_axi_rdata  <= word_at(burst_addr_q[0] + 32'(4 * slave_beat));
          m_axi_rresp  <= (($urandom % 100) < err_pct) ? USP_AXI_RESP_SLVERR : USP_AXI_RESP_OKAY;
          m_axi_rid    <= 4'd0;
          m_axi_rlast  <= (slave_beat == 15);
        end else begin
          slave_wait--;
        end
      end
    end
  end

  // ------------------------------------------------------------ reference model (spec 6.8)
  // Fetch f reads FETCH_BASE + 64 f, so a burst's address names its fetch. A beat counts only
  // for the latest fetch, while it is open (not closed, not superseded), and not in a cycle
  // with a close or a start; done and err clear at a start. A close, in the start cycle too,
  // closes the latest fetch and cancels it if its AR was not presented: no AR for it. A new AR
  // serves the latest fetch started before its cycle, and comes in the cycle after the start
  // when the slot was free at the start (no AR presented, no burst outstanding).
  int          fetch_id;
  bit          fetch_open;
  logic        fetch_bank_q                                                       [int];
  bit          model_done;
  bit          model_err;
  int          mon_beat;
  bit          latest_wait;  // the latest fetch waits for its AR
  bit          prev_ar_wait;  // ARVALID high and ARREADY low in the cycle before
  int unsigned mon_ar_hs;  // AR handshakes and last beats since reset
  int unsigned mon_lasts;
  int          at_once_id;  // fetch whose AR is due in this cycle, or -1
  int unsigned start_close_free;  // starts with a close in their cycle, slot free
  int unsigned start_close_busy;  // and with the slot busy
  int unsigned at_once_count;

  always @(posedge clk or negedge rst_n) begin
    int   owner;
    bit   live;
    logic bad;
    bit   new_ar;
    bit   slot_free;
    int   ar_owner;
    if (!rst_n) begin
      fetch_open   = 1'b0;
      model_done   = 1'b0;
      model_err    = 1'b0;
      mon_beat     = 0;
      latest_wait  = 1'b0;
      prev_ar_wait = 1'b0;
      mon_ar_hs    = 0;
      mon_lasts    = 0;
      at_once_id   = -1;
    end else begin
      check_count++;
      new_ar    = m_axi_arvalid && !prev_ar_wait;
      slot_free = !m_axi_arvalid && (mon_ar_hs == mon_lasts);
      ar_owner  = int'((m_axi_araddr - FETCH_BASE) >> 6);
      if (new_ar) begin
        check_count++;
        if (!latest_wait || ar_owner != fetch_id)
          $fatal(
              1,
              "tb_axi_rd_mut: cycle %0d: AR for fetch %0d, expected %0s %0d",
              cycle_count,
              ar_owner,
              latest_wait ? "fetch" : "none, latest closed or presented:",
              fetch_id
          );
        latest_wait = 1'b0;
      end
      if (at_once_id >= 0) begin
        check_count++;
        if (!new_ar || ar_owner != at_once_id)
          $fatal(
              1,
              "tb_axi_rd_mut: cycle %0d: fetch %0d started with the slot free has no AR now",
              cycle_count,
              at_once_id
          );
        at_once_count++;
        at_once_id = -1;
      end
      if (m_axi_arvalid && m_axi_arready) mon_ar_hs++;
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast) mon_lasts++;
      prev_ar_wait = m_axi_arvalid && !m_axi_arready;
      if (axrd_fetch_done !== model_done || axrd_fetch_err !== model_err)
        $fatal(
            1,
            "tb_axi_rd_mut: cycle %0d: fetch done/err %b/%b, expected %b/%b",
            cycle_count,
            axrd_fetch_done,
            axrd_fetch_err,
            model_done,
            model_err
        );
      live = 1'b0;
      bad  = 1'b0;
      if (m_axi_rvalid && m_axi_rready) begin
        owner = int'((burst_addr_q[0] - FETCH_BASE) >> 6);
        bad   = (m_axi_rresp != USP_AXI_RESP_OKAY);
        live  = (owner == fetch_id) && fetch_open && !ctrl_fetch_close && !ctrl_fetch_start;
        if (live) live_beats++;
        else dropped_beats++;
      end
      check_count++;
      if (axrd_ibank_wr_en !== live)
        $fatal(
            1,
            "tb_axi_rd_mut: cycle %0d: bank write %b, expected %b (fetch %0d open %b)",
            cycle_count,
            axrd_ibank_wr_en,
            live,
            fetch_id,
            fetch_open
        );
      if (live) begin
        check_count++;
        if (axrd_ibank_wr_bank !== fetch_bank_q[fetch_id] || axrd_ibank_wr_beat !== 4'(mon_beat)
            || axrd_ibank_wr_data !== m_axi_rdata)
          $fatal(
              1,
              "tb_axi_rd_mut: cycle %0d: bank write %b/%0d/%h, expected %b/%0d/%h",
              cycle_count,
              axrd_ibank_wr_bank,
              axrd_ibank_wr_beat,
              axrd_ibank_wr_data,
              fetch_bank_q[fetch_id],
              mon_beat,
              m_axi_rdata
          );
      end
      if (m_axi_rvalid && m_axi_rready) mon_beat = m_axi_rlast ? 0 : mon_beat + 1;
      if (ctrl_fetch_start) begin
        model_done = 1'b0;
        model_err  = 1'b0;
      end else if (live) begin
        if (bad) model_err = 1'b1;
        if (mon_beat == 0) model_done = 1'b1;
      end
      if (ctrl_fetch_start) begin
        fetch_id++;
        fetch_open  = 1'b1;
        latest_wait = 1'b1;
        if (!ctrl_fetch_close && slot_free) at_once_id = fetch_id;
        if (ctrl_fetch_close && slot_free) start_close_free++;
        else if (ctrl_fetch_close) start_close_busy++;
      end
      if (ctrl_fetch_close) begin
        fetch_open  = 1'b0;
        latest_wait = 1'b0;
      end
    end
  end

  // ------------------------------------------------------------ stimulus
  int next_fetch;

  task automatic step();
    @(negedge clk);
    ctrl_fetch_start = 1'b0;
    ctrl_fetch_close = 1'b0;
  endtask

  task automatic start_fetch();
    @(negedge clk);
    ctrl_fetch_start = 1'b1;
    ctrl_fetch_close = 1'b0;
    ctrl_fetch_addr = FETCH_BASE + 32'(64 * next_fetch);
    ctrl_fetch_bank = 1'($urandom);
    fetch_bank_q[next_fetch] = ctrl_fetch_bank;
    next_fetch++;
  endtask

  // A start with a close in its own cycle (the frame-0 fetch judged by a tick in its start cycle).
  task automatic start_close_fetch();
    start_fetch();
    ctrl_fetch_close = 1'b1;
  endtask

  // A start with a close in its cycle, on a free slot or behind an outstanding burst; with
  // next_start the next fetch starts in the next cycle (free slot) or right after the older
  // burst's last beat (busy slot).
  task automatic start_closed(input bit busy, input bit next_start);
    int unsigned seen;
    if (busy) begin
      start_fetch();
      step();
      while (!(m_axi_arvalid && m_axi_arready)) step();
      repeat ($urandom % 4) step();
    end
    seen = last_hs_count;
    start_close_fetch();
    if (next_start) begin
      if (busy) begin
        step();
        while (last_hs_count == seen) step();
      end
      start_fetch();
    end
    step();
    wait_idle(4);
  endtask

  task automatic close_fetch();
    @(negedge clk);
    ctrl_fetch_start = 1'b0;
    ctrl_fetch_close = 1'b1;
  endtask

  task automatic wait_idle(input int extra);
    int guard;
    guard = 0;
    do begin
      step();
      guard++;
      if (guard > 5000) $fatal(1, "tb_axi_rd_mut: master not idle after %0d cycles", guard);
    end while (!axrd_idle || burst_addr_q.size() != 0);
    repeat (extra) step();
  endtask

  task automatic do_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    fetch_id = next_fetch - 1;
    repeat (cycles) step();
    rst_n = 1'b1;
  endtask

  // Fetch A in the slot, fetch B started behind it, close of B at offset cycles from the cycle
  // after A's last beat (0: the very cycle the slot frees; negative: while B still waits).
  task automatic close_behind(input int offset);
    int unsigned seen;
    start_fetch();
    step();
    while (!(m_axi_arvalid && m_axi_arready)) step();
    repeat ($urandom % 6) step();
    start_fetch();
    step();
    if (offset < 0) begin
      while (burst_addr_q.size() == 0 || slave_beat < 16 + offset) step();
      close_fetch();
    end else begin
      seen = last_hs_count;
      while (last_hs_count == seen) step();
      ctrl_fetch_start = 1'b0;
      repeat (offset) step();
      ctrl_fetch_close = 1'b1;
    end
    step();
    wait_idle(8);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    check_count = 0;
    cycle_count = 0;
    live_beats = 0;
    dropped_beats = 0;
    last_hs_count = 0;
    next_fetch = 0;
    fetch_id = -1;
    arready_pct = 100;
    wait_max = 2;
    err_pct = 0;
    ctrl_fetch_start = 1'b0;
    ctrl_fetch_close = 1'b0;
    ctrl_fetch_addr = 32'd0;
    ctrl_fetch_bank = 1'b0;
    rst_n = 1'b0;
    repeat (3) step();
    rst_n = 1'b1;
    repeat (2) step();
    // directed: one clean fetch, then the close offsets around the slot release
    start_fetch();
    step();
    wait_idle(2);
    if (!axrd_fetch_done || axrd_fetch_err) $fatal(1, "tb_axi_rd_mut: clean fetch not done");
    for (int offset = -3; offset <= 4; offset++) close_behind(offset);
    // directed: starts with a close in their cycle, slot free and busy, the next start at once
    start_closed(1'b0, 1'b1);
    start_closed(1'b0, 1'b0);
    start_closed(1'b1, 1'b0);
    start_closed(1'b1, 1'b1);
    if (start_close_free == 0 || start_close_busy == 0 || at_once_count == 0)
      $fatal(
          1,
          "tb_axi_rd_mut: start with a close: %0d free, %0d busy, %0d ARs at once",
          start_close_free,
          start_close_busy,
          at_once_count
      );
    // seeded random: bus timing, error beats, starts, closes and resets at random times
    arready_pct = 30 + $urandom % 71;
    wait_max = $urandom % 6;
    err_pct = 3;
    for (int op = 0; op < RANDOM_OPS; op++) begin
      case ($urandom % 48)
        0, 1: start_fetch();
        2: if (fetch_open) close_fetch();
        3, 4: close_behind(int'($urandom % 7) - 3);
        5: if ($urandom % 4 == 0) do_reset(1 + $urandom % 4);
        9: start_close_fetch();
        10: start_closed(1'($urandom), 1'($urandom));
        6, 7, 8: begin
          start_fetch();
          wait_idle($urandom % 4);
        end
        default: step();
      endcase
      if ($urandom % 64 == 0) begin
        arready_pct = 30 + $urandom % 71;
        wait_max = $urandom % 6;
      end
    end
    wait_idle(4);
    if (check_count == 0 || live_beats == 0 || dropped_beats == 0)
      $fatal(
          1,
          "tb_axi_rd_mut: coverage hole: checks %0d live %0d dropped %0d",
          check_count,
          live_beats,
          dropped_beats
      );
    $display(
        "TEST PASSED: axi_rd_mut checks=%0d live_beats=%0d dropped_beats=%0d start_close=%0d/%0d at_once=%0d",
        check_count, live_beats, dropped_beats, start_close_free, start_close_busy, at_once_count);
    $finish;
  end

endmodule
