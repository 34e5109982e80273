// Unit bench of env_fifo_mem (envelope demodulator specification, section 12.1): write at the
// edge, combinational read, against an array; random addresses and enables.
`timescale 1ns / 1ps
module tb_env_fifo_mem;
  `include "env_unit.svh"
  logic        mem_wr_en;
  logic [ 2:0] mem_wr_addr;
  logic [21:0] mem_wr_data;
  logic [ 2:0] mem_rd_addr;
  logic [21:0] fmem_rd_data;
  logic [21:0] ref_mem      [8];
  logic [ 7:0] written;
  env_fifo_mem #(
      .DEPTH(8),
      .AW   (3),
      .WIDTH(22)
  ) u_dut (
      .clk         (clk),
      .mem_wr_en   (mem_wr_en),
      .mem_wr_addr (mem_wr_addr),
      .mem_wr_data (mem_wr_data),
      .mem_rd_addr (mem_rd_addr),
      .fmem_rd_data(fmem_rd_data)
  );
  initial begin
    written   = 8'd0;
    mem_wr_en = 1'b0;
    for (int k = 0; k < 4000; k++) begin
      mem_wr_en   = urand(2) == 1;
      mem_wr_addr = 3'(urand(8));
      mem_wr_data = 22'($random(seed));
      mem_rd_addr = 3'(urand(8));
      #1;
      if (written[mem_rd_addr])
        check(fmem_rd_data == ref_mem[mem_rd_addr], $sformatf("read %0d", mem_rd_addr));
      @(posedge clk);
      if (mem_wr_en) begin
        ref_mem[mem_wr_addr] = mem_wr_data;
        written[mem_wr_addr] = 1'b1;
      end
      #1;
      // combinational read of the word just written
      mem_rd_addr = mem_wr_addr;
      mem_wr_en   = 1'b0;
      #1;
      if (written[mem_rd_addr]) check(fmem_rd_data == ref_mem[mem_rd_addr], "read after write");
    end
    finish_test("env_fifo_mem");
  end
endmodule
