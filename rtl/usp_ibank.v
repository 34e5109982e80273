// ubiety-spectra input frame banks (specification sections 5 and 6.7): two banks of 32 x 16
// samples in flops, written one 32-bit beat at a time by usp_axi_rd, read by the ALU.
module usp_ibank (
    input  wire        clk,
    input  wire        axrd_ibank_wr_en,
    input  wire        axrd_ibank_wr_bank,
    input  wire [ 3:0] axrd_ibank_wr_beat,
    input  wire [31:0] axrd_ibank_wr_data,
    input  wire        ctrl_ibank_sel,
    input  wire        ctrl_ibank_zero,
    input  wire [ 4:0] alu_ld_addr_e1,
    output wire [15:0] ibank_rd_data_e1
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "usp_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer IBANK_WORDS = 2 * USP_BEATS;

  // Stored as beats: entry {bank, beat}; sample 2i in bits 15:0, sample 2i+1 in bits 31:16.
  reg [USP_AXI_DATA_W-1:0] ibank_mem_q[0:IBANK_WORDS-1];
  wire [USP_AXI_DATA_W-1:0] ibank_rd_beat_e1;

  // Data storage only: no reset (section 5).
  always @(posedge clk) begin
    if (axrd_ibank_wr_en) begin
      ibank_mem_q[{axrd_ibank_wr_bank, axrd_ibank_wr_beat}] <= axrd_ibank_wr_data;
    end
  end

  assign ibank_rd_beat_e1 = ibank_mem_q[{ctrl_ibank_sel, alu_ld_addr_e1[USP_BANK_AW-1:1]}];
  // A bank judged bad reads as zero.
  assign ibank_rd_data_e1 = ctrl_ibank_zero ? {USP_DATA_W{1'b0}} :
      (alu_ld_addr_e1[0] ? ibank_rd_beat_e1[31:16] : ibank_rd_beat_e1[15:0]);

endmodule
