// Unit bench of env_state_mem (envelope demodulator specification, sections 8.1 and 12.9):
// state array 128 x 20 with write ports A and B (both in one cycle, different words) and one
// read port (port A data: the MAC's registered operand); delay line 248 x 16 with one write and two read ports, index 248..255 reads 0.
`timescale 1ns / 1ps
module tb_env_state_mem;
  `include "env_unit.svh"
  logic [ 6:0] seq_smem_raddr_q;
  logic [19:0] smem_rd_data;
  logic        seq_smem_wr_en;
  logic [ 6:0] seq_smem_waddr;
  logic [19:0] mac_data_e1;
  logic        mac_res_valid_q;
  logic        mac_wr_q;
  logic [ 6:0] mac_waddr_q;
  logic [19:0] mac_res_q;
  logic [ 7:0] hil_rd_addr_a;
  logic [15:0] smem_dl_data_a;
  logic [ 7:0] hil_rd_addr_b;
  logic [15:0] smem_dl_data_b;
  logic        seq_dl_wr_q;
  logic [ 7:0] hil_dl_waddr;
  logic [15:0] dem_v;
  logic [19:0] ref_st           [128];
  logic [15:0] ref_dl           [248];
  env_state_mem u_dut (.*);
  function automatic logic [15:0] dl(input logic [7:0] a);
    return a < 248 ? ref_dl[a] : 16'd0;
  endfunction
  initial begin
    seq_smem_wr_en = 0;
    mac_res_valid_q = 0;
    mac_wr_q = 0;
    seq_dl_wr_q = 0;
    for (int a = 0; a < 128; a++) begin
      seq_smem_wr_en = 1;
      seq_smem_waddr = 7'(a);
      mac_data_e1 = 20'($random(seed));
      if (a < 248) begin
        seq_dl_wr_q = 1;
        hil_dl_waddr = 8'(a);
        dem_v = 16'($random(seed));
      end
      @(posedge clk);
      ref_st[a] = mac_data_e1;
      ref_dl[a] = dem_v;
      #1;
    end
    seq_smem_wr_en = 0;
    for (int a = 128; a < 248; a++) begin
      hil_dl_waddr = 8'(a);
      dem_v = 16'($random(seed));
      @(posedge clk);
      ref_dl[a] = dem_v;
      #1;
    end
    for (int k = 0; k < 8000; k++) begin
      seq_smem_wr_en = urand(2) == 1;
      seq_smem_waddr = 7'(urand(128));
      mac_data_e1 = 20'($random(seed));
      mac_res_valid_q = urand(2) == 1;
      mac_wr_q = urand(3) != 0;
      mac_waddr_q = 7'(urand(128));
      if (mac_waddr_q == seq_smem_waddr) mac_waddr_q = mac_waddr_q + 7'd1;
      mac_res_q = 20'($random(seed));
      seq_dl_wr_q = urand(2) == 1;
      hil_dl_waddr = 8'(urand(248));
      dem_v = 16'($random(seed));
      seq_smem_raddr_q = 7'(urand(128));
      hil_rd_addr_a = 8'(urand(256));
      hil_rd_addr_b = 8'(urand(256));
      #1;
      check(smem_rd_data == ref_st[seq_smem_raddr_q], "state read");
      check(smem_dl_data_a == dl(hil_rd_addr_a), "delay-line read A");
      check(smem_dl_data_b == dl(hil_rd_addr_b), "delay-line read B");
      @(posedge clk);
      if (seq_smem_wr_en) ref_st[seq_smem_waddr] = mac_data_e1;
      if (mac_res_valid_q && mac_wr_q) ref_st[mac_waddr_q] = mac_res_q;
      if (seq_dl_wr_q) ref_dl[hil_dl_waddr] = dem_v;
      #1;
    end
    finish_test("env_state_mem");
  end
endmodule
