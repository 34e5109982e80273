// Bound checker for usp_seq (spec 4.8, 6.5): no start while busy, the instruction in D is
// inside the program, one END per start, END only with a valid instruction while busy, and
// an all-zero instruction register when no instruction is valid.
module usp_seq_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         ctrl_seq_start,
    input logic [  8:0] prog_last_addr,
    input logic [159:0] seq_ir_d,
    input logic [  8:0] seq_pc_d,
    input logic         seq_valid_d,
    input logic         seq_end_d,
    input logic         seq_busy
);
  `include "usp_defs.vh"

  // END instructions seen in D since the last start pulse.
  logic [1:0] chk_end_count_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_end_count_q <= 2'd0;
    else if (ctrl_seq_start) chk_end_count_q <= 2'd0;
    else if (seq_end_d && chk_end_count_q != 2'd3) chk_end_count_q <= chk_end_count_q + 2'd1;
  end

  no_start_while_busy_a :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_seq_start |-> !seq_busy)
  else $fatal(1, "usp_seq_chk: start pulse while busy");

  pc_in_program_a :
  assert property (@(posedge clk) disable iff (!rst_n) seq_valid_d |-> (seq_pc_d <= prog_last_addr))
  else $fatal(1, "usp_seq_chk: pc %0d beyond the END address %0d", seq_pc_d, prog_last_addr);

  one_end_per_start_a :
  assert property (@(posedge clk) disable iff (!rst_n) seq_end_d |-> (chk_end_count_q == 2'd0))
  else $fatal(1, "usp_seq_chk: second END after one start");

  end_is_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n) seq_end_d |-> (seq_valid_d && seq_busy))
  else $fatal(1, "usp_seq_chk: END in D without a valid instruction or busy");

  end_at_last_addr_a :
  assert property (@(posedge clk) disable iff (!rst_n) seq_end_d |-> (seq_pc_d == prog_last_addr))
  else $fatal(1, "usp_seq_chk: END at pc %0d, program ends at %0d", seq_pc_d, prog_last_addr);

  ir_zero_when_invalid_a :
  assert property (@(posedge clk) disable iff (!rst_n) !seq_valid_d |-> (seq_ir_d == '0))
  else $fatal(1, "usp_seq_chk: instruction register not zero without a valid instruction");

endmodule
