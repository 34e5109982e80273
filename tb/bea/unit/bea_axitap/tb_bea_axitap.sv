// Unit test of bea_axitap (band-energy alarm specification, sections 4.4 and 10.3): the AXI
// write-channel driver plays engine bursts with random waits and responses, bad AW fields,
// WSTRB and WLAST faults, B before WLAST, overlapping AWs, stray Bs, bursts outside the slots
// and settings and enables changing between bursts; every output is compared each cycle with
// the specification's bookkeeping (bea_tap_ref). Back-to-back bursts with every ready high
// show one pair token per cycle.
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
  logic [ 1:0] ref_out_cnt_q;

  bea_axitap u_dut (.*);
  bea_tap_ref u_ref (.*);

  bea_tb_axiw u_drv (
      .clk    (clk),
      .rst_n  (rst_n),
      .awaddr (tap_awaddr),
      .awlen  (tap_awlen),
      .awsize (tap_awsize),
      .awburst(tap_awburst),
      .awid   (tap_awid),
      .awvalid(tap_awvalid),
      .awready(tap_awready),
      .wdata  (tap_wdata),
      .wstrb  (tap_wstrb),
      .wlast  (tap_wlast),
      .wvalid (tap_wvalid),
      .wready (tap_wready),
      .bresp  (tap_bresp),
      .bid    (tap_bid),
      .bvalid (tap_bvalid),
      .bready (tap_bready)
  );

  integer tokens, closes, bad_closes, events, run, run_max;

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
      check(tap_tok_close_q == ref_tok_close_q, "close");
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
      run = tap_tok_valid_q ? run + 1 : 0;
      if (run > run_max) run_max = run;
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

  initial begin
    integer epoch;
    tokens = 0;
    closes = 0;
    bad_closes = 0;
    events = 0;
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
    check(tokens > 10000 && closes > 500 && bad_closes > 100 && events > 50, $sformatf(
          "too little exercised: %0d tokens %0d closes %0d bad %0d events",
          tokens,
          closes,
          bad_closes,
          events
          ));
    pass("bea_axitap");
  end
endmodule
