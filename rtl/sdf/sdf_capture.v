// Sigma-delta front end bit capture of one channel (sigma-delta front end specification, 4):
// internal mode takes the data at the clock generator's strobe, external mode at the detected
// active edge of the synchronized modulator clock, Manchester mode the decoder's bit; all three
// capture three edges after the sample.
module sdf_capture (
    input wire clk,
    input wire rst_n,
    input wire regs_en,
    input wire [1:0] regs_mode,
    input wire regs_ckpol,
    input wire clkgen_strobe_q,
    input wire sync_mdat_q,
    input wire sync_mclk_q,
    input wire mdec_take_q,
    input wire mdec_bit_q,
    output reg cap_valid_q,
    output reg cap_bit_q
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "sdf_defs.vh"
  // verilator lint_on UNUSEDPARAM

  // Data delay and previous clock level run with EN = 0, so that the first edge after enable
  // is detected and its bit is the one sampled before that edge.
  reg  cap_mdat_dly_q;  // data one edge behind the synchronizer output
  reg  cap_mclk_prev_q;  // synchronized clock one edge earlier

  wire cap_clk_active;
  wire cap_prev_active;
  wire cap_ext_edge;
  wire cap_take;
  wire cap_bit;

  assign cap_clk_active = (sync_mclk_q != regs_ckpol);
  assign cap_prev_active = (cap_mclk_prev_q != regs_ckpol);
  assign cap_ext_edge = cap_clk_active && !cap_prev_active;
  assign cap_take = regs_en && ((regs_mode == SDF_MODE_EXT) ? cap_ext_edge
      : (regs_mode == SDF_MODE_MAN) ? mdec_take_q : clkgen_strobe_q);
  assign cap_bit = (regs_mode == SDF_MODE_MAN) ? mdec_bit_q : cap_mdat_dly_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_mdat_dly_q <= 1'b0;
      cap_mclk_prev_q <= 1'b0;
      cap_valid_q <= 1'b0;
      cap_bit_q <= 1'b0;
    end else begin
      cap_mdat_dly_q <= sync_mdat_q;
      cap_mclk_prev_q <= sync_mclk_q;
      cap_valid_q <= cap_take;
      if (cap_take) begin
        cap_bit_q <= cap_bit;
      end
    end
  end

endmodule
