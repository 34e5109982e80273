// Envelope demodulator bench: APB4 master. One transfer per call (setup phase, access phase,
// completion on PREADY), random idle cycles between transfers and random PPROT; the monitor of
// tb_env_top records every transfer, so the tasks return nothing.
`timescale 1ns / 1ps
module env_tb_apb (
    input  wire        clk,
    output reg         PSEL,
    output reg         PENABLE,
    output reg         PWRITE,
    output reg  [11:0] PADDR,
    output reg  [31:0] PWDATA,
    output reg  [ 3:0] PSTRB,
    output reg  [ 2:0] PPROT,
    input  wire        PREADY
);
  integer apb_seed;
  integer apb_idle_max;
  initial begin
    PSEL = 1'b0;
    PENABLE = 1'b0;
    PWRITE = 1'b0;
    PADDR = 12'd0;
    PWDATA = 32'd0;
    PSTRB = 4'd0;
    PPROT = 3'd0;
    apb_seed = 3;
    apb_idle_max = 2;
  end

  // pins change 1 ns after the edge, in program order (no two updates race in one time step)
  // a non-negative draw from the module's seed (plain integer arithmetic in both simulators)
  function integer draw;
    input integer dummy;
    integer v;
    begin
      v = $random(apb_seed);
      draw = (v < 0) ? -(v + 1) : v;
    end
  endfunction

  task xfer(input reg wr, input reg [11:0] addr, input reg [31:0] data, input reg [3:0] strb);
    integer idle;
    begin
      // off the clock edge: a caller may return right at an edge
      #1;
      idle = draw(0) % (apb_idle_max + 1);
      if (idle > 0) begin
        PSEL    = 1'b0;
        PENABLE = 1'b0;
        PADDR   = $random(apb_seed);
        PWDATA  = $random(apb_seed);
        PWRITE  = $random(apb_seed);
        repeat (idle) begin
          @(posedge clk);
          #1;
        end
      end
      PSEL    = 1'b1;
      PENABLE = 1'b0;
      PWRITE  = wr;
      PADDR   = addr;
      PWDATA  = wr ? data : $random(apb_seed);
      PSTRB   = wr ? strb : 4'd0;
      PPROT   = $random(apb_seed);
      @(posedge clk);
      #1;
      PENABLE = 1'b1;
      @(posedge clk);
      while (!PREADY) @(posedge clk);
      #1;
      PENABLE = 1'b0;
    end
  endtask

  // end of a burst of transfers: the bus goes idle
  task release_bus;
    begin
      PSEL    = 1'b0;
      PENABLE = 1'b0;
    end
  endtask
endmodule
