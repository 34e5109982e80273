// Unit bench of env_out with env_fifo_mem (envelope demodulator specification, section 10):
// random outputs of env_dec and random sink ready against a queue: an output offered at 8 held
// is dropped (even if the head leaves at that edge) with its channel's drop pulse at the next
// edge and GAP on that channel's next written output; order, payload hold, level, valid.
`timescale 1ns / 1ps
module tb_env_out;
  `include "env_unit.svh"
  logic dec_valid_q, env_out_ready, env_out_valid;
  logic [2:0] dec_chan_q, dec_flags_q, env_out_chan, env_out_flags;
  logic [15:0] dec_data_q, env_out_data;
  logic [7:0] out_drop_q;
  logic [3:0] out_level_q;
  logic out_mem_wr_en;
  logic [2:0] out_mem_wr_addr, out_mem_rd_addr;
  logic [21:0] out_mem_wr_data, omem_rd_data;
  env_out u_dut (.*);
  env_fifo_mem #(
      .DEPTH(8),
      .AW   (3),
      .WIDTH(22)
  ) u_mem (
      .clk         (clk),
      .mem_wr_en   (out_mem_wr_en),
      .mem_wr_addr (out_mem_wr_addr),
      .mem_wr_data (out_mem_wr_data),
      .mem_rd_addr (out_mem_rd_addr),
      .fmem_rd_data(omem_rd_data)
  );
  logic [21:0] q[$];
  logic [7:0] gap, drop_exp;
  int drops, written;
  initial begin
    dec_valid_q = 0;
    env_out_ready = 0;
    gap = 0;
    drop_exp = 0;
    drops = 0;
    written = 0;
    repeat (2) @(posedge clk);
    #1 rst_n = 1;
    for (int k = 0; k < 40000; k++) begin
      int p_in, p_rd;
      logic wr, pop, full;
      p_in = (k / 3000) % 2 ? 70 : 25;
      p_rd = (k / 3000) % 2 ? 30 : 80;
      dec_valid_q = urand(100) < p_in;
      {dec_flags_q, dec_chan_q, dec_data_q} = 22'($random(seed));
      env_out_ready = urand(100) < p_rd;
      #1;
      check(out_level_q == 4'(q.size()), $sformatf("level %0d, model %0d", out_level_q, q.size()));
      check(env_out_valid == (q.size() > 0), "valid");
      if (q.size() > 0)
        check({env_out_flags, env_out_chan, env_out_data} == q[0], $sformatf(
              "head %h, model %h", {env_out_flags, env_out_chan, env_out_data}, q[0]));
      check(out_drop_q == drop_exp, $sformatf("drop pulse %b, model %b", out_drop_q, drop_exp));
      full = q.size() == 8;
      wr   = dec_valid_q && !full;
      pop  = env_out_valid && env_out_ready;
      @(posedge clk);
      drop_exp = 0;
      if (pop) void'(q.pop_front());
      if (dec_valid_q && full) begin
        drop_exp[dec_chan_q] = 1'b1;
        gap[dec_chan_q] = 1'b1;
        drops++;
      end else if (wr) begin
        q.push_back({dec_flags_q | {1'b0, gap[dec_chan_q], 1'b0}, dec_chan_q, dec_data_q});
        gap[dec_chan_q] = 1'b0;
        written++;
      end
      #1;
    end
    check(drops > 500 && written > 5000, $sformatf("drops %0d written %0d", drops, written));
    finish_test("env_out");
  end
endmodule
