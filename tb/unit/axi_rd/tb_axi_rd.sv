// Unit test of usp_axi_rd (spec sections 6.8, 9 and 10) against an AXI slave model: loader
// bursts of 1..16 beats with RREADY throttling, frame fetches into both banks with an input
// bank model, faults (RRESP, RID, RLAST), fetch close, back-to-back fetches, reset mid-burst.
// A fetch closed before its AR is presented, or started with a close in its own cycle, is
// cancelled (no AR); a start with the slot free presents its AR in the next cycle.
// A burst ends at its first RLAST or its expected count; a slave that cuts a burst with an early
// RLAST and one that omits RLAST leave the master free for the next burst; R beats with no
// burst outstanding are accepted, dropped and flagged on axrd_stray.
module tb_axi_rd;
  `include "usp_defs.vh"

  localparam integer WATCHDOG_CYCLES = 2000000;
  localparam integer PHASE_TIMEOUT = 4000;
  localparam integer RLAST_NORMAL = 0;
  localparam integer RLAST_EARLY = 1;
  localparam integer RLAST_MISSING = 2;
  localparam integer RLAST_EARLY_TAIL = 3;
  localparam integer STRAY_SEQ = -2;
  // fetch request states of the model
  localparam integer FS_WAIT = 0;  // started, AR not presented
  localparam integer FS_AR = 1;  // AR presented, not yet handshaken
  localparam integer FS_DONE = 2;  // AR handshaken
  localparam integer FS_CANCEL = 3;  // closed or superseded before its AR: never presented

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

  int          beat_seq;
  int          beat_index;
  int          beat_len;
  logic        beat_bad;
  logic        beat_end;

  typedef struct {
    logic [31:0] data;
    logic        err;
    logic        last;
    longint      stamp;
  } ldr_beat_t;

  typedef struct {
    logic        bank;
    logic [3:0]  beat;
    logic [31:0] data;
    bit          optional;
    longint      stamp;
  } wr_beat_t;

  int unsigned seed;
  int unsigned check_count;
  longint cycle;

  // Testbench model state, written by the monitor only (plus the reset task).
  bit phase_frame;  // 1: frame fetches, 0: loader bursts
  ldr_beat_t exp_ldr[$];
  wr_beat_t exp_wr[$];
  int ar_hs_count;  // AR handshakes since reset (slave sequence numbers)
  int fetch_of_seq[int];  // slave burst sequence -> fetch number
  int frame_ar_count;  // one past the last fetch resolved (AR handshaken, or cancelled)
  int fetch_st[int];  // FS_* of each fetch
  int fetch_pending;  // fetches in FS_WAIT or FS_AR
  int ar_fetch_cur;  // fetch of the AR presented last, -1 none
  bit prev_ar_wait;  // ARVALID high and ARREADY low in the cycle before
  int at_once_fetch;  // fetch started with the slot free: its AR is due in this cycle, or -1
  int start_closes_free;  // starts with a close in their cycle, slot free
  int start_closes_busy;  // and with a burst outstanding or an AR presented
  int at_once_count;  // ARs presented in the cycle after their start
  int fetch_count;  // fetch starts since reset
  logic [31:0] fetch_addr[int];
  logic fetch_bank[int];
  bit fetch_closed;
  int fetch_beats;
  logic exp_done;
  logic exp_err;
  logic [15:0] ibank_model[2][USP_FRAME_LEN];
  int ibank_writes;
  int ldr_acks;
  int ldr_valids;
  int ldr_ars;
  logic ldr_r_ready_prev;
  int pending_prev;
  int quiet_cycles;
  bit req_pending;
  int ldr_reqs;
  logic ldr_req_prev;
  bit verbose;
  int bursts_done;
  logic [31:0] req_addr_log[int];
  logic [3:0] req_len_log[int];
  longint stray_hs_at[$];  // cycles of stray-beat handshakes not yet flagged
  int stray_flags;  // axrd_stray pulses
  int cut_bursts;  // bursts ended by an early RLAST
  int missing_last;  // bursts ended without RLAST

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
      .ldr_ar_req        (ldr_ar_req),
      .ldr_ar_addr       (ldr_ar_addr),
      .ldr_ar_len        (ldr_ar_len),
      .ldr_r_ready       (ldr_r_ready),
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
      .axrd_stray        (axrd_stray)
  );

  tb_axi_rd_slave u_slave (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .beat_seq     (beat_seq),
      .beat_index   (beat_index),
      .beat_len     (beat_len),
      .beat_bad     (beat_bad),
      .beat_end     (beat_end)
  );

  bind usp_axi_rd usp_axi_chk u_axi_chk (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arid   (m_axi_arid),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_awaddr (32'd0),
      .m_axi_awlen  (8'd0),
      .m_axi_awsize (3'd2),
      .m_axi_awburst(2'd1),
      .m_axi_awid   (4'd0),
      .m_axi_awlock (1'b0),
      .m_axi_awcache(4'b0011),
      .m_axi_awprot (3'd0),
      .m_axi_awvalid(1'b0),
      .m_axi_awready(1'b0),
      .m_axi_wdata  (32'd0),
      .m_axi_wstrb  (4'hF),
      .m_axi_wlast  (1'b0),
      .m_axi_wvalid (1'b0),
      .m_axi_wready (1'b0),
      .m_axi_bresp  (2'd0),
      .m_axi_bid    (4'd0),
      .m_axi_bvalid (1'b0),
      .m_axi_bready (1'b0)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: test hung");
  end

  task automatic clear_model;
    exp_ldr.delete();
    exp_wr.delete();
    fetch_of_seq.delete();
    fetch_addr.delete();
    fetch_bank.delete();
    fetch_st.delete();
    fetch_pending  = 0;
    ar_fetch_cur   = -1;
    prev_ar_wait   = 1'b0;
    at_once_fetch  = -1;
    ar_hs_count    = 0;
    bursts_done    = 0;
    frame_ar_count = 0;
    fetch_count    = 0;
    fetch_closed   = 1'b1;
    fetch_beats    = 0;
    exp_done       = 1'b0;
    exp_err        = 1'b0;
    pending_prev   = 0;
    quiet_cycles   = 0;
    ldr_acks       = 0;
    ldr_ars        = 0;
    ldr_reqs       = 0;
    req_addr_log.delete();
    req_len_log.delete();
    stray_hs_at.delete();
  endtask

  function automatic bit fetch_in(input int id, input int state);
    return id >= 0 && fetch_st.exists(id) && fetch_st[id] == state;
  endfunction

  // ------------------------------------------------------------ monitor (pre-edge values)
  always @(posedge clk) begin
    bit        r_hs;
    bit        live;
    bit        pending;
    bit        pending_now;
    bit        slot_free;
    bit        new_ar;
    int        fetch_id;
    bit        stray;
    ldr_beat_t lb;
    wr_beat_t  wb;
    cycle = cycle + 1;
    if (!rst_n) begin
      clear_model();
    end else begin
      r_hs  = m_axi_rvalid && m_axi_rready;
      stray = beat_seq == STRAY_SEQ;
      if (verbose)
        $display(
            "%0d ph %0d reqs %0d/%0d f %0d/%0d ar %b/%b %h r %b/%b seq %0d beat %0d/%0d bad %b st %b cl %b done %b err %b idle %b wr %b",
            cycle,
            phase_frame,
            ldr_ars,
            ldr_reqs,
            frame_ar_count,
            fetch_count,
            m_axi_arvalid,
            m_axi_arready,
            m_axi_araddr,
            m_axi_rvalid,
            m_axi_rready,
            beat_seq,
            beat_index,
            beat_len,
            beat_bad,
            ctrl_fetch_start,
            ctrl_fetch_close,
            axrd_fetch_done,
            axrd_fetch_err,
            axrd_idle,
            axrd_ibank_wr_en
        );
      // Requests and bursts open before this edge.
      // A request raised in this very cycle is not yet visible to axrd_idle.
      pending_now = (req_pending && ldr_req_prev) || (ldr_ars < ldr_reqs - int'(ldr_ar_req && !ldr_req_prev)) ||
          (fetch_pending > 0) || (ar_hs_count > bursts_done);
      // The slot in this cycle: no AR presented, no burst outstanding (section 6.8: from the
      // cycle after its AR handshake through its last beat).
      slot_free = !m_axi_arvalid && (ar_hs_count == bursts_done);
      new_ar = m_axi_arvalid && !prev_ar_wait;
      if (r_hs && !stray && beat_end) begin
        bursts_done++;
        if (beat_index != beat_len) cut_bursts++;
        else if (!m_axi_rlast) missing_last++;
      end

      // Stray beats: taken at once, never passed on, one axrd_stray pulse each, in the cycle
      // after the handshake.
      if (m_axi_rvalid && stray && !m_axi_rready && !req_pending && !ldr_ar_req)
        $fatal(1, "cycle %0d: a stray R beat is not accepted while the master is idle", cycle);
      if (r_hs && stray) stray_hs_at.push_back(cycle);
      if (axrd_stray === 1'b1) begin
        if (stray_hs_at.size() == 0 || stray_hs_at[0] != cycle - 1)
          $fatal(1, "cycle %0d: axrd_stray without a stray R beat in the cycle before", cycle);
        void'(stray_hs_at.pop_front());
        stray_flags++;
        check_count++;
      end else if (axrd_stray !== 1'b0) begin
        $fatal(1, "cycle %0d: axrd_stray is %b", cycle, axrd_stray);
      end
      if (stray_hs_at.size() > 0 && stray_hs_at[0] < cycle)
        $fatal(1, "cycle %0d: stray beat of cycle %0d not flagged", cycle, stray_hs_at[0]);

      // Fetch flops, cycle-exact against the model of 6.8.
      if (axrd_fetch_done !== exp_done || axrd_fetch_err !== exp_err)
        $fatal(
            1,
            "cycle %0d: fetch done/err %b/%b expected %b/%b",
            cycle,
            axrd_fetch_done,
            axrd_fetch_err,
            exp_done,
            exp_err
        );
      check_count++;

      // A new fetch AR serves the latest fetch started before this cycle, which must still wait
      // for it: never a cancelled one (closed before its AR, or started with a close in its
      // own cycle), never one presented already.
      if (phase_frame && new_ar) begin
        fetch_id = fetch_count - 1 - int'(ctrl_fetch_start);
        if (fetch_id < 0 || !fetch_st.exists(fetch_id))
          $fatal(1, "cycle %0d: fetch AR addr %h without a fetch start", cycle, m_axi_araddr);
        if (fetch_st[fetch_id] != FS_WAIT)
          $fatal(
              1,
              "cycle %0d: fetch AR addr %h for fetch %0d, %0s",
              cycle,
              m_axi_araddr,
              fetch_id,
              (fetch_st[fetch_id] == FS_CANCEL) ? "a cancelled fetch" : "whose AR was presented already"
          );
        if (m_axi_araddr !== fetch_addr[fetch_id] || m_axi_arlen !== 8'd15)
          $fatal(
              1,
              "cycle %0d: fetch AR addr %h len %0d expected %h len 15",
              cycle,
              m_axi_araddr,
              m_axi_arlen,
              fetch_addr[fetch_id]
          );
        fetch_st[fetch_id] = FS_AR;
        ar_fetch_cur = fetch_id;
        check_count++;
      end
      // A start with the slot free presents its AR in the next cycle (sections 6.8 and 9).
      if (at_once_fetch >= 0) begin
        if (!(phase_frame && new_ar && ar_fetch_cur == at_once_fetch))
          $fatal(
              1,
              "cycle %0d: fetch %0d started with the slot free has no AR in the next cycle",
              cycle,
              at_once_fetch
          );
        at_once_count++;
        at_once_fetch = -1;
      end

      // AR handshake: payload against the request it serves.
      if (m_axi_arvalid && m_axi_arready) begin
        if (phase_frame) begin
          if (!fetch_in(ar_fetch_cur, FS_AR))
            $fatal(1, "cycle %0d: frame AR handshake without a presented fetch AR", cycle);
          if (m_axi_araddr !== fetch_addr[ar_fetch_cur] || m_axi_arlen !== 8'd15)
            $fatal(
                1,
                "cycle %0d: fetch AR addr %h len %0d expected %h len 15",
                cycle,
                m_axi_araddr,
                m_axi_arlen,
                fetch_addr[ar_fetch_cur]
            );
          fetch_of_seq[ar_hs_count] = ar_fetch_cur;
          fetch_st[ar_fetch_cur] = FS_DONE;
          fetch_pending--;
          frame_ar_count = ar_fetch_cur + 1;
        end else begin
          if (ldr_ars >= ldr_reqs || m_axi_araddr !== req_addr_log[ldr_ars] ||
              m_axi_arlen !== {4'd0, req_len_log[ldr_ars]})
            $fatal(
                1,
                "cycle %0d: loader AR addr %h len %0d expected %h len %0d",
                cycle,
                m_axi_araddr,
                m_axi_arlen,
                req_addr_log[ldr_ars],
                req_len_log[ldr_ars]
            );
          ldr_ars++;
        end
        ar_hs_count++;
        check_count++;
      end

      // R handshake: what the master must pass on.
      if (r_hs && !stray) begin
        if (phase_frame) begin
          live = fetch_of_seq.exists(beat_seq) && fetch_of_seq[beat_seq] == fetch_count - 1 &&
              !fetch_closed && !ctrl_fetch_close && !ctrl_fetch_start;
          if (live) begin
            wb.bank = fetch_bank[fetch_count-1];
            wb.beat = 4'(beat_index);
            wb.data = m_axi_rdata;
            wb.optional = beat_bad;
            wb.stamp = cycle;
            exp_wr.push_back(wb);
            fetch_beats++;
            if (beat_bad) exp_err = 1'b1;
            if (fetch_beats == USP_BEATS) exp_done = 1'b1;
          end
        end else begin
          lb.data  = m_axi_rdata;
          lb.err   = beat_bad;
          lb.last  = beat_end;
          lb.stamp = cycle;
          exp_ldr.push_back(lb);
          if (!ldr_r_ready && !ldr_r_ready_prev)
            $fatal(1, "cycle %0d: loader beat accepted with ldr_r_ready low", cycle);
        end
      end
      if (phase_frame && m_axi_rvalid && !m_axi_rready)
        $fatal(1, "cycle %0d: RREADY low during a frame fetch", cycle);

      if (ctrl_fetch_start) begin
        exp_done     = 1'b0;
        exp_err      = 1'b0;
        fetch_closed = 1'b0;
        fetch_beats  = 0;
        // a fetch still waiting for its AR is superseded by the new one
        foreach (fetch_st[id])
        if (fetch_st[id] == FS_WAIT) begin
          fetch_st[id] = FS_CANCEL;
          fetch_pending--;
        end
        fetch_st[fetch_count-1] = FS_WAIT;
        fetch_pending++;
      end
      if (ctrl_fetch_close) begin
        fetch_closed = 1'b1;
        // Section 6.8: a fetch closed before its AR was presented is cancelled, and so is a start
        // with a close in its own cycle; the beats of an outstanding burst still drain.
        if (fetch_in(fetch_count - 1, FS_WAIT)) begin
          fetch_st[fetch_count-1] = FS_CANCEL;
          fetch_pending--;
          if (fetch_pending == 0) frame_ar_count = fetch_count;
          if (ctrl_fetch_start && slot_free) start_closes_free++;
          else if (ctrl_fetch_start) start_closes_busy++;
        end
      end
      if (ctrl_fetch_start && !ctrl_fetch_close && slot_free) at_once_fetch = fetch_count - 1;
      prev_ar_wait = m_axi_arvalid && !m_axi_arready;

      // Loader beats, in order, at most one cycle after their handshake.
      if (axrd_ldr_valid) begin
        if (exp_ldr.size() == 0)
          $fatal(1, "cycle %0d: axrd_ldr_valid without a loader beat", cycle);
        lb = exp_ldr.pop_front();
        if (axrd_ldr_data !== lb.data || axrd_ldr_err !== lb.err || axrd_ldr_last !== lb.last)
          $fatal(
              1,
              "cycle %0d: loader beat data %h err %b last %b expected %h %b %b",
              cycle,
              axrd_ldr_data,
              axrd_ldr_err,
              axrd_ldr_last,
              lb.data,
              lb.err,
              lb.last
          );
        ldr_valids++;
        check_count++;
      end
      if (exp_ldr.size() > 0 && exp_ldr[0].stamp < cycle - 1)
        $fatal(1, "cycle %0d: loader beat of cycle %0d never passed on", cycle, exp_ldr[0].stamp);
      if (axrd_ldr_ack) begin
        if (!ldr_ar_req) $fatal(1, "cycle %0d: axrd_ldr_ack without a request", cycle);
        ldr_acks++;
      end

      // Input bank writes, in order; error beats may or may not be written.
      if (axrd_ibank_wr_en) begin
        while (exp_wr.size() > 0 && exp_wr[0].optional && exp_wr[0].beat != axrd_ibank_wr_beat)
        void'(exp_wr.pop_front());
        if (exp_wr.size() == 0)
          $fatal(
              1,
              "cycle %0d: ibank write bank %0d beat %0d without a live fetch beat",
              cycle,
              axrd_ibank_wr_bank,
              axrd_ibank_wr_beat
          );
        wb = exp_wr.pop_front();
        if (axrd_ibank_wr_bank !== wb.bank || axrd_ibank_wr_beat !== wb.beat ||
            axrd_ibank_wr_data !== wb.data)
          $fatal(
              1,
              "cycle %0d: ibank write bank %0d beat %0d data %h expected %0d %0d %h",
              cycle,
              axrd_ibank_wr_bank,
              axrd_ibank_wr_beat,
              axrd_ibank_wr_data,
              wb.bank,
              wb.beat,
              wb.data
          );
        ibank_model[wb.bank][2*wb.beat]   = wb.data[15:0];
        ibank_model[wb.bank][2*wb.beat+1] = wb.data[31:16];
        ibank_writes++;
        check_count++;
      end
      while (exp_wr.size() > 0 && exp_wr[0].stamp < cycle - 1) begin
        if (!exp_wr[0].optional)
          $fatal(1, "cycle %0d: fetch beat of cycle %0d never written", cycle, exp_wr[0].stamp);
        void'(exp_wr.pop_front());
      end

      // axrd_idle: low while anything is pending, high after two quiet cycles. A cancelled
      // fetch is not pending.
      pending = pending_now;
      if (pending && pending_prev && axrd_idle !== 1'b0)
        $fatal(1, "cycle %0d: axrd_idle high with a request or burst pending", cycle);
      if (!pending && !(ctrl_fetch_start || (ldr_ar_req && !ldr_req_prev)) &&
          quiet_cycles >= 2 && axrd_idle !== 1'b1)
        $fatal(1, "cycle %0d: axrd_idle low with nothing pending", cycle);
      quiet_cycles = pending ? 0 : quiet_cycles + 1;
      pending_prev = pending;
      check_count++;
    end
    ldr_r_ready_prev = ldr_r_ready;
    ldr_req_prev = ldr_ar_req;
  end

  // ------------------------------------------------------------ stimulus tasks
  task automatic step;
    @(posedge clk);
    #1;
  endtask

  task automatic drive_idle;
    ldr_ar_req       = 1'b0;
    ldr_ar_addr      = $urandom;
    ldr_ar_len       = 4'($urandom);
    ldr_r_ready      = 1'b1;
    ctrl_fetch_start = 1'b0;
    ctrl_fetch_addr  = $urandom;
    ctrl_fetch_bank  = 1'($urandom);
    ctrl_fetch_close = 1'b0;
    req_pending      = 1'b0;
  endtask

  task automatic wait_idle(input string what);
    int waited;
    waited = 0;
    while (!(axrd_idle === 1'b1 && u_slave.burst_queue.size() == 0 && !m_axi_arvalid)) begin
      step();
      waited++;
      if (waited > PHASE_TIMEOUT) $fatal(1, "%s: axrd_idle never rose", what);
    end
    repeat (3) step();
  endtask

  // One loader burst: request, acknowledge, every beat up to the end of the burst (its expected
  // count or an RLAST) passed on with random throttling.
  task automatic loader_burst(input logic [31:0] addr, input int beats, input int throttle_pct);
    int waited;
    ldr_ar_req = 1'b1;
    ldr_ar_addr = addr;
    ldr_ar_len = 4'(beats - 1);
    req_pending = 1'b1;
    req_addr_log[ldr_reqs] = addr;
    req_len_log[ldr_reqs] = 4'(beats - 1);
    ldr_reqs++;
    waited = 0;
    forever begin
      ldr_r_ready = ($urandom % 100) >= throttle_pct;
      @(posedge clk);
      if (axrd_ldr_ack === 1'b1) break;
      #1;
      waited++;
      if (waited > PHASE_TIMEOUT) $fatal(1, "loader request never acknowledged");
    end
    #1;
    ldr_ar_req = 1'b0;
    ldr_ar_addr = $urandom;
    ldr_ar_len = 4'($urandom);
    req_pending = 1'b0;
    waited = 0;
    while (!(ldr_ars == ldr_reqs && bursts_done == ar_hs_count && exp_ldr.size() == 0)) begin
      ldr_r_ready = ($urandom % 100) >= throttle_pct;
      step();
      waited++;
      if (waited > PHASE_TIMEOUT) $fatal(1, "loader burst of %0d beats never completed", beats);
    end
    ldr_r_ready = 1'b1;
  endtask

  function automatic logic [31:0] loader_addr(input int beats);
    logic [31:0] addr;
    addr = {$urandom} & 32'hFFFF_FFFC;
    // Keep inside a 4 KB page, sometimes ending exactly on the boundary.
    if ($urandom % 4 == 0) addr[11:0] = 12'(4096 - 4 * beats);
    else if ({20'd0, addr[11:0]} + 32'(4 * beats) > 32'd4096) addr[11:0] = 12'(4096 - 4 * beats);
    return addr;
  endfunction

  task automatic fetch_start(input logic [31:0] addr, input logic bank);
    ctrl_fetch_start = 1'b1;
    ctrl_fetch_addr = addr;
    ctrl_fetch_bank = bank;
    fetch_addr[fetch_count] = addr;
    fetch_bank[fetch_count] = bank;
    fetch_count++;
    step();
    ctrl_fetch_start = 1'b0;
    ctrl_fetch_addr  = $urandom;
    ctrl_fetch_bank  = 1'($urandom);
  endtask

  task automatic fetch_close;
    ctrl_fetch_close = 1'b1;
    step();
    ctrl_fetch_close = 1'b0;
  endtask

  function automatic logic [31:0] frame_addr();
    return {$urandom} & 32'hFFFF_FFC0;
  endfunction

  // A complete fetch: every beat lands in the bank model and matches the slave's memory.
  task automatic fetch_full(input logic bank);
    logic [31:0] addr;
    logic [31:0] word;
    int          waited;
    addr = frame_addr();
    fetch_start(addr, bank);
    waited = 0;
    while (axrd_fetch_done !== 1'b1) begin
      step();
      waited++;
      if (waited > PHASE_TIMEOUT) $fatal(1, "fetch never done");
    end
    repeat (2) step();
    if (axrd_fetch_err !== 1'b0) $fatal(1, "clean fetch flagged an error");
    for (int beat = 0; beat < USP_BEATS; beat++) begin
      word = u_slave.read_word(addr + 32'(4 * beat));
      if ({ibank_model[bank][2*beat+1], ibank_model[bank][2*beat]} !== word)
        $fatal(
            1,
            "fetch into bank %0d: beat %0d holds %h expected %h",
            bank,
            beat,
            {
              ibank_model[bank][2*beat+1], ibank_model[bank][2*beat]
            },
            word
        );
      check_count++;
    end
    fetch_close();
  endtask

  // Stray R beats while no burst is outstanding: each taken at once and flagged, nothing else.
  task automatic send_strays(input int count);
    int target;
    int waited;
    target = u_slave.strays_sent + count;
    u_slave.stray_pending += count;
    waited = 0;
    while (u_slave.strays_sent < target || stray_hs_at.size() > 0) begin
      step();
      waited++;
      if (waited > PHASE_TIMEOUT) $fatal(1, "stray beats never taken");
    end
    repeat (2) step();
  endtask

  // A fetch whose burst ends in error (cut by an early RLAST, or without RLAST on its 16th
  // beat): once the burst has ended, the error flop is set and done only for a full burst.
  task automatic fetch_faulty(input logic bank, input logic expect_done, input string what);
    int waited;
    fetch_start(frame_addr(), bank);
    waited = 0;
    while (!(frame_ar_count == fetch_count && bursts_done == ar_hs_count)) begin
      step();
      waited++;
      if (waited > PHASE_TIMEOUT) $fatal(1, "%s: burst never ended", what);
    end
    repeat (2) step();
    if (axrd_fetch_err !== 1'b1 || axrd_fetch_done !== expect_done)
      $fatal(
          1,
          "%s: fetch done/err %b/%b, expected %b/1",
          what,
          axrd_fetch_done,
          axrd_fetch_err,
          expect_done
      );
    check_count++;
    fetch_close();
  endtask

  // A start with a close in its own cycle (section 9: the frame-0 fetch judged by a tick in its
  // start cycle) is cancelled, section 6.8: no AR for it, with the slot free or behind an
  // outstanding burst, whose beats still drain (accepted, not written). With next_start the
  // following fetch starts in the next cycle, or in the first cycle the slot is free again,
  // and presents its AR in the cycle after its start.
  task automatic fetch_start_closed(input bit busy, input bit next_start);
    logic [31:0] addr;
    logic        bank;
    int          waited;
    int          cancels;
    int          drained;
    cancels = start_closes_free + start_closes_busy;
    if (busy) begin
      // an older fetch whose burst is outstanding, not judged
      fetch_start(frame_addr(), 1'($urandom));
      waited = 0;
      while (frame_ar_count != fetch_count) begin
        step();
        waited++;
        if (waited > PHASE_TIMEOUT) $fatal(1, "start with a close, busy: older fetch never issued");
      end
      step();
      if (ar_hs_count == bursts_done) $fatal(1, "start with a close, busy: no burst outstanding");
    end else if (m_axi_arvalid !== 1'b0 || ar_hs_count != bursts_done) begin
      $fatal(1, "start with a close, free: the slot is not free");
    end
    drained = bursts_done;
    ctrl_fetch_close = 1'b1;
    fetch_start(frame_addr(), 1'($urandom));
    ctrl_fetch_close = 1'b0;
    if (start_closes_free + start_closes_busy != cancels + 1)
      $fatal(1, "start with a close: the model did not see the start and the close together");
    // no AR while the slot stays busy, nor in the cycle after it frees
    waited = 0;
    while (ar_hs_count != bursts_done) begin
      if (m_axi_arvalid !== 1'b0) $fatal(1, "start with a close: AR presented for it (busy slot)");
      step();
      waited++;
      if (waited > PHASE_TIMEOUT) $fatal(1, "start with a close: older burst never drained");
    end
    if (busy && bursts_done == drained) $fatal(1, "start with a close: older burst did not end");
    if (m_axi_arvalid !== 1'b0) $fatal(1, "start with a close: AR presented for it");
    if (next_start) begin
      addr = frame_addr();
      fetch_start(addr, 1'($urandom));
      if (m_axi_arvalid !== 1'b1 || m_axi_araddr !== addr || m_axi_arlen !== 8'd15)
        $fatal(
            1,
            "start after a cancelled start: AR valid %b addr %h len %0d, expected 1 %h 15",
            m_axi_arvalid,
            m_axi_araddr,
            m_axi_arlen,
            addr
        );
      check_count++;
      waited = 0;
      while (axrd_fetch_done !== 1'b1) begin
        step();
        waited++;
        if (waited > PHASE_TIMEOUT) $fatal(1, "start after a cancelled start: fetch never done");
      end
      repeat (2) step();
      bank = fetch_bank[fetch_count-1];
      for (int beat = 0; beat < USP_BEATS; beat++) begin
        if ({ibank_model[bank][2*beat+1], ibank_model[bank][2*beat]} !== u_slave.read_word(
                addr + 32'(4 * beat)
            ))
          $fatal(1, "start after a cancelled start: beat %0d not in bank %0d", beat, bank);
        check_count++;
      end
      fetch_close();
    end else begin
      repeat (8) begin
        if (m_axi_arvalid !== 1'b0) $fatal(1, "start with a close: AR presented for it later");
        step();
      end
    end
    wait_idle("start with a close");
  endtask

  task automatic do_reset(input int cycles);
    rst_n = 1'b0;
    drive_idle();
    repeat (cycles) step();
    #2;
    rst_n = 1'b1;
    step();
  endtask

  task automatic set_timing(input int arready_pct, input int lat_max, input int wait_max);
    u_slave.arready_pct   = arready_pct;
    u_slave.first_lat_min = 0;
    u_slave.first_lat_max = lat_max;
    u_slave.wait_max      = wait_max;
  endtask

  // ------------------------------------------------------------ test sequence
  initial begin
    int beats;
    int kind;
    int delay;
    int fault_beat;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    check_count = 0;
    verbose = $test$plusargs("verbose");
    cycle = 0;
    ldr_acks = 0;
    ldr_valids = 0;
    ldr_ars = 0;
    ldr_reqs = 0;
    ibank_writes = 0;
    stray_flags = 0;
    cut_bursts = 0;
    missing_last = 0;
    ldr_r_ready_prev = 1'b1;
    phase_frame = 1'b0;
    u_slave.data_salt = $urandom;
    rst_n = 1'b1;
    drive_idle();
    #1 rst_n = 1'b0;
    repeat (3) step();
    rst_n = 1'b1;
    step();
    if (axrd_fetch_done !== 1'b0 || axrd_fetch_err !== 1'b0 || m_axi_arvalid !== 1'b0)
      $fatal(1, "outputs not cleared by reset");

    // ---------------- loader bursts: directed lengths, then random with throttling
    set_timing(100, 0, 0);
    for (beats = 1; beats <= USP_BURST_MAX; beats++) loader_burst(loader_addr(beats), beats, 0);
    set_timing(50, 16, 8);
    for (beats = 1; beats <= USP_BURST_MAX; beats++) loader_burst(loader_addr(beats), beats, 50);
    for (int iteration = 0; iteration < 300; iteration++) begin
      set_timing(10 + $urandom % 91, $urandom % 20, $urandom % 10);
      beats = 1 + $urandom % USP_BURST_MAX;
      kind = $urandom % 8;
      fault_beat = $urandom % beats;
      case (kind)
        0: u_slave.inject(fault_beat, USP_AXI_RESP_SLVERR, -1, RLAST_NORMAL, 0);
        1: u_slave.inject(fault_beat, USP_AXI_RESP_DECERR, -1, RLAST_NORMAL, 0);
        2: u_slave.inject(fault_beat, USP_AXI_RESP_EXOKAY, -1, RLAST_NORMAL, 0);
        3: u_slave.inject(-1, USP_AXI_RESP_OKAY, fault_beat, RLAST_NORMAL, 0);
        4:
        if (beats > 1)
          u_slave.inject(-1, USP_AXI_RESP_OKAY, -1, RLAST_EARLY, $urandom % (beats - 1));
        5: u_slave.inject(-1, USP_AXI_RESP_OKAY, -1, RLAST_MISSING, 0);
        default: ;
      endcase
      loader_burst(loader_addr(beats), beats, (iteration % 3 == 0) ? 0 : $urandom % 90);
      if ($urandom % 4 == 0) repeat ($urandom % 5) step();
    end
    wait_idle("loader phase");
    if (ldr_acks != ldr_ars || ldr_acks == 0)
      $fatal(1, "%0d acknowledges for %0d loader bursts", ldr_acks, ldr_ars);

    // Reset in the middle of a loader burst.
    set_timing(100, 4, 4);
    ldr_ar_req = 1'b1;
    ldr_ar_addr = loader_addr(16);
    ldr_ar_len = 4'd15;
    req_pending = 1'b1;
    req_addr_log[ldr_reqs] = ldr_ar_addr;
    req_len_log[ldr_reqs] = 4'd15;
    ldr_reqs++;
    repeat (8 + $urandom % 8) step();
    do_reset(2);
    if (m_axi_arvalid !== 1'b0 || axrd_ldr_valid !== 1'b0) $fatal(1, "busy after reset");
    wait_idle("after loader reset");
    loader_burst(loader_addr(7), 7, 30);
    wait_idle("loader after reset");

    // ---------------- loader bursts cut by an early RLAST at every beat, bursts without RLAST:
    // the error beat is passed on, the burst ends there and the next burst runs at once
    set_timing(70, 8, 4);
    for (int cut = 0; cut < USP_BURST_MAX - 1; cut++) begin
      u_slave.inject(-1, USP_AXI_RESP_OKAY, -1, RLAST_EARLY, cut);
      loader_burst(loader_addr(16), 16, $urandom % 50);
      beats = 1 + $urandom % USP_BURST_MAX;
      loader_burst(loader_addr(beats), beats, $urandom % 50);
    end
    for (int pick = 0; pick < 3; pick++) begin
      beats = (pick == 0) ? 1 : (pick == 1) ? 2 : USP_BURST_MAX;
      u_slave.inject(-1, USP_AXI_RESP_OKAY, -1, RLAST_MISSING, 0);
      loader_burst(loader_addr(beats), beats, $urandom % 50);
      loader_burst(loader_addr(16), 16, 0);
    end
    wait_idle("loader RLAST faults");
    if (cut_bursts < USP_BURST_MAX - 1 || missing_last < 3)
      $fatal(1, "loader RLAST faults: %0d cut, %0d without RLAST", cut_bursts, missing_last);

    // Stray beats while the loader side is idle, and the rest of a cut burst sent anyway.
    u_dut.u_axi_chk.stray_ok = 1'b1;
    send_strays(1);
    send_strays(2 + $urandom % 3);
    loader_burst(loader_addr(9), 9, 20);
    u_slave.inject(-1, USP_AXI_RESP_OKAY, -1, RLAST_EARLY_TAIL, 2 + $urandom % 10);
    loader_burst(loader_addr(16), 16, 0);
    wait_idle("loader tail");
    loader_burst(loader_addr(16), 16, 30);
    wait_idle("loader strays");
    u_dut.u_axi_chk.stray_ok = 1'b0;
    if (stray_flags < 3 + 3) $fatal(1, "only %0d stray beats flagged", stray_flags);

    // ---------------- frame fetches
    phase_frame = 1'b1;
    set_timing(100, 0, 0);
    fetch_full(1'b0);
    fetch_full(1'b1);
    set_timing(30, 16, 8);
    fetch_full(1'b1);
    fetch_full(1'b0);
    for (int iteration = 0; iteration < 200; iteration++) begin
      set_timing(10 + $urandom % 91, $urandom % 20, $urandom % 10);
      kind = $urandom % 10;
      fault_beat = $urandom % USP_BEATS;
      // A fault meant for a fetch judged before its AR went out is never taken; drop it.
      u_slave.inj_pending = 1'b0;
      case (kind)
        0: u_slave.inject(fault_beat, USP_AXI_RESP_SLVERR, -1, RLAST_NORMAL, 0);
        1: u_slave.inject(fault_beat, USP_AXI_RESP_DECERR, -1, RLAST_NORMAL, 0);
        2: u_slave.inject(-1, USP_AXI_RESP_OKAY, fault_beat, RLAST_NORMAL, 0);
        3: u_slave.inject(-1, USP_AXI_RESP_OKAY, -1, RLAST_EARLY, $urandom % (USP_BEATS - 1));
        4: u_slave.inject(-1, USP_AXI_RESP_OKAY, -1, RLAST_MISSING, 0);
        default: ;
      endcase
      if (kind >= 5 && $urandom % 2 == 0) begin
        fetch_full(1'($urandom));
      end else begin
        // Judged at a random point, maybe mid-burst; the next fetch may start at once
        // while the old burst is still outstanding.
        fetch_start(frame_addr(), 1'($urandom));
        delay = $urandom % 120;
        repeat (delay) step();
        fetch_close();
        if ($urandom % 2 == 0) begin
          fetch_start(frame_addr(), 1'($urandom));
          repeat ($urandom % 200) step();
          fetch_close();
        end
        if ($urandom % 3 == 0) wait_idle("fetch phase");
      end
    end
    wait_idle("fetch phase");

    // ---------------- fetches cut by an early RLAST, without RLAST, and stray beats
    set_timing(60, 8, 4);
    for (int cut = 0; cut < USP_BEATS - 1; cut += 1 + $urandom % 3) begin
      u_slave.inject(-1, USP_AXI_RESP_OKAY, -1, RLAST_EARLY, cut);
      fetch_faulty(1'($urandom), 1'b0, "fetch cut by an early RLAST");
      fetch_full(1'($urandom));
    end
    u_slave.inject(-1, USP_AXI_RESP_OKAY, -1, RLAST_EARLY, USP_BEATS - 2);
    fetch_faulty(1'b0, 1'b0, "fetch cut before its last beat");
    fetch_full(1'b1);
    u_slave.inject(-1, USP_AXI_RESP_OKAY, -1, RLAST_MISSING, 0);
    fetch_faulty(1'b1, 1'b1, "fetch without RLAST");
    fetch_full(1'b0);
    // A cut fetch with the next one started behind it: its AR follows the cut.
    u_slave.inject(-1, USP_AXI_RESP_OKAY, -1, RLAST_EARLY, 1 + $urandom % 8);
    fetch_start(frame_addr(), 1'b0);
    delay = 0;
    while (frame_ar_count != fetch_count) begin
      step();
      delay++;
      if (delay > PHASE_TIMEOUT) $fatal(1, "cut fetch never issued");
    end
    fetch_close();
    fetch_full(1'b1);
    wait_idle("fetch RLAST faults");
    u_dut.u_axi_chk.stray_ok = 1'b1;
    send_strays(1 + $urandom % 3);
    // A fetch that is done but not yet judged keeps its flags and its bank through stray beats.
    fetch_start(frame_addr(), 1'b1);
    delay = 0;
    while (axrd_fetch_done !== 1'b1) begin
      step();
      delay++;
      if (delay > PHASE_TIMEOUT) $fatal(1, "fetch before strays never done");
    end
    send_strays(2);
    if (axrd_fetch_done !== 1'b1 || axrd_fetch_err !== 1'b0)
      $fatal(1, "stray beats changed the fetch flags to %b/%b", axrd_fetch_done, axrd_fetch_err);
    for (int beat = 0; beat < USP_BEATS; beat++)
    if ({ibank_model[1][2*beat+1], ibank_model[1][2*beat]} !== u_slave.read_word(
            fetch_addr[fetch_count-1] + 32'(4 * beat)
        ))
      $fatal(1, "bank 1 beat %0d changed by stray beats", beat);
    fetch_close();
    // The rest of a cut fetch sent anyway: stray beats, the bank stays as it was.
    u_slave.inject(-1, USP_AXI_RESP_OKAY, -1, RLAST_EARLY_TAIL, 1 + $urandom % 12);
    fetch_start(frame_addr(), 1'b0);
    wait_idle("fetch tail");
    if (axrd_fetch_err !== 1'b1 || axrd_fetch_done !== 1'b0)
      $fatal(1, "fetch with a tail after RLAST: done/err %b/%b", axrd_fetch_done, axrd_fetch_err);
    fetch_close();
    fetch_full(1'b0);
    wait_idle("fetch strays");
    u_dut.u_axi_chk.stray_ok = 1'b0;

    // ---------------- starts with a close in their own cycle: cancelled, with the slot free
    // and behind an outstanding burst, the next start at once or none
    set_timing(100, 0, 0);
    fetch_start_closed(1'b0, 1'b1);
    fetch_start_closed(1'b0, 1'b0);
    set_timing(100, 16, 4);
    fetch_start_closed(1'b1, 1'b0);
    fetch_start_closed(1'b1, 1'b1);
    for (int iteration = 0; iteration < 20; iteration++) begin
      set_timing(10 + $urandom % 91, $urandom % 20, $urandom % 6);
      fetch_start_closed(1'($urandom), 1'($urandom));
    end
    if (start_closes_free == 0 || start_closes_busy == 0 || at_once_count == 0)
      $fatal(
          1,
          "starts with a close: %0d on a free slot, %0d on a busy one, %0d ARs at once",
          start_closes_free,
          start_closes_busy,
          at_once_count
      );

    // Bad input: a close with no fetch running changes nothing.
    fetch_close();
    repeat (4) step();

    // Reset in the middle of a fetch, then a clean fetch.
    set_timing(60, 8, 4);
    fetch_start(frame_addr(), 1'b1);
    repeat (10 + $urandom % 30) step();
    do_reset(1 + $urandom % 3);
    wait_idle("after fetch reset");
    fetch_full(1'b0);
    fetch_full(1'b1);
    wait_idle("end");

    if (ibank_writes == 0 || check_count == 0) $fatal(1, "no checks ran");
    $display(
        "TEST PASSED: axi_rd checks=%0d cut=%0d no_rlast=%0d strays=%0d start_close=%0d/%0d at_once=%0d",
        check_count, cut_bursts, missing_last, stray_flags, start_closes_free, start_closes_busy,
        at_once_count);
    $finish;
  end

endmodule
