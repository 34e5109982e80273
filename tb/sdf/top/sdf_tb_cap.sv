// Records every bit one channel's pins present by the capture rules of the sigma-delta front end
// specification, section 4, from the first synchronizer flop's values: the bench's own copy of
// the pins, or the design's first flop when the metastability model (4.4) is on. Internal mode:
// s = e + SDLY for each rising edge e of sdf_mclk_out, unless SDLY >= 2H or the next rising edge
// comes first, with the SDLY held after edge s (a new SDLY applies from the edge after its
// write, 4.5). External mode: s = f - 1 for the first edge f that sees the active level of
// sdf_mclk_in after the other level. Record line "C channel s bit". Manchester mode: every
// transition of the data line's first flop, "L t channel level" (the model decodes them, 4.3).
`timescale 1ns / 1ps
module sdf_tb_cap #(
    parameter integer CHANNEL = 0
) (
    input logic        clk,
    input logic        armed,     // after the power-on reset
    input logic [31:0] tb_edge,   // edges so far; this posedge is tb_edge + 1
    input logic [31:0] rec_fd,
    input logic        ff_mdat,   // first synchronizer flop: the values taken at the previous edge
    input logic        ff_mclk,
    input logic        mclk_out,
    input logic        ext_mode,  // CLK.MODE, MAN, CKPOL and SDLY of the register model,
    input logic        man_mode,  // GCTRL.MCLK_DIV: values held after the previous edge
    input logic        ckpol,
    input logic [ 6:0] sdly,
    input logic [ 5:0] mclk_div
);
  `include "sdf_defs.vh"

  logic sample_q[0:255];  // mdat as the first flop took it at edge x, at x mod 256
  logic mclk_out_q;  // sdf_mclk_out held after the edge before the previous one
  logic mclk_in_q;  // sdf_mclk_in as the first flop took it two edges back
  logic mdat_q;  // data as the first flop took it two edges back
  logic [5:0] div_q;  // MCLK_DIV held after the edge before the previous one
  logic rise_seen_q;  // a rising edge of sdf_mclk_out since the mode was set
  integer rise_q;  // the last rising edge e
  integer half_q;  // its half period H
  integer captures;

  initial begin
    mclk_out_q = 1'b0;
    mclk_in_q = 1'b0;
    mdat_q = 1'b0;
    div_q = 6'd0;
    rise_seen_q = 1'b0;
    rise_q = 0;
    half_q = 2;
    captures = 0;
  end

  task automatic log_bit(input integer sample_edge);
    if (armed) begin
      $fdisplay(rec_fd, "C %0d %0d %0d", CHANNEL, sample_edge, sample_q[sample_edge%256]);
      captures = captures + 1;
    end
  endtask

  // At edge x the first flop still shows what it took at x - 1: edge e = x - 1 is decided.
  always @(posedge clk) begin : rec
    integer edge_x;
    integer edge_e;
    logic   active_now;
    logic   active_prev;
    edge_x = tb_edge + 1;
    edge_e = edge_x - 1;
    sample_q[edge_e%256] = ff_mdat;
    // sdf_mclk_out is a flop: its value before this edge is the one it took at edge_x - 1
    if (mclk_out && !mclk_out_q) begin
      rise_seen_q = 1'b1;
      rise_q = edge_x - 1;
      half_q = div_q + SDF_MCLK_HALF_OFS;
    end
    if (man_mode) begin
      if (armed && ff_mdat != mdat_q) $fdisplay(rec_fd, "L %0d %0d %0d", edge_e, CHANNEL, ff_mdat);
    end else if (!ext_mode) begin
      // the sample of the last rising edge, by the SDLY held after this edge
      if (rise_seen_q && sdly < 2 * half_q && edge_e - rise_q == sdly) log_bit(edge_e);
    end else begin
      active_now  = ckpol ? !ff_mclk : ff_mclk;
      active_prev = ckpol ? !mclk_in_q : mclk_in_q;
      if (active_now && !active_prev) log_bit(edge_e - 1);
    end
    mclk_out_q = mclk_out;
    mclk_in_q  = ff_mclk;
    mdat_q     = ff_mdat;
    div_q      = mclk_div;
  end

endmodule
