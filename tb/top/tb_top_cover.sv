// Functional cover points of the top-level test plan (doc/testplan.rst, section "Cover points"),
// bound to usp_top in the Verilator build. Each cover property is counted by --coverage-user;
// the coverage target fails when one of them is never hit.
module usp_top_cover (
    input logic        clk,
    input logic        rst_n,
    input logic        rsync_rst_n,
    input logic        enable,
    input logic        frame_tick,
    input logic [ 3:0] cfg_channels,
    input logic [31:0] cfg_frame_stride,
    input logic [ 2:0] ctrl_state,
    input logic        ctrl_fetch_start,
    input logic        ctrl_fetch_close,
    input logic        ctrl_load_start,
    input logic        axrd_fetch_done,
    input logic        axrd_fetch_err,
    input logic        result_valid,
    input logic        result_frame_bad,
    input logic        result_sat,
    input logic [ 3:0] status_err_code,
    input logic        status_overrun,
    input logic        status_wr_err,
    input logic        status_rd_fault,
    input logic        axrd_stray,
    input logic        ctrl_seq_start,
    input logic        ctrl_obank_sel,
    input logic        ctrl_drain_start,
    input logic [ 1:0] axwr_bank_busy,
    input logic [31:0] m_axi_araddr,
    input logic [ 7:0] m_axi_arlen,
    input logic        m_axi_arvalid,
    input logic        m_axi_arready,
    input logic [ 1:0] m_axi_rresp,
    input logic [ 3:0] m_axi_rid,
    input logic        m_axi_rlast,
    input logic        m_axi_rvalid,
    input logic        m_axi_rready,
    input logic        m_axi_wvalid,
    input logic [ 1:0] m_axi_bresp,
    input logic [ 3:0] m_axi_bid,
    input logic        m_axi_bvalid,
    input logic        m_axi_bready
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

endmodule

bind usp_top usp_top_cover u_top_cover (.*);
