// Records every bit one channel's pins present by the capture rules of the sigma-delta front end
// specification, section 4: sample edge s and the value the first synchronizer flop took there.
// Internal mode: s = e + SDLY for each rising edge e of sdf_mclk_out, unless SDLY >= 2H or the
// next rising edge comes first. External mode: s = f - 1 for the first edge f that sees the
// active level of sdf_mclk_in after the other level. Record line "C channel s bit".
`timescale 1ns / 1ps
module sdf_tb_cap #(
    parameter integer CHANNEL = 0
) (
    input logic        clk,
    input logic        armed,     // after the power-on reset
    input logic [31:0] tb_edge,   // edges so far; this posedge is tb_edge + 1
    input logic [31:0] rec_fd,
    input logic        mdat,
    input logic        mclk_in,
    input logic        mclk_out,
    input logic        ext_mode,  // CLK.MODE, CKPOL and SDLY of the register model,
    input logic        ckpol,     // GCTRL.MCLK_DIV: values held after the previous edge
    input logic [ 6:0] sdly,
    input logic [ 5:0] mclk_div
);
  `include "sdf_defs.vh"

  logic sample_q[0:255];  // mdat as sampled at edge x, at x mod 256
  logic mclk_out_q;  // sdf_mclk_out held after the edge before the previous one
  logic mclk_in_q;  // sdf_mclk_in as sampled at the previous edge
  logic [5:0] div_q;  // MCLK_DIV held after the edge before the previous one
  logic pend_q;
  integer pend_edge_q;
  integer captures;

  initial begin
    mclk_out_q = 1'b0;
    mclk_in_q = 1'b0;
    div_q = 6'd0;
    pend_q = 1'b0;
    pend_edge_q = 0;
    captures = 0;
  end

  task automatic log_bit(input integer sample_edge);
    if (armed) begin
      $fdisplay(rec_fd, "C %0d %0d %0d", CHANNEL, sample_edge, sample_q[sample_edge%256]);
      captures = captures + 1;
    end
  endtask

  always @(posedge clk) begin : rec
    integer edge_x;
    integer rise_edge;
    integer half;
    logic   active_now;
    logic   active_prev;
    edge_x = tb_edge + 1;
    sample_q[edge_x%256] = mdat;
    if (!ext_mode) begin
      // sdf_mclk_out is a flop: its value before this edge is the one it took at edge_x - 1
      if (mclk_out && !mclk_out_q) begin
        rise_edge = edge_x - 1;
        half = div_q + SDF_MCLK_HALF_OFS;
        pend_q = 1'b0;  // a rising edge before the pending sample cancels it
        if (sdly < 2 * half) begin
          if (rise_edge + sdly <= edge_x) log_bit(rise_edge + sdly);
          else begin
            pend_q = 1'b1;
            pend_edge_q = rise_edge + sdly;
          end
        end
      end
      if (pend_q && pend_edge_q == edge_x) begin
        log_bit(edge_x);
        pend_q = 1'b0;
      end
    end else begin
      pend_q = 1'b0;
      active_now = ckpol ? !mclk_in : mclk_in;
      active_prev = ckpol ? !mclk_in_q : mclk_in_q;
      if (active_now && !active_prev) log_bit(edge_x - 1);
    end
    mclk_out_q = mclk_out;
    mclk_in_q  = mclk_in;
    div_q      = mclk_div;
  end

endmodule
