// Cycle watchdog of the bea benches: a run that has not finished after max_cycles clock cycles
// fails (a hang is a failure, never a pass). The bench sets max_cycles from +max_cycles.
`timescale 1ns / 1ps
module bea_tb_wdog (
    input logic        clk,
    input logic [31:0] tb_cycle
);
  integer max_cycles;

  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2000000;
  end

  always @(posedge clk) begin
    if (tb_cycle > max_cycles) $fatal(1, "bea watchdog: no end after %0d cycles", max_cycles);
  end
endmodule
