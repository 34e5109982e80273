// Unit test of bea_energy (band-energy alarm specification, sections 5.1, 7 and 10.4): pair
// tokens of random spectra (full-scale -32768 bins included, early closes, closes without a
// pair, back-to-back spectra of changing channels, gaps) against sums of squares computed
// here in 64-bit integers per band range of the token's channel; a frame result five edges
// after each close token with ok (a close without ok gives none), with the close's channel and
// bad flag and the row selects of its channel; every result field 0 without a result.
`timescale 1ns / 1ps
module tb_bea_energy;
  `include "bea_unit.svh"
  logic tok_valid;
  logic tok_close;
  logic [3:0] tok_idx;
  logic [15:0] tok_x0;
  logic [15:0] tok_x1;
  logic [2:0] tok_chan;
  logic tok_bad;
  logic tok_ok;
  logic [2047:0] mem_band_cfg;
  logic en_res_valid_q;
  logic [2:0] en_res_chan_q;
  logic en_res_bad_q;
  logic [287:0] en_res_energy_q;
  logic [63:0] en_res_row_q;

  bea_energy u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .tok_valid      (tok_valid),
      .tok_close      (tok_close),
      .tok_idx        (tok_idx),
      .tok_x0         (tok_x0),
      .tok_x1         (tok_x1),
      .tok_chan       (tok_chan),
      .tok_bad        (tok_bad),
      .tok_ok         (tok_ok),
      .mem_band_cfg   (mem_band_cfg),
      .en_res_valid_q (en_res_valid_q),
      .en_res_chan_q  (en_res_chan_q),
      .en_res_bad_q   (en_res_bad_q),
      .en_res_energy_q(en_res_energy_q),
      .en_res_row_q   (en_res_row_q)
  );

  longint sums[0:7];
  // expected results by the edge they appear at
  logic exp_valid[0:1023];
  logic [2:0] exp_chan[0:1023];
  logic exp_bad[0:1023];
  logic exp_ok[0:1023];
  longint exp_e[0:1023][0:7];
  integer results;
  integer full_scale;

  function automatic longint square_in(input integer k, input logic [15:0] x, input integer b,
                                       input logic [2:0] chan);
    integer lo;
    integer hi;
    longint v;
    lo = mem_band_cfg[32*(8*chan+b)+:5];
    hi = mem_band_cfg[32*(8*chan+b)+5+:5];
    v = $signed(x);
    square_in = (k >= lo && k <= hi) ? v * v : 0;
  endfunction

  // the token sampled at this edge (driven after the previous one)
  always @(posedge clk) begin
    integer b;
    integer slot;
    if (!rst_n) begin
      for (b = 0; b < 8; b = b + 1) sums[b] = 0;
    end else begin
      slot = (tb_cycle + 4) % 1024;  // token set at the edge before this one, R = that + 5
      exp_valid[slot] = 1'b0;
      if (tok_valid)
        for (b = 0; b < 8; b = b + 1)
        sums[b] += square_in(
            2 * tok_idx, tok_x0, b, tok_chan
        ) + square_in(
            2 * tok_idx + 1, tok_x1, b, tok_chan
        );
      if (tok_close) begin
        exp_valid[slot] = tok_ok;
        exp_chan[slot] = tok_chan;
        exp_bad[slot] = tok_bad;
        exp_ok[slot] = tok_ok;
        for (b = 0; b < 8; b = b + 1) begin
          exp_e[slot][b] = sums[b];
          sums[b] = 0;
        end
      end
    end
  end

  always @(posedge clk) begin
    integer b;
    integer slot;
    #1;
    slot = (tb_cycle - 1) % 1024;  // the edge just taken
    if (rst_n && tb_cycle > 8) begin
      check(en_res_valid_q == exp_valid[slot], $sformatf(
            "result valid %b, expected %b", en_res_valid_q, exp_valid[slot]));
      if (exp_valid[slot]) begin
        results = results + 1;
        check({en_res_chan_q, en_res_bad_q} == {exp_chan[slot], exp_bad[slot]},
              "result channel, bad");
        check(en_res_row_q == (64'hFF << (8 * exp_chan[slot])), $sformatf(
              "row selects %h for channel %0d", en_res_row_q, exp_chan[slot]));
        for (b = 0; b < 8; b = b + 1)
        check(en_res_energy_q[36*b+:36] == exp_e[slot][b][35:0], $sformatf(
              "band %0d energy %0d, expected %0d", b, en_res_energy_q[36*b+:36], exp_e[slot][b]));
      end else begin
        check({en_res_chan_q, en_res_bad_q, en_res_energy_q, en_res_row_q} == 0,
              "result fields not 0 without a result");
      end
    end
  end

  task automatic idle_token();
    tok_valid <= 1'b0;
    tok_close <= 1'b0;
    tok_x0 <= rnd();
    tok_x1 <= rnd();
    tok_idx <= rnd();
  endtask

  task automatic random_bands();
    integer i;
    logic [4:0] lo;
    logic [4:0] hi;
    for (i = 0; i < 64; i = i + 1) begin
      lo = rnd();
      hi = rnd();
      if (rnd() % 4 != 0 && lo > hi) {lo, hi} = {hi, lo};
      if (rnd() % 10 == 0) {lo, hi} = {5'd0, 5'd31};
      mem_band_cfg[32*i+:32] = {rnd() & 32'hFFFF_FC00, hi, lo};
    end
  endtask

  task automatic spectrum();
    integer i;
    integer pairs;
    logic [2:0] ch;
    logic fs;
    ch = rnd();
    pairs = 16;
    if (rnd() % 8 == 0) pairs = rnd_range(0, 15);
    fs = rnd() % 6 == 0;
    if (fs) full_scale = full_scale + 1;
    for (i = 0; i < pairs; i = i + 1) begin
      @(posedge clk);
      while (rnd() % 100 < 25) begin
        idle_token();
        @(posedge clk);
      end
      tok_valid <= 1'b1;
      tok_close <= (i == pairs - 1) && (rnd() % 10 != 0);
      tok_idx <= i;
      tok_x0 <= fs ? 16'h8000 : rnd();
      tok_x1 <= fs ? 16'h8000 : rnd();
      tok_chan <= ch;
      tok_bad <= rnd() % 8 == 0;
      tok_ok <= rnd() % 8 != 0;
      if ((i == pairs - 1) && (rnd() % 10 != 0)) return;
    end
    // a close without a pair
    @(posedge clk);
    tok_valid <= 1'b0;
    tok_close <= 1'b1;
    tok_chan  <= ch;
    tok_bad   <= rnd();
    tok_ok    <= rnd();
  endtask

  initial begin
    integer n;
    results = 0;
    full_scale = 0;
    for (n = 0; n < 1024; n = n + 1) exp_valid[n] = 1'b0;
    tok_valid = 1'b0;
    tok_close = 1'b0;
    tok_idx = 4'd0;
    tok_x0 = 16'd0;
    tok_x1 = 16'd0;
    tok_chan = 3'd0;
    tok_bad = 1'b0;
    tok_ok = 1'b0;
    random_bands();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2;
    rst_n = 1'b1;
    for (n = 0; n < 1500; n = n + 1) begin
      spectrum();
      if (n % 50 == 49) begin
        @(posedge clk);
        idle_token();
        repeat (8) @(posedge clk);
        random_bands();
      end
    end
    @(posedge clk);
    idle_token();
    repeat (10) @(posedge clk);
    check(results > 1100 && full_scale > 100, "too few results");
    pass("bea_energy");
  end
endmodule
