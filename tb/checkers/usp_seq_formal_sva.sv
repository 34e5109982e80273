// Concurrent-SVA twins of the usp_seq formal properties (formal/seq_props.sv S1..S3 and
// formal/seq_stack_props.sv S4), with the start rule of the formal environment as an assume
// property. Bound to usp_seq (S4 reads the stack's level-1 valid flop); fsva_hits counts
// non-vacuous evaluations. S4 holds for programs that pass the loader's rules.
module usp_seq_formal_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         ctrl_seq_start,
    input logic [159:0] seq_ir_d,
    input logic         seq_valid_d,
    input logic         seq_end_d,
    input logic         seq_busy,
    input logic         seq_lp1_vld_q
);
  `include "usp_defs.vh"

  localparam integer OP_LSB = USP_F_SEQ_LSB + USP_F_SEQ_OP_OFS;

  logic seq_push;
  assign seq_push = seq_valid_d && (seq_ir_d[OP_LSB+:USP_F_SEQ_OP_W] == USP_SEQ_LOOP);

  // ------------------------------------------------------------ environment assumption
  // Section 6.5: a start pulse while busy never happens.
  m_start_idle :
  assume property (@(posedge clk) disable iff (!rst_n) ctrl_seq_start |-> !seq_busy)
  else $fatal(1, "seq formal env: start pulse while busy");

  // ------------------------------------------------------------ properties
  // S1 seq_ir_d is all zero whenever seq_valid_d is low.
  a_ir_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !seq_valid_d |-> (seq_ir_d == 160'd0))
  else $fatal(1, "seq: IR not zero without a valid instruction");
  // S2 seq_end_d implies seq_valid_d.
  a_end_valid :
  assert property (@(posedge clk) disable iff (!rst_n) seq_end_d |-> seq_valid_d)
  else $fatal(1, "seq: END without a valid instruction");
  // S3 A valid instruction is in D only while the sequencer is busy.
  a_valid_busy :
  assert property (@(posedge clk) disable iff (!rst_n) seq_valid_d |-> seq_busy)
  else $fatal(1, "seq: valid instruction in D while idle");
  // S4 A LOOP in D never meets a full loop stack.
  a_stack_room :
  assert property (@(posedge clk) disable iff (!rst_n) seq_push |-> !seq_lp1_vld_q)
  else $fatal(1, "seq: loop stack overflow");

  // ------------------------------------------------------------ non-vacuous evaluations
  int unsigned fsva_hits = 0;
  always_ff @(posedge clk) begin
    if (rst_n) begin
      fsva_hits <= fsva_hits + 32'(!seq_valid_d) + 32'(seq_end_d) + 32'(seq_valid_d) +
          32'(seq_push);
    end
  end

endmodule
