// usp_coef_mem: 1,024 x 16 coefficient memory of one MAC, loader write port and MAC read
// port on one single-port RAM (engine specification, section 6.6). A write has priority
// over a read.
module usp_coef_mem (
    input  wire        clk,
    input  wire        ldr_coef_wr_en,
    input  wire [ 9:0] ldr_coef_wr_addr,
    input  wire [15:0] ldr_coef_wr_data,
    input  wire        mac_coef_rd_en_d,
    input  wire [ 9:0] mac_coef_addr_d,
    output wire [15:0] coef_rd_data_e1
);
  // verilator lint_off UNUSEDPARAM
  // project-wide definitions: each unit uses only a subset of them
  `include "usp_defs.vh"
  // verilator lint_on UNUSEDPARAM

  wire                   coef_en;
  wire [USP_COEF_AW-1:0] coef_addr;

  // Coefficients are written only at load and read only while the engine runs.
  assign coef_en   = ldr_coef_wr_en | mac_coef_rd_en_d;
  assign coef_addr = ldr_coef_wr_en ? ldr_coef_wr_addr : mac_coef_addr_d;

  usp_sram_sp #(
      .DEPTH(USP_COEF_DEPTH),
      .WIDTH(USP_DATA_W),
      .AW   (USP_COEF_AW)
  ) u_sram (
      .clk       (clk),
      .sram_en   (coef_en),
      .sram_we   (ldr_coef_wr_en),
      .sram_addr (coef_addr),
      .sram_wdata(ldr_coef_wr_data),
      .sram_rdata(coef_rd_data_e1)
  );

endmodule
