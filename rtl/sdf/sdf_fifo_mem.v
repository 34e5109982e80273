// Sigma-delta front end FIFO storage (sigma-delta front end specification, section 10.10):
// 16 words of 22 bits in flops, eight write ports at the clock edge (distinct addresses, one per
// channel), one combinational read port.
module sdf_fifo_mem (
    input  wire         clk,
    input  wire [  7:0] fifo_mem_wr_en,
    input  wire [ 31:0] fifo_mem_wr_addr,
    input  wire [175:0] fifo_mem_wr_data,
    input  wire [  3:0] fifo_mem_rd_addr,
    output wire [ 21:0] fmem_rd_data
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "sdf_defs.vh"
  // verilator lint_on UNUSEDPARAM

  // Data only: a word is read only after it was written, so the flops need no reset.
  reg [SDF_FIFO_DEPTH*SDF_WORD_W-1:0] fmem_words_q;

  // The enabled ports' addresses are distinct (the FIFO gives consecutive ones), so at most one
  // port matches a word; the last matching port in index order would win otherwise.
  integer word;
  integer port;
  always @(posedge clk) begin
    for (word = 0; word < SDF_FIFO_DEPTH; word = word + 1) begin
      for (port = 0; port < SDF_NCH; port = port + 1) begin
        if (fifo_mem_wr_en[port]
            && (fifo_mem_wr_addr[port*SDF_FIFO_AW+:SDF_FIFO_AW] == word[SDF_FIFO_AW-1:0])) begin
          fmem_words_q[word*SDF_WORD_W+:SDF_WORD_W] <= fifo_mem_wr_data[port*SDF_WORD_W+:SDF_WORD_W];
        end
      end
    end
  end

  assign fmem_rd_data = fmem_words_q[fifo_mem_rd_addr*SDF_WORD_W+:SDF_WORD_W];

endmodule
