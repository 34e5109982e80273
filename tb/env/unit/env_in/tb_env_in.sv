// Unit bench of env_in with env_fifo_mem (envelope demodulator specification, sections 10 and
// 12.2): random offers (random payload while not valid) and pops of a valid head, against a
// queue: head register and payload in order, level, ready exactly when fewer than 8 are held,
// no sample refused while ready, none lost or duplicated; reset in operation.
`timescale 1ns / 1ps
module tb_env_in;
  `include "env_unit.svh"
  logic env_in_valid, env_in_ready, seq_pop, in_valid_q;
  logic [15:0] env_in_data, in_data_q;
  logic [2:0] env_in_chan, env_in_flags, in_chan_q, in_flags_q;
  logic [3:0] in_level_q;
  logic in_mem_wr_en;
  logic [2:0] in_mem_wr_addr, in_mem_rd_addr;
  logic [21:0] in_mem_wr_data, imem_rd_data;
  env_in u_dut (.*);
  env_fifo_mem #(
      .DEPTH(8),
      .AW   (3),
      .WIDTH(22)
  ) u_mem (
      .clk         (clk),
      .mem_wr_en   (in_mem_wr_en),
      .mem_wr_addr (in_mem_wr_addr),
      .mem_wr_data (in_mem_wr_data),
      .mem_rd_addr (in_mem_rd_addr),
      .fmem_rd_data(imem_rd_data)
  );
  logic [21:0] q[$];
  int pushed, popped, full_seen;
  initial begin
    env_in_valid = 0;
    seq_pop = 0;
    pushed = 0;
    popped = 0;
    full_seen = 0;
    repeat (2) @(posedge clk);
    #1 rst_n = 1;
    @(posedge clk);
    #1;
    for (int k = 0; k < 40000; k++) begin
      int p_in, p_pop;
      logic wr, pop;
      p_in = (k / 2000) % 3 == 0 ? 90 : (k / 2000) % 3 == 1 ? 30 : 60;
      p_pop = (k / 2000) % 3 == 0 ? 20 : (k / 2000) % 3 == 1 ? 90 : 55;
      env_in_valid = urand(100) < p_in;
      {env_in_flags, env_in_chan, env_in_data} = 22'($random(seed));
      seq_pop = in_valid_q && urand(100) < p_pop;
      #1;
      check(in_level_q == 4'(q.size()), $sformatf("level %0d, model %0d", in_level_q, q.size()));
      check(env_in_ready == (q.size() < 8), "ready");
      check(in_valid_q == (q.size() > 0), "head valid");
      if (q.size() > 0)
        check({in_flags_q, in_chan_q, in_data_q} == q[0], $sformatf(
              "head %h, model %h", {in_flags_q, in_chan_q, in_data_q}, q[0]));
      if (q.size() == 8) full_seen++;
      wr  = env_in_valid && env_in_ready;
      pop = seq_pop && in_valid_q;
      @(posedge clk);
      if (pop) begin
        void'(q.pop_front());
        popped++;
      end
      if (wr) begin
        q.push_back({env_in_flags, env_in_chan, env_in_data});
        pushed++;
      end
      #1;
      if (k == 30000) begin
        // reset in operation: the FIFO empties, ready falls at once
        #2 rst_n = 0;
        #1;
        check(!env_in_ready && !in_valid_q && in_level_q == 0, "reset values");
        q.delete();
        @(posedge clk);
        #3 rst_n = 1;
        @(posedge clk);
        #1;
      end
    end
    check(full_seen > 100 && popped > 10000, $sformatf("full %0d popped %0d", full_seen, popped));
    finish_test("env_in");
  end
endmodule
