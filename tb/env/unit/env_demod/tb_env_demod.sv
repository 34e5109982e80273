// Unit bench of env_demod (envelope demodulator specification, sections 5.3, 5.4, 7.3 and
// 12.6): u from mac_res_q or 16 x; |u| clamped and registered on ld; v = sat16(rnd(u, 4));
// CORDIC operands I = hil_i_q, Q = sat16(mac_res_q) with go; dem_d the CORDIC result in AMAG
// and the registered |u| otherwise; dem_sat for each clamp with its strobe.
`timescale 1ns / 1ps
module tb_env_demod;
  `include "env_unit.svh"
  logic [1:0] seq_mode_q;
  logic seq_u_src_q, seq_dem_ld_q, seq_cor_go_q, seq_dl_wr_q;
  logic [19:0] mac_res_q, cor_mag_q, dem_d;
  logic [15:0] seq_x_q, hil_i_q, dem_v, dem_cor_i, dem_cor_q;
  logic dem_cor_valid, dem_sat;
  env_demod u_dut (.*);
  logic [19:0] absu_q;
  logic absu_known;
  initial begin
    absu_known   = 0;
    seq_dem_ld_q = 0;
    repeat (2) @(posedge clk);
    #1 rst_n = 1;
    for (int k = 0; k < 30000; k++) begin
      longint u, v, q, au;
      logic cl_u, cl_v, cl_q;
      seq_mode_q = 2'(urand(3));
      seq_u_src_q = urand(2);
      seq_dem_ld_q = urand(3) == 0;
      seq_cor_go_q = urand(4) == 0;
      seq_dl_wr_q = urand(3) == 0;
      mac_res_q = urand(8) == 0 ? (urand(2) ? 20'h80000 : 20'h7FFFF) : 20'($random(seed));
      seq_x_q = urand(8) == 0 ? 16'h8000 : 16'($random(seed));
      hil_i_q = 16'($random(seed));
      cor_mag_q = 20'(urand(524288));
      #1;
      u = seq_u_src_q ? 16 * longint'($signed(seq_x_q)) : longint'($signed(mac_res_q));
      au = u < 0 ? -u : u;
      cl_u = au > 524287;
      if (cl_u) au = 524287;
      v = (u + 8) >>> 4;
      cl_v = v > 32767 || v < -32768;
      if (cl_v) v = v > 0 ? 32767 : -32768;
      q = longint'($signed(mac_res_q));
      cl_q = q > 32767 || q < -32768;
      if (cl_q) q = q > 0 ? 32767 : -32768;
      check(dem_v == 16'(v), $sformatf("dem_v %h, model %h (u %0d)", dem_v, 16'(v), u));
      check(dem_cor_valid == seq_cor_go_q, "dem_cor_valid");
      check(dem_cor_i == hil_i_q, "dem_cor_i");
      check(dem_cor_q == 16'(q), $sformatf("dem_cor_q %h, model %h", dem_cor_q, 16'(q)));
      check(dem_sat == ((seq_dem_ld_q && cl_u) || (seq_dl_wr_q && cl_v) || (seq_cor_go_q && cl_q)),
            $sformatf(
            "dem_sat %b: ld %b/%b wr %b/%b go %b/%b",
            dem_sat,
            seq_dem_ld_q,
            cl_u,
            seq_dl_wr_q,
            cl_v,
            seq_cor_go_q,
            cl_q
            ));
      if (seq_mode_q == 2'd2) check(dem_d == cor_mag_q, "dem_d in AMAG");
      else if (absu_known)
        check(dem_d == absu_q, $sformatf("dem_d %h, model |u| %h", dem_d, absu_q));
      @(posedge clk);
      #1;
      if (seq_dem_ld_q) begin
        absu_q = 20'(au);
        absu_known = 1;
      end
    end
    finish_test("env_demod");
  end
endmodule
