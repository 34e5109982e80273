// Unit bench of env_coef_mem (envelope demodulator specification, sections 8.1 and 12.9):
// 120 x 24 words, APB write port, two combinational read ports; index 120..127 reads 0 and is
// never written.
`timescale 1ns / 1ps
module tb_env_coef_mem;
  `include "env_unit.svh"
  logic        regs_cmem_wr_en;
  logic [ 6:0] regs_cmem_addr;
  logic [23:0] regs_cmem_wr_data;
  logic [ 6:0] seq_cmem_addr_q;
  logic [23:0] cmem_rd_data;
  logic [23:0] cmem_apb_data;
  logic [23:0] ref_mem           [120];
  env_coef_mem u_dut (
      .clk              (clk),
      .regs_cmem_wr_en  (regs_cmem_wr_en),
      .regs_cmem_addr   (regs_cmem_addr),
      .regs_cmem_wr_data(regs_cmem_wr_data),
      .seq_cmem_addr_q  (seq_cmem_addr_q),
      .cmem_rd_data     (cmem_rd_data),
      .cmem_apb_data    (cmem_apb_data)
  );
  function automatic logic [23:0] ref_rd(input logic [6:0] a);
    return a < 120 ? ref_mem[a] : 24'd0;
  endfunction
  initial begin
    regs_cmem_wr_en = 1'b0;
    // fill every word, then random writes (some beyond 119) and reads on both ports
    for (int a = 0; a < 120; a++) begin
      regs_cmem_wr_en = 1'b1;
      regs_cmem_addr = 7'(a);
      regs_cmem_wr_data = 24'($random(seed));
      @(posedge clk);
      ref_mem[a] = regs_cmem_wr_data;
      #1;
    end
    for (int k = 0; k < 6000; k++) begin
      regs_cmem_wr_en = urand(3) == 0;
      regs_cmem_addr = 7'(urand(128));
      regs_cmem_wr_data = 24'($random(seed));
      seq_cmem_addr_q = 7'(urand(128));
      #1;
      check(cmem_rd_data == ref_rd(seq_cmem_addr_q), $sformatf("seq read %0d", seq_cmem_addr_q));
      check(cmem_apb_data == ref_rd(regs_cmem_addr), $sformatf("apb read %0d", regs_cmem_addr));
      @(posedge clk);
      if (regs_cmem_wr_en && regs_cmem_addr < 120) ref_mem[regs_cmem_addr] = regs_cmem_wr_data;
      #1;
    end
    finish_test("env_coef_mem");
  end
endmodule
