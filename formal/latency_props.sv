// Formal proof of the fixed frame latency (specification sections 4.8 and 9): result_valid
// rises exactly L = n_exec + 8 cycles after an accepted tick and at no other time, a tick in
// the frame is dropped and flagged, for real usp_ctrl and usp_seq and a symbolic program.
// The concurrent-SVA twin is tb/top/tb_latency_sva.sv, bound in the top-level runs.
module latency_props #(
    parameter integer NMAX = 512,  // largest instruction count N of the program class
    parameter integer CNTW = 10,   // width of the loop count field used: counts 1 .. 2^CNTW
    parameter integer BW   = 9,    // width of the loop body length: 3 .. 2^BW - 1 instructions
    parameter integer BODY = 0,    // loop body length fixed to this value, 0 for a free one
    parameter integer CW   = 20    // monitor counter width, holds the largest L
) (
    input logic         clk,
    input logic         rst_n,
    input logic         enable,
    input logic         frame_tick,
    input logic [ 31:0] cfg_prog_base,
    input logic [ 31:0] cfg_in_base,
    input logic [ 31:0] cfg_out_base,
    input logic [ 31:0] cfg_frame_stride,
    input logic [  3:0] cfg_channels,
    input logic         ldr_done,
    input logic         ldr_fail,
    input logic [  3:0] ldr_err_code,
    input logic [  8:0] ldr_err_index,
    input logic         ldr_busy,
    input logic         axrd_fetch_done,
    input logic         axrd_fetch_err,
    input logic         axrd_idle,
    input logic         axrd_stray,
    input logic [  1:0] axwr_bank_busy,
    input logic         axwr_err,
    input logic         axwr_idle,
    input logic         mac0_sat_q,
    input logic         mac1_sat_q,
    input logic         alu_sat_q,
    input logic [159:0] imem_stale
);
  // Why free inputs stand in for the loader, both AXI masters and the datapath flags: usp_ctrl
  // sees them only through the ldr_*, axrd_*, axwr_* and *_sat_q ports, and a free input takes
  // any value in every cycle. Every behaviour of the real masters under any slave (any ready,
  // first-beat latency, wait cycles, response code, RLAST position or stray beat) is therefore
  // one of the input sequences of this proof, and a property proved for all of them holds for
  // each. The masters write neither the IMEM nor the sequencer, so nothing else is left out.
  `include "usp_defs.vh"

  localparam integer OP_LSB = USP_F_SEQ_LSB + USP_F_SEQ_OP_OFS;
  localparam integer CNT_LSB = USP_F_SEQ_LSB + USP_F_SEQ_CNT_OFS;
  localparam integer END_LSB = USP_F_SEQ_LSB + USP_F_SEQ_END_OFS;

  logic                   result_valid;
  logic                   result_frame_bad;
  logic [            2:0] result_channel;
  logic                   result_sat;
  logic                   status_ready;
  logic                   status_busy;
  logic [            3:0] status_err_code;
  logic [            8:0] status_err_index;
  logic                   status_overrun;
  logic                   status_sat;
  logic                   status_wr_err;
  logic                   status_rd_fault;
  logic                   ctrl_load_start;
  logic                   ctrl_load_abort;
  logic [           31:0] ctrl_prog_base;
  logic                   ctrl_fetch_start;
  logic [           31:0] ctrl_fetch_addr;
  logic                   ctrl_fetch_bank;
  logic                   ctrl_fetch_close;
  logic                   ctrl_drain_start;
  logic                   ctrl_drain_bank;
  logic [           31:0] ctrl_drain_addr;
  logic                   ctrl_ibank_sel;
  logic                   ctrl_ibank_zero;
  logic                   ctrl_obank_sel;
  logic                   ctrl_seq_start;
  logic [            2:0] ctrl_state;
  logic                   seq_imem_rd_en;
  logic [USP_IMEM_AW-1:0] seq_imem_addr_f0;
  logic [          159:0] imem_rd_data_f;
  logic [          159:0] seq_ir_d;
  logic [USP_IMEM_AW-1:0] seq_pc_d;
  logic                   seq_valid_d;
  logic                   seq_end_d;
  logic                   seq_busy;

  usp_ctrl u_ctrl (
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
      .status_rd_fault (status_rd_fault),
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

  usp_seq u_seq (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctrl_seq_start  (ctrl_seq_start),
      .seq_imem_rd_en  (seq_imem_rd_en),
      .seq_imem_addr_f0(seq_imem_addr_f0),
      .imem_rd_data_f  (imem_rd_data_f),
      .seq_ir_d        (seq_ir_d),
      .seq_pc_d        (seq_pc_d),
      .seq_valid_d     (seq_valid_d),
      .seq_end_d       (seq_end_d),
      .seq_busy        (seq_busy)
  );

  // ------------------------------------------------------------ symbolic program
  // Free initial values, held for ever: N instructions, END at N - 1, and optionally one
  // LOOP at address lp_at with body lp_at + 1 .. lp_end repeated lp_cnt + 1 times; all other
  // words NOP. Only the sequencer fields reach usp_seq and usp_ctrl.
  logic [            9:0] prog_n_q;
  logic                   prog_loop_q;
  logic [USP_IMEM_AW-1:0] prog_lp_at_q;
  logic [         BW-1:0] prog_lp_len_q;  // body length, end - LOOP address
  logic [       CNTW-1:0] prog_lp_cnt_q;  // count - 1
  always_ff @(posedge clk) begin
    prog_n_q      <= prog_n_q;
    prog_loop_q   <= prog_loop_q;
    prog_lp_at_q  <= prog_lp_at_q;
    prog_lp_len_q <= prog_lp_len_q;
    prog_lp_cnt_q <= prog_lp_cnt_q;
  end

  logic [BW-1:0] body_len;
  logic [USP_IMEM_AW-1:0] prog_lp_end;
  assign body_len = (BODY != 0) ? BW'(BODY) : prog_lp_len_q;
  assign prog_lp_end = prog_lp_at_q + 9'(body_len);

  // Loader rules of sections 4.8 and 8 for this class: 1 <= N <= 512, END at N - 1 only,
  // LOOP end >= LOOP address + 3 and <= N - 2 (so the LOOP is never the END word).
  logic prog_ok;
  assign prog_ok = (prog_n_q != 10'd0) && (prog_n_q <= NMAX[9:0]) &&
      (!prog_loop_q || ((body_len >= BW'(3)) &&
                        (11'(prog_lp_at_q) + 11'(body_len) + 11'd2 <= 11'(prog_n_q))));

  // sequencer fields of the program word at an address below N
  function automatic logic [20:0] prog_fields(input logic [USP_IMEM_AW-1:0] addr);
    if ({1'b0, addr} == prog_n_q - 10'd1) begin
      prog_fields = {USP_SEQ_END, 10'd0, 9'd0};
    end else if (prog_loop_q && (addr == prog_lp_at_q)) begin
      prog_fields = {USP_SEQ_LOOP, 10'(prog_lp_cnt_q), prog_lp_end};
    end else begin
      prog_fields = {USP_SEQ_NOP, 10'd0, 9'd0};
    end
  endfunction

  // Instruction memory: registered read as in usp_sram_sp (data the cycle after the read, held
  // otherwise). Words at N and above hold anything (stale contents of an earlier image): a
  // free value in every read.
  logic [ 20:0] imem_fields;
  logic [159:0] imem_word;
  logic [159:0] imem_q;
  always_comb begin
    imem_fields = prog_fields(seq_imem_addr_f0);
    imem_word = 160'd0;
    imem_word[OP_LSB+:USP_F_SEQ_OP_W] = imem_fields[20:19];
    imem_word[CNT_LSB+:USP_F_SEQ_CNT_W] = imem_fields[18:9];
    imem_word[END_LSB+:USP_F_SEQ_END_W] = imem_fields[8:0];
    if ({1'b0, seq_imem_addr_f0} >= prog_n_q) begin
      imem_word = imem_stale;
    end
  end
  always_ff @(posedge clk) begin
    if (seq_imem_rd_en) begin
      imem_q <= imem_word;
    end
  end
  assign imem_rd_data_f = imem_q;

  // ------------------------------------------------------------ latency of the program
  // n_exec = N + (count - 1) * body length; L = n_exec + 8 (section 4.8); END in D at T+L-6.
  // Products are formed at their natural width PW, which CW exceeds.
  localparam integer PW = CNTW + BW;
  logic [PW-1:0] loop_extra;
  logic [CW-1:0] lat_l;
  logic [CW-1:0] lat_end_d;
  assign loop_extra = prog_loop_q ? PW'(prog_lp_cnt_q) * PW'(body_len) : {PW{1'b0}};
  assign lat_l = CW'(prog_n_q) + CW'(loop_extra) + CW'(USP_L_OVERHEAD);
  assign lat_end_d = lat_l - CW'(USP_RESULT_DELAY);

  // ------------------------------------------------------------ frame monitor
  // Accepted tick (section 9): a rising frame_tick while ARMED with enable high; the tick
  // history restarts with reset, as the controller's does. frame_q/since_q count the cycles
  // since the last accepted tick T (since_q = 1 in T+1) up to T+L.
  logic          tick_q;
  logic          tick_edge;
  logic          accept;
  logic          frame_q;
  logic [CW-1:0] since_q;
  logic          in_frame;  // cycles T+1 .. T+L-1
  logic          due;  // cycle T+L
  assign tick_edge = frame_tick && !tick_q;
  assign accept = (ctrl_state == USP_ST_ARMED) && enable && tick_edge;
  assign in_frame = frame_q && (since_q < lat_l);
  assign due = frame_q && (since_q == lat_l);
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_q  <= 1'b0;
      frame_q <= 1'b0;
      since_q <= {CW{1'b0}};
    end else begin
      tick_q <= frame_tick;
      if (accept) begin
        frame_q <= 1'b1;
        since_q <= CW'(1);
      end else if (due) begin
        frame_q <= 1'b0;
      end else if (frame_q) begin
        since_q <= since_q + CW'(1);
      end
    end
  end

  logic past_valid;
  logic prev_rst_n;
  logic prev_enable;
  logic prev_drop;  // a tick edge inside the frame in the previous cycle
  logic prev_overrun;
  initial past_valid = 1'b0;
  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
    prev_rst_n <= rst_n;
    prev_enable <= enable;
    prev_drop <= in_frame && tick_edge;
    prev_overrun <= status_overrun;
  end

  // ------------------------------------------------------------ assumptions
  // Verification starts from reset; the IMEM holds a program the loader accepted.
  always_comb if (!past_valid) assume (!rst_n);
  always_comb assume (prog_ok);

  // ------------------------------------------------------------ properties
  // F1 result_valid rises in T+L for an accepted tick at T, and in no other cycle.
  p_result_at_l :
  assert property (@(posedge clk) !rst_n || (result_valid == due));
  // F2 In T+1 .. T+L-1 the controller is in RUN, so a tick edge there is not accepted and
  // starts no frame.
  p_run_in_frame :
  assert property (@(posedge clk) !rst_n || !in_frame || (ctrl_state == USP_ST_RUN));
  // F3 A tick edge dropped in T+1 .. T+L-1 sets status_overrun, and nothing else sets it.
  p_drop_overrun :
  assert property (@(posedge clk)
      !(rst_n && prev_rst_n) || (prev_drop ? status_overrun : (status_overrun <= prev_overrun)));
  // F4 In T+L the controller is ARMED again if enable was high in T+L-1, so a tick in T+L
  // is accepted.
  p_armed_at_l :
  assert property (@(posedge clk) !(rst_n && result_valid && prev_enable) ||
                                  (ctrl_state == USP_ST_ARMED));

  // Non-vacuity (the cover task latency_cover.sby): a repeated loop ends on time, a frame
  // with a dropped tick ends on time, and a tick in T+L starts the next frame.
  logic frame_drop_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_drop_q <= 1'b0;
    end else if (accept) begin
      frame_drop_q <= 1'b0;
    end else if (in_frame && tick_edge) begin
      frame_drop_q <= 1'b1;
    end
  end
  c_loop_on_time :
  cover property (@(posedge clk) rst_n && result_valid && prog_loop_q && (prog_lp_cnt_q != 0));
  c_drop_on_time :
  cover property (@(posedge clk) rst_n && result_valid && frame_drop_q);
  c_accept_at_l :
  cover property (@(posedge clk) rst_n && result_valid && accept);

  // ------------------------------------------------------------ lemmas
  // Each lemma is proved with the properties; together they make F1..F4 inductive. They tie
  // the sequencer's PC and loop state to the cycles since T, with one ghost counter of the
  // jumps back; the body length times that count is the only product in the induction step.
  logic [    USP_IMEM_AW-1:0] pc_f;
  logic [    USP_IMEM_AW-1:0] pc_d;
  logic                       fetch;
  logic                       valid_f;
  logic                       lp0_vld;
  logic [USP_F_SEQ_CNT_W-1:0] lp0_rem;
  logic [           CNTW-1:0] done_iters;  // ghost: jumps back taken in this frame
  logic [             CW-1:0] idx_f;  // executed index of the instruction in F
  logic [               20:0] word_f;  // sequencer fields of the IMEM output
  logic [               20:0] word_d;  // and of the IR
  logic [               20:0] prog_word_f;  // program word at the address in F
  logic [               20:0] prog_word_d;  // and in D
  assign pc_f    = u_seq.seq_pc_f_q;
  assign pc_d    = u_seq.seq_pc_d_q;
  assign fetch   = u_seq.seq_fetch_q;
  assign valid_f = u_seq.seq_valid_f_q;
  assign lp0_vld = u_seq.seq_lp0_vld_q;
  assign lp0_rem = u_seq.seq_lp0_rem_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_iters <= {CNTW{1'b0}};
    end else if (ctrl_seq_start) begin
      done_iters <= {CNTW{1'b0}};
    end else if (u_seq.seq_jump_f0) begin
      done_iters <= done_iters + CNTW'(1);
    end
  end
  assign idx_f = CW'(pc_f) + CW'(PW'(done_iters) * PW'(body_len));
  assign word_f = {
    imem_q[OP_LSB+:USP_F_SEQ_OP_W],
    imem_q[CNT_LSB+:USP_F_SEQ_CNT_W],
    imem_q[END_LSB+:USP_F_SEQ_END_W]
  };
  assign word_d = {
    seq_ir_d[OP_LSB+:USP_F_SEQ_OP_W],
    seq_ir_d[CNT_LSB+:USP_F_SEQ_CNT_W],
    seq_ir_d[END_LSB+:USP_F_SEQ_END_W]
  };
  assign prog_word_f = prog_fields(pc_f);
  assign prog_word_d = prog_fields(pc_d);

  // The frame window: within T+1 .. T+L, and the controller's tick history is the monitor's.
  lem_window :
  assert property (@(posedge clk)
      !rst_n || ((!frame_q || ((since_q != {CW{1'b0}}) && (since_q <= lat_l))) &&
                 (u_ctrl.ctrl_tick_q == tick_q) &&
                 ((u_ctrl.ctrl_st_q == USP_ST_RUN) == in_frame) &&
                 (ctrl_seq_start == (frame_q && (since_q == CW'(1))))));
  // Sequencer activity by cycle: fetch and F from T+2, D from T+3, through END in D.
  lem_seq_timing :
  assert property (@(posedge clk)
      !rst_n || ((fetch == (frame_q && (since_q >= CW'(2)) && (since_q <= lat_end_d))) &&
                 (valid_f == (frame_q && (since_q >= CW'(2)) && (since_q <= lat_end_d))) &&
                 (seq_valid_d == (frame_q && (since_q >= CW'(3)) && (since_q <= lat_end_d)))));
  // END in D, then its copies in the controller's delay line, one stage a cycle.
  lem_end_line :
  assert property (@(posedge clk)
      !rst_n || ((seq_end_d == (frame_q && (since_q == lat_end_d))) &&
                 (u_ctrl.ctrl_end_dly_q[0] == (frame_q && (since_q == lat_end_d + CW'(1)))) &&
                 (u_ctrl.ctrl_end_dly_q[1] == (frame_q && (since_q == lat_end_d + CW'(2)))) &&
                 (u_ctrl.ctrl_end_dly_q[2] == (frame_q && (since_q == lat_end_d + CW'(3)))) &&
                 (u_ctrl.ctrl_end_dly_q[3] == (frame_q && (since_q == lat_end_d + CW'(4)))) &&
                 (u_ctrl.ctrl_end_dly_q[4] == (frame_q && (since_q == lat_end_d + CW'(5))))));
  // The instruction in F (the word behind END excepted) is executed instruction since_q - 2,
  // inside the program, and the IMEM output holds its word.
  lem_f_index :
  assert property (@(posedge clk)
      !rst_n || !valid_f || seq_end_d ||
      (({1'b0, pc_f} < prog_n_q) && (since_q == idx_f + CW'(2)) && (word_f == prog_word_f)));
  // D holds a program word, with its IR, and F its successor in executed order.
  lem_d_word :
  assert property (@(posedge clk)
      !rst_n || !seq_valid_d ||
      (({1'b0, pc_d} < prog_n_q) && (word_d == prog_word_d) &&
       (seq_end_d || (pc_f == pc_d + 9'd1) ||
        (lp0_vld && (pc_d == prog_lp_end) && (pc_f == prog_lp_at_q + 9'd1)))));
  // The loop stack: only the program's loop, level 0 only, active while F is in its body.
  lem_loop :
  assert property (@(posedge clk)
      !rst_n || (!u_seq.seq_lp1_vld_q &&
                 (!lp0_vld || (prog_loop_q && valid_f && !seq_end_d &&
                               (u_seq.seq_lp0_start_q == prog_lp_at_q + 9'd1) &&
                               (u_seq.seq_lp0_end_q == prog_lp_end) &&
                               (lp0_rem <= 10'(prog_lp_cnt_q)) && (pc_f > prog_lp_at_q) &&
                               (10'(done_iters) + lp0_rem == 10'(prog_lp_cnt_q)) &&
                               (pc_f <= prog_lp_end) &&
                               (!seq_valid_d || (pc_d > prog_lp_at_q)))) &&
                 (lp0_vld || !valid_f || seq_end_d ||
                  ((!prog_loop_q || (pc_f <= prog_lp_at_q + 9'd1)) &&
                   (done_iters == {CNTW{1'b0}})) ||
                  (prog_loop_q && (pc_f > prog_lp_end) && (done_iters == prog_lp_cnt_q)))));

endmodule
