// Bound checker for usp_alu (spec 4.4, 4.6, 6.4): a store in E1 only for an ST in D the
// cycle before, a saturation flag only after a saturating op, and an output register that
// changes only two cycles after an op that produces a result.
module usp_alu_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] top_op_d,
    input logic        alu_st_en_e1,
    input logic [15:0] alu_out_q,
    input logic        alu_sat_q
);
  `include "usp_defs.vh"

  // Op history since reset (reset clears the pipeline control bits, so the history restarts).
  logic [3:0] chk_op_e1_q;
  logic [3:0] chk_op_e2_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_op_e1_q <= USP_ALU_NOP;
      chk_op_e2_q <= USP_ALU_NOP;
    end else begin
      chk_op_e1_q <= top_op_d;
      chk_op_e2_q <= chk_op_e1_q;
    end
  end

  wire op_e2_saturating = (chk_op_e2_q == USP_ALU_ADDS) || (chk_op_e2_q == USP_ALU_SUBS) ||
                          (chk_op_e2_q == USP_ALU_SLS) || (chk_op_e2_q == USP_ALU_SATN);
  wire op_e2_result = (chk_op_e2_q != USP_ALU_NOP) && (chk_op_e2_q != USP_ALU_ST);

  store_only_for_st_a :
  assert property (@(posedge clk) disable iff (!rst_n) alu_st_en_e1 == (chk_op_e1_q == USP_ALU_ST))
  else $fatal(1, "usp_alu_chk: store enable %b for op %0d in E1", alu_st_en_e1, chk_op_e1_q);

  sat_only_for_saturating_op_a :
  assert property (@(posedge clk) disable iff (!rst_n) alu_sat_q |-> op_e2_saturating)
  else $fatal(1, "usp_alu_chk: saturation flag after op %0d", chk_op_e2_q);

  out_changes_on_result_a :
  assert property (@(posedge clk) disable iff (!rst_n) !op_e2_result |-> $stable(alu_out_q))
  else $fatal(1, "usp_alu_chk: output register changed after op %0d", chk_op_e2_q);

endmodule
