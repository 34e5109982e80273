// Simulation model of the IHP SG13G2 SRAM macro RM_IHPSG13_1P_512x64_c2_bm_bist
// for the gate-level benches: ports as in the macro's views; the design ties BIST off.
module RM_IHPSG13_1P_512x64_c2_bm_bist (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [ 8:0] A_ADDR,
    input  wire [63:0] A_DIN,
    input  wire        A_DLY,
    output wire [63:0] A_DOUT,
    input  wire [63:0] A_BM,
    input  wire        A_BIST_CLK,
    input  wire        A_BIST_EN,
    input  wire        A_BIST_MEN,
    input  wire        A_BIST_WEN,
    input  wire        A_BIST_REN,
    input  wire [ 8:0] A_BIST_ADDR,
    input  wire [63:0] A_BIST_DIN,
    input  wire [63:0] A_BIST_BM
);
  usp_gl_sram_core #(
      .WORDS(512),
      .BITS (64),
      .AW   (9)
  ) u_core (
      .clk    (A_CLK),
      .men    (A_MEN),
      .wen    (A_WEN),
      .ren    (A_REN),
      .addr   (A_ADDR),
      .din    (A_DIN),
      .bm     (A_BM),
      .bist_en(A_BIST_EN),
      .dout   (A_DOUT)
  );
endmodule
