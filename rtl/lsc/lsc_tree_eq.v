// Lockstep comparator tree B (lockstep comparator specification, sections 6 and 9.3): per group
// the AND of the bitwise equality of the complemented operands, registered. Kept as its own
// hierarchy so that synthesis cannot share or merge its gates with tree A.
(* keep_hierarchy *)
module lsc_tree_eq #(
    parameter integer W = 181,
    parameter integer G = 7,
    // field g (16 bits, LSC_GEND_W) is the last bit of group g
    parameter [16*G-1:0] GROUP_END = {16'd180, 16'd161, 16'd155, 16'd154, 16'd96, 16'd95, 16'd57}
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [W-1:0] dly_main,
    input  wire [W-1:0] lsc_shadow,
    input  wire [W-1:0] st_flip_b,
    output reg  [G-1:0] teq_eq_q
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "lsc_defs.vh"
  // verilator lint_on UNUSEDPARAM

  wire [W-1:0] teq_main_n;
  wire [W-1:0] teq_shadow_n;
  // per-bit equality nets are kept: they are fault-injection targets and tree B's own gates
  (* keep *)
  wire [W-1:0] teq_same;
  wire [G-1:0] teq_eq;

  assign teq_main_n = ~dly_main;
  assign teq_shadow_n = ~(lsc_shadow ^ st_flip_b);
  assign teq_same = teq_main_n ~^ teq_shadow_n;

  genvar grp;
  generate
    for (grp = 0; grp < G; grp = grp + 1) begin : g_grp
      localparam integer TEQ_HI = {16'd0, GROUP_END[LSC_GEND_W*grp+:LSC_GEND_W]};
      localparam integer TEQ_LO = (grp == 0) ? 0
          : {16'd0, GROUP_END[LSC_GEND_W*((grp == 0) ? 0 : grp - 1)+:LSC_GEND_W]} + 1;
      assign teq_eq[grp] = &teq_same[TEQ_HI:TEQ_LO];
    end
  endgenerate

  // reset to "equal": with tree A's "no mismatch" a valid two-rail code
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      teq_eq_q <= {G{1'b1}};
    end else begin
      teq_eq_q <= teq_eq;
    end
  end

endmodule
