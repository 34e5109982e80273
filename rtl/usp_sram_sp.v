// usp_sram_sp: single-port RAM with a one-cycle registered read; rdata holds when not read
// (engine specification, section 5). Behavioral model by default; with USP_SRAM_MACRO
// defined it instantiates IHP SG13G2 single-port macros with the BIST port tied off.
module usp_sram_sp #(
    parameter integer DEPTH = 1024,
    parameter integer WIDTH = 16,
    parameter integer AW    = 10
) (
    input  wire             clk,
    input  wire             sram_en,
    input  wire             sram_we,
    input  wire [   AW-1:0] sram_addr,
    input  wire [WIDTH-1:0] sram_wdata,
    output wire [WIDTH-1:0] sram_rdata
);
  // verilator lint_off UNUSEDPARAM
  // project-wide definitions: each unit uses only a subset of them
  `include "usp_defs.vh"
  // verilator lint_on UNUSEDPARAM

`ifdef USP_SRAM_MACRO
  // Macro enables are active high. A write does not update the output (A_REN low), so the
  // read data hold exactly as in the behavioral model.
  wire sram_men;
  wire sram_wen;
  wire sram_ren;

  assign sram_men = sram_en;
  assign sram_wen = sram_en & sram_we;
  assign sram_ren = sram_en & ~sram_we;

  generate
    if ((DEPTH == 1024) && (WIDTH == 16) && (AW == 10)) begin : g_1024x16
      RM_IHPSG13_1P_1024x16_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (sram_men),
          .A_WEN      (sram_wen),
          .A_REN      (sram_ren),
          .A_ADDR     (sram_addr),
          .A_DIN      (sram_wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (sram_rdata),
          .A_BM       ({16{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({10{1'b0}}),
          .A_BIST_DIN ({16{1'b0}}),
          .A_BIST_BM  ({16{1'b0}})
      );
    end else if ((DEPTH == 512) && (WIDTH == 160) && (AW == 9)) begin : g_512x160
      // three 64-bit macros side by side; the top 32 bits are written as 0 and not read
      localparam integer MACRO_W = 64;
      localparam integer NMACRO = 3;
      wire [NMACRO*MACRO_W-1:0] sram_din_pad;
      // verilator lint_off UNUSEDSIGNAL
      // the top 32 bits of the third macro carry no data
      wire [NMACRO*MACRO_W-1:0] sram_dout_pad;
      // verilator lint_on UNUSEDSIGNAL
      genvar macro_gi;

      assign sram_din_pad = {{(NMACRO * MACRO_W - WIDTH) {1'b0}}, sram_wdata};
      assign sram_rdata   = sram_dout_pad[WIDTH-1:0];

      for (macro_gi = 0; macro_gi < NMACRO; macro_gi = macro_gi + 1) begin : g_macro
        RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (sram_men),
            .A_WEN      (sram_wen),
            .A_REN      (sram_ren),
            .A_ADDR     (sram_addr),
            .A_DIN      (sram_din_pad[macro_gi*MACRO_W+:MACRO_W]),
            .A_DLY      (1'b1),
            .A_DOUT     (sram_dout_pad[macro_gi*MACRO_W+:MACRO_W]),
            .A_BM       ({MACRO_W{1'b1}}),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR({9{1'b0}}),
            .A_BIST_DIN ({MACRO_W{1'b0}}),
            .A_BIST_BM  ({MACRO_W{1'b0}})
        );
      end
    end else begin : g_unsupported
      // no macro for this size: elaboration stops on the missing module
      usp_sram_sp_no_macro_for_this_size u_unsupported ();
    end
  endgenerate
`else
  reg [WIDTH-1:0] sram_mem_q[0:DEPTH-1];
  reg [WIDTH-1:0] sram_rdata_q;

  always @(posedge clk) begin
    if (sram_en) begin
      if (sram_we) begin
        sram_mem_q[sram_addr] <= sram_wdata;
      end else begin
        sram_rdata_q <= sram_mem_q[sram_addr];
      end
    end
  end

  assign sram_rdata = sram_rdata_q;
`endif

endmodule
