// usp_xbar_rd: read ports to the six FU operand inputs, trimmed by LINK_MASK (engine
// specification, sections 4.9 and 6.2). Only present links get a mux input; combinational.
module usp_xbar_rd #(
    parameter [32:0] LINK_MASK = {33{1'b1}}
) (
    // verilator lint_off UNUSEDSIGNAL
    // a trimmed mask leaves some read ports and select codes without a link
    input  wire [63:0] rf_rd_data_d,
    input  wire [17:0] top_sel_d,
    // verilator lint_on UNUSEDSIGNAL
    output wire [95:0] xrd_in_data_d,
    output wire [ 5:0] xrd_in_en_d
);
  // verilator lint_off UNUSEDPARAM
  // project-wide definitions: each unit uses only a subset of them
  `include "usp_defs.vh"
  // verilator lint_on UNUSEDPARAM

  // Number of present read links of FU input fu_input.
  function integer link_count;
    input integer fu_input;
    integer port_idx;
    begin
      link_count = 0;
      for (port_idx = 0; port_idx < USP_NRPORT; port_idx = port_idx + 1) begin
        if (LINK_MASK[USP_NRPORT*fu_input+port_idx]) link_count = link_count + 1;
      end
    end
  endfunction

  // Lowest present read port of FU input fu_input (the only one when the count is 1).
  function integer link_first;
    input integer fu_input;
    integer port_idx;
    begin
      link_first = 0;
      for (port_idx = USP_NRPORT - 1; port_idx >= 0; port_idx = port_idx - 1) begin
        if (LINK_MASK[USP_NRPORT*fu_input+port_idx]) link_first = port_idx;
      end
    end
  endfunction

  genvar in_gi;
  genvar port_gi;

  generate
    for (in_gi = 0; in_gi < USP_NFUIN; in_gi = in_gi + 1) begin : g_in
      localparam integer NLINK = link_count(in_gi);
      localparam integer FIRST_PORT = link_first(in_gi);
      // verilator lint_off UNUSEDSIGNAL
      // with no link the select is unused; with one link the data chain is unused
      wire [USP_F_SEL_W-1:0] xrd_sel_d;
      // OR chains over the read ports; an absent link passes the chain through untouched
      wire [(USP_NRPORT+1)*USP_DATA_W-1:0] xrd_or_data_d;
      // verilator lint_on UNUSEDSIGNAL
      wire [USP_NRPORT:0] xrd_or_hit_d;

      assign xrd_sel_d = top_sel_d[in_gi*USP_F_SEL_W+:USP_F_SEL_W];
      assign xrd_or_data_d[0+:USP_DATA_W] = {USP_DATA_W{1'b0}};
      assign xrd_or_hit_d[0] = 1'b0;

      for (port_gi = 0; port_gi < USP_NRPORT; port_gi = port_gi + 1) begin : g_port
        if (LINK_MASK[USP_NRPORT*in_gi+port_gi]) begin : g_link
          localparam [USP_F_SEL_W-1:0] PORT_CODE = USP_SEL_PORT0 + port_gi;
          wire xrd_hit_d;
          assign xrd_hit_d = (xrd_sel_d == PORT_CODE);
          assign xrd_or_hit_d[port_gi+1] = xrd_or_hit_d[port_gi] | xrd_hit_d;
          assign xrd_or_data_d[(port_gi+1)*USP_DATA_W+:USP_DATA_W] =
              xrd_or_data_d[port_gi*USP_DATA_W+:USP_DATA_W] |
              ({USP_DATA_W{xrd_hit_d}} & rf_rd_data_d[port_gi*USP_DATA_W+:USP_DATA_W]);
        end else begin : g_nolink
          assign xrd_or_hit_d[port_gi+1] = xrd_or_hit_d[port_gi];
          assign xrd_or_data_d[(port_gi+1)*USP_DATA_W+:USP_DATA_W] =
              xrd_or_data_d[port_gi*USP_DATA_W+:USP_DATA_W];
        end
      end

      // The enable decodes the select code in every case; none present gives constant 0.
      assign xrd_in_en_d[in_gi] = xrd_or_hit_d[USP_NRPORT];

      if (NLINK == 1) begin : g_wire
        // a single link: the operand is that read port, no gating needed
        assign xrd_in_data_d[in_gi*USP_DATA_W+:USP_DATA_W] =
            rf_rd_data_d[FIRST_PORT*USP_DATA_W+:USP_DATA_W];
      end else begin : g_andor
        // zero links: the chain is the constant 0; two or more: AND-OR mux
        assign xrd_in_data_d[in_gi*USP_DATA_W+:USP_DATA_W] =
            xrd_or_data_d[USP_NRPORT*USP_DATA_W+:USP_DATA_W];
      end
    end
  endgenerate

endmodule
