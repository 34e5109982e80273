// Bus monitor of the bea benches: what the passive tap sees on AW, W and B, recorded for the
// scoreboard in the order the tap takes one cycle's events: a burst opening (first cycle of an
// AWVALID, "AO"), the W handshake ("WB"), the B handshake ("B"). Same pins in the top-level
// bench (driver) and the system test (engine and memory model).
`timescale 1ns / 1ps
module bea_tb_axmon (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] tb_cycle,
    input logic [31:0] rec_fd,
    input logic [31:0] awaddr,
    input logic [ 7:0] awlen,
    input logic [ 2:0] awsize,
    input logic [ 1:0] awburst,
    input logic [ 3:0] awid,
    input logic        awvalid,
    input logic        awready,
    input logic [31:0] wdata,
    input logic [ 3:0] wstrb,
    input logic        wlast,
    input logic        wvalid,
    input logic        wready,
    input logic [ 1:0] bresp,
    input logic [ 3:0] bid,
    input logic        bvalid,
    input logic        bready
);
  logic   aw_held;  // AWVALID was high without AWREADY in the previous cycle
  integer opens;
  integer w_beats;
  integer b_count;
  integer w_run;  // W handshakes in consecutive cycles, current and longest
  integer w_run_max;
  integer w_prev;

  initial begin
    opens = 0;
    w_beats = 0;
    b_count = 0;
    w_run = 0;
    w_run_max = 0;
    w_prev = -2;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held <= 1'b0;
    end else begin
      if (awvalid && !aw_held) begin
        opens = opens + 1;
        if (rec_fd != 0)
          $fdisplay(
              rec_fd, "AO %0d %08h %0d %0d %0d %0d", tb_cycle, awaddr, awlen, awsize, awburst, awid
          );
      end
      if (wvalid && wready) begin
        w_beats = w_beats + 1;
        w_run   = (w_prev == tb_cycle - 1) ? w_run + 1 : 1;
        if (w_run > w_run_max) w_run_max = w_run;
        w_prev = tb_cycle;
        if (rec_fd != 0) $fdisplay(rec_fd, "WB %0d %08h %0d %0d", tb_cycle, wdata, wstrb, wlast);
      end
      if (bvalid && bready) begin
        b_count = b_count + 1;
        if (rec_fd != 0) $fdisplay(rec_fd, "B %0d %0d %0d", tb_cycle, bresp, bid);
      end
      aw_held <= awvalid && !awready;
    end
  end
endmodule
