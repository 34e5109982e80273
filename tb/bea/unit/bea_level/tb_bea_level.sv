// Unit test of bea_level (band-energy alarm specification, sections 5.3, 5.4, 7 and 10.6):
// averages of random channels exactly at, one under and one over 16 x SET and 16 x CLR, long
// runs high and low against debounce counts 1..15 broken at random, bad spectra inside runs,
// disabled bands, CLR above SET, EN falling and rising. A reference of the level table
// predicts every ACT bit, both pins and the decision strobe two edges after each average.
`timescale 1ns / 1ps
module tb_bea_level;
  `include "bea_unit.svh"
  logic avg_out_valid_q;
  logic [2:0] avg_out_chan_q;
  logic avg_out_bad_q;
  logic [287:0] avg_out_avg_q;
  logic [7:0] regs_en;
  logic [2047:0] mem_band_cfg;
  logic [511:0] mem_warn_row;
  logic [511:0] mem_alarm_row;
  logic [63:0] lvl_warn_q;
  logic [63:0] lvl_alarm_q;
  logic [7:0] lvl_pin_warn_q;
  logic [7:0] lvl_pin_alarm_q;
  logic lvl_dec_valid_q;
  logic [2:0] lvl_dec_chan_q;
  logic lvl_dec_bad_q;

  bea_level u_dut (.*);

  // thresholds: [chan][band][0 warn set, 1 warn clr, 2 alarm set, 3 alarm clr]
  logic [31:0] thr[0:7][0:7][0:3];
  always_comb begin
    integer b;
    for (b = 0; b < 8; b = b + 1) begin
      mem_warn_row[64*b+:32] = thr[avg_out_chan_q][b][0];
      mem_warn_row[64*b+32+:32] = thr[avg_out_chan_q][b][1];
      mem_alarm_row[64*b+:32] = thr[avg_out_chan_q][b][2];
      mem_alarm_row[64*b+32+:32] = thr[avg_out_chan_q][b][3];
    end
  end

  // ------------------------------------------------------------ reference
  logic act[0:7][0:7][0:1];
  integer run[0:7][0:7][0:1];
  // the decision due at edge tb_cycle + 2 of an average taken now
  logic d_valid[0:3];
  logic [2:0] d_chan[0:3];
  logic d_bad[0:3];
  logic [35:0] d_v[0:3][0:7];
  integer sets, clears, at_thr, decisions;

  task automatic level_step(input integer c, input integer b, input integer l,
                            input logic [35:0] v);
    logic [35:0] set16;
    logic [35:0] clr16;
    integer n_set;
    integer n_clr;
    set16 = {thr[c][b][2*l], 4'd0};
    clr16 = {thr[c][b][2*l+1], 4'd0};
    n_set = mem_band_cfg[32*(8*c+b)+16+8*l+:4];
    n_clr = mem_band_cfg[32*(8*c+b)+20+8*l+:4];
    if (v == set16 || v == clr16) at_thr = at_thr + 1;
    if (!act[c][b][l]) begin
      if (v >= set16) begin
        if (run[c][b][l] + 1 >= n_set) begin
          act[c][b][l] = 1'b1;
          run[c][b][l] = 0;
          sets = sets + 1;
        end else run[c][b][l] = run[c][b][l] + 1;
      end else run[c][b][l] = 0;
    end else begin
      if (v < clr16) begin
        if (run[c][b][l] + 1 >= n_clr) begin
          act[c][b][l] = 1'b0;
          run[c][b][l] = 0;
          clears = clears + 1;
        end else run[c][b][l] = run[c][b][l] + 1;
      end else run[c][b][l] = 0;
    end
  endtask

  always @(posedge clk) begin
    integer c;
    integer b;
    integer l;
    integer slot;
    if (!rst_n) begin
      for (c = 0; c < 8; c = c + 1)
      for (b = 0; b < 8; b = b + 1)
      for (l = 0; l < 2; l = l + 1) begin
        act[c][b][l] = 1'b0;
        run[c][b][l] = 0;
      end
      for (slot = 0; slot < 4; slot = slot + 1) d_valid[slot] = 1'b0;
    end else begin
      // decision edge D of the average taken two edges ago
      slot = tb_cycle % 4;
      if (d_valid[slot] && !d_bad[slot] && regs_en[d_chan[slot]]) begin
        for (b = 0; b < 8; b = b + 1)
        for (l = 0; l < 2; l = l + 1)
        if (!mem_band_cfg[32*(8*d_chan[slot]+b)+10]) begin
          act[d_chan[slot]][b][l] = 1'b0;
          run[d_chan[slot]][b][l] = 0;
        end else level_step(d_chan[slot], b, l, d_v[slot][b]);
      end
      // EN low in the cycle ending here: levels clear (over a decision)
      for (c = 0; c < 8; c = c + 1)
      if (!regs_en[c])
        for (b = 0; b < 8; b = b + 1)
        for (l = 0; l < 2; l = l + 1) begin
          act[c][b][l] = 1'b0;
          run[c][b][l] = 0;
        end
      // the average presented in this cycle decides at edge + 1 (l1) + 1 (l2)
      d_valid[(tb_cycle+1)%4] = avg_out_valid_q;
      d_chan[(tb_cycle+1)%4]  = avg_out_chan_q;
      d_bad[(tb_cycle+1)%4]   = avg_out_bad_q;
      for (b = 0; b < 8; b = b + 1) d_v[(tb_cycle+1)%4][b] = avg_out_avg_q[36*b+:36];
    end
  end

  always @(posedge clk) begin
    integer c;
    integer b;
    integer slot;
    logic [63:0] w_exp;
    logic [63:0] a_exp;
    logic [7:0] pw;
    logic [7:0] pa;
    #1;
    slot = (tb_cycle - 1) % 4;
    if (rst_n && tb_cycle > 4) begin
      pw = 8'd0;
      pa = 8'd0;
      for (c = 0; c < 8; c = c + 1)
      for (b = 0; b < 8; b = b + 1) begin
        w_exp[8*c+b] = act[c][b][0];
        a_exp[8*c+b] = act[c][b][1];
        pw[c] = pw[c] | act[c][b][0];
        pa[c] = pa[c] | act[c][b][1];
      end
      check(lvl_warn_q == w_exp, $sformatf("warning ACT %h, expected %h", lvl_warn_q, w_exp));
      check(lvl_alarm_q == a_exp, $sformatf("alarm ACT %h, expected %h", lvl_alarm_q, a_exp));
      check(lvl_pin_warn_q == pw && lvl_pin_alarm_q == pa, "pins are not the OR of the bands");
      check(lvl_dec_valid_q == d_valid[slot], "decision strobe");
      if (d_valid[slot]) begin
        check(lvl_dec_chan_q == d_chan[slot] && lvl_dec_bad_q == d_bad[slot],
              "decision channel, bad");
        decisions = decisions + 1;
      end
    end
  end

  // ------------------------------------------------------------ stimulus
  logic high[0:7][0:7];
  integer last_seen[0:7];

  function automatic logic [35:0] near(input logic [31:0] t);
    case (rnd() % 4)
      0: near = {t, 4'd0};
      1: near = {t, 4'd0} - 36'd1;
      2: near = {t, 4'd0} + 36'd1;
      default: near = {t, 4'd0} + (rnd() % 64) - 32;
    endcase
  endfunction

  task automatic setup_channel(input integer c);
    integer b;
    integer l;
    logic [31:0] s;
    logic [31:0] k;
    for (b = 0; b < 8; b = b + 1) begin
      mem_band_cfg[32*(8*c+b)+:32] = rnd();
      mem_band_cfg[32*(8*c+b)+10]  = rnd() % 8 != 0;
      for (l = 0; l < 4; l = l + 1)
      if (mem_band_cfg[32*(8*c+b)+16+4*l+:4] == 0) mem_band_cfg[32*(8*c+b)+16+4*l+:4] = 1;
      for (l = 0; l < 2; l = l + 1) begin
        s = rnd() % 32'h1000_0000 + 32'd100;
        k = (rnd() % 10 == 0) ? s + 5 : s - (rnd() % (s / 2 + 1));  // CLR above SET at times
        thr[c][b][2*l] = (rnd() % 20 == 0) ? 32'hFFFF_FFFF : s;
        thr[c][b][2*l+1] = k;
      end
    end
  endtask

  initial begin
    integer n;
    integer c;
    integer b;
    integer l;
    sets = 0;
    clears = 0;
    at_thr = 0;
    decisions = 0;
    avg_out_valid_q = 1'b0;
    avg_out_chan_q = 3'd0;
    avg_out_bad_q = 1'b0;
    avg_out_avg_q = '0;
    regs_en = 8'hFF;
    for (c = 0; c < 8; c = c + 1) begin
      setup_channel(c);
      last_seen[c] = -100;
      for (b = 0; b < 8; b = b + 1) high[c][b] = 1'b0;
    end
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2;
    rst_n = 1'b1;
    for (n = 0; n < 20000; n = n + 1) begin
      @(posedge clk);
      avg_out_valid_q <= 1'b0;
      c = rnd() % 8;
      if (rnd() % 100 < 50 && tb_cycle - last_seen[c] >= 17) begin
        last_seen[c] = tb_cycle;
        avg_out_valid_q <= 1'b1;
        avg_out_chan_q  <= c;
        avg_out_bad_q   <= rnd() % 100 < 8;
        for (b = 0; b < 8; b = b + 1) begin
          if (rnd() % 8 == 0) high[c][b] = !high[c][b];
          l = rnd() % 2;
          avg_out_avg_q[36*b+:36] <= high[c][b] ? near(
              thr[c][b][2*l]
          ) + (rnd() % 2) * 36'd17 : near(
              thr[c][b][2*l+1]
          ) - (rnd() % 2) * 36'd17;
        end
      end
      if (rnd() % 1000 < 3 && tb_cycle - last_seen[c] > 4) begin
        // settings change only while the channel is disabled (locked while EN is 1)
        regs_en[c] <= 1'b0;
        repeat (rnd_range(1, 4)) @(posedge clk);
        setup_channel(c);
        @(posedge clk);
        regs_en[c] <= 1'b1;
      end
      if (n == 10000) begin
        #2;
        rst_n = 1'b0;
        repeat (2) @(posedge clk);
        #2;
        rst_n = 1'b1;
      end
    end
    @(posedge clk);
    avg_out_valid_q <= 1'b0;
    repeat (5) @(posedge clk);
    check(sets > 400 && clears > 250 && at_thr > 1000 && decisions > 4000, $sformatf(
          "too little exercised: %0d sets %0d clears %0d at a threshold %0d decisions",
          sets,
          clears,
          at_thr,
          decisions
          ));
    pass("bea_level");
  end
endmodule
