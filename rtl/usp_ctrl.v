// ubiety-spectra frame controller (specification sections 6.11 and 9): enable and
// configuration sampling, load, arming, tick accept and drop, bank roles, read budget, frame
// channel, result pulse, spectrum drain and status flags.
module usp_ctrl (
    input  wire        clk,
    input  wire        rst_n,
    // pins
    input  wire        enable,
    input  wire        frame_tick,
    input  wire [31:0] cfg_prog_base,
    input  wire [31:0] cfg_in_base,
    input  wire [31:0] cfg_out_base,
    input  wire [31:0] cfg_frame_stride,
    input  wire [ 3:0] cfg_channels,
    output reg         result_valid,
    output reg         result_frame_bad,
    output reg  [ 2:0] result_channel,
    output reg         result_sat,
    output reg         status_ready,
    output reg         status_busy,
    output reg  [ 3:0] status_err_code,
    output reg  [ 8:0] status_err_index,
    output reg         status_overrun,
    output reg         status_sat,
    output reg         status_wr_err,
    output reg         status_rd_fault,
    // loader
    output reg         ctrl_load_start,
    output reg         ctrl_load_abort,
    output reg  [31:0] ctrl_prog_base,
    input  wire        ldr_done,
    input  wire        ldr_fail,
    input  wire [ 3:0] ldr_err_code,
    input  wire [ 8:0] ldr_err_index,
    input  wire        ldr_busy,
    // frame fetch
    output reg         ctrl_fetch_start,
    output reg  [31:0] ctrl_fetch_addr,
    output reg         ctrl_fetch_bank,
    output wire        ctrl_fetch_close,
    input  wire        axrd_fetch_done,
    input  wire        axrd_fetch_err,
    input  wire        axrd_idle,
    input  wire        axrd_stray,
    // spectrum drain
    output reg         ctrl_drain_start,
    output reg         ctrl_drain_bank,
    output reg  [31:0] ctrl_drain_addr,
    input  wire [ 1:0] axwr_bank_busy,
    input  wire        axwr_err,
    input  wire        axwr_idle,
    // banks and sequencer
    output reg         ctrl_ibank_sel,
    output reg         ctrl_ibank_zero,
    output reg         ctrl_obank_sel,
    output reg         ctrl_seq_start,
    input  wire        seq_end_d,
    // verilator lint_off UNUSEDSIGNAL
    // the schedule is static: the end of a frame is known from seq_end_d, busy is for checkers
    input  wire        seq_busy,
    // verilator lint_on UNUSEDSIGNAL
    input  wire        mac0_sat_q,
    input  wire        mac1_sat_q,
    input  wire        alu_sat_q,
    output wire [ 2:0] ctrl_state
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset of them
  `include "usp_defs.vh"
  // verilator lint_on UNUSEDPARAM

  // END in D is at T+L-6; its delayed copy in stage CTRL_END_LAST marks T+L-1, the last RUN cycle.
  localparam integer CTRL_END_LAST = USP_RESULT_DELAY - 2;
  localparam [8:0] CTRL_JUDGE_AT = USP_READ_BUDGET[8:0] + 9'd1;
  localparam [3:0] CTRL_CH_MAX = USP_CH_MAX[3:0];
  localparam [1:0] CTRL_STOP_SETTLE = 2'd2;  // cycles before the idle inputs are trusted

  reg  [            2:0] ctrl_st_q;
  reg                    ctrl_tick_q;
  reg  [CTRL_END_LAST:0] ctrl_end_dly_q;
  // sampled configuration
  reg  [           31:0] ctrl_in_base_q;
  reg  [           31:0] ctrl_out_base_q;
  reg  [           31:0] ctrl_stride_q;
  reg  [            3:0] ctrl_channels_q;
  // prefetched frame: channel, channel slot offset, fetch window and judged flag
  reg  [            2:0] ctrl_pf_chan_q;
  reg  [           31:0] ctrl_pf_off_q;
  reg                    ctrl_fetch_open_q;
  reg  [            8:0] ctrl_budget_q;
  reg                    ctrl_pf_bad_q;
  // running frame
  reg  [            2:0] ctrl_run_chan_q;
  reg  [           31:0] ctrl_run_off_q;
  reg                    ctrl_frame_sat_q;
  reg  [            1:0] ctrl_stop_wait_q;

  reg  [            2:0] ctrl_st_next;
  wire                   ctrl_tick_rise;
  wire                   ctrl_accept;
  wire                   ctrl_run_last;
  wire                   ctrl_arm;
  wire                   ctrl_to_config;
  wire                   ctrl_cfg_good;
  wire                   ctrl_judge_budget;
  wire                   ctrl_judged_bad;
  wire                   ctrl_accept_bad;
  wire                   ctrl_any_sat;
  wire [            2:0] ctrl_next_chan;
  wire                   ctrl_chan_wrap;
  wire [           31:0] ctrl_next_off;

  assign ctrl_state = ctrl_st_q;

  assign ctrl_tick_rise = frame_tick && !ctrl_tick_q;
  assign ctrl_accept = (ctrl_st_q == USP_ST_ARMED) && enable && ctrl_tick_rise;
  assign ctrl_run_last = (ctrl_st_q == USP_ST_RUN) && ctrl_end_dly_q[CTRL_END_LAST];
  assign ctrl_arm = (ctrl_st_q == USP_ST_LOAD) && !ldr_fail && enable && ldr_done;
  assign ctrl_to_config = (ctrl_st_q == USP_ST_IDLE) && enable;
  assign ctrl_any_sat = mac0_sat_q || mac1_sat_q || alu_sat_q;

  assign ctrl_cfg_good = (ctrl_channels_q != 4'd0) && (ctrl_channels_q <= CTRL_CH_MAX) &&
      (ctrl_in_base_q[5:0] == 6'd0) && (ctrl_out_base_q[5:0] == 6'd0) &&
      (ctrl_stride_q[5:0] == 6'd0) && (ctrl_prog_base[1:0] == 2'd0);

  // Read budget: the fetch is judged at T + 257 from the status flops (beats up to T + 256),
  // or at the next accepted tick. A tick in the start cycle itself finds no beat: bad.
  assign ctrl_judge_budget = ctrl_fetch_open_q && (ctrl_budget_q == CTRL_JUDGE_AT);
  assign ctrl_judged_bad = !(axrd_fetch_done && !axrd_fetch_err);
  assign ctrl_accept_bad = !ctrl_fetch_open_q ? ctrl_pf_bad_q :
      ctrl_fetch_start ? 1'b1 : ctrl_judged_bad;
  // A tick in the frame-0 start cycle closes that fetch in the same cycle: the read master
  // then cancels the start, so no AR of a judged fetch delays the next frame's read.
  assign ctrl_fetch_close = ctrl_fetch_open_q && (ctrl_judge_budget || ctrl_accept);

  // Channel of the frame after the prefetched one, and its slot offset (running sum).
  assign ctrl_chan_wrap = ({1'b0, ctrl_pf_chan_q} + 4'd1 >= ctrl_channels_q);
  assign ctrl_next_chan = ctrl_chan_wrap ? 3'd0 : ctrl_pf_chan_q + 3'd1;
  assign ctrl_next_off = ctrl_chan_wrap ? 32'd0 : ctrl_pf_off_q + ctrl_stride_q;

  // ------------------------------------------------------------ next state
  always @(*) begin
    ctrl_st_next = ctrl_st_q;
    case (ctrl_st_q)
      USP_ST_IDLE: begin
        if (enable) begin
          ctrl_st_next = USP_ST_CONFIG;
        end
      end
      USP_ST_CONFIG: begin
        ctrl_st_next = ctrl_cfg_good ? USP_ST_LOAD : USP_ST_ERROR;
      end
      USP_ST_LOAD: begin
        if (ldr_fail) begin
          ctrl_st_next = USP_ST_ERROR;
        end else if (!enable) begin
          ctrl_st_next = USP_ST_STOPPING;
        end else if (ldr_done) begin
          ctrl_st_next = USP_ST_ARMED;
        end
      end
      USP_ST_ARMED: begin
        if (!enable) begin
          ctrl_st_next = USP_ST_STOPPING;
        end else if (ctrl_tick_rise) begin
          ctrl_st_next = USP_ST_RUN;
        end
      end
      USP_ST_RUN: begin
        if (ctrl_run_last) begin
          ctrl_st_next = enable ? USP_ST_ARMED : USP_ST_STOPPING;
        end
      end
      USP_ST_STOPPING: begin
        if ((ctrl_stop_wait_q == 2'd0) && !ldr_busy && axrd_idle && axwr_idle) begin
          ctrl_st_next = USP_ST_IDLE;
        end
      end
      USP_ST_ERROR: begin
        if (!enable) begin
          ctrl_st_next = USP_ST_IDLE;
        end
      end
      default: begin
        ctrl_st_next = USP_ST_IDLE;
      end
    endcase
  end

  // ------------------------------------------------------------ state, status, loader
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_st_q        <= USP_ST_IDLE;
      ctrl_tick_q      <= 1'b0;
      ctrl_stop_wait_q <= 2'd0;
      status_ready     <= 1'b0;
      status_busy      <= 1'b0;
      status_err_code  <= USP_ERR_NONE;
      status_err_index <= 9'd0;
      status_overrun   <= 1'b0;
      status_sat       <= 1'b0;
      status_wr_err    <= 1'b0;
      status_rd_fault  <= 1'b0;
      ctrl_load_start  <= 1'b0;
      ctrl_load_abort  <= 1'b0;
      ctrl_prog_base   <= 32'd0;
      ctrl_in_base_q   <= 32'd0;
      ctrl_out_base_q  <= 32'd0;
      ctrl_stride_q    <= 32'd0;
      ctrl_channels_q  <= 4'd0;
    end else begin
      ctrl_st_q <= ctrl_st_next;
      ctrl_tick_q <= frame_tick;
      status_ready <= (ctrl_st_next == USP_ST_ARMED) || (ctrl_st_next == USP_ST_RUN);
      status_busy     <= (ctrl_st_next == USP_ST_CONFIG) || (ctrl_st_next == USP_ST_LOAD) ||
          (ctrl_st_next == USP_ST_RUN) || (ctrl_st_next == USP_ST_STOPPING);
      ctrl_load_start <= (ctrl_st_q == USP_ST_CONFIG) && ctrl_cfg_good;
      ctrl_load_abort <= (ctrl_st_q == USP_ST_LOAD) && (ctrl_st_next == USP_ST_STOPPING);

      if (ctrl_st_next == USP_ST_STOPPING && ctrl_st_q != USP_ST_STOPPING) begin
        ctrl_stop_wait_q <= CTRL_STOP_SETTLE;
      end else if (ctrl_stop_wait_q != 2'd0) begin
        ctrl_stop_wait_q <= ctrl_stop_wait_q - 2'd1;
      end

      if (ctrl_to_config) begin
        ctrl_prog_base   <= cfg_prog_base;
        ctrl_in_base_q   <= cfg_in_base;
        ctrl_out_base_q  <= cfg_out_base;
        ctrl_stride_q    <= cfg_frame_stride;
        ctrl_channels_q  <= cfg_channels;
        status_err_code  <= USP_ERR_NONE;
        status_err_index <= 9'd0;
        status_overrun   <= 1'b0;
        status_sat       <= 1'b0;
        status_wr_err    <= 1'b0;
        status_rd_fault  <= 1'b0;
      end else begin
        if ((ctrl_st_q == USP_ST_CONFIG) && !ctrl_cfg_good) begin
          status_err_code  <= USP_ERR_CFG;
          status_err_index <= 9'd0;
        end else if ((ctrl_st_q == USP_ST_LOAD) && ldr_fail) begin
          status_err_code  <= ldr_err_code;
          status_err_index <= ldr_err_index;
        end
        if ((ctrl_st_q == USP_ST_RUN) && ctrl_tick_rise) begin
          status_overrun <= 1'b1;
        end
        if (ctrl_any_sat) begin
          status_sat <= 1'b1;
        end
        if (axwr_err || (ctrl_accept && axwr_bank_busy[!ctrl_obank_sel])) begin
          status_wr_err <= 1'b1;
        end
        if (axrd_stray) begin
          status_rd_fault <= 1'b1;
        end
      end
    end
  end

  // ------------------------------------------------------------ frames, banks, fetch, drain
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_end_dly_q    <= {(CTRL_END_LAST + 1) {1'b0}};
      ctrl_pf_chan_q    <= 3'd0;
      ctrl_pf_off_q     <= 32'd0;
      ctrl_fetch_open_q <= 1'b0;
      ctrl_budget_q     <= 9'd0;
      ctrl_pf_bad_q     <= 1'b0;
      ctrl_run_chan_q   <= 3'd0;
      ctrl_run_off_q    <= 32'd0;
      ctrl_frame_sat_q  <= 1'b0;
      ctrl_fetch_start  <= 1'b0;
      ctrl_fetch_addr   <= 32'd0;
      ctrl_fetch_bank   <= 1'b0;
      ctrl_drain_start  <= 1'b0;
      ctrl_drain_bank   <= 1'b0;
      ctrl_drain_addr   <= 32'd0;
      ctrl_ibank_sel    <= 1'b0;
      ctrl_ibank_zero   <= 1'b0;
      ctrl_obank_sel    <= 1'b0;
      ctrl_seq_start    <= 1'b0;
      result_valid      <= 1'b0;
      result_frame_bad  <= 1'b0;
      result_channel    <= 3'd0;
      result_sat        <= 1'b0;
    end else begin
      ctrl_end_dly_q   <= {ctrl_end_dly_q[CTRL_END_LAST-1:0], seq_end_d};
      ctrl_fetch_start <= ctrl_arm || ctrl_accept;
      ctrl_seq_start   <= ctrl_accept;

      // Fetch window: counts from the fetch's T until the judgment.
      if (ctrl_arm) begin
        ctrl_fetch_open_q <= 1'b1;
        ctrl_budget_q     <= 9'd0;
        ctrl_fetch_addr   <= ctrl_in_base_q;
        ctrl_fetch_bank   <= !ctrl_ibank_sel;
        ctrl_pf_chan_q    <= 3'd0;
        ctrl_pf_off_q     <= 32'd0;
      end else if (ctrl_accept) begin
        ctrl_fetch_open_q <= 1'b1;
        // the tick's own cycle T is budget cycle 0, so T+1 counts 1 (frame 0: start cycle 0)
        ctrl_budget_q     <= 9'd1;
        ctrl_fetch_addr   <= ctrl_in_base_q + ctrl_next_off;
        ctrl_fetch_bank   <= ctrl_ibank_sel;
        ctrl_pf_chan_q    <= ctrl_next_chan;
        ctrl_pf_off_q     <= ctrl_next_off;
      end else if (ctrl_judge_budget) begin
        ctrl_fetch_open_q <= 1'b0;
        ctrl_pf_bad_q     <= ctrl_judged_bad;
      end else if (ctrl_fetch_open_q) begin
        ctrl_budget_q <= ctrl_budget_q + 9'd1;
      end

      // Accepted tick: bank roles swap, the frame's channel is latched.
      if (ctrl_accept) begin
        ctrl_ibank_sel   <= !ctrl_ibank_sel;
        ctrl_ibank_zero  <= ctrl_accept_bad;
        ctrl_obank_sel   <= !ctrl_obank_sel;
        ctrl_run_chan_q  <= ctrl_pf_chan_q;
        ctrl_run_off_q   <= ctrl_pf_off_q;
        ctrl_frame_sat_q <= 1'b0;
      end else if (ctrl_st_q == USP_ST_RUN) begin
        ctrl_frame_sat_q <= ctrl_frame_sat_q || ctrl_any_sat;
      end

      // Result and drain at T+L; every flag of the frame has landed by T+L-1.
      result_valid     <= ctrl_end_dly_q[CTRL_END_LAST];
      ctrl_drain_start <= ctrl_end_dly_q[CTRL_END_LAST];
      if (ctrl_end_dly_q[CTRL_END_LAST]) begin
        result_frame_bad <= ctrl_ibank_zero;
        result_channel   <= ctrl_run_chan_q;
        result_sat       <= ctrl_frame_sat_q || ctrl_any_sat;
        ctrl_drain_bank  <= ctrl_obank_sel;
        ctrl_drain_addr  <= ctrl_out_base_q + ctrl_run_off_q;
      end
    end
  end

endmodule
