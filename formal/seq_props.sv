// Formal property wrapper of usp_seq (specification sections 4.8, 6.5 and 9): a cleared IR
// without a valid instruction, END only on a valid instruction, valid only while busy. The
// IMEM output is a free input, so the properties hold for any memory contents.
// The concurrent-SVA twin is tb/checkers/usp_seq_formal_sva.sv.
module seq_props (
    input logic         clk,
    input logic         rst_n,
    input logic         ctrl_seq_start,
    input logic [159:0] imem_rd_data_f
);
  `include "usp_defs.vh"

  logic         seq_imem_rd_en;
  logic [  8:0] seq_imem_addr_f0;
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

  logic past_valid;
  initial past_valid = 1'b0;
  always_ff @(posedge clk) past_valid <= 1'b1;

  // ------------------------------------------------------------ assumptions (inputs only)
  // Verification starts from reset.
  always_comb if (!past_valid) assume (!rst_n);
  // Section 6.5: a start pulse while busy never happens (the controller guarantees it,
  // proved as p_seq_start_idle in ctrl_props).
  always_comb assume (!rst_n || !ctrl_seq_start || !seq_busy);

  // ------------------------------------------------------------ properties
  // S1 seq_ir_d is all zero whenever seq_valid_d is low.
  p_ir_zero :
  assert property (@(posedge clk) !rst_n || seq_valid_d || (seq_ir_d == 160'd0));
  // S2 seq_end_d implies seq_valid_d.
  p_end_valid :
  assert property (@(posedge clk) !rst_n || !seq_end_d || seq_valid_d);
  // S3 A valid instruction is in D only while the sequencer is busy (the words fetched
  // behind END never reach D).
  p_valid_busy :
  assert property (@(posedge clk) !rst_n || !seq_valid_d || seq_busy);

endmodule
