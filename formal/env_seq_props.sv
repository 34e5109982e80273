// Formal property wrapper of env_seq (envelope demodulator specification, sections 6.2, 7.1 and
// 12.3): the sequencer never takes a sample before the previous one has written its state: a
// sum with a write tag whose last op issues in cycle k writes in k + 5, so a take in cycle c
// needs no such op in cycles c - 4 .. c; and the ops of a sum are consecutive. Settings as the
// register bank allows them (MODE 0..2, NBP 0..4, NLP 0..2). The concurrent-SVA twin is
// tb/checkers/env_seq_chk.sv.
module env_seq_props (
    input logic        clk,
    input logic        rst_n,
    input logic        in_valid_q,
    input logic [15:0] in_data_q,
    input logic [ 2:0] in_chan_q,
    input logic [ 2:0] in_flags_q,
    input logic [ 7:0] regs_en,
    input logic [ 7:0] regs_start,
    input logic [15:0] regs_mode,
    input logic [15:0] regs_prof,
    input logic [23:0] regs_nbp,
    input logic [15:0] regs_nlp,
    input logic [47:0] regs_dm1,
    input logic [39:0] regs_shift,
    input logic [19:0] mac_res_q,
    input logic        mac_res_valid_q,
    input logic        mac_sat_q,
    input logic [19:0] dem_d,
    input logic        dem_sat,
    input logic        cor_sat_q,
    input logic        cor_valid_q
);
  `include "env_defs.vh"
  logic seq_pop, seq_op_valid_q, seq_op_first_q, seq_op_last_q, seq_op_neg_q, seq_op_dzero_q;
  logic seq_op_wr_q, seq_smem_wr_en, seq_hil_rd_q, seq_hil_i_rd_q, seq_dl_wr_q, seq_u_src_q;
  logic seq_dem_ld_q, seq_cor_go_q, seq_fin_valid_q, seq_fin_sat_q, seq_fin_gap_q;
  logic seq_fin_restart_q, seq_busy_q;
  logic [1:0] seq_op_csel_q, seq_mode_q, seq_prof_q;
  logic [2:0] seq_op_dsel_q, seq_hil_idx_q, seq_chan_q, seq_fin_chan_q;
  logic [6:0] seq_op_waddr_q, seq_cmem_addr_q, seq_smem_raddr_q, seq_smem_waddr;
  logic [4:0] seq_wp_q, seq_cnt_q, seq_fin_shift_q;
  logic [15:0] seq_x_q;
  logic [19:0] seq_fin_data_q;
  logic [ 5:0] seq_fin_dm1_q;
  env_seq u_dut (.*);

  logic wr_now, take;
  logic [3:0] wr_hist_q;
  logic in_sum_q;
  assign wr_now = seq_op_valid_q && seq_op_last_q && seq_op_wr_q;
  assign take   = seq_pop && in_valid_q;
  logic past_valid;
  initial past_valid = 1'b0;
  always_ff @(posedge clk) past_valid <= 1'b1;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_hist_q <= 4'd0;
      in_sum_q  <= 1'b0;
    end else begin
      wr_hist_q <= {wr_hist_q[2:0], wr_now};
      if (seq_op_valid_q) in_sum_q <= !seq_op_last_q;
    end
  end

  genvar c;
  generate
    for (c = 0; c < 8; c = c + 1) begin : g_cfg
      always_comb begin
        assume (regs_mode[2*c+:2] != 2'd3);
        assume (regs_nbp[3*c+:3] <= 3'd4);
        assume (regs_nlp[2*c+:2] != 2'd3);
        assume (regs_shift[5*c+:5] <= 5'd25);
      end
    end
  endgenerate
  always_comb if (!past_valid) assume (!rst_n);

  p_take_after_write :
  assert property (@(posedge clk) !(rst_n && take) || (!wr_now && wr_hist_q == 4'd0));
  p_sum_consecutive :
  assert property (@(posedge clk) !(rst_n && in_sum_q) || (seq_op_valid_q && !seq_op_first_q));

  // ------------------------------------------------------------ lemmas (proved as well)
  // the sample registers hold a legal configuration and the cycle counter stays within E
  l_state :
  assert property (@(posedge clk) !rst_n || (u_dut.seq_state_q != 2'd3));
  l_cyc :
  assert property (@(posedge clk) !(rst_n && u_dut.seq_state_q == 2'd2) ||
      (u_dut.seq_cyc_q <= u_dut.seq_e));
  l_cfg :
  assert property (@(posedge clk) !rst_n || u_dut.seq_state_q == 2'd0 ||
      (u_dut.seq_nbp_q <= 3'd4 && u_dut.seq_nlp_q != 2'd3 && seq_mode_q != 2'd3));
endmodule
