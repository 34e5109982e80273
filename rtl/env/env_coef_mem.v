// Envelope demodulator coefficient store (envelope demodulator specification, sections 8.1 and
// 12.9): 120 words of 24 bits in flops, written over APB, read by the sequencer and by APB.
module env_coef_mem (
    input  wire        clk,
    input  wire        regs_cmem_wr_en,
    input  wire [ 6:0] regs_cmem_addr,
    input  wire [23:0] regs_cmem_wr_data,
    input  wire [ 6:0] seq_cmem_addr_q,
    output wire [23:0] cmem_rd_data,
    output wire [23:0] cmem_apb_data
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "env_defs.vh"
  // verilator lint_on UNUSEDPARAM

  // Data only, not reset: software writes a profile before a channel uses it.
  reg [ENV_CMEM_WORDS*ENV_CW-1:0] cmem_words_q;

  integer word;
  always @(posedge clk) begin
    for (word = 0; word < ENV_CMEM_WORDS; word = word + 1) begin
      if (regs_cmem_wr_en && (regs_cmem_addr == word[ENV_CMEM_AW-1:0])) begin
        cmem_words_q[word*ENV_CW+:ENV_CW] <= regs_cmem_wr_data;
      end
    end
  end

  localparam [ENV_CMEM_AW-1:0] CMEM_WORDS = ENV_CMEM_WORDS[ENV_CMEM_AW-1:0];

  // Indices 120..127 are never written and read 0.
  assign cmem_rd_data = (seq_cmem_addr_q < CMEM_WORDS) ?
      cmem_words_q[seq_cmem_addr_q*ENV_CW+:ENV_CW] : {ENV_CW{1'b0}};
  assign cmem_apb_data = (regs_cmem_addr < CMEM_WORDS) ?
      cmem_words_q[regs_cmem_addr*ENV_CW+:ENV_CW] : {ENV_CW{1'b0}};

endmodule
