// Concurrent-SVA twin of formal/env_fifo_props.sv: env_in and env_out with their storage under
// random offers, pops and sink ready, with env_infifo_chk, env_outfifo_chk and env_stream_chk
// bound (level, ready, no drop at the input, drop pulse at the output, valid and payload hold).
`timescale 1ns / 1ps
module tb_env_formal_sva_fifo;
  `include "env_unit.svh"
  logic env_in_valid = 0, env_in_ready, seq_pop = 0, in_valid_q, in_mem_wr_en;
  logic [15:0] env_in_data = 0, in_data_q;
  logic [2:0]
      env_in_chan = 0, env_in_flags = 0, in_chan_q, in_flags_q, in_mem_wr_addr, in_mem_rd_addr;
  logic [3:0] in_level_q, out_level_q;
  logic [21:0] in_mem_wr_data, imem_rd_data, out_mem_wr_data, omem_rd_data;
  logic dec_valid_q = 0, env_out_ready = 0, env_out_valid, out_mem_wr_en;
  logic [2:0] dec_chan_q = 0, dec_flags_q = 0, env_out_chan, env_out_flags, out_mem_wr_addr;
  logic [2:0] out_mem_rd_addr;
  logic [15:0] dec_data_q = 0, env_out_data;
  logic [7:0] out_drop_q;
  env_in u_in (.*);
  env_fifo_mem u_imem (
      .clk(clk),
      .mem_wr_en(in_mem_wr_en),
      .mem_wr_addr(in_mem_wr_addr),
      .mem_wr_data(in_mem_wr_data),
      .mem_rd_addr(in_mem_rd_addr),
      .fmem_rd_data(imem_rd_data)
  );
  env_out u_out (.*);
  env_fifo_mem u_omem (
      .clk(clk),
      .mem_wr_en(out_mem_wr_en),
      .mem_wr_addr(out_mem_wr_addr),
      .mem_wr_data(out_mem_wr_data),
      .mem_rd_addr(out_mem_rd_addr),
      .fmem_rd_data(omem_rd_data)
  );
  bind env_in env_infifo_chk u_chk (.*);
  bind env_out env_outfifo_chk u_chk (.*);
  bind env_out env_stream_chk u_schk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(env_out_valid),
      .ready(env_out_ready),
      .data (env_out_data),
      .chan (env_out_chan),
      .flags(env_out_flags)
  );
  initial begin
    repeat (2) @(posedge clk);
    #1 rst_n = 1;
    for (int k = 0; k < 30000; k++) begin
      env_in_valid = urand(100) < ((k / 2000) % 2 ? 80 : 30);
      {env_in_flags, env_in_chan, env_in_data} = 22'($random(seed));
      seq_pop = in_valid_q && urand(100) < ((k / 2000) % 2 ? 20 : 70);
      dec_valid_q = urand(100) < ((k / 3000) % 2 ? 70 : 20);
      {dec_flags_q, dec_chan_q, dec_data_q} = 22'($random(seed));
      if (!(env_out_valid && !env_out_ready)) env_out_ready = urand(100) < 50;
      else env_out_ready = urand(100) < 50;
      check(1'b1, "cycle");
      if (k == 20000) begin
        #2 rst_n = 0;
        seq_pop = 0;
        @(posedge clk);
        #3 rst_n = 1;
      end
      @(posedge clk);
      #1;
    end
    finish_test("formal_sva_fifo");
  end
endmodule
