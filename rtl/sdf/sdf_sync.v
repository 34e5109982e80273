// Sigma-delta front end two-flop synchronizer (sigma-delta front end specification, section 10.1):
// the one place where asynchronous inputs enter the clk domain; each bit is synchronized alone.
// Outside synthesis it carries the seeded metastability model of section 4.4, off by default.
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

  reg  [WIDTH-1:0] sync_meta_q;  // first stage, may go metastable; its value names the sample edge
  reg  [WIDTH-1:0] sync_out_q;
  wire [WIDTH-1:0] sync_meta_d;  // what the first stage takes at the edge

`ifdef SYNTHESIS
  assign sync_meta_d = sync_async_in;
`else
  // Metastability model: a change of an input may reach the first stage one edge late. The
  // draws are made at the falling edge, so that the rising edge reads them without a race; they
  // come from a 32-bit xorshift generator, so that every simulator draws the same sequence.
  localparam integer SYNC_NDRAW = (WIDTH + 31) / 32;  // 32-bit draws per edge

  reg                         sync_meta_on;  // +sdf_meta
  reg     [             31:0] sync_meta_seed;  // +sdf_meta_seed=N, default 1
  reg     [             31:0] sync_rng;  // generator state, never 0
  // verilator lint_off UNUSEDSIGNAL
  // draws come in 32-bit words; the bits above WIDTH are not used
  reg     [SYNC_NDRAW*32-1:0] sync_draw;  // this cycle's draws, bit i for input bit i
  // verilator lint_on UNUSEDSIGNAL
  reg     [        WIDTH-1:0] sync_held_q;  // the bit was held at the previous edge
  wire    [        WIDTH-1:0] sync_hold;  // the first stage keeps its value at this edge
  integer                     sync_draw_idx;

  initial begin
    sync_meta_on = $test$plusargs("sdf_meta");
    if (!$value$plusargs("sdf_meta_seed=%d", sync_meta_seed)) begin
      sync_meta_seed = 32'd1;
    end
    sync_rng = (sync_meta_seed == 32'd0) ? 32'd1 : sync_meta_seed;
  end

  // verilator lint_off BLKSEQ
  // the generator steps several times in one falling edge, so its state is a variable
  always @(negedge clk) begin
    for (sync_draw_idx = 0; sync_draw_idx < SYNC_NDRAW; sync_draw_idx = sync_draw_idx + 1) begin
      sync_rng = sync_rng ^ (sync_rng << 13);
      sync_rng = sync_rng ^ (sync_rng >> 17);
      sync_rng = sync_rng ^ (sync_rng << 5);
      sync_draw[sync_draw_idx*32+:32] <= sync_rng;
    end
  end
  // verilator lint_on BLKSEQ

  assign sync_hold = {WIDTH{sync_meta_on}} & sync_draw[WIDTH-1:0] & ~sync_held_q
      & (sync_async_in ^ sync_meta_q);
  assign sync_meta_d = (sync_async_in & ~sync_hold) | (sync_meta_q & sync_hold);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_held_q <= {WIDTH{1'b0}};
    end else begin
      sync_held_q <= sync_hold;
    end
  end
`endif

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_meta_q <= {WIDTH{1'b0}};
      sync_out_q  <= {WIDTH{1'b0}};
    end else begin
      sync_meta_q <= sync_meta_d;
      sync_out_q  <= sync_meta_q;
    end
  end

  assign sync_q = sync_out_q;

endmodule
