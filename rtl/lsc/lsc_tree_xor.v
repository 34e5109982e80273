// Lockstep comparator tree A (lockstep comparator specification, sections 6 and 9.3): per group
// the OR of the bitwise XOR of the operands and the self-test flips, registered. Kept as its own
// hierarchy so that synthesis cannot share or merge its gates with tree B.
(* keep_hierarchy *)
module lsc_tree_xor #(
    parameter integer W = 181,
    parameter integer G = 7,
    // field g (16 bits, LSC_GEND_W) is the last bit of group g
    parameter [16*G-1:0] GROUP_END = {16'd180, 16'd161, 16'd155, 16'd154, 16'd96, 16'd95, 16'd57}
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [W-1:0] dly_main,
    input  wire [W-1:0] lsc_shadow,
    input  wire [W-1:0] st_flip_a,
    output reg  [G-1:0] txor_mis_q
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "lsc_defs.vh"
  // verilator lint_on UNUSEDPARAM

  // per-bit difference nets are kept: they are fault-injection targets and tree A's own gates
  (* keep *)
  wire [W-1:0] txor_diff;
  wire [G-1:0] txor_mis;

  assign txor_diff = dly_main ^ lsc_shadow ^ st_flip_a;

  genvar grp;
  generate
    for (grp = 0; grp < G; grp = grp + 1) begin : g_grp
      localparam integer TXOR_HI = {16'd0, GROUP_END[LSC_GEND_W*grp+:LSC_GEND_W]};
      localparam integer TXOR_LO = (grp == 0) ? 0
          : {16'd0, GROUP_END[LSC_GEND_W*((grp == 0) ? 0 : grp - 1)+:LSC_GEND_W]} + 1;
      assign txor_mis[grp] = |txor_diff[TXOR_HI:TXOR_LO];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txor_mis_q <= {G{1'b0}};
    end else begin
      txor_mis_q <= txor_mis;
    end
  end

endmodule
