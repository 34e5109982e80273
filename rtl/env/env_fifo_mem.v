// Envelope demodulator FIFO storage (envelope demodulator specification, section 12.1): DEPTH
// words of WIDTH bits in flops, one write port at the clock edge, one combinational read port.
module env_fifo_mem #(
    parameter integer DEPTH = 8,
    parameter integer AW    = 3,
    parameter integer WIDTH = 22
) (
    input  wire             clk,
    input  wire             mem_wr_en,
    input  wire [   AW-1:0] mem_wr_addr,
    input  wire [WIDTH-1:0] mem_wr_data,
    input  wire [   AW-1:0] mem_rd_addr,
    output wire [WIDTH-1:0] fmem_rd_data
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "env_defs.vh"
  // verilator lint_on UNUSEDPARAM

  // Data only: a word is read only after it was written, so the flops need no reset.
  reg [DEPTH*WIDTH-1:0] fmem_words_q;

  integer word;
  always @(posedge clk) begin
    for (word = 0; word < DEPTH; word = word + 1) begin
      if (mem_wr_en && (mem_wr_addr == word[AW-1:0])) begin
        fmem_words_q[word*WIDTH+:WIDTH] <= mem_wr_data;
      end
    end
  end

  assign fmem_rd_data = fmem_words_q[mem_rd_addr*WIDTH+:WIDTH];

endmodule
