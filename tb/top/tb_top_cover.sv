// Functional cover points of the top-level test plan (doc/testplan.rst, section "Cover points"),
// bound to usp_top in the Verilator build. Each cover property is counted by --coverage-user;
// the coverage target fails when one of them is never hit. The instruction-set points watch the
// word in D and the FU flags, so they count what the engine executed, not what was loaded.
module usp_top_cover (
    input logic         clk,
    input logic         rst_n,
    input logic         rsync_rst_n,
    input logic         enable,
    input logic         frame_tick,
    input logic [  3:0] cfg_channels,
    input logic [ 31:0] cfg_frame_stride,
    input logic [  2:0] ctrl_state,
    input logic         ctrl_fetch_start,
    input logic         ctrl_fetch_close,
    input logic         ctrl_load_start,
    input logic         axrd_fetch_done,
    input logic         axrd_fetch_err,
    input logic         result_valid,
    input logic         result_frame_bad,
    input logic         result_sat,
    input logic [  3:0] status_err_code,
    input logic         status_overrun,
    input logic         status_wr_err,
    input logic         status_rd_fault,
    input logic         axrd_stray,
    input logic         ctrl_obank_sel,
    input logic         ctrl_drain_start,
    input logic [  1:0] axwr_bank_busy,
    input logic [ 31:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic [  1:0] m_axi_rresp,
    input logic [  3:0] m_axi_rid,
    input logic         m_axi_rlast,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready,
    input logic         m_axi_wvalid,
    input logic [  1:0] m_axi_bresp,
    input logic [  3:0] m_axi_bid,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic         ctrl_seq_start,
    input logic [159:0] seq_ir_d,
    input logic [  8:0] seq_pc_d,
    input logic         seq_valid_d,
    input logic [ 17:0] top_sel_d,
    input logic [  8:0] top_wsrc_d,
    input logic [  5:0] xrd_in_en_d,
    input logic [  2:0] xwr_wp_en_d,
    input logic [  1:0] top_mac0_acc_d,
    input logic         top_mac0_src_d,
    input logic [  1:0] top_mac0_ptr_d,
    input logic         top_mac0_cap_d,
    input logic [  4:0] top_mac0_shift_d,
    input logic [  1:0] top_mac1_acc_d,
    input logic         top_mac1_src_d,
    input logic [  1:0] top_mac1_ptr_d,
    input logic         top_mac1_cap_d,
    input logic [  4:0] top_mac1_shift_d,
    input logic [  3:0] top_alu_op_d,
    input logic [  1:0] top_alu_am_d,
    input logic [  5:0] ldr_rsz,
    input logic [  4:0] top_rstep_d,
    input logic [ 19:0] top_ra_d,
    input logic [ 14:0] top_wdst_d,
    input logic [  4:0] rot_rrb_q,
    input logic         mac0_sat_q,
    input logic         mac1_sat_q,
    input logic         alu_sat_q
);
  `include "usp_defs.vh"

  logic       cov_tick_q;
  logic       cov_tick_rise;
  logic       cov_ar_hs;
  logic       cov_r_hs;
  logic       cov_b_hs;
  logic       cov_r_expect_last;
  logic [7:0] cov_r_len_q;
  logic [7:0] cov_r_beat_q;
  logic       cov_rd_frame_q;  // the outstanding read burst is a frame fetch (16 beats, RUN)

  // History across a reset: sampled on every clock edge whatever rst_n does, so that a reset
  // can be related to the state it interrupted. Cleared once at time zero (bench code only).
  logic [2:0] cov_state_hist_q;
  logic       cov_wvalid_hist_q;
  logic       cov_result_seen_q;
  logic       cov_load_seen_q;
  initial begin
    cov_state_hist_q  = USP_ST_IDLE;
    cov_wvalid_hist_q = 1'b0;
    cov_result_seen_q = 1'b0;
    cov_load_seen_q   = 1'b0;
  end
  always @(posedge clk) begin
    cov_state_hist_q  <= ctrl_state;
    cov_wvalid_hist_q <= m_axi_wvalid;
    if (rsync_rst_n && result_valid) cov_result_seen_q <= 1'b1;
    if (rsync_rst_n && ctrl_load_start) cov_load_seen_q <= 1'b1;
  end

  assign cov_tick_rise = frame_tick && !cov_tick_q;
  assign cov_ar_hs = m_axi_arvalid && m_axi_arready;
  assign cov_r_hs = m_axi_rvalid && m_axi_rready;
  assign cov_b_hs = m_axi_bvalid && m_axi_bready;
  assign cov_r_expect_last = (cov_r_beat_q == cov_r_len_q);

  always @(posedge clk or negedge rsync_rst_n) begin
    if (!rsync_rst_n) begin
      cov_tick_q     <= 1'b0;
      cov_r_len_q    <= 8'd0;
      cov_r_beat_q   <= 8'd0;
      cov_rd_frame_q <= 1'b0;
    end else begin
      cov_tick_q <= frame_tick;
      if (cov_ar_hs) begin
        cov_r_len_q    <= m_axi_arlen;
        cov_r_beat_q   <= 8'd0;
        cov_rd_frame_q <= (ctrl_state == USP_ST_RUN || ctrl_state == USP_ST_ARMED);
      end else if (cov_r_hs) begin
        cov_r_beat_q <= cov_r_beat_q + 8'd1;
      end
    end
  end

  // ------------------------------------------------------------ ticks (section 9)
  c_tick_in_load :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      cov_tick_rise && ctrl_state == USP_ST_LOAD);
  c_tick_dropped_in_run :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      cov_tick_rise && ctrl_state == USP_ST_RUN);
  c_tick_at_result :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      cov_tick_rise && result_valid && ctrl_state == USP_ST_ARMED);
  c_tick_in_idle :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      cov_tick_rise && ctrl_state == USP_ST_IDLE);
  c_tick_in_error :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      cov_tick_rise && ctrl_state == USP_ST_ERROR);
  c_overrun_set :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) $rose(status_overrun));

  // ------------------------------------------------------------ read budget and fetch errors
  // Last beat in the last cycle of the budget: done rises in the judging cycle (good).
  c_budget_last_good :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) ctrl_fetch_close && $rose(
      axrd_fetch_done
  ) && !axrd_fetch_err);
  // Last beat one cycle too late: it arrives in the judging cycle itself (bad).
  c_budget_last_late :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      ctrl_fetch_close && cov_r_hs && cov_r_expect_last && !axrd_fetch_done);
  c_fetch_err :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) $rose(axrd_fetch_err));
  c_frame_r_slverr :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      cov_rd_frame_q && cov_r_hs && m_axi_rresp == USP_AXI_RESP_SLVERR);
  c_frame_r_decerr :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      cov_rd_frame_q && cov_r_hs && m_axi_rresp == USP_AXI_RESP_DECERR);
  c_frame_r_exokay :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      cov_rd_frame_q && cov_r_hs && m_axi_rresp == USP_AXI_RESP_EXOKAY);
  c_frame_r_rid :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      cov_rd_frame_q && cov_r_hs && m_axi_rid != 4'd0);
  c_frame_rlast_early :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      cov_rd_frame_q && cov_r_hs && m_axi_rlast && !cov_r_expect_last);
  c_frame_rlast_missing :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      cov_rd_frame_q && cov_r_hs && !m_axi_rlast && cov_r_expect_last);
  c_result_bad :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) result_valid && result_frame_bad);
  c_result_good :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) result_valid && !result_frame_bad);

  // ------------------------------------------------------------ results, writes, loader
  c_result_sat :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) result_valid && result_sat);
  c_b_error :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      cov_b_hs && (m_axi_bresp != USP_AXI_RESP_OKAY || m_axi_bid != 4'd0));
  c_wr_err_set :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) $rose(status_wr_err));
  // A loader burst shortened so that it ends exactly at a 4 KB boundary.
  c_load_4k_split :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      cov_ar_hs && ctrl_state == USP_ST_LOAD && m_axi_arlen != 8'd15 &&
      ({20'd0, m_axi_araddr[11:0]} + ({24'd0, m_axi_arlen} + 32'd1) * 32'd4) == 32'd4096);

  // ------------------------------------------------------------ configuration (section 3)
  c_cfg_one_channel :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      ctrl_state == USP_ST_CONFIG && cfg_channels == 4'd1);
  c_cfg_eight_channels :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      ctrl_state == USP_ST_CONFIG && cfg_channels == 4'd8);
  c_cfg_stride_zero :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      ctrl_state == USP_ST_CONFIG && cfg_frame_stride == 32'd0);

  // ------------------------------------------------------------ error codes (section 8)
  c_err_cfg :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      ctrl_state == USP_ST_ERROR && status_err_code == USP_ERR_CFG);
  c_err_header :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      ctrl_state == USP_ST_ERROR && status_err_code == USP_ERR_HEADER);
  c_err_load_bus :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      ctrl_state == USP_ST_ERROR && status_err_code == USP_ERR_LOAD_BUS);
  c_err_link :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      ctrl_state == USP_ST_ERROR && status_err_code == USP_ERR_LINK);
  c_err_reg :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      ctrl_state == USP_ST_ERROR && status_err_code == USP_ERR_REG);
  c_err_unit :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      ctrl_state == USP_ST_ERROR && status_err_code == USP_ERR_UNIT);
  c_err_end :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      ctrl_state == USP_ST_ERROR && status_err_code == USP_ERR_END);
  c_err_op :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      ctrl_state == USP_ST_ERROR && status_err_code == USP_ERR_OP);
  c_err_wconf :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      ctrl_state == USP_ST_ERROR && status_err_code == USP_ERR_WCONF);
  c_err_loop :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      ctrl_state == USP_ST_ERROR && status_err_code == USP_ERR_LOOP);
  c_err_rot :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      ctrl_state == USP_ST_ERROR && status_err_code == USP_ERR_ROT);
  c_err_held_after_fall :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      ctrl_state == USP_ST_IDLE && !enable && status_err_code != USP_ERR_NONE);

  // ------------------------------------------------------------ enable (section 9)
  c_stop_from_run :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) $past(
      ctrl_state
  ) == USP_ST_RUN && ctrl_state == USP_ST_STOPPING);
  c_stop_from_armed :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) $past(
      ctrl_state
  ) == USP_ST_ARMED && ctrl_state == USP_ST_STOPPING);
  c_stop_from_load :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) $past(
      ctrl_state
  ) == USP_ST_LOAD && ctrl_state == USP_ST_STOPPING);
  c_stopping_to_idle :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) $past(
      ctrl_state
  ) == USP_ST_STOPPING && ctrl_state == USP_ST_IDLE);
  c_error_to_idle :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) $past(
      ctrl_state
  ) == USP_ST_ERROR && ctrl_state == USP_ST_IDLE);
  c_overrun_held_in_idle :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      ctrl_state == USP_ST_IDLE && status_overrun);
  c_sticky_cleared_on_config :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) ctrl_state == USP_ST_CONFIG && $fell(
      status_overrun
  ));

  // ------------------------------------------------------------ stray beats, drains (6.8, 9)
  c_stray_beat :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) axrd_stray);
  c_rd_fault_set :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) $rose(status_rd_fault));
  c_rd_fault_cleared_on_config :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) ctrl_state == USP_ST_CONFIG && $fell(
      status_rd_fault
  ));
  c_late_drain :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      ctrl_seq_start && axwr_bank_busy[ctrl_obank_sel]);
  c_drain_third :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) ctrl_drain_start && &axwr_bank_busy);

  // ------------------------------------------------------------ reset in operation
  c_reset_in_load :
  cover property (@(posedge clk) !rst_n && cov_load_seen_q && cov_state_hist_q == USP_ST_LOAD);
  c_reset_in_run :
  cover property (@(posedge clk) !rst_n && cov_result_seen_q && cov_state_hist_q == USP_ST_RUN);
  c_reset_in_write_burst :
  cover property (@(posedge clk) !rst_n && cov_result_seen_q && cov_wvalid_hist_q);

  // ------------------------------------------------------------ instruction set at the top level
  // Hit by the constrained-random programs (tb/top/rand_tests.txt); sections 4.4 to 4.9.
  logic [ 3:0] cov_alu_op_e1_q;  // op of the instruction in ALU E1
  logic [ 3:0] cov_alu_op_e2_q;  // op whose flag alu_sat_q shows (the cycle after E1)
  logic        cov_loop_vld_q;  // enclosing-loop candidate: the last LOOP not inside another
  logic [ 8:0] cov_loop_pc_q;
  logic [ 8:0] cov_loop_end_q;
  logic        cov_loop_d;
  logic        cov_loop_inner_d;
  logic [ 8:0] cov_loop_end_d;
  logic [ 9:0] cov_loop_cnt_d;
  logic [23:0] cov_rd_link_d;  // read link 4*input + port in use (section 4.9 layout)
  logic [ 8:0] cov_wr_link_d;  // write link 3*port + fu in use
  logic [ 3:0] cov_rd_port_d;
  logic        cov_mac0_coef_d;
  logic        cov_mac1_coef_d;
  logic        cov_cap_other_d;

  assign cov_loop_d = seq_valid_d &&
      seq_ir_d[USP_F_SEQ_LSB+USP_F_SEQ_OP_OFS+:USP_F_SEQ_OP_W] == USP_SEQ_LOOP;
  assign cov_loop_end_d = seq_ir_d[USP_F_SEQ_LSB+USP_F_SEQ_END_OFS+:USP_F_SEQ_END_W];
  assign cov_loop_cnt_d = seq_ir_d[USP_F_SEQ_LSB+USP_F_SEQ_CNT_OFS+:USP_F_SEQ_CNT_W];
  assign cov_loop_inner_d = cov_loop_d && cov_loop_vld_q && seq_pc_d > cov_loop_pc_q &&
      seq_pc_d <= cov_loop_end_q;
  assign cov_mac0_coef_d = top_mac0_acc_d != USP_ACC_HOLD && top_mac0_src_d == USP_MSRC_COEF;
  assign cov_mac1_coef_d = top_mac1_acc_d != USP_ACC_HOLD && top_mac1_src_d == USP_MSRC_COEF;
  assign cov_cap_other_d = (top_mac0_cap_d && top_mac0_shift_d != 5'd15 &&
                            top_mac0_shift_d != 5'd20) ||
      (top_mac1_cap_d && top_mac1_shift_d != 5'd15 && top_mac1_shift_d != 5'd20);

  always_comb begin
    integer i;
    integer p;
    cov_rd_port_d = 4'd0;
    for (i = 0; i < 6; i = i + 1) begin
      for (p = 0; p < 4; p = p + 1) begin
        cov_rd_link_d[4*i+p] = xrd_in_en_d[i] && top_sel_d[3*i+:3] == 3'(p + 1);
        if (cov_rd_link_d[4*i+p]) cov_rd_port_d[p] = 1'b1;
      end
    end
    for (i = 0; i < 3; i = i + 1) begin
      for (p = 0; p < 3; p = p + 1) begin
        cov_wr_link_d[3*i+p] = xwr_wp_en_d[i] && top_wsrc_d[3*i+:3] == 3'(p + 1);
      end
    end
  end

  always @(posedge clk or negedge rsync_rst_n) begin
    if (!rsync_rst_n) begin
      cov_alu_op_e1_q <= USP_ALU_NOP;
      cov_alu_op_e2_q <= USP_ALU_NOP;
      cov_loop_vld_q  <= 1'b0;
      cov_loop_pc_q   <= 9'd0;
      cov_loop_end_q  <= 9'd0;
    end else begin
      cov_alu_op_e1_q <= seq_valid_d ? top_alu_op_d : USP_ALU_NOP;
      cov_alu_op_e2_q <= cov_alu_op_e1_q;
      if (ctrl_seq_start) begin
        cov_loop_vld_q <= 1'b0;
      end else if (cov_loop_d && !cov_loop_inner_d) begin
        cov_loop_vld_q <= 1'b1;
        cov_loop_pc_q  <= seq_pc_d;
        cov_loop_end_q <= cov_loop_end_d;
      end
    end
  end

  // ALU operations (4.6), then the saturation flag of each saturating one
  c_isa_alu_add :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      seq_valid_d && top_alu_op_d == USP_ALU_ADD);
  c_isa_alu_sub :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      seq_valid_d && top_alu_op_d == USP_ALU_SUB);
  c_isa_alu_adds :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      seq_valid_d && top_alu_op_d == USP_ALU_ADDS);
  c_isa_alu_subs :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      seq_valid_d && top_alu_op_d == USP_ALU_SUBS);
  c_isa_alu_sra :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      seq_valid_d && top_alu_op_d == USP_ALU_SRA);
  c_isa_alu_sls :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      seq_valid_d && top_alu_op_d == USP_ALU_SLS);
  c_isa_alu_satn :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      seq_valid_d && top_alu_op_d == USP_ALU_SATN);
  c_isa_alu_mov :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      seq_valid_d && top_alu_op_d == USP_ALU_MOV);
  c_isa_alu_ldi :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      seq_valid_d && top_alu_op_d == USP_ALU_LDI);
  c_isa_alu_sat_adds :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      alu_sat_q && cov_alu_op_e2_q == USP_ALU_ADDS);
  c_isa_alu_sat_subs :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      alu_sat_q && cov_alu_op_e2_q == USP_ALU_SUBS);
  c_isa_alu_sat_sls :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      alu_sat_q && cov_alu_op_e2_q == USP_ALU_SLS);
  c_isa_alu_sat_satn :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      alu_sat_q && cov_alu_op_e2_q == USP_ALU_SATN);

  // LD and ST addressing modes
  c_isa_ld_imm :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      seq_valid_d && top_alu_op_d == USP_ALU_LD && top_alu_am_d == USP_AM_IMM);
  c_isa_ld_pinc :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      seq_valid_d && top_alu_op_d == USP_ALU_LD && top_alu_am_d == USP_AM_PINC);
  c_isa_ld_pset :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      seq_valid_d && top_alu_op_d == USP_ALU_LD && top_alu_am_d == USP_AM_PSET);
  c_isa_st_imm :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      seq_valid_d && top_alu_op_d == USP_ALU_ST && top_alu_am_d == USP_AM_IMM);
  c_isa_st_pinc :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      seq_valid_d && top_alu_op_d == USP_ALU_ST && top_alu_am_d == USP_AM_PINC);
  c_isa_st_pset :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      seq_valid_d && top_alu_op_d == USP_ALU_ST && top_alu_am_d == USP_AM_PSET);

  // MAC accumulate SUB, A x B products, coefficient pointer modes, captures, flags (4.5)
  c_isa_mac0_sub :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) top_mac0_acc_d == USP_ACC_SUB);
  c_isa_mac1_sub :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) top_mac1_acc_d == USP_ACC_SUB);
  c_isa_mac0_src_b :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      top_mac0_acc_d != USP_ACC_HOLD && top_mac0_src_d == USP_MSRC_B);
  c_isa_mac1_src_b :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      top_mac1_acc_d != USP_ACC_HOLD && top_mac1_src_d == USP_MSRC_B);
  c_isa_mac0_ptr_hold :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      cov_mac0_coef_d && top_mac0_ptr_d == USP_PTR_HOLD);
  c_isa_mac0_ptr_inc :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      cov_mac0_coef_d && top_mac0_ptr_d == USP_PTR_INC);
  c_isa_mac0_ptr_set :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      cov_mac0_coef_d && top_mac0_ptr_d == USP_PTR_SET);
  c_isa_mac1_ptr_hold :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      cov_mac1_coef_d && top_mac1_ptr_d == USP_PTR_HOLD);
  c_isa_mac1_ptr_inc :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      cov_mac1_coef_d && top_mac1_ptr_d == USP_PTR_INC);
  c_isa_mac1_ptr_set :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      cov_mac1_coef_d && top_mac1_ptr_d == USP_PTR_SET);
  c_isa_cap_shift_other :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) cov_cap_other_d);
  c_isa_cap_shift_0 :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      (top_mac0_cap_d && top_mac0_shift_d == 5'd0) ||
      (top_mac1_cap_d && top_mac1_shift_d == 5'd0));
  c_isa_cap_shift_31 :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      (top_mac0_cap_d && top_mac0_shift_d == 5'd31) ||
      (top_mac1_cap_d && top_mac1_shift_d == 5'd31));
  c_isa_mac0_sat :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) mac0_sat_q);
  c_isa_mac1_sat :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) mac1_sat_q);

  // hardware loops (4.8)
  c_isa_loop_count1 :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) cov_loop_d && cov_loop_cnt_d == 10'd0);
  c_isa_loop_count1024 :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      cov_loop_d && cov_loop_cnt_d == 10'd1023);
  c_isa_loop_min_body :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      cov_loop_d && cov_loop_end_d == seq_pc_d + 9'd3);
  c_isa_loop_nested :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) cov_loop_inner_d);
  c_isa_loop_nested_at_end :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      cov_loop_inner_d && cov_loop_end_d + 9'd1 == cov_loop_end_q);

  // read ports, and one FU output moved through two write ports at once
  c_isa_rd_port0 :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) cov_rd_port_d[0]);
  c_isa_rd_port1 :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) cov_rd_port_d[1]);
  c_isa_rd_port2 :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) cov_rd_port_d[2]);
  c_isa_rd_port3 :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) cov_rd_port_d[3]);
  c_isa_move_fanout :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      (xwr_wp_en_d[0] && xwr_wp_en_d[1] && top_wsrc_d[2:0] == top_wsrc_d[5:3]) ||
      (xwr_wp_en_d[0] && xwr_wp_en_d[2] && top_wsrc_d[2:0] == top_wsrc_d[8:6]) ||
      (xwr_wp_en_d[1] && xwr_wp_en_d[2] && top_wsrc_d[5:3] == top_wsrc_d[8:6]));

  // every link of the all-ones build (4.9): read link 4*input + port, write link 3*port + fu
  c_link_m0a_p0 :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) cov_rd_link_d[0]);
  c_link_m0a_p1 :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) cov_rd_link_d[1]);
  c_link_m0a_p2 :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) cov_rd_link_d[2]);
  c_link_m0a_p3 :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) cov_rd_link_d[3]);
  c_link_m0b_p0 :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) cov_rd_link_d[4]);
  c_link_m0b_p1 :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) cov_rd_link_d[5]);
  c_link_m0b_p2 :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) cov_rd_link_d[6]);
  c_link_m0b_p3 :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) cov_rd_link_d[7]);
  c_link_m1a_p0 :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) cov_rd_link_d[8]);
  c_link_m1a_p1 :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) cov_rd_link_d[9]);
  c_link_m1a_p2 :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) cov_rd_link_d[10]);
  c_link_m1a_p3 :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) cov_rd_link_d[11]);
  c_link_m1b_p0 :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) cov_rd_link_d[12]);
  c_link_m1b_p1 :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) cov_rd_link_d[13]);
  c_link_m1b_p2 :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) cov_rd_link_d[14]);
  c_link_m1b_p3 :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) cov_rd_link_d[15]);
  c_link_alua_p0 :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) cov_rd_link_d[16]);
  c_link_alua_p1 :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) cov_rd_link_d[17]);
  c_link_alua_p2 :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) cov_rd_link_d[18]);
  c_link_alua_p3 :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) cov_rd_link_d[19]);
  c_link_alub_p0 :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) cov_rd_link_d[20]);
  c_link_alub_p1 :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) cov_rd_link_d[21]);
  c_link_alub_p2 :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) cov_rd_link_d[22]);
  c_link_alub_p3 :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) cov_rd_link_d[23]);
  c_link_w0_mac0 :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) cov_wr_link_d[0]);
  c_link_w0_mac1 :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) cov_wr_link_d[1]);
  c_link_w0_alu :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) cov_wr_link_d[2]);
  c_link_w1_mac0 :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) cov_wr_link_d[3]);
  c_link_w1_mac1 :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) cov_wr_link_d[4]);
  c_link_w1_alu :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) cov_wr_link_d[5]);
  c_link_w2_mac0 :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) cov_wr_link_d[6]);
  c_link_w2_mac1 :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) cov_wr_link_d[7]);
  c_link_w2_alu :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) cov_wr_link_d[8]);

  // ------------------------------------------------------------ rotating register region (4.10)
  // Logical codes of the instruction in D against the base it sees; hit by the random programs
  // with a region (tb/top/rand_tests.txt, rot on or a fixed RSZ) and fir_main.
  logic       cov_rot_step_d;  // a non-zero step applied at the end of this D
  logic       cov_rot_code_use_d;  // a read port in use or a write port enabled
  logic       cov_rot_region_use_d;  // ... naming a code inside the region
  logic [3:0] cov_rot_rd_wrap_d;  // read port p in use, region code with q + RRB >= RSZ
  logic [2:0] cov_rot_wr_moved_d;  // write port w enabled, region destination, RRB != 0

  assign cov_rot_step_d = seq_valid_d && !ctrl_seq_start && top_rstep_d != 5'd0;

  always_comb begin
    integer p;
    integer w;
    logic [5:0] code;
    cov_rot_code_use_d   = 1'b0;
    cov_rot_region_use_d = 1'b0;
    for (p = 0; p < 4; p = p + 1) begin
      code = {1'b0, top_ra_d[5*p+:5]};
      cov_rot_rd_wrap_d[p] = cov_rd_port_d[p] && code < ldr_rsz &&
          code + {1'b0, rot_rrb_q} >= ldr_rsz;
      if (cov_rd_port_d[p]) begin
        cov_rot_code_use_d = 1'b1;
        if (code < ldr_rsz) cov_rot_region_use_d = 1'b1;
      end
    end
    for (w = 0; w < 3; w = w + 1) begin
      code = {1'b0, top_wdst_d[5*w+:5]};
      cov_rot_wr_moved_d[w] = xwr_wp_en_d[w] && code < ldr_rsz && rot_rrb_q != 5'd0;
      if (xwr_wp_en_d[w]) begin
        cov_rot_code_use_d = 1'b1;
        if (code < ldr_rsz) cov_rot_region_use_d = 1'b1;
      end
    end
  end

  c_rot_step :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) cov_rot_step_d);
  c_rot_base_wrap :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      cov_rot_step_d && {1'b0, rot_rrb_q} + {1'b0, top_rstep_d} >= ldr_rsz);
  c_rot_rd_wrap :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) |cov_rot_rd_wrap_d);
  c_rot_wr_moved :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) |cov_rot_wr_moved_d);
  // region size classes, each with a register code of the region in use (off: any code)
  c_rot_rsz_off :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) ldr_rsz == 6'd0 && cov_rot_code_use_d);
  c_rot_rsz_1 :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      ldr_rsz == 6'd1 && cov_rot_region_use_d);
  c_rot_rsz_small :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      ldr_rsz >= 6'd2 && ldr_rsz <= 6'd8 && cov_rot_region_use_d);
  c_rot_rsz_mid :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      ldr_rsz >= 6'd9 && ldr_rsz <= 6'd30 && cov_rot_region_use_d);
  c_rot_rsz_31 :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      ldr_rsz == 6'd31 && cov_rot_region_use_d);
  c_rot_rsz_32 :
  cover property (@(posedge clk) disable iff (!rsync_rst_n)
      ldr_rsz == 6'd32 && cov_rot_region_use_d);

endmodule

bind usp_top usp_top_cover u_top_cover (.*);
