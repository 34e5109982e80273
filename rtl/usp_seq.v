// usp_seq: program sequencer with PC, a two-deep hardware loop stack, END detection and the
// instruction register (engine specification, sections 4.3, 4.8, 6.5 and 9). Stages: F0
// address to the IMEM, F IMEM output to the IR, D instruction on seq_ir_d.
module usp_seq (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         ctrl_seq_start,
    output wire         seq_imem_rd_en,
    output wire [  8:0] seq_imem_addr_f0,
    input  wire [159:0] imem_rd_data_f,
    output wire [159:0] seq_ir_d,
    output wire [  8:0] seq_pc_d,
    output wire         seq_valid_d,
    output wire         seq_end_d,
    output wire         seq_busy
);
  // verilator lint_off UNUSEDPARAM
  // project-wide definitions: each unit uses only a subset of them
  `include "usp_defs.vh"
  // verilator lint_on UNUSEDPARAM

  // Loop control and why the loader's rules (engine specification, section 4.8) suffice:
  //
  // * Only the top entry (level 0) is compared, against the PC fetched in the previous cycle
  //   (seq_pc_f_q); a match with iterations left sends F0 to the loop start, a match on the
  //   last iteration pops. Fetches after a jump are back to back, so no bubble appears.
  // * A LOOP at address a is pushed when it is in D; F has then fetched a + 1 and F0 fetches
  //   a + 2, both compared against the old top. The first compare against the new entry sees
  //   a + 2, so any end >= a + 2 works; the rule end >= a + 3 is stricter.
  // * Strict nesting keeps an inner body away from the outer end, so comparing only the top
  //   entry never misses an outer end. The instruction just fetched before a loop end lies in
  //   the same body, and a LOOP there would be a third level or not strictly nested, so a
  //   push never meets a jump or a pop in the same cycle.
  // * Depth 2 bounds the stack; END is never inside a body, so the stack is empty at END and
  //   the words fetched behind END never match a loop end. A start pulse clears the stack
  //   anyway.

  // ---------------------------------------------------------------- registered state
  reg                        seq_fetch_q;  // F0 fetches in this cycle (after the start)
  reg  [    USP_IMEM_AW-1:0] seq_pc_f_q;  // address fetched in the previous cycle
  reg                        seq_valid_f_q;  // the IMEM output is a word to decode
  reg  [    USP_INSTR_W-1:0] seq_ir_q;  // instruction register (data, not reset)
  reg                        seq_valid_d_q;
  reg  [    USP_IMEM_AW-1:0] seq_pc_d_q;

  // loop stack, level 0 is the innermost active loop
  reg                        seq_lp0_vld_q;
  reg  [    USP_IMEM_AW-1:0] seq_lp0_start_q;
  reg  [    USP_IMEM_AW-1:0] seq_lp0_end_q;
  reg  [USP_F_SEQ_CNT_W-1:0] seq_lp0_rem_q;  // jumps back still to take
  reg                        seq_lp1_vld_q;
  reg  [    USP_IMEM_AW-1:0] seq_lp1_start_q;
  reg  [    USP_IMEM_AW-1:0] seq_lp1_end_q;
  reg  [USP_F_SEQ_CNT_W-1:0] seq_lp1_rem_q;

  // ---------------------------------------------------------------- stage F0
  wire                       seq_f0_active;
  wire                       seq_lp_hit_f0;
  wire                       seq_lp_more_f0;
  wire                       seq_jump_f0;
  wire                       seq_pop_f0;

  assign seq_f0_active = ctrl_seq_start | seq_fetch_q;
  assign seq_lp_hit_f0 = seq_lp0_vld_q && (seq_pc_f_q == seq_lp0_end_q);
  assign seq_lp_more_f0 = (seq_lp0_rem_q != {USP_F_SEQ_CNT_W{1'b0}});
  assign seq_jump_f0 = seq_fetch_q && seq_lp_hit_f0 && seq_lp_more_f0;
  assign seq_pop_f0 = seq_fetch_q && seq_lp_hit_f0 && !seq_lp_more_f0;

  assign seq_imem_rd_en = seq_f0_active;
  assign seq_imem_addr_f0 = ctrl_seq_start ? {USP_IMEM_AW{1'b0}} :
      (seq_lp_hit_f0 && seq_lp_more_f0) ? seq_lp0_start_q : seq_pc_f_q + 1'b1;

  // ---------------------------------------------------------------- stage D decode
  wire [USP_F_SEQ_OP_W-1:0] seq_op_d;
  wire                      seq_push_d;

  assign seq_op_d = seq_ir_q[USP_F_SEQ_LSB+USP_F_SEQ_OP_OFS+:USP_F_SEQ_OP_W];
  assign seq_valid_d = seq_valid_d_q;
  assign seq_ir_d = seq_ir_q & {USP_INSTR_W{seq_valid_d_q}};
  assign seq_pc_d = seq_pc_d_q;
  assign seq_end_d = seq_valid_d_q && (seq_op_d == USP_SEQ_END);
  assign seq_push_d = seq_valid_d_q && (seq_op_d == USP_SEQ_LOOP);
  assign seq_busy = seq_fetch_q;

  // ---------------------------------------------------------------- fetch and decode flops
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_fetch_q   <= 1'b0;
      seq_pc_f_q    <= {USP_IMEM_AW{1'b0}};
      seq_valid_f_q <= 1'b0;
      seq_valid_d_q <= 1'b0;
      seq_pc_d_q    <= {USP_IMEM_AW{1'b0}};
    end else begin
      // END in D stops fetching; the two words fetched behind it never reach D
      if (ctrl_seq_start) begin
        seq_fetch_q <= 1'b1;
      end else if (seq_end_d) begin
        seq_fetch_q <= 1'b0;
      end
      if (seq_f0_active) begin
        seq_pc_f_q <= seq_imem_addr_f0;
      end
      seq_valid_f_q <= seq_f0_active && !seq_end_d;
      seq_valid_d_q <= seq_valid_f_q && !seq_end_d;
      seq_pc_d_q    <= seq_pc_f_q;
    end
  end

  // Nothing but a flop after the IMEM output; the valid bit qualifies the word.
  always @(posedge clk) begin
    seq_ir_q <= imem_rd_data_f;
  end

  // ---------------------------------------------------------------- loop stack
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_lp0_vld_q   <= 1'b0;
      seq_lp0_start_q <= {USP_IMEM_AW{1'b0}};
      seq_lp0_end_q   <= {USP_IMEM_AW{1'b0}};
      seq_lp0_rem_q   <= {USP_F_SEQ_CNT_W{1'b0}};
      seq_lp1_vld_q   <= 1'b0;
      seq_lp1_start_q <= {USP_IMEM_AW{1'b0}};
      seq_lp1_end_q   <= {USP_IMEM_AW{1'b0}};
      seq_lp1_rem_q   <= {USP_F_SEQ_CNT_W{1'b0}};
    end else if (ctrl_seq_start) begin
      seq_lp0_vld_q <= 1'b0;
      seq_lp1_vld_q <= 1'b0;
    end else if (seq_push_d) begin
      // body a + 1 .. end, count - 1 jumps back
      seq_lp1_vld_q   <= seq_lp0_vld_q;
      seq_lp1_start_q <= seq_lp0_start_q;
      seq_lp1_end_q   <= seq_lp0_end_q;
      seq_lp1_rem_q   <= seq_lp0_rem_q;
      seq_lp0_vld_q   <= 1'b1;
      seq_lp0_start_q <= seq_pc_d_q + 1'b1;
      seq_lp0_end_q   <= seq_ir_q[USP_F_SEQ_LSB+USP_F_SEQ_END_OFS+:USP_F_SEQ_END_W];
      seq_lp0_rem_q   <= seq_ir_q[USP_F_SEQ_LSB+USP_F_SEQ_CNT_OFS+:USP_F_SEQ_CNT_W];
    end else if (seq_pop_f0) begin
      seq_lp0_vld_q   <= seq_lp1_vld_q;
      seq_lp0_start_q <= seq_lp1_start_q;
      seq_lp0_end_q   <= seq_lp1_end_q;
      seq_lp0_rem_q   <= seq_lp1_rem_q;
      seq_lp1_vld_q   <= 1'b0;
    end else if (seq_jump_f0) begin
      seq_lp0_rem_q <= seq_lp0_rem_q - 1'b1;
    end
  end

endmodule
