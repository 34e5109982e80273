// Sigma-delta front end modulator clock (sigma-delta front end specification, section 4.1):
// sdf_mclk_out at clk / 2H, H = MCLK_DIV + 2 taken at each rising edge, and per-channel sample
// strobes SDLY + 2 cycles after each rising edge, so that the capture sees synchronized data.
module sdf_clkgen (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        regs_mclk_en,
    input  wire [ 5:0] regs_mclk_div,
    input  wire [55:0] regs_sdly,
    output reg         clkgen_mclk_q,
    output reg  [ 7:0] clkgen_strobe_q
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "sdf_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer CLKGEN_HALF_W = SDF_MCLK_DIV_W + 1;  // H = 2 .. 65
  localparam integer CLKGEN_PHASE_W = SDF_MCLK_DIV_W + 2;  // edges since the rising edge, to 2H
  localparam [CLKGEN_HALF_W-1:0] CLKGEN_HALF_OFS = SDF_MCLK_HALF_OFS[CLKGEN_HALF_W-1:0];

  reg                       clkgen_run_q;  // a period is in progress
  reg  [CLKGEN_PHASE_W-1:0] clkgen_phase_q;  // edges since the last rising edge of the output
  reg  [ CLKGEN_HALF_W-1:0] clkgen_half_q;  // H of the current period
  reg  [       SDF_NCH-1:0] clkgen_hit_q;  // the output rose SDLY + 1 edges ago

  wire [ CLKGEN_HALF_W-1:0] clkgen_half_new;
  wire [CLKGEN_PHASE_W-1:0] clkgen_phase_next;
  wire                      clkgen_period_end;
  wire [       SDF_NCH-1:0] clkgen_hit;

  assign clkgen_half_new   = {1'b0, regs_mclk_div} + CLKGEN_HALF_OFS;
  assign clkgen_phase_next = clkgen_phase_q + 1'b1;
  assign clkgen_period_end = (clkgen_phase_next == {clkgen_half_q, 1'b0});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clkgen_run_q   <= 1'b0;
      clkgen_mclk_q  <= 1'b0;
      clkgen_phase_q <= {CLKGEN_PHASE_W{1'b0}};
      clkgen_half_q  <= {CLKGEN_HALF_W{1'b0}};
    end else if (!clkgen_run_q || clkgen_period_end) begin
      // a period starts only on an enable seen at its first edge; a stop lets it finish
      clkgen_run_q   <= regs_mclk_en;
      clkgen_mclk_q  <= regs_mclk_en;
      clkgen_phase_q <= {CLKGEN_PHASE_W{1'b0}};
      clkgen_half_q  <= clkgen_half_new;
    end else begin
      clkgen_phase_q <= clkgen_phase_next;
      if (clkgen_phase_next == {1'b0, clkgen_half_q}) begin
        clkgen_mclk_q <= 1'b0;
      end
    end
  end

  // The phase counts every edge of a period once, so SDLY >= 2H never matches.
  genvar ch;
  generate
    for (ch = 0; ch < SDF_NCH; ch = ch + 1) begin : g_ch
      assign clkgen_hit[ch] = clkgen_run_q
          && (clkgen_phase_q == {1'b0, regs_sdly[ch*SDF_SDLY_W+:SDF_SDLY_W]});
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clkgen_hit_q    <= {SDF_NCH{1'b0}};
      clkgen_strobe_q <= {SDF_NCH{1'b0}};
    end else begin
      clkgen_hit_q    <= clkgen_hit;
      clkgen_strobe_q <= clkgen_hit_q;
    end
  end

endmodule
