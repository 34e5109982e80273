// Unit test of bea_in (band-energy alarm specification, sections 4.1 to 4.3 and 10.2): random
// streams with gaps, wrong indices, missing and early last, channel changes and bad flags,
// EN and SRC changing inside spectra, tap B handshakes and resets in operation. A reference
// written from the framing rules predicts every pair token (index, bins, channel, close, bad,
// ok), every protocol-error flag and bea_in_ready, one edge after each handshake.
`timescale 1ns / 1ps
module tb_bea_in;
  `include "bea_unit.svh"
  logic        bea_in_valid;
  logic        bea_in_ready;
  logic [15:0] bea_in_bin;
  logic [ 4:0] bea_in_index;
  logic [ 2:0] bea_in_chan;
  logic        bea_in_last;
  logic        bea_in_bad;
  logic        tap_b_hs;
  logic [ 7:0] regs_en;
  logic [ 7:0] regs_src;
  logic        in_tok_valid_q;
  logic        in_tok_close_q;
  logic [ 3:0] in_tok_idx_q;
  logic [15:0] in_tok_x0_q;
  logic [15:0] in_tok_x1_q;
  logic [ 2:0] in_tok_chan_q;
  logic        in_tok_bad_q;
  logic        in_tok_ok_q;
  logic        in_seq_err_q;

  bea_in u_dut (.*);

  // ------------------------------------------------------------ reference (state before edge)
  integer pos;
  logic [2:0] spec_chan;
  logic spec_bad;
  logic spec_ok;
  logic [15:0] partner;
  // expected after the edge
  logic e_valid, e_close, e_bad, e_ok, e_seq, e_ready;
  logic [3:0] e_idx;
  logic [15:0] e_x0, e_x1;
  logic [2:0] e_chan;
  integer tokens, closes, seq_errs, ready_lows;

  task automatic ref_reset();
    pos = 0;
    spec_bad = 1'b0;
    spec_ok = 1'b1;
    e_valid = 0;
    e_close = 0;
    e_seq = 0;
    e_ready = 0;
  endtask

  // One edge: the handshake of this cycle (if any) with the settings of this cycle.
  task automatic ref_edge();
    logic hs;
    logic err;
    logic [2:0] ch;
    hs = bea_in_valid && bea_in_ready;
    e_valid = 1'b0;
    e_close = 1'b0;
    e_seq = 1'b0;
    e_ready = !tap_b_hs;
    // EN and SRC in every cycle of an open spectrum's span, gaps included (4.1)
    if (!hs && pos > 0) spec_ok = spec_ok && regs_en[spec_chan] && !regs_src[spec_chan];
    if (hs) begin
      ch = (pos == 0) ? bea_in_chan : spec_chan;
      if (pos == 0) begin
        spec_chan = bea_in_chan;
        spec_bad  = 1'b0;
        spec_ok   = 1'b1;
      end
      err = (pos <= 31 && bea_in_index != pos[4:0]) || pos >= 32 || (bea_in_last && pos != 31) ||
          (pos >= 1 && bea_in_chan != spec_chan);
      spec_bad = spec_bad || err || bea_in_bad;
      spec_ok = spec_ok && regs_en[ch] && !regs_src[ch];
      e_seq = err;
      if (pos < 32 && (pos % 2 == 1 || bea_in_last)) begin
        e_valid = 1'b1;
        e_idx = pos[4:1];
        e_x0 = partner;
        e_x1 = bea_in_bin;
      end
      e_chan = ch;
      if (bea_in_last) begin
        e_close = 1'b1;
        e_bad = spec_bad;
        e_ok = spec_ok;
        pos = 0;
      end else begin
        pos = (pos < 32) ? pos + 1 : 32;
      end
      partner = bea_in_bin;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) ref_edge();
  end

  // compare a little after each edge
  always @(posedge clk) begin
    #1;
    if (rst_n && tb_cycle > 2) begin
      check(in_tok_valid_q == e_valid, $sformatf(
            "token valid %b, expected %b", in_tok_valid_q, e_valid));
      check(in_tok_close_q == e_close, $sformatf("close %b, expected %b", in_tok_close_q, e_close));
      check(in_seq_err_q == e_seq, $sformatf("protocol error %b, expected %b", in_seq_err_q, e_seq
            ));
      check(bea_in_ready == e_ready, $sformatf("ready %b, expected %b", bea_in_ready, e_ready));
      if (e_valid && !(e_close && e_bad)) begin
        check(in_tok_idx_q == e_idx && in_tok_x1_q == e_x1 && in_tok_chan_q == e_chan,
              "token index, bin or channel");
        if (!e_close || e_idx * 2 + 1 == 31) check(in_tok_x0_q == e_x0, "token partner bin");
      end
      if (e_close) begin
        check(in_tok_bad_q == e_bad && in_tok_ok_q == e_ok && in_tok_chan_q == e_chan, $sformatf(
              "close bad %b ok %b chan %0d, expected %b %b %0d",
              in_tok_bad_q,
              in_tok_ok_q,
              in_tok_chan_q,
              e_bad,
              e_ok,
              e_chan
              ));
        closes = closes + 1;
      end
      if (e_valid) tokens = tokens + 1;
      if (e_seq) seq_errs = seq_errs + 1;
      if (!e_ready) ready_lows = ready_lows + 1;
    end
  end

  // ------------------------------------------------------------ stimulus
  integer err_pct;
  // The source holds a presented bin until ready.
  task automatic send_bin(input logic [15:0] value, input integer index, input logic [2:0] ch,
                          input logic last, input logic bad);
    @(negedge clk);
    while (rnd() % 100 < 20) begin
      bea_in_valid = 1'b0;
      @(negedge clk);
    end
    bea_in_valid = 1'b1;
    bea_in_bin   = value;
    bea_in_index = index[4:0];
    bea_in_chan  = ch;
    bea_in_last  = last;
    bea_in_bad   = bad;
    @(posedge clk);
    while (!bea_in_ready) @(posedge clk);
    @(negedge clk);
    bea_in_valid = 1'b0;
  endtask

  task automatic send_frame();
    integer len;
    integer j;
    integer idx;
    logic [2:0] ch;
    ch  = rnd();
    len = 32;
    if (rnd() % 100 < err_pct) len = rnd_range(1, 40);
    for (j = 0; j < len; j = j + 1) begin
      idx = j;
      if (rnd() % 100 < err_pct / 4) idx = rnd();
      send_bin(rnd(), idx, (rnd() % 100 < err_pct / 4) ? rnd() : ch, j == len - 1, rnd() % 100 < 3);
    end
  endtask

  // tap B handshakes and settings changes at random
  always @(negedge clk) begin
    tap_b_hs <= (rnd() % 100) < 6;
    if (rnd() % 100 < 2) regs_en <= rnd() | rnd();
    if (rnd() % 100 < 2) regs_src <= rnd() & rnd();
  end

  initial begin
    integer f;
    tokens = 0;
    closes = 0;
    seq_errs = 0;
    ready_lows = 0;
    bea_in_valid = 1'b0;
    bea_in_bin = 16'd0;
    bea_in_index = 5'd0;
    bea_in_chan = 3'd0;
    bea_in_last = 1'b0;
    bea_in_bad = 1'b0;
    regs_en = 8'hFF;
    regs_src = 8'h00;
    tap_b_hs = 1'b0;
    ref_reset();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2;
    rst_n = 1'b1;
    for (f = 0; f < 600; f = f + 1) begin
      err_pct = (f < 100) ? 0 : 30;
      send_frame();
      if (f % 97 == 50) begin
        // reset in operation, inside the next frame
        fork
          send_frame();
          begin
            repeat (rnd_range(3, 30)) @(posedge clk);
            #2;
            rst_n = 1'b0;
            ref_reset();
            repeat (2) @(posedge clk);
            #2;
            rst_n = 1'b1;
          end
        join
      end
    end
    check(tokens > 5000 && closes > 500 && seq_errs > 100 && ready_lows > 200, $sformatf(
          "too little exercised: %0d tokens %0d closes %0d errors %0d ready lows",
          tokens,
          closes,
          seq_errs,
          ready_lows
          ));
    pass("bea_in");
  end
endmodule
