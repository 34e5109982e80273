// Unit test of bea_axitap (band-energy alarm specification, sections 4.4 and 10.3): the AXI
// write-channel driver plays engine bursts with random waits and responses, bad AW fields,
// WSTRB and WLAST faults, B before WLAST, overlapping AWs, stray Bs, bursts outside the slots,
// bursts cut by a reset of the master and slave alone (never answered), and settings and enables
// changing between bursts; every output is compared each cycle with the specification's
// bookkeeping (bea_tap_ref). Back-to-back bursts with every ready high show one pair token per
// cycle. Directed cycle-exact items (the bench drives the bus itself) show an overlap abandoning
// a burst whose B never came, overlaps in and out of a B's cycle and a W beat in an overlap's
// opening cycle against closes and tokens written out from the specification.
`timescale 1ns / 1ps
module tb_bea_axitap;
  `include "bea_unit.svh"
  logic [31:0] tap_awaddr;
  logic [ 7:0] tap_awlen;
  logic [ 2:0] tap_awsize;
  logic [ 1:0] tap_awburst;
  logic [ 3:0] tap_awid;
  logic        tap_awvalid;
  logic        tap_awready;
  logic [31:0] tap_wdata;
  logic [ 3:0] tap_wstrb;
  logic        tap_wlast;
  logic        tap_wvalid;
  logic        tap_wready;
  logic [ 1:0] tap_bresp;
  logic [ 3:0] tap_bid;
  logic        tap_bvalid;
  logic        tap_bready;
  logic [ 7:0] regs_en;
  logic [ 7:0] regs_src;
  logic        regs_tap_en;
  logic [25:0] regs_tap_base;
  logic [25:0] regs_tap_stride;
  logic [ 3:0] regs_tap_chans;
  logic        tap_b_hs;
  logic        tap_tok_valid_q;
  logic        tap_tok_close_q;
  logic [ 3:0] tap_tok_idx_q;
  logic [15:0] tap_tok_x0_q;
  logic [15:0] tap_tok_x1_q;
  logic [ 2:0] tap_tok_chan_q;
  logic        tap_tok_bad_q;
  logic        tap_tok_ok_q;
  logic        tap_outside_q;
  logic        tap_overlap_q;
  logic        tap_stray_q;
  logic        ref_tok_valid_q;
  logic        ref_tok_close_q;
  logic [ 3:0] ref_tok_idx_q;
  logic [15:0] ref_tok_x0_q;
  logic [15:0] ref_tok_x1_q;
  logic [ 2:0] ref_tok_chan_q;
  logic        ref_tok_bad_q;
  logic        ref_tok_ok_q;
  logic        ref_outside_q;
  logic        ref_overlap_q;
  logic        ref_stray_q;
  logic        ref_take;
  logic        ref_tok_abandon_q;
  logic        ref_out_q;

  bea_axitap u_dut (.*);
  bea_tap_ref u_ref (.*);

  // the driver's bus; the bench's own cycle-exact bus (man = 1) replaces it in directed items
  logic [31:0] d_awaddr;
  logic [ 7:0] d_awlen;
  logic [ 2:0] d_awsize;
  logic [ 1:0] d_awburst;
  logic [ 3:0] d_awid;
  logic        d_awvalid;
  logic        d_awready;
  logic [31:0] d_wdata;
  logic [ 3:0] d_wstrb;
  logic        d_wlast;
  logic        d_wvalid;
  logic        d_wready;
  logic [ 1:0] d_bresp;
  logic [ 3:0] d_bid;
  logic        d_bvalid;
  logic        d_bready;
  logic        man;
  logic [31:0] m_awaddr;
  logic        m_awvalid;
  logic [31:0] m_wdata;
  logic        m_wlast;
  logic        m_wvalid;
  logic        m_bvalid;
  // a reset of the master and the slave alone (the engine and its memory, not the alarm): the
  // burst on the bus is cut and never gets its B
  logic        drv_cut;
  logic        drv_rst_n;
  assign drv_rst_n = rst_n && !drv_cut;

  // directed items: engine bursts, every ready high, B OKAY
  assign tap_awaddr = man ? m_awaddr : d_awaddr;
  assign tap_awlen = man ? 8'd15 : d_awlen;
  assign tap_awsize = man ? 3'd2 : d_awsize;
  assign tap_awburst = man ? 2'd1 : d_awburst;
  assign tap_awid = man ? 4'd0 : d_awid;
  assign tap_awvalid = man ? m_awvalid : d_awvalid;
  assign tap_awready = man ? 1'b1 : d_awready;
  assign tap_wdata = man ? m_wdata : d_wdata;
  assign tap_wstrb = man ? 4'hF : d_wstrb;
  assign tap_wlast = man ? m_wlast : d_wlast;
  assign tap_wvalid = man ? m_wvalid : d_wvalid;
  assign tap_wready = man ? 1'b1 : d_wready;
  assign tap_bresp = man ? 2'd0 : d_bresp;
  assign tap_bid = man ? 4'd0 : d_bid;
  assign tap_bvalid = man ? m_bvalid : d_bvalid;
  assign tap_bready = man ? 1'b1 : d_bready;

  bea_tb_axiw u_drv (
      .clk    (clk),
      .rst_n  (drv_rst_n),
      .awaddr (d_awaddr),
      .awlen  (d_awlen),
      .awsize (d_awsize),
      .awburst(d_awburst),
      .awid   (d_awid),
      .awvalid(d_awvalid),
      .awready(d_awready),
      .wdata  (d_wdata),
      .wstrb  (d_wstrb),
      .wlast  (d_wlast),
      .wvalid (d_wvalid),
      .wready (d_wready),
      .bresp  (d_bresp),
      .bid    (d_bid),
      .bvalid (d_bvalid),
      .bready (d_bready)
  );

  integer tokens, closes, bad_closes, events, run, run_max;
  integer abandons, abandons_drv, ov_in_b, ov_w, cuts;
  // what the tap showed, for the directed items: closes and tokens with their cycle
  integer mon_n_close, mon_n_tok, mon_n_stray, mon_n_overlap, mon_n_outside;
  integer mon_close_cyc[0:63];
  logic [2:0] mon_close_chan[0:63];
  logic mon_close_bad[0:63];
  logic mon_close_ok[0:63];
  integer mon_tok_cyc[0:255];
  logic [2:0] mon_tok_chan[0:255];
  logic [3:0] mon_tok_idx[0:255];
  logic [31:0] mon_tok_bins[0:255];

  always @(posedge clk) begin
    #1;
    if (rst_n && tb_cycle > 3) begin
      check(tap_b_hs == (tap_bvalid && tap_bready), "tap_b_hs");
      check(tap_tok_valid_q == ref_tok_valid_q, $sformatf(
            "token %b, expected %b", tap_tok_valid_q, ref_tok_valid_q));
      if (ref_tok_valid_q)
        check(
            {tap_tok_idx_q, tap_tok_x0_q, tap_tok_x1_q, tap_tok_chan_q} ==
                  {ref_tok_idx_q, ref_tok_x0_q, ref_tok_x1_q, ref_tok_chan_q},
            $sformatf(
            "token beat %0d chan %0d %h %h, expected %0d %0d %h %h",
            tap_tok_idx_q,
            tap_tok_chan_q,
            tap_tok_x0_q,
            tap_tok_x1_q,
            ref_tok_idx_q,
            ref_tok_chan_q,
            ref_tok_x0_q,
            ref_tok_x1_q
            ));
      check(tap_tok_close_q == ref_tok_close_q, $sformatf(
            "close %b, expected %b", tap_tok_close_q, ref_tok_close_q));
      if (ref_tok_close_q)
        check(
            {tap_tok_chan_q, tap_tok_bad_q, tap_tok_ok_q} ==
                  {ref_tok_chan_q, ref_tok_bad_q, ref_tok_ok_q},
            $sformatf(
            "close chan %0d bad %b ok %b, expected %0d %b %b",
            tap_tok_chan_q,
            tap_tok_bad_q,
            tap_tok_ok_q,
            ref_tok_chan_q,
            ref_tok_bad_q,
            ref_tok_ok_q
            ));
      check(
          {tap_outside_q, tap_overlap_q, tap_stray_q} == {ref_outside_q, ref_overlap_q,
                                                            ref_stray_q},
          "event flags");
      if (ref_tok_valid_q) tokens = tokens + 1;
      if (ref_tok_close_q) closes = closes + 1;
      if (ref_tok_close_q && ref_tok_bad_q) bad_closes = bad_closes + 1;
      if (ref_outside_q || ref_overlap_q || ref_stray_q) events = events + 1;
      if (ref_tok_close_q && ref_tok_abandon_q) abandons = abandons + 1;
      if (ref_tok_close_q && ref_tok_abandon_q && !man) abandons_drv = abandons_drv + 1;
      if (tap_tok_close_q && mon_n_close < 64) begin
        mon_close_cyc[mon_n_close] = tb_cycle;
        mon_close_chan[mon_n_close] = tap_tok_chan_q;
        mon_close_bad[mon_n_close] = tap_tok_bad_q;
        mon_close_ok[mon_n_close] = tap_tok_ok_q;
        mon_n_close = mon_n_close + 1;
      end
      if (tap_tok_valid_q && mon_n_tok < 256) begin
        mon_tok_cyc[mon_n_tok] = tb_cycle;
        mon_tok_chan[mon_n_tok] = tap_tok_chan_q;
        mon_tok_idx[mon_n_tok] = tap_tok_idx_q;
        mon_tok_bins[mon_n_tok] = {tap_tok_x1_q, tap_tok_x0_q};
        mon_n_tok = mon_n_tok + 1;
      end
      if (tap_stray_q) mon_n_stray = mon_n_stray + 1;
      if (tap_overlap_q) mon_n_overlap = mon_n_overlap + 1;
      if (tap_outside_q) mon_n_outside = mon_n_outside + 1;
      run = tap_tok_valid_q ? run + 1 : 0;
      if (run > run_max) run_max = run;
    end
  end

  // overlaps of this edge (pins and flops as the edge samples them)
  always @(posedge clk) begin
    if (rst_n && u_ref.overlap) begin
      if (u_ref.b_hs) ov_in_b = ov_in_b + 1;
      else if (u_ref.w_hs) ov_w = ov_w + 1;
    end
  end

  function automatic logic [511:0] rnd_data();
    integer i;
    logic [511:0] data;
    for (i = 0; i < 16; i = i + 1) data[32*i+:32] = rnd();
    rnd_data = data;
  endfunction

  function automatic logic [31:0] slot(input integer chan);
    slot = {regs_tap_base + chan[25:0] * regs_tap_stride, 6'd0};
  endfunction

  task automatic wait_idle();
    while (!u_drv.idle()) @(posedge clk);
    repeat (3) @(posedge clk);
  endtask

  task automatic queue_random(input integer count);
    integer i;
    integer pick;
    integer chan;
    logic [31:0] addr;
    for (i = 0; i < count; i = i + 1) begin
      pick = rnd() % 100;
      chan = rnd() % 8;
      addr = slot(chan);
      if (pick < 55) u_drv.push_engine(addr, rnd_data(), 2'd0);
      else if (pick < 60) u_drv.push_engine(addr, rnd_data(), rnd());
      else if (pick < 63)
        u_drv.push(0, addr, rnd(), 3'd2, 2'd1, 4'd0, 16, 15, -1, 16, 0, 0, rnd_data());
      else if (pick < 66)
        u_drv.push(0, addr, 8'd15, rnd(), rnd(), rnd() % 8, 16, 15, -1, 16, 0, 0, rnd_data());
      else if (pick < 70)
        u_drv.push(0, addr, 8'd15, 3'd2, 2'd1, 4'd0, 16, 15, rnd() % 16, 16, 0, 0, rnd_data());
      else if (pick < 74)
        u_drv.push(0, addr, 8'd15, 3'd2, 2'd1, 4'd0, rnd_range(1, 20), rnd_range(-1, 19), -1, 20, 0,
                   0, rnd_data());
      else if (pick < 77)
        u_drv.push(0, addr, 8'd15, 3'd2, 2'd1, 4'd0, 16, 15, -1, rnd_range(0, 15), 0, 0,
                   rnd_data());
      else if (pick < 80)
        u_drv.push(0, addr, 8'd15, 3'd2, 2'd1, 4'd0, 16, 15, -1, 16, 0, rnd() % 8, rnd_data());
      else if (pick < 84) u_drv.push_engine(addr | (rnd() % 64) & ~32'd3, rnd_data(), 2'd0);
      else if (pick < 88) u_drv.push_engine(rnd() & ~32'd63, rnd_data(), 2'd0);
      else if (pick < 94) begin
        u_drv.push_engine(addr, rnd_data(), 2'd0);
        u_drv.push(1, slot(rnd() % 8), 8'd15, 3'd2, 2'd1, 4'd0, 0, -1, -1, 0, 0, 0, rnd_data());
      end else u_drv.push(2, 0, 8'd0, 3'd0, 2'd0, 4'd0, 0, -1, -1, 0, rnd(), 0, rnd_data());
    end
  endtask

  task automatic random_timing();
    u_drv.aw_gap_max = rnd() % 4;
    u_drv.w_lag_max = rnd_range(1, 4);
    u_drv.w_gap_pct = rnd() % 40;
    u_drv.awready_pct = rnd_range(30, 100);
    u_drv.wready_pct = rnd_range(30, 100);
    u_drv.bready_pct = rnd_range(30, 100);
    u_drv.b_lat_max = rnd() % 8;
    u_drv.w_early = rnd();
  endtask

  // ------------------------------------------------------------ directed items
  integer m_beat_data[0:15];
  integer m_last_beat;  // the beat that carries WLAST (15 for the engine)

  task automatic mon_clear();
    mon_n_close = 0;
    mon_n_tok = 0;
    mon_n_stray = 0;
    mon_n_overlap = 0;
    mon_n_outside = 0;
  endtask

  // One bus cycle of the bench's own bus: the pins set now (a falling edge) are sampled at the
  // next rising edge; returns that edge's number (tb_cycle as the monitor sees it then).
  task automatic m_cyc(input logic aw, input integer chan, input logic w, input integer n,
                       input logic b, output integer edge_n);
    m_awvalid = aw;
    m_awaddr  = (chan < 0) ? 32'h0000_0040 : slot(chan);
    m_wvalid  = w;
    m_wdata   = w ? m_beat_data[n] : 32'd0;
    m_wlast   = w && (n == m_last_beat);
    m_bvalid  = b;
    @(posedge clk);
    #1;
    edge_n = tb_cycle;
    @(negedge clk);
  endtask

  task automatic m_idle(input integer cycles);
    integer i;
    integer e;
    for (i = 0; i < cycles; i = i + 1) m_cyc(0, 0, 0, 0, 0, e);
  endtask

  // beats first..last of a burst (no AW, no B), one per cycle
  task automatic m_beats(input integer first, input integer last);
    integer n;
    integer e;
    for (n = first; n <= last; n = n + 1) m_cyc(0, 0, 1, n, 0, e);
  endtask

  task automatic m_new_data();
    integer i;
    for (i = 0; i < 16; i = i + 1) m_beat_data[i] = rnd();
  endtask

  task automatic expect_close(input integer k, input integer cyc, input integer chan,
                              input logic bad, input logic ok, input string what);
    check(mon_n_close > k, $sformatf("%s: close %0d missing (%0d closes)", what, k, mon_n_close));
    if (mon_n_close > k)
      check(
          mon_close_cyc[k] == cyc && mon_close_chan[k] == chan[2:0] &&
              mon_close_bad[k] == bad && mon_close_ok[k] == ok,
          $sformatf(
          "%s: close %0d at %0d chan %0d bad %b ok %b, expected at %0d chan %0d bad %b ok %b",
          what,
          k,
          mon_close_cyc[k],
          mon_close_chan[k],
          mon_close_bad[k],
          mon_close_ok[k],
          cyc,
          chan,
          bad,
          ok
          ));
  endtask

  // the monitor's counts of a directed item; a count given as -1 is not checked
  task automatic expect_counts(input string what, input integer closes, input integer toks,
                               input integer overlaps, input integer strays, input integer outside);
    check(
        (closes < 0 || mon_n_close == closes) && (toks < 0 || mon_n_tok == toks)
          && (overlaps < 0 || mon_n_overlap == overlaps) && (strays < 0 || mon_n_stray == strays)
          && (outside < 0 || mon_n_outside == outside),
        $sformatf(
        "%s: close tok ovl stray out %0d %0d %0d %0d %0d, expected %0d %0d %0d %0d %0d",
        what,
        mon_n_close,
        mon_n_tok,
        mon_n_overlap,
        mon_n_stray,
        mon_n_outside,
        closes,
        toks,
        overlaps,
        strays,
        outside
        ));
  endtask

  // tokens first..first+count-1 are beats idx0.. of channel chan
  task automatic expect_tokens(input integer first, input integer count, input integer chan,
                               input integer idx0, input string what);
    integer i;
    check(mon_n_tok >= first + count, $sformatf(
          "%s: %0d tokens, %0d expected", what, mon_n_tok, first + count));
    for (i = 0; i < count && first + i < mon_n_tok; i = i + 1)
      check(mon_tok_chan[first+i] == chan[2:0] && 32'(mon_tok_idx[first+i]) == idx0 + i, $sformatf(
            "%s: token %0d chan %0d beat %0d, expected chan %0d beat %0d",
            what,
            first + i,
            mon_tok_chan[first+i],
            mon_tok_idx[first+i],
            chan,
            idx0 + i
            ));
  endtask

  // An engine burst of channel chan: AW, beats 0..nbeats-1 from the next cycle, then its B if
  // with_b; returns the opening edge and the B's edge.
  task automatic m_burst(input integer chan, input integer nbeats, input logic with_b,
                         output integer open_e, output integer b_e);
    m_new_data();
    m_cyc(1, chan, 0, 0, 0, open_e);
    if (nbeats > 0) m_beats(0, nbeats - 1);
    b_e = -1;
    if (with_b) m_cyc(0, 0, 0, 0, 1, b_e);
  endtask

  task automatic directed();
    integer o1, o2, o3, o4, o5, b1, b2, e;
    man = 1'b1;
    m_last_beat = 15;
    m_awvalid = 1'b0;
    m_wvalid = 1'b0;
    m_bvalid = 1'b0;
    m_awaddr = 32'd0;
    m_wdata = 32'd0;
    m_wlast = 1'b0;
    @(negedge clk);
    m_idle(4);

    // A drain cut after all 16 beats: the B never comes. The next AW is an overlap with no B
    // in its cycle: it closes the abandoned burst with ok = 0 at o + 1 on the abandoned
    // burst's channel (bad from its opening and beats: 0) and is tracked in its place as a bad
    // burst (16 tokens, closed bad at its B); the burst after it is good again.
    mon_clear();
    m_burst(1, 16, 0, o1, b1);
    m_idle(5);
    m_burst(2, 16, 1, o2, b2);
    m_idle(2);
    m_burst(3, 16, 1, o3, b1);
    m_idle(4);
    expect_close(0, o2 + 1, 1, 1'b0, 1'b0, "cut after 16 beats");
    expect_close(1, b2 + 1, 2, 1'b1, 1'b1, "cut after 16 beats");
    expect_close(2, b1 + 1, 3, 1'b0, 1'b1, "cut after 16 beats");
    expect_counts("cut after 16 beats", 3, -1, 1, 0, -1);
    expect_tokens(0, 16, 1, 0, "cut after 16 beats");
    expect_tokens(16, 16, 2, 0, "cut after 16 beats");
    expect_tokens(32, 16, 3, 0, "cut after 16 beats");
    check(mon_n_tok == 48, "cut after 16 beats: 48 tokens");

    // A cut after 5 beats, the next AW five cycles later.
    mon_clear();
    m_burst(3, 5, 0, o1, b1);
    m_idle(5);
    m_burst(4, 16, 1, o2, b2);
    m_idle(4);
    expect_close(0, o2 + 1, 3, 1'b0, 1'b0, "cut after 5 beats");
    expect_close(1, b2 + 1, 4, 1'b1, 1'b1, "cut after 5 beats");
    expect_tokens(0, 5, 3, 0, "cut after 5 beats");
    expect_tokens(5, 16, 4, 0, "cut after 5 beats");
    expect_counts("cut after 5 beats", 2, 21, -1, -1, -1);

    // A cut burst already bad from a beat (WLAST on beat 2): its abandoned close says bad.
    mon_clear();
    m_last_beat = 2;
    m_burst(5, 3, 0, o1, b1);
    m_last_beat = 15;
    m_idle(3);
    m_burst(6, 16, 1, o2, b2);
    m_idle(4);
    expect_close(0, o2 + 1, 5, 1'b1, 1'b0, "cut after an early WLAST");
    expect_close(1, b2 + 1, 6, 1'b1, 1'b1, "cut after an early WLAST");
    expect_counts("cut after an early WLAST", 2, 19, -1, -1, -1);

    // Four bursts in a row that never get their B (each abandoned by the next, each overlap
    // tracked bad), then an answered overlap (bad) and a good burst: the tap never locks up.
    mon_clear();
    m_burst(5, 16, 0, o1, b1);
    m_burst(6, 16, 0, o2, b1);
    m_burst(7, 3, 0, o3, b1);
    m_idle(2);
    m_burst(0, 16, 0, o4, b1);
    m_idle(7);
    m_burst(1, 16, 1, o5, b2);
    m_burst(2, 16, 1, o1, b1);
    m_idle(4);
    expect_close(0, o2 + 1, 5, 1'b0, 1'b0, "four cuts");
    expect_close(1, o3 + 1, 6, 1'b1, 1'b0, "four cuts");
    expect_close(2, o4 + 1, 7, 1'b1, 1'b0, "four cuts");
    expect_close(3, o5 + 1, 0, 1'b1, 1'b0, "four cuts");
    expect_close(4, b2 + 1, 1, 1'b1, 1'b1, "four cuts");
    expect_close(5, b1 + 1, 2, 1'b0, 1'b1, "four cuts");
    expect_counts("four cuts", 6, -1, 4, -1, -1);
    expect_tokens(0, 16, 5, 0, "four cuts");
    expect_tokens(16, 16, 6, 0, "four cuts");
    expect_tokens(32, 3, 7, 0, "four cuts");
    expect_tokens(35, 16, 0, 0, "four cuts");
    expect_tokens(51, 16, 1, 0, "four cuts");
    expect_tokens(67, 16, 2, 0, "four cuts");

    // An overlap in the cycle of a B: the B answers and closes the old burst as usual; the
    // overlap is not tracked (its beats feed nothing) and its own B answers it (not stray).
    mon_clear();
    m_burst(2, 16, 0, o1, b1);
    m_new_data();
    m_cyc(1, 3, 0, 0, 1, o2);
    m_beats(0, 15);
    m_cyc(0, 0, 0, 0, 1, b2);
    m_idle(2);
    m_burst(4, 16, 1, o3, b1);
    m_idle(4);
    expect_close(0, o2 + 1, 2, 1'b0, 1'b1, "overlap in a B's cycle");
    expect_close(1, b1 + 1, 4, 1'b0, 1'b1, "overlap in a B's cycle");
    expect_counts("overlap in a B's cycle", 2, -1, 1, 0, -1);
    expect_tokens(0, 16, 2, 0, "overlap in a B's cycle");
    expect_tokens(16, 16, 4, 0, "overlap in a B's cycle");
    check(mon_n_tok == 32, "overlap in a B's cycle: its beats feed nothing");

    // An overlap in a B's cycle over a burst whose WLAST comes with that B (B before WLAST
    // counts the beat at its edge): bad, closed; the overlap still untracked.
    mon_clear();
    m_burst(5, 15, 0, o1, b1);
    m_awvalid = 1'b1;
    m_awaddr  = slot(6);
    m_wvalid  = 1'b1;
    m_wdata   = 32'h1234_5678;
    m_wlast   = 1'b1;
    m_bvalid  = 1'b1;
    @(posedge clk);
    #1;
    o2 = tb_cycle;
    @(negedge clk);
    m_idle(2);
    m_cyc(0, 0, 0, 0, 1, b2);
    m_idle(4);
    expect_close(0, o2 + 1, 5, 1'b1, 1'b1, "overlap in a B's cycle with WLAST");
    expect_counts("overlap in a B's cycle with WLAST", 1, 16, -1, 0, -1);
    expect_tokens(0, 16, 5, 0, "overlap in a B's cycle with WLAST");

    // A W beat in an abandoning overlap's opening cycle: its token rides with the abandoned
    // burst's close (that burst's channel); the overlap is bad.
    mon_clear();
    m_burst(6, 16, 0, o1, b1);
    m_idle(3);
    m_new_data();
    m_cyc(1, 7, 1, 0, 0, o2);
    m_beats(1, 15);
    m_cyc(0, 0, 0, 0, 1, b2);
    m_idle(4);
    expect_close(0, o2 + 1, 6, 1'b0, 1'b0, "W beat in an overlap's opening cycle");
    expect_close(1, b2 + 1, 7, 1'b1, 1'b1, "W beat in an overlap's opening cycle");
    expect_tokens(0, 16, 6, 0, "W beat in an overlap's opening cycle");
    expect_tokens(16, 1, 6, 0, "W beat in an overlap's opening cycle");
    expect_tokens(17, 15, 7, 1, "W beat in an overlap's opening cycle");
    check(mon_n_tok == 32 && mon_tok_cyc[16] == o2 + 1 && mon_tok_bins[16] == m_beat_data[0],
          "W beat in an overlap's opening cycle: its token at o + 1 with its bins");

    // A B after the abandoning overlap's B is stray (one flag: one B answers).
    mon_clear();
    m_burst(0, 16, 0, o1, b1);
    m_burst(1, 16, 1, o2, b2);
    m_idle(2);
    m_cyc(0, 0, 0, 0, 1, e);
    m_idle(4);
    expect_close(0, o2 + 1, 0, 1'b0, 1'b0, "stray after an abandon");
    expect_close(1, b2 + 1, 1, 1'b1, 1'b1, "stray after an abandon");
    expect_counts("stray after an abandon", 2, -1, -1, 1, -1);

    // A cut burst outside every slot: abandoned with no close (its tokens were never made); the
    // overlap is tracked bad.
    mon_clear();
    m_burst(-1, 16, 0, o1, b1);
    m_burst(3, 16, 1, o2, b2);
    m_idle(4);
    expect_close(0, b2 + 1, 3, 1'b1, 1'b1, "cut outside");
    expect_counts("cut outside", 1, 16, 1, -1, 1);

    // An open in the cycle of a stray B is tracked (nothing outstanding before the cycle).
    mon_clear();
    m_new_data();
    m_cyc(1, 2, 0, 0, 1, o1);
    m_beats(0, 15);
    m_cyc(0, 0, 0, 0, 1, b1);
    m_idle(4);
    expect_close(0, b1 + 1, 2, 1'b0, 1'b1, "open with a stray B");
    expect_counts("open with a stray B", 1, 16, -1, 1, -1);

    // With TAP_EN = 0 the bookkeeping still runs: the abandoned burst closes with ok = 0, the
    // overlap is tracked bad (its close has ok = 0 for TAP_EN), no overlap is counted.
    regs_tap_en = 1'b0;
    mon_clear();
    m_burst(4, 16, 0, o1, b1);
    m_burst(5, 16, 1, o2, b2);
    m_idle(4);
    expect_close(0, o2 + 1, 4, 1'b0, 1'b0, "abandon with TAP_EN 0");
    expect_close(1, b2 + 1, 5, 1'b1, 1'b0, "abandon with TAP_EN 0");
    expect_counts("abandon with TAP_EN 0", 2, -1, 0, -1, -1);
    regs_tap_en = 1'b1;
    m_idle(2);
    man = 1'b0;
  endtask

  // Random cycle-exact traffic on the bench's bus, every ready high: single-cycle AWs in and
  // outside the slots, W beats, Bs at any time (so opens in the cycle of a B, with a W beat,
  // after a burst whose B never came, stray Bs), enables changing.
  task automatic m_random(input integer cycles);
    integer i;
    integer n;
    integer chan;
    n   = 0;
    man = 1'b1;
    for (i = 0; i < cycles; i = i + 1) begin
      m_awvalid = rnd() % 100 < 10;
      chan = rnd() % 9;
      m_awaddr = (chan == 8) ? rnd() & ~32'd63 : slot(chan);
      if (m_awvalid) n = 0;
      m_wvalid = rnd() % 100 < 60;
      m_wdata  = rnd();
      m_wlast  = m_wvalid && ((n == 15) || rnd() % 100 < 3);
      if (m_wvalid) n = n + 1;
      m_bvalid = rnd() % 100 < 8;
      if (rnd() % 100 < 2) regs_en = rnd() | rnd();
      if (rnd() % 100 < 2) regs_src = rnd() | rnd();
      @(negedge clk);
    end
    m_awvalid = 1'b0;
    m_wvalid  = 1'b0;
    m_bvalid  = 1'b0;
    m_idle(3);
    man = 1'b0;
  endtask

  // A reset of the driver alone at a random point of a random burst, between edges in which no
  // VALID waits for READY (the payload rules hold on the tap's side), and not before the
  // overlap AW of an overlap item is raised (the driver would start that AW-only item alone).
  task automatic random_cut();
    integer wait_n;
    logic   pins_ok;
    logic   item_ok;
    wait_n  = rnd_range(1, 60);
    item_ok = 1'b0;
    while (!item_ok) begin
      @(negedge clk);
      if (u_drv.idle()) return;
      // the pins the next edge samples: no VALID waiting
      pins_ok = !(d_awvalid && !d_awready) && !(d_wvalid && !d_wready) && !(d_bvalid && !d_bready);
      @(posedge clk);
      #2;
      // the driver's item after that edge
      item_ok = wait_n == 0 && pins_ok && u_drv.active &&
          !(!u_drv.ov_on && u_drv.cur + 1 < u_drv.q_count && u_drv.q_kind[u_drv.cur+1] == 1);
      if (wait_n > 0) wait_n = wait_n - 1;
    end
    drv_cut = 1'b1;
    cuts = cuts + 1;
    repeat (rnd_range(1, 3)) @(negedge clk);
    drv_cut = 1'b0;
  endtask

  initial begin
    integer epoch;
    tokens = 0;
    closes = 0;
    bad_closes = 0;
    events = 0;
    abandons = 0;
    abandons_drv = 0;
    ov_in_b = 0;
    ov_w = 0;
    cuts = 0;
    mon_clear();
    man = 1'b0;
    drv_cut = 1'b0;
    m_awvalid = 1'b0;
    m_wvalid = 1'b0;
    m_bvalid = 1'b0;
    m_awaddr = 32'd0;
    m_wdata = 32'd0;
    m_wlast = 1'b0;
    run = 0;
    run_max = 0;
    regs_en = 8'hFF;
    regs_src = 8'hFF;
    regs_tap_en = 1'b0;
    regs_tap_base = 26'h800;
    regs_tap_stride = 26'h1;
    regs_tap_chans = 4'd8;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2;
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    regs_tap_en = 1'b1;
    // back to back, all ready: one beat per cycle
    u_drv.set_fast();
    repeat (4) begin
      for (epoch = 0; epoch < 8; epoch = epoch + 1) u_drv.push_engine(slot(epoch), rnd_data(), 0);
    end
    wait_idle();
    check(run_max >= 16, $sformatf("longest token run %0d, 16 expected", run_max));
    directed();
    m_random(6000);
    regs_en  = 8'hFF;
    regs_src = 8'hFF;
    for (epoch = 0; epoch < 40; epoch = epoch + 1) begin
      // settings change while the tap is off, enables at any time
      @(negedge clk);
      regs_tap_en = 1'b0;
      repeat (2) @(negedge clk);
      regs_tap_base   = (rnd() % 4 == 0) ? 26'h3FFFFF0 : rnd();
      regs_tap_stride = (rnd() % 5 == 0) ? 26'd0 : rnd() % 300;
      regs_tap_chans  = rnd_range(1, 8);
      repeat (2) @(negedge clk);
      regs_tap_en = rnd() % 8 != 0;
      random_timing();
      queue_random(30);
      // bursts cut by a reset of the master and slave alone: never answered
      if (epoch % 2 == 1)
        fork
          repeat (rnd_range(1, 3)) random_cut();
        join_none
      while (!u_drv.idle()) begin
        @(negedge clk);
        if (rnd() % 100 < 2) regs_en = rnd() | rnd();
        if (rnd() % 100 < 2) regs_src = rnd() | rnd();
      end
      if (epoch % 10 == 9) begin
        // reset in operation, with a burst on the bus
        queue_random(3);
        repeat (rnd_range(5, 40)) @(posedge clk);
        #2;
        rst_n = 1'b0;
        repeat (2) @(posedge clk);
        #2;
        rst_n = 1'b1;
        u_drv.flush();
      end
      wait_idle();
    end
    $display("bea_axitap: %0d tokens %0d closes %0d bad %0d events", tokens, closes, bad_closes,
             events);
    $display("bea_axitap: %0d cuts, %0d abandons (%0d under the driver)", cuts, abandons,
             abandons_drv);
    $display("bea_axitap: overlaps in a B's cycle %0d, with a W beat in the opening cycle %0d",
             ov_in_b, ov_w);
    check(tokens > 10000 && closes > 500 && bad_closes > 100 && events > 50, $sformatf(
          "too little exercised: %0d tokens %0d closes %0d bad %0d events",
          tokens,
          closes,
          bad_closes,
          events
          ));
    check(cuts > 10 && abandons > 100 && abandons_drv > 10 && ov_in_b > 10 && ov_w > 50, $sformatf(
          "too little exercised: %0d cuts %0d abandons (%0d driver) %0d overlaps in a B %0d W",
          cuts,
          abandons,
          abandons_drv,
          ov_in_b,
          ov_w
          ));
    pass("bea_axitap");
  end
endmodule
