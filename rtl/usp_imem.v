// usp_imem: 512 x 160 instruction memory, loader write port and sequencer read port on one
// single-port RAM (engine specification, section 6.6). A write has priority over a read.
module usp_imem (
    input  wire         clk,
    input  wire         ldr_imem_wr_en,
    input  wire [  8:0] ldr_imem_wr_addr,
    input  wire [159:0] ldr_imem_wr_data,
    input  wire         seq_imem_rd_en,
    input  wire [  8:0] seq_imem_addr_f0,
    output wire [159:0] imem_rd_data_f
);
  // verilator lint_off UNUSEDPARAM
  // project-wide definitions: each unit uses only a subset of them
  `include "usp_defs.vh"
  // verilator lint_on UNUSEDPARAM

  wire                   imem_en;
  wire [USP_IMEM_AW-1:0] imem_addr;

  // The program is written only at load and read only while the engine runs.
  assign imem_en   = ldr_imem_wr_en | seq_imem_rd_en;
  assign imem_addr = ldr_imem_wr_en ? ldr_imem_wr_addr : seq_imem_addr_f0;

  usp_sram_sp #(
      .DEPTH(USP_IMEM_DEPTH),
      .WIDTH(USP_INSTR_W),
      .AW   (USP_IMEM_AW)
  ) u_sram (
      .clk       (clk),
      .sram_en   (imem_en),
      .sram_we   (ldr_imem_wr_en),
      .sram_addr (imem_addr),
      .sram_wdata(ldr_imem_wr_data),
      .sram_rdata(imem_rd_data_f)
  );

endmodule
