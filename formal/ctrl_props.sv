// Formal property wrapper of usp_ctrl (specification sections 6.11 and 9): tick accept only in
// ARMED, single-cycle result pulse, fill bank apart from the compute bank while a fetch is
// live, legal state codes, no sequencer start while it is busy, an accepted tick closes the
// open fetch in its own cycle. The sequencer is an abstract environment; loader, AXI masters,
// pins and flags are free inputs.
// The concurrent-SVA twin is tb/checkers/usp_ctrl_formal_sva.sv.
module ctrl_props (
    input logic        clk,
    input logic        rst_n,
    input logic        enable,
    input logic        frame_tick,
    input logic [31:0] cfg_prog_base,
    input logic [31:0] cfg_in_base,
    input logic [31:0] cfg_out_base,
    input logic [31:0] cfg_frame_stride,
    input logic [ 3:0] cfg_channels,
    input logic        ldr_done,
    input logic        ldr_fail,
    input logic [ 3:0] ldr_err_code,
    input logic [ 8:0] ldr_err_index,
    input logic        ldr_busy,
    input logic        axrd_fetch_done,
    input logic        axrd_fetch_err,
    input logic        axrd_idle,
    input logic        axrd_stray,
    input logic [ 1:0] axwr_bank_busy,
    input logic        axwr_err,
    input logic        axwr_idle,
    input logic        seq_end_d,
    input logic        seq_busy,
    input logic        mac0_sat_q,
    input logic        mac1_sat_q,
    input logic        alu_sat_q
);
  `include "usp_defs.vh"

  logic        result_valid;
  logic        result_frame_bad;
  logic [ 2:0] result_channel;
  logic        result_sat;
  logic        status_ready;
  logic        status_busy;
  logic [ 3:0] status_err_code;
  logic [ 8:0] status_err_index;
  logic        status_overrun;
  logic        status_sat;
  logic        status_wr_err;
  logic        ctrl_load_start;
  logic        ctrl_load_abort;
  logic [31:0] ctrl_prog_base;
  logic        ctrl_fetch_start;
  logic [31:0] ctrl_fetch_addr;
  logic        ctrl_fetch_bank;
  logic        ctrl_fetch_close;
  logic        ctrl_drain_start;
  logic        ctrl_drain_bank;
  logic [31:0] ctrl_drain_addr;
  logic        ctrl_ibank_sel;
  logic        ctrl_ibank_zero;
  logic        ctrl_obank_sel;
  logic        ctrl_seq_start;
  logic [ 2:0] ctrl_state;

  usp_ctrl u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (enable),
      .frame_tick      (frame_tick),
      .cfg_prog_base   (cfg_prog_base),
      .cfg_in_base     (cfg_in_base),
      .cfg_out_base    (cfg_out_base),
      .cfg_frame_stride(cfg_frame_stride),
      .cfg_channels    (cfg_channels),
      .result_valid    (result_valid),
      .result_frame_bad(result_frame_bad),
      .result_channel  (result_channel),
      .result_sat      (result_sat),
      .status_ready    (status_ready),
      .status_busy     (status_busy),
      .status_err_code (status_err_code),
      .status_err_index(status_err_index),
      .status_overrun  (status_overrun),
      .status_sat      (status_sat),
      .status_wr_err   (status_wr_err),
      .status_rd_fault (),
      .ctrl_load_start (ctrl_load_start),
      .ctrl_load_abort (ctrl_load_abort),
      .ctrl_prog_base  (ctrl_prog_base),
      .ldr_done        (ldr_done),
      .ldr_fail        (ldr_fail),
      .ldr_err_code    (ldr_err_code),
      .ldr_err_index   (ldr_err_index),
      .ldr_busy        (ldr_busy),
      .ctrl_fetch_start(ctrl_fetch_start),
      .ctrl_fetch_addr (ctrl_fetch_addr),
      .ctrl_fetch_bank (ctrl_fetch_bank),
      .ctrl_fetch_close(ctrl_fetch_close),
      .axrd_fetch_done (axrd_fetch_done),
      .axrd_fetch_err  (axrd_fetch_err),
      .axrd_idle       (axrd_idle),
      .axrd_stray      (axrd_stray),
      .ctrl_drain_start(ctrl_drain_start),
      .ctrl_drain_bank (ctrl_drain_bank),
      .ctrl_drain_addr (ctrl_drain_addr),
      .axwr_bank_busy  (axwr_bank_busy),
      .axwr_err        (axwr_err),
      .axwr_idle       (axwr_idle),
      .ctrl_ibank_sel  (ctrl_ibank_sel),
      .ctrl_ibank_zero (ctrl_ibank_zero),
      .ctrl_obank_sel  (ctrl_obank_sel),
      .ctrl_seq_start  (ctrl_seq_start),
      .seq_end_d       (seq_end_d),
      .seq_busy        (seq_busy),
      .mac0_sat_q      (mac0_sat_q),
      .mac1_sat_q      (mac1_sat_q),
      .alu_sat_q       (alu_sat_q),
      .ctrl_state      (ctrl_state)
  );

  // ------------------------------------------------------------ history
  logic       past_valid;
  logic       past_valid2;
  logic       prev_rst_n;
  logic       prev2_rst_n;
  logic [2:0] prev_state;
  logic       prev_enable;
  logic       prev_tick;
  logic       prev2_tick;
  logic       prev_result_valid;

  initial past_valid = 1'b0;
  initial past_valid2 = 1'b0;
  always_ff @(posedge clk) begin
    past_valid        <= 1'b1;
    past_valid2       <= past_valid;
    prev_rst_n        <= rst_n;
    prev2_rst_n       <= prev_rst_n;
    prev_state        <= ctrl_state;
    prev_enable       <= enable;
    prev_tick         <= frame_tick;
    prev2_tick        <= prev_tick;
    prev_result_valid <= result_valid;
  end

  // ------------------------------------------------------------ environment models
  // Sequencer (section 6.5): busy from the cycle after the start pulse through END in D.
  logic env_seq_busy_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      env_seq_busy_q <= 1'b0;
    end else if (ctrl_seq_start) begin
      env_seq_busy_q <= 1'b1;
    end else if (seq_end_d) begin
      env_seq_busy_q <= 1'b0;
    end
  end

  // Live fetch (sections 6.8 and 9): from ctrl_fetch_start until ctrl_fetch_close or the
  // next start; the fill bank is the bank given at the start. A close in the start cycle
  // judges that fetch there (the frame-0 fetch with a tick in its start cycle): usp_axi_rd
  // cancels it, so it is never live. Beats in a close or start cycle are dropped by
  // usp_axi_rd, so those cycles do not write the old fill bank.
  logic env_fetch_live_q;
  logic env_fetch_bank_q;
  logic env_fetch_writes;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      env_fetch_live_q <= 1'b0;
      env_fetch_bank_q <= 1'b0;
    end else begin
      if (ctrl_fetch_start) begin
        env_fetch_bank_q <= ctrl_fetch_bank;
      end
      if (ctrl_fetch_close) begin
        env_fetch_live_q <= 1'b0;
      end else if (ctrl_fetch_start) begin
        env_fetch_live_q <= 1'b1;
      end
    end
  end
  assign env_fetch_writes = env_fetch_live_q && !ctrl_fetch_start && !ctrl_fetch_close;

  // Accepted tick (section 9): a rising frame_tick while ARMED with enable high; the tick
  // history restarts with reset, as the controller's does.
  logic env_tick_q;
  logic env_accept;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      env_tick_q <= 1'b0;
    end else begin
      env_tick_q <= frame_tick;
    end
  end
  assign env_accept = (ctrl_state == USP_ST_ARMED) && enable && frame_tick && !env_tick_q;

  // ------------------------------------------------------------ assumptions (inputs only)
  // Verification starts from reset.
  always_comb if (!past_valid) assume (!rst_n);
  // Section 6.5: seq_busy runs from the cycle after ctrl_seq_start through END in D.
  always_comb assume (!rst_n || (seq_busy == env_seq_busy_q));
  // Section 6.5: seq_end_d marks END in D, which happens only while the sequencer is busy.
  always_comb assume (!rst_n || !seq_end_d || env_seq_busy_q);

  // ------------------------------------------------------------ properties
  // C1 Section 9: a frame starts (ctrl_seq_start at T+1) only for a tick edge in a cycle T in
  // which the controller was ARMED with enable high; never for an edge while RUN. The T+L
  // cycle is ARMED, so its tick is accepted by this rule.
  p_accept_armed :
  assert property (@(posedge clk)
      !(past_valid2 && rst_n && prev_rst_n && ctrl_seq_start) ||
      ((prev_state == USP_ST_ARMED) && (ctrl_state == USP_ST_RUN) && prev_enable && prev_tick &&
       (!prev2_tick || !prev2_rst_n)));
  // C2 result_valid is a single-cycle pulse.
  p_result_pulse :
  assert property (@(posedge clk)
      !(past_valid && rst_n && prev_rst_n && prev_result_valid) || !result_valid);
  // C3 The fill bank of a live fetch differs from the input compute bank, at the start and
  // in every cycle the fetch may still write it.
  p_fill_bank :
  assert property (@(posedge clk)
      !rst_n || ((!ctrl_fetch_start || (ctrl_fetch_bank != ctrl_ibank_sel)) &&
                 (!env_fetch_writes || (env_fetch_bank_q != ctrl_ibank_sel))));
  // C4 The state register holds only the seven USP_ST_* codes.
  p_state_legal :
  assert property (@(posedge clk) !rst_n || (ctrl_state <= USP_ST_STOPPING));
  // C5 No sequencer start while the sequencer is busy.
  p_seq_start_idle :
  assert property (@(posedge clk) !rst_n || !ctrl_seq_start || !seq_busy);
  // C6 Section 9: the judgment of an open fetch is taken at the next accepted tick, so a tick
  // accepted while a fetch is open or starting closes it in that cycle; a tick in the frame-0
  // start cycle (the first ARMED cycle) closes the frame-0 fetch with its start pulse.
  p_close_on_accept :
  assert property (@(posedge clk)
      !(rst_n && env_accept && (ctrl_fetch_start || env_fetch_live_q)) || ctrl_fetch_close);

endmodule
