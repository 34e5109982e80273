// Sigma-delta front end two-flop synchronizer (sigma-delta front end specification, section 10.1):
// the one place where asynchronous inputs enter the clk domain; each bit is synchronized alone.
module sdf_sync #(
    parameter integer WIDTH = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] sync_async_in,
    output wire [WIDTH-1:0] sync_q
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "sdf_defs.vh"
  // verilator lint_on UNUSEDPARAM

  reg [WIDTH-1:0] sync_meta_q;  // first stage, may go metastable; its value names the sample edge
  reg [WIDTH-1:0] sync_out_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_meta_q <= {WIDTH{1'b0}};
      sync_out_q  <= {WIDTH{1'b0}};
    end else begin
      sync_meta_q <= sync_async_in;
      sync_out_q  <= sync_meta_q;
    end
  end

  assign sync_q = sync_out_q;

endmodule
