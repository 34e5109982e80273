// ubiety-spectra output spectrum banks (specification sections 5 and 6.7): two banks of
// 32 x 16 results in flops, written one sample at a time by the ALU, read as beats for AXI.
module usp_obank (
    input  wire        clk,
    input  wire        alu_st_en_e1,
    input  wire        ctrl_obank_sel,
    input  wire [ 4:0] alu_st_addr_e1,
    input  wire [15:0] alu_st_data_e1,
    input  wire        axwr_obank_rd_bank,
    input  wire [ 3:0] axwr_obank_rd_beat,
    output wire [31:0] obank_rd_data
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "usp_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer OBANK_SAMPLES = 2 * USP_FRAME_LEN;

  // Stored as samples: entry {bank, sample}; beat i carries samples 2i (15:0) and 2i+1.
  reg [USP_DATA_W-1:0] obank_mem_q[0:OBANK_SAMPLES-1];

  // Data storage only: no reset (section 5).
  always @(posedge clk) begin
    if (alu_st_en_e1) begin
      obank_mem_q[{ctrl_obank_sel, alu_st_addr_e1}] <= alu_st_data_e1;
    end
  end

  assign obank_rd_data = {
    obank_mem_q[{axwr_obank_rd_bank, axwr_obank_rd_beat, 1'b1}],
    obank_mem_q[{axwr_obank_rd_bank, axwr_obank_rd_beat, 1'b0}]
  };

endmodule
