// Lockstep comparator delay line (lockstep comparator specification, section 9.2): a W-bit
// vector delayed by DELAY clock edges, flops reset to 0; a wire for DELAY = 0.
module lsc_delay #(
    parameter integer W     = 181,
    parameter integer DELAY = 2
) (
    // verilator lint_off UNUSEDSIGNAL
    // clock and reset are unused when DELAY = 0
    input  wire         clk,
    input  wire         rst_n,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [W-1:0] dly_in,
    output wire [W-1:0] dly_out
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "lsc_defs.vh"
  // verilator lint_on UNUSEDPARAM

  generate
    if (DELAY == 0) begin : g_wire
      assign dly_out = dly_in;
    end else begin : g_pipe
      // stage k (0 = newest) at bits W*k +: W
      reg     [W*DELAY-1:0] dly_pipe_q;
      integer               dly_k;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dly_pipe_q <= {W * DELAY{1'b0}};
        end else begin
          dly_pipe_q[0+:W] <= dly_in;
          for (dly_k = 1; dly_k < DELAY; dly_k = dly_k + 1) begin
            dly_pipe_q[W*dly_k+:W] <= dly_pipe_q[W*(dly_k-1)+:W];
          end
        end
      end

      assign dly_out = dly_pipe_q[W*(DELAY-1)+:W];
    end
  endgenerate

endmodule
