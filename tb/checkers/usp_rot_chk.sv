// Bound checker for usp_rot (spec 4.10, 6.1a): with an instruction in D the base lies inside the
// region (0 with rotation off), the seven codes map as one permutation of the region (distinct
// codes stay distinct, equal codes stay equal, region codes stay in the region), static codes
// pass unchanged, and a frame start leaves the base at 0.
module usp_rot_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 5:0] ldr_rsz,
    input logic        ctrl_seq_start,
    input logic        seq_valid_d,
    input logic [19:0] top_ra_d,
    input logic [14:0] top_wdst_d,
    input logic [19:0] rot_ra_d,
    input logic [14:0] rot_wdst_d,
    input logic [ 4:0] rot_rrb_q
);
  `include "usp_defs.vh"

  localparam integer NCODES = USP_NRPORT + USP_NWPORT;

  // The seven logical and physical codes of the instruction in D: read ports, then destinations.
  logic [34:0] logical_codes;
  logic [34:0] physical_codes;
  assign logical_codes  = {top_wdst_d, top_ra_d};
  assign physical_codes = {rot_wdst_d, rot_ra_d};

  rrb_in_region_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   seq_valid_d && ldr_rsz != 6'd0 |-> {1'b0, rot_rrb_q} < ldr_rsz)
  else $fatal(1, "usp_rot_chk: RRB %0d not below RSZ %0d", rot_rrb_q, ldr_rsz);

  rrb_zero_when_off_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   seq_valid_d && ldr_rsz == 6'd0 |-> rot_rrb_q == 5'd0)
  else $fatal(1, "usp_rot_chk: RRB %0d with rotation off", rot_rrb_q);

  rrb_cleared_by_start_a :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_seq_start |=> rot_rrb_q == 5'd0)
  else $fatal(1, "usp_rot_chk: RRB %0d after a frame start", rot_rrb_q);

  for (genvar code = 0; code < NCODES; code++) begin : g_code
    wire [4:0] logical_q = logical_codes[5*code+:5];
    wire [4:0] physical_q = physical_codes[5*code+:5];

    static_unchanged_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     seq_valid_d && {1'b0, logical_q} >= ldr_rsz |-> physical_q == logical_q)
    else
      $fatal(
          1, "usp_rot_chk: static code %0d (slot %0d) mapped to %0d", logical_q, code, physical_q
      );

    region_stays_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     seq_valid_d && {1'b0, logical_q} < ldr_rsz |-> {1'b0, physical_q} < ldr_rsz)
    else
      $fatal(
          1,
          "usp_rot_chk: region code %0d (slot %0d) left the region: %0d, RSZ %0d",
          logical_q,
          code,
          physical_q,
          ldr_rsz
      );

    for (genvar other = code + 1; other < NCODES; other++) begin : g_pair
      wire [4:0] logical_o = logical_codes[5*other+:5];
      wire [4:0] physical_o = physical_codes[5*other+:5];

      one_mapping_a :
      assert property (@(posedge clk) disable iff (!rst_n)
                       seq_valid_d |-> ((logical_q == logical_o) == (physical_q == physical_o)))
      else
        $fatal(
            1,
            "usp_rot_chk: codes %0d and %0d (slots %0d, %0d) map to %0d and %0d",
            logical_q,
            logical_o,
            code,
            other,
            physical_q,
            physical_o
        );
    end
  end

endmodule
