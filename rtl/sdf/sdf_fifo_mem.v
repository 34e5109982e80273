// Sigma-delta front end FIFO storage (sigma-delta front end specification, section 10.8):
// 16 words of 22 bits in flops, one write port at the clock edge, one combinational read port.
module sdf_fifo_mem (
    input  wire        clk,
    input  wire        fifo_mem_wr_en,
    input  wire [ 3:0] fifo_mem_wr_addr,
    input  wire [21:0] fifo_mem_wr_data,
    input  wire [ 3:0] fifo_mem_rd_addr,
    output wire [21:0] fmem_rd_data
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "sdf_defs.vh"
  // verilator lint_on UNUSEDPARAM

  // Data only: a word is read only after it was written, so the flops need no reset.
  reg [SDF_FIFO_DEPTH*SDF_WORD_W-1:0] fmem_words_q;

  integer word;
  always @(posedge clk) begin
    for (word = 0; word < SDF_FIFO_DEPTH; word = word + 1) begin
      if (fifo_mem_wr_en && (fifo_mem_wr_addr == word[SDF_FIFO_AW-1:0])) begin
        fmem_words_q[word*SDF_WORD_W+:SDF_WORD_W] <= fifo_mem_wr_data;
      end
    end
  end

  assign fmem_rd_data = fmem_words_q[fifo_mem_rd_addr*SDF_WORD_W+:SDF_WORD_W];

endmodule
