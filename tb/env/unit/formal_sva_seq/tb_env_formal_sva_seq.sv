// Concurrent-SVA twin of formal/env_seq_props.sv: env_seq with random legal settings (changed
// with the channels stopped), random enables and a random input head, with env_seq_chk bound
// (no take before the previous sample's last state write, sums consecutive).
`timescale 1ns / 1ps
module tb_env_formal_sva_seq;
  `include "env_unit.svh"
  logic in_valid_q = 0, seq_pop;
  logic [15:0] in_data_q = 0;
  logic [2:0] in_chan_q = 0, in_flags_q = 0;
  logic [7:0] regs_en = 0, regs_start = 0;
  logic [15:0] regs_mode = 0, regs_prof = 0, regs_nlp = 0;
  logic [23:0] regs_nbp = 0;
  logic [47:0] regs_dm1 = 0;
  logic [39:0] regs_shift = 0;
  logic [19:0] mac_res_q = 0, dem_d = 0;
  logic mac_res_valid_q = 0, mac_sat_q = 0, dem_sat = 0, cor_sat_q = 0, cor_valid_q = 0;
  logic seq_op_valid_q, seq_op_first_q, seq_op_last_q, seq_op_neg_q, seq_op_dzero_q, seq_op_wr_q;
  logic [1:0] seq_op_csel_q, seq_mode_q, seq_prof_q;
  logic [2:0] seq_op_dsel_q, seq_hil_idx_q, seq_chan_q, seq_fin_chan_q;
  logic [6:0] seq_op_waddr_q, seq_cmem_addr_q, seq_smem_raddr_q, seq_smem_waddr;
  logic seq_smem_wr_en, seq_hil_rd_q, seq_hil_i_rd_q, seq_dl_wr_q, seq_u_src_q, seq_dem_ld_q;
  logic seq_cor_go_q, seq_fin_valid_q, seq_fin_sat_q, seq_fin_gap_q, seq_fin_restart_q, seq_busy_q;
  logic [4:0] seq_wp_q, seq_cnt_q, seq_fin_shift_q;
  logic [15:0] seq_x_q;
  logic [19:0] seq_fin_data_q;
  logic [ 5:0] seq_fin_dm1_q;
  env_seq u_dut (.*);
  bind env_seq env_seq_chk u_chk (.*);
  int takes = 0;
  initial begin
    repeat (2) @(posedge clk);
    #1 rst_n = 1;
    for (int k = 0; k < 40000; k++) begin
      regs_start = 0;
      if (k % 4000 == 0) regs_en = 0;
      if (k % 4000 == 50) begin
        for (int c = 0; c < 8; c++) begin
          regs_mode[2*c+:2]  = 2'(urand(3));
          regs_prof[2*c+:2]  = 2'(urand(4));
          regs_nbp[3*c+:3]   = 3'(urand(5));
          regs_nlp[2*c+:2]   = 2'(urand(3));
          regs_dm1[6*c+:6]   = 6'(urand(64));
          regs_shift[5*c+:5] = 5'(urand(26));
        end
        regs_en = 8'($random(seed));
        regs_start = regs_en;
      end
      if (!in_valid_q || seq_pop) begin
        in_valid_q = urand(100) < ((k / 4000) % 2 ? 95 : 10);
        {in_flags_q, in_chan_q, in_data_q} = 22'($random(seed));
      end
      {mac_res_valid_q, mac_sat_q, dem_sat, cor_sat_q, cor_valid_q} = 5'($random(seed));
      mac_res_q = 20'($random(seed));
      dem_d = 20'($random(seed));
      #1;
      if (seq_pop) takes++;
      check(1'b1, "cycle");
      @(posedge clk);
      #1;
    end
    check(takes > 1000, $sformatf("takes %0d", takes));
    finish_test("formal_sva_seq");
  end
endmodule
