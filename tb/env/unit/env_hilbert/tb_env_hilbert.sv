// Unit bench of env_hilbert (envelope demodulator specification, sections 5.4, 7.2 and 12.5):
// delay-line addresses 31 c + (n - lag) mod 31, the write address 31 c + n mod 31, the pair
// difference older minus newer with each word masked to 0 when n < lag, the tap constants
// h_(2j+1) of the table and the centre value v[n-16] latched in the I-read cycle.
`timescale 1ns / 1ps
module tb_env_hilbert;
  `include "env_unit.svh"
  logic seq_hil_rd_q, seq_hil_i_rd_q;
  logic [2:0] seq_hil_idx_q, seq_chan_q;
  logic [4:0] seq_wp_q, seq_cnt_q;
  logic [15:0] smem_dl_data_a, smem_dl_data_b, hil_i_q;
  logic [7:0] hil_rd_addr_a, hil_rd_addr_b, hil_dl_waddr;
  logic [16:0] hil_diff;
  logic [23:0] hil_coef;
  env_hilbert u_dut (.*);
  logic [15:0] mem[256];
  logic [15:0] i_exp;
  logic i_known;
  int h[8] = '{2643336, 811865, 411207, 224327, 118037, 56365, 24600, 14241};
  assign smem_dl_data_a = mem[hil_rd_addr_a];
  assign smem_dl_data_b = mem[hil_rd_addr_b];
  initial begin
    for (int a = 0; a < 256; a++) mem[a] = a < 248 ? 16'($random(seed)) : 16'd0;
    i_known = 0;
    seq_hil_i_rd_q = 0;
    seq_hil_rd_q = 0;
    repeat (2) @(posedge clk);
    #1 rst_n = 1;
    for (int k = 0; k < 30000; k++) begin
      int n, c, j, kk, la, lb, ea, eb;
      longint da, db;
      n = urand(4) == 0 ? urand(32) : 31 + urand(1000);
      c = urand(8);
      j = urand(8);
      kk = 2 * j + 1;
      seq_chan_q = 3'(c);
      seq_wp_q = 5'(n % 31);
      seq_cnt_q = 5'(n < 31 ? n : 31);
      seq_hil_idx_q = 3'(j);
      seq_hil_rd_q = urand(2);
      seq_hil_i_rd_q = !seq_hil_rd_q && urand(2);
      if (urand(50) == 0) for (int a = 0; a < 248; a++) mem[a] = 16'($random(seed));
      #1;
      check(hil_dl_waddr == 8'(31 * c + n % 31), "write address");
      if (seq_hil_rd_q) begin
        la = 16 + kk;
        lb = 16 - kk;
        ea = 31 * c + ((n - la) % 31 + 31) % 31;
        eb = 31 * c + ((n - lb) % 31 + 31) % 31;
        check(hil_rd_addr_a == 8'(ea) && hil_rd_addr_b == 8'(eb), $sformatf(
              "pair %0d n %0d: addresses %0d %0d, model %0d %0d",
              kk,
              n,
              hil_rd_addr_a,
              hil_rd_addr_b,
              ea,
              eb
              ));
        da = n >= la ? longint'($signed(mem[ea])) : 0;
        db = n >= lb ? longint'($signed(mem[eb])) : 0;
        check(hil_diff == 17'(da - db), $sformatf("diff %0d, model %0d", $signed(hil_diff), da - db
              ));
        check(hil_coef == 24'(h[j]), $sformatf("tap %0d: %0d", kk, hil_coef));
      end
      if (seq_hil_i_rd_q) begin
        ea = 31 * c + ((n - 16) % 31 + 31) % 31;
        check(hil_rd_addr_a == 8'(ea), "centre address");
      end
      if (i_known) check(hil_i_q == i_exp, "hil_i_q");
      @(posedge clk);
      if (seq_hil_i_rd_q) begin
        i_exp   = n >= 16 ? mem[31*c+((n-16)%31+31)%31] : 16'd0;
        i_known = 1;
      end
      #1;
    end
    finish_test("env_hilbert");
  end
endmodule
