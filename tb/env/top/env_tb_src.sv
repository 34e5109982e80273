// Envelope demodulator bench: input stream source. One sample generator per channel (period,
// phase, count, jitter) over the channel's wave (data 15:0, flags 18:16), a queue in arrival
// order and the stream pins; valid holds with its payload until the handshake; random gaps.
`timescale 1ns / 1ps
module env_tb_src #(
    parameter integer WAVE_N = 65536
) (
    input  wire        clk,
    input  wire        env_in_ready,
    output reg         env_in_valid,
    output reg  [15:0] env_in_data,
    output reg  [ 2:0] env_in_chan,
    output reg  [ 2:0] env_in_flags
);
  localparam integer QN = 256;
  reg     [18:0] src_wave      [0:8*WAVE_N-1];
  integer        src_period    [         0:7];
  integer        src_due       [         0:7];
  integer        src_left      [         0:7];
  integer        src_idx       [         0:7];
  reg     [21:0] src_q         [      0:QN-1];
  integer        src_q_rd;
  integer        src_q_wr;
  integer        src_now;
  integer        src_jit_pct;
  integer        src_gap_pct;
  integer        src_seed;
  integer        src_gen_total;
  integer        src_q_max;
  integer        src_overrun;
  integer        ch_i;
  reg     [21:0] src_word;

  initial begin
    env_in_valid = 1'b0;
    env_in_data = 16'd0;
    env_in_chan = 3'd0;
    env_in_flags = 3'd0;
    src_q_rd = 0;
    src_q_wr = 0;
    src_now = 0;
    src_jit_pct = 0;
    src_gap_pct = 0;
    src_seed = 1;
    src_gen_total = 0;
    src_q_max = 0;
    src_overrun = 0;
    for (ch_i = 0; ch_i < 8; ch_i = ch_i + 1) begin
      src_period[ch_i] = 0;
      src_due[ch_i] = 0;
      src_left[ch_i] = 0;
      src_idx[ch_i] = 0;
    end
  end

  // channel ch emits count samples, the first phase cycles from now, then one per period
  // a non-negative draw from the module's seed (plain integer arithmetic in both simulators)
  function integer draw;
    input integer dummy;
    integer v;
    begin
      v = $random(src_seed);
      draw = (v < 0) ? -(v + 1) : v;
    end
  endfunction

  task set_chan(input integer ch, input integer period, input integer phase, input integer count);
    begin
      src_period[ch] = period;
      src_due[ch] = src_now + phase;
      src_left[ch] = count;
    end
  endtask

  task set_jitter(input integer jit_pct, input integer gap_pct, input integer seed);
    begin
      src_jit_pct = jit_pct;
      src_gap_pct = gap_pct;
      src_seed = seed;
    end
  endtask

  function integer busy;
    input integer dummy;
    integer k;
    begin
      busy = (src_q_rd != src_q_wr) || env_in_valid;
      for (k = 0; k < 8; k = k + 1) if (src_left[k] > 0) busy = 1;
    end
  endfunction

  integer jit;
  integer depth;
  always @(posedge clk) begin
    src_now <= src_now + 1;
    // generators: in channel order within one cycle
    for (ch_i = 0; ch_i < 8; ch_i = ch_i + 1) begin
      if (src_left[ch_i] > 0 && src_now >= src_due[ch_i]) begin
        depth = src_q_wr - src_q_rd;
        if (depth >= QN) src_overrun = src_overrun + 1;
        else begin
          src_word = {ch_i[2:0], src_wave[ch_i*WAVE_N+src_idx[ch_i]]};
          src_q[src_q_wr%QN] = src_word;
          src_q_wr = src_q_wr + 1;
          if (depth + 1 > src_q_max) src_q_max = depth + 1;
        end
        src_gen_total = src_gen_total + 1;
        src_idx[ch_i] = (src_idx[ch_i] + 1) % WAVE_N;
        src_left[ch_i] = src_left[ch_i] - 1;
        jit = 0;
        if (src_jit_pct > 0) jit = (draw(0) % (src_period[ch_i] * src_jit_pct / 100 + 1));
        src_due[ch_i] = src_due[ch_i] + src_period[ch_i] + jit;
      end
    end
    // pins: the handshake pops, a new head is presented unless a random gap holds valid low
    if (env_in_valid && env_in_ready) src_q_rd = src_q_rd + 1;
    if (!env_in_valid || env_in_ready) begin
      if (src_q_rd != src_q_wr && !(src_gap_pct > 0 && ($unsigned(
              $random(src_seed)
          ) % 100) < src_gap_pct)) begin
        env_in_valid <= 1'b1;
        env_in_chan  <= src_q[src_q_rd%QN][21:19];
        env_in_flags <= src_q[src_q_rd%QN][18:16];
        env_in_data  <= src_q[src_q_rd%QN][15:0];
      end else begin
        env_in_valid <= 1'b0;
        env_in_data  <= $random(src_seed);
        env_in_chan  <= $random(src_seed);
        env_in_flags <= $random(src_seed);
      end
    end
  end
endmodule
