// Bin-stream source of the bea benches: sends queued spectra bin by bin on valid/ready with
// random gaps (gap_pct) or none, holds the payload while ready is low, marks frames bad on
// request and records every handshake ("S cycle chan index bin last bad"). Bins go out in index
// order unless a frame is queued with its own index list (bad-input tests).
`timescale 1ns / 1ps
module bea_tb_src #(
    parameter integer MAX_FRAMES = 4096
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [31:0] tb_cycle,
    input  logic [31:0] rec_fd,
    output logic        valid,
    input  logic        ready,
    output logic [15:0] bin_value,
    output logic [ 4:0] index,
    output logic [ 2:0] chan,
    output logic        last,
    output logic        bad
);
  logic [511:0] q_bins[0:MAX_FRAMES-1];  // bin k in bits 16k+15:16k
  logic [319:0] q_order[0:MAX_FRAMES-1];  // index of the j-th bin (j < 64) in bits 5j+4:5j
  logic [5:0] q_len[0:MAX_FRAMES-1];  // bins sent (1..63); last on the final one
  logic [2:0] q_chan[0:MAX_FRAMES-1];
  logic [2:0] q_chan_alt[0:MAX_FRAMES-1];  // channel of the bins from q_alt_pos on
  logic [5:0] q_alt_pos[0:MAX_FRAMES-1];
  logic q_bad[0:MAX_FRAMES-1];
  integer q_count;
  integer q_next;

  integer gap_pct;  // chance of an idle cycle before a bin
  integer gap_max;  // longest idle run
  integer frame_gap_max;  // idle cycles between frames
  logic paused;  // hold off the next frame (valid stays as it is mid-frame)

  integer bins_sent;
  integer frames_sent;
  integer last_cycle;  // cycle of the last handshake with last set
  logic stall_seen;  // valid high with ready low at least once

  integer cur;
  integer pos;
  integer gap_left;
  logic busy;

  // xorshift32: the same sequence in every simulator, so that records compare
  logic [31:0] rng_q;
  function automatic logic [31:0] rnd();
    rng_q = rng_q ^ (rng_q << 13);
    rng_q = rng_q ^ (rng_q >> 17);
    rng_q = rng_q ^ (rng_q << 5);
    rnd   = rng_q;
  endfunction

  function automatic integer rand_range(input integer lo, input integer hi);
    if (hi <= lo) rand_range = lo;
    else rand_range = lo + (rnd() % (hi - lo + 1));
  endfunction

  function automatic logic [319:0] in_order();
    integer j;
    logic [319:0] order;
    for (j = 0; j < 32; j = j + 1) order[5*j+:5] = j[4:0];
    in_order = order;
  endfunction

  // Queues one spectrum of channel ch in index order.
  task automatic push(input logic [2:0] ch, input logic [511:0] spec_bins, input logic is_bad);
    push_ordered(ch, spec_bins, is_bad, in_order(), 6'd32);
  endtask

  // Queues one frame whose j-th bin (j < len) carries index order[5j+:5].
  task automatic push_ordered(input logic [2:0] ch, input logic [511:0] spec_bins,
                              input logic is_bad, input logic [319:0] order, input logic [5:0] len);
    if (q_count >= MAX_FRAMES) $fatal(1, "bea_tb_src: frame queue full");
    q_bins[q_count]     = spec_bins;
    q_order[q_count]    = order;
    q_len[q_count]      = len;
    q_chan[q_count]     = ch;
    q_chan_alt[q_count] = ch;
    q_alt_pos[q_count]  = 6'd32;
    q_bad[q_count]      = is_bad;
    q_count             = q_count + 1;
  endtask

  // The last frame queued changes its channel field to alt from position pos on (bad input).
  task automatic switch_chan(input logic [2:0] alt, input logic [5:0] pos);
    q_chan_alt[q_count-1] = alt;
    q_alt_pos[q_count-1]  = pos;
  endtask

  function automatic logic idle();
    idle = !busy && q_next >= q_count;
  endfunction

  initial begin
    integer seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    seed  = seed + 401;
    rng_q = 32'h1F12_3BB5 ^ seed;
    if (rng_q == 0) rng_q = 32'h1;
    q_count = 0;
    q_next = 0;
    gap_pct = 0;
    gap_max = 3;
    frame_gap_max = 0;
    paused = 1'b0;
    bins_sent = 0;
    frames_sent = 0;
    last_cycle = -1;
    stall_seen = 1'b0;
    busy = 1'b0;
    gap_left = 0;
  end

  task automatic present();
    integer k;
    k = {27'd0, q_order[cur][5*pos+:5]};
    valid <= 1'b1;
    bin_value <= q_bins[cur][16*k+:16];
    index <= k[4:0];
    chan <= (pos >= {26'd0, q_alt_pos[cur]}) ? q_chan_alt[cur] : q_chan[cur];
    last <= (pos + 1 == {26'd0, q_len[cur]});
    bad <= q_bad[cur];
  endtask

  always @(posedge clk or negedge rst_n) begin : drive
    logic hs;
    if (!rst_n) begin
      valid <= 1'b0;
      bin_value <= 16'd0;
      index <= 5'd0;
      chan <= 3'd0;
      last <= 1'b0;
      bad <= 1'b0;
      // a frame cut by reset is dropped
      if (busy) q_next = cur + 1;
      busy = 1'b0;
      gap_left = 0;
    end else begin
      hs = valid && ready;
      if (valid && !ready) stall_seen = 1'b1;
      if (hs) begin
        if (rec_fd != 0)
          $fdisplay(
              rec_fd, "S %0d %0d %0d %04h %0d %0d", tb_cycle, chan, index, bin_value, last, bad
          );
        bins_sent = bins_sent + 1;
        valid <= 1'b0;
        pos = pos + 1;
        if (pos == {26'd0, q_len[cur]}) begin
          busy = 1'b0;
          q_next = cur + 1;
          frames_sent = frames_sent + 1;
          last_cycle = tb_cycle;
          gap_left = rand_range(0, frame_gap_max);
        end else if ((rnd() % 100) < gap_pct) begin
          gap_left = rand_range(1, gap_max);
        end
      end
      if (!busy && q_next < q_count && !paused && (!valid || hs)) begin
        if (gap_left > 0) begin
          gap_left = gap_left - 1;
        end else begin
          busy = 1'b1;
          cur  = q_next;
          pos  = 0;
          if ((rnd() % 100) < gap_pct) gap_left = rand_range(1, gap_max);
          else present();
        end
      end else if (busy && (!valid || hs)) begin
        if (gap_left > 0) gap_left = gap_left - 1;
        else present();
      end
    end
  end
endmodule
