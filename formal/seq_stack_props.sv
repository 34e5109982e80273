// Formal proof that the usp_seq loop stack never overflows (specification sections 4.8 and
// 8, LOOP) for every program that passes the loader's rules, over programs of up to
// PROG_MAX instructions held in a symbolic instruction memory.
// The concurrent-SVA twin is tb/checkers/usp_seq_formal_sva.sv (property p_stack_room).
module seq_stack_props #(
    parameter integer PROG_MAX = 24
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_seq_start
);
  `include "usp_defs.vh"

  localparam integer OP_LSB = USP_F_SEQ_LSB + USP_F_SEQ_OP_OFS;
  localparam integer CNT_LSB = USP_F_SEQ_LSB + USP_F_SEQ_CNT_OFS;
  localparam integer END_LSB = USP_F_SEQ_LSB + USP_F_SEQ_END_OFS;

  logic         seq_imem_rd_en;
  logic [  8:0] seq_imem_addr_f0;
  logic [159:0] imem_rd_data_f;
  logic [159:0] seq_ir_d;
  logic [  8:0] seq_pc_d;
  logic         seq_valid_d;
  logic         seq_end_d;
  logic         seq_busy;

  usp_seq u_dut (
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
  // Free initial values, held for ever: every program of the class at once. Only the
  // sequencer fields are modelled; the other fields do not reach the sequencer.
  logic [USP_F_SEQ_OP_W-1:0] prog_op_q[PROG_MAX];
  logic [USP_F_SEQ_CNT_W-1:0] prog_cnt_q[PROG_MAX];
  logic [USP_F_SEQ_END_W-1:0] prog_end_q[PROG_MAX];
  logic [USP_IMEM_AW-1:0] prog_n_q;  // instruction count N

  always_ff @(posedge clk) begin
    for (int j = 0; j < PROG_MAX; j++) begin
      prog_op_q[j]  <= prog_op_q[j];
      prog_cnt_q[j] <= prog_cnt_q[j];
      prog_end_q[j] <= prog_end_q[j];
    end
    prog_n_q <= prog_n_q;
  end

  // Instruction memory: registered read as in usp_sram_sp (data the cycle after the read,
  // held otherwise). Addresses at or above PROG_MAX read the all-zero word.
  logic [159:0] imem_word;
  logic [159:0] imem_q;
  always_comb begin
    imem_word = 160'd0;
    for (int j = 0; j < PROG_MAX; j++) begin
      if (seq_imem_addr_f0 == j[USP_IMEM_AW-1:0]) begin
        imem_word[OP_LSB+:USP_F_SEQ_OP_W]   = prog_op_q[j];
        imem_word[CNT_LSB+:USP_F_SEQ_CNT_W] = prog_cnt_q[j];
        imem_word[END_LSB+:USP_F_SEQ_END_W] = prog_end_q[j];
      end
    end
  end
  always_ff @(posedge clk) begin
    if (seq_imem_rd_en) begin
      imem_q <= imem_word;
    end
  end
  assign imem_rd_data_f = imem_q;

  // The loader's rules (section 8, codes OP, LOOP and END) over the symbolic program.
  logic       prog_ok;
  logic [1:0] active_cnt;  // active loops around instruction j
  always_comb begin
    prog_ok = (prog_n_q != 9'd0) && (prog_n_q <= PROG_MAX[USP_IMEM_AW-1:0]);
    for (int j = 0; j < PROG_MAX; j++) begin
      if (j[USP_IMEM_AW-1:0] < prog_n_q) begin
        // OP: seq.op 3 is rejected
        if (prog_op_q[j] == 2'd3) prog_ok = 1'b0;
        // END: at N - 1 and nowhere else
        if ((prog_op_q[j] == USP_SEQ_END) != (j[USP_IMEM_AW-1:0] == prog_n_q - 9'd1)) begin
          prog_ok = 1'b0;
        end
        if (prog_op_q[j] == USP_SEQ_LOOP) begin
          // LOOP: end >= j + 3 and end <= N - 2
          if ({1'b0, prog_end_q[j]} < j[USP_IMEM_AW:0] + 10'd3) prog_ok = 1'b0;
          if ({1'b0, prog_end_q[j]} + 10'd2 > {1'b0, prog_n_q}) prog_ok = 1'b0;
        end
      end
    end
    // LOOP: inside an active loop the end is strictly before that loop's end; never inside
    // two active loops. Loop i is active at j when i < j and end_i >= j.
    for (int j = 0; j < PROG_MAX; j++) begin
      active_cnt = 2'd0;
      for (int i = 0; i < j; i++) begin
        if ((prog_op_q[i] == USP_SEQ_LOOP) && (prog_end_q[i] >= j[USP_IMEM_AW-1:0])) begin
          if (active_cnt != 2'd2) active_cnt = active_cnt + 2'd1;
          if ((j[USP_IMEM_AW-1:0] < prog_n_q) && (prog_op_q[j] == USP_SEQ_LOOP) &&
              (prog_end_q[j] >= prog_end_q[i])) begin
            prog_ok = 1'b0;
          end
        end
      end
      if ((j[USP_IMEM_AW-1:0] < prog_n_q) && (prog_op_q[j] == USP_SEQ_LOOP) &&
          (active_cnt == 2'd2)) begin
        prog_ok = 1'b0;
      end
    end
  end

  logic past_valid;
  initial past_valid = 1'b0;
  always_ff @(posedge clk) past_valid <= 1'b1;

  // ------------------------------------------------------------ assumptions (inputs only)
  // Verification starts from reset.
  always_comb if (!past_valid) assume (!rst_n);
  // Sections 7 and 8: the engine runs only a program that the loader accepted.
  always_comb assume (prog_ok);
  // Section 6.5: a start pulse while busy never happens.
  always_comb assume (!rst_n || !ctrl_seq_start || !seq_busy);

  // ------------------------------------------------------------ program look-ups
  // Sequencer fields of the program word at the addresses the lemmas talk about.
  logic [USP_IMEM_AW-1:0] pc_f;
  logic [USP_IMEM_AW-1:0] pc_d;
  logic [USP_IMEM_AW-1:0] lp0_at;  // address of the LOOP of stack level 0
  logic [USP_IMEM_AW-1:0] lp1_at;
  logic [USP_F_SEQ_OP_W-1:0] op_f, op_d, op_lp0, op_lp1;
  logic [USP_F_SEQ_CNT_W-1:0] cnt_f, cnt_d;
  logic [USP_F_SEQ_END_W-1:0] end_f, end_d, end_lp0, end_lp1;

  assign pc_f   = u_dut.seq_pc_f_q;
  assign pc_d   = u_dut.seq_pc_d_q;
  assign lp0_at = u_dut.seq_lp0_start_q - 9'd1;
  assign lp1_at = u_dut.seq_lp1_start_q - 9'd1;

  always_comb begin
    op_f = 2'd0;
    op_d = 2'd0;
    op_lp0 = 2'd0;
    op_lp1 = 2'd0;
    cnt_f = 10'd0;
    cnt_d = 10'd0;
    end_f = 9'd0;
    end_d = 9'd0;
    end_lp0 = 9'd0;
    end_lp1 = 9'd0;
    for (int j = 0; j < PROG_MAX; j++) begin
      if (pc_f == j[USP_IMEM_AW-1:0]) begin
        op_f  = prog_op_q[j];
        cnt_f = prog_cnt_q[j];
        end_f = prog_end_q[j];
      end
      if (pc_d == j[USP_IMEM_AW-1:0]) begin
        op_d  = prog_op_q[j];
        cnt_d = prog_cnt_q[j];
        end_d = prog_end_q[j];
      end
      if (lp0_at == j[USP_IMEM_AW-1:0]) begin
        op_lp0  = prog_op_q[j];
        end_lp0 = prog_end_q[j];
      end
      if (lp1_at == j[USP_IMEM_AW-1:0]) begin
        op_lp1  = prog_op_q[j];
        end_lp1 = prog_end_q[j];
      end
    end
  end

  logic                   valid_f;
  logic                   fetch;
  logic                   lp0_vld;
  logic                   lp1_vld;
  logic [USP_IMEM_AW-1:0] lp0_start;
  logic [USP_IMEM_AW-1:0] lp1_start;
  logic [USP_IMEM_AW-1:0] lp0_end;
  logic [USP_IMEM_AW-1:0] lp1_end;
  assign valid_f   = u_dut.seq_valid_f_q;
  assign fetch     = u_dut.seq_fetch_q;
  assign lp0_vld   = u_dut.seq_lp0_vld_q;
  assign lp1_vld   = u_dut.seq_lp1_vld_q;
  assign lp0_start = u_dut.seq_lp0_start_q;
  assign lp1_start = u_dut.seq_lp1_start_q;
  assign lp0_end   = u_dut.seq_lp0_end_q;
  assign lp1_end   = u_dut.seq_lp1_end_q;

  // ------------------------------------------------------------ properties
  // S4 A LOOP in D (a push) never meets a full stack (two active loops).
  logic seq_push;
  assign seq_push = seq_valid_d && (seq_ir_d[OP_LSB+:USP_F_SEQ_OP_W] == USP_SEQ_LOOP);
  p_stack_room :
  assert property (@(posedge clk) !rst_n || !(seq_push && lp1_vld));

  // Non-vacuity: the program class reaches a push of a nested loop, and a push after a
  // popped loop (reached by the cover task of seq_stack.sby).
  logic pop_seen_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_seen_q <= 1'b0;
    end else if (u_dut.seq_pop_f0) begin
      pop_seen_q <= 1'b1;
    end
  end
  c_nested_push :
  cover property (@(posedge clk) rst_n && seq_push && lp0_vld);
  c_push_after_pop :
  cover property (@(posedge clk) rst_n && seq_push && lp0_vld && pop_seen_q);

  // Lemmas that make S4 inductive; each is itself proved.
  // The IMEM output and the IR hold the program words of the addresses in F and D.
  lem_word_f :
  assert property (@(posedge clk)
      !rst_n || !valid_f || ({imem_q[OP_LSB+:2], imem_q[CNT_LSB+:10], imem_q[END_LSB+:9]} ==
                             {op_f, cnt_f, end_f}));
  lem_word_d :
  assert property (@(posedge clk)
      !rst_n || !seq_valid_d ||
      ({seq_ir_d[OP_LSB+:2], seq_ir_d[CNT_LSB+:10], seq_ir_d[END_LSB+:9]} == {op_d, cnt_d, end_d}));
  // Fetched and decoded addresses stay inside the program (the words behind END excepted).
  lem_pc_range :
  assert property (@(posedge clk)
      !rst_n || ((!seq_valid_d || (pc_d < prog_n_q)) &&
                 (!valid_f || seq_end_d || (pc_f < prog_n_q)) && (!valid_f || fetch)));
  // Stack entries are LOOPs of the program, level 1 encloses level 0, and only a running
  // program has active loops.
  lem_stack_shape :
  assert property (@(posedge clk)
      !rst_n || ((!lp1_vld || lp0_vld) && (!lp0_vld || fetch) &&
                 (!lp0_vld || ((lp0_start != 9'd0) && (lp0_at < prog_n_q) &&
                               (op_lp0 == USP_SEQ_LOOP) && (lp0_end == end_lp0))) &&
                 (!lp1_vld || ((lp1_start != 9'd0) && (lp1_at < prog_n_q) &&
                               (op_lp1 == USP_SEQ_LOOP) && (lp1_end == end_lp1) &&
                               (lp1_start <= lp0_at) && (lp0_at <= lp1_end)))));
  // The instructions in F and D lie in the bodies of the active loops.
  lem_in_body :
  assert property (@(posedge clk)
      !rst_n ||
      ((!(seq_valid_d && lp0_vld) || ((lp0_start <= pc_d) && (pc_d <= lp0_end))) &&
       (!(seq_valid_d && lp1_vld) || ((lp1_start <= pc_d) && (pc_d <= lp1_end))) &&
       (!(valid_f && !seq_end_d && lp0_vld) || ((lp0_start <= pc_f) && (pc_f <= lp0_end))) &&
       (!(valid_f && !seq_end_d && lp1_vld) || ((lp1_start <= pc_f) && (pc_f <= lp1_end)))));
  // F holds the successor of D: the next address, or the loop start after a jump back.
  lem_succ :
  assert property (@(posedge clk)
      !rst_n || !(seq_valid_d && valid_f && !seq_end_d) || (pc_f == pc_d + 9'd1) ||
      (lp0_vld && (pc_d == lp0_end) && (pc_f == lp0_start)));

endmodule
