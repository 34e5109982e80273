// usp_xbar_wr: the three FU output registers to the three register-file write ports, trimmed
// by LINK_MASK (engine specification, sections 4.9 and 6.2). Only present links get a mux
// input; combinational.
module usp_xbar_wr #(
    parameter [32:0] LINK_MASK = {33{1'b1}}
) (
    // verilator lint_off UNUSEDSIGNAL
    // a trimmed mask leaves some FU outputs and source codes without a link
    input  wire [15:0] mac0_out_q,
    input  wire [15:0] mac1_out_q,
    input  wire [15:0] alu_out_q,
    input  wire [ 8:0] top_wsrc_d,
    // verilator lint_on UNUSEDSIGNAL
    output wire [47:0] xwr_wp_data_d,
    output wire [ 2:0] xwr_wp_en_d
);
  // verilator lint_off UNUSEDPARAM
  // project-wide definitions: each unit uses only a subset of them
  `include "usp_defs.vh"
  // verilator lint_on UNUSEDPARAM

  // FU outputs packed in FU order (MAC0, MAC1, ALU), as the write-link bits count them.
  // verilator lint_off UNUSEDSIGNAL
  // an FU output without any write link is not used
  wire [USP_NFU*USP_DATA_W-1:0] xwr_fu_out_q;
  // verilator lint_on UNUSEDSIGNAL
  assign xwr_fu_out_q = {alu_out_q, mac1_out_q, mac0_out_q};

  // Number of present write links of write port wr_port.
  function integer link_count;
    input integer wr_port;
    integer fu_idx;
    begin
      link_count = 0;
      for (fu_idx = 0; fu_idx < USP_NFU; fu_idx = fu_idx + 1) begin
        if (LINK_MASK[USP_LINK_WR_BASE+USP_NFU*wr_port+fu_idx]) link_count = link_count + 1;
      end
    end
  endfunction

  // Lowest present FU of write port wr_port (the only one when the count is 1).
  function integer link_first;
    input integer wr_port;
    integer fu_idx;
    begin
      link_first = 0;
      for (fu_idx = USP_NFU - 1; fu_idx >= 0; fu_idx = fu_idx - 1) begin
        if (LINK_MASK[USP_LINK_WR_BASE+USP_NFU*wr_port+fu_idx]) link_first = fu_idx;
      end
    end
  endfunction

  genvar wp_gi;
  genvar fu_gi;

  generate
    for (wp_gi = 0; wp_gi < USP_NWPORT; wp_gi = wp_gi + 1) begin : g_wp
      localparam integer NLINK = link_count(wp_gi);
      localparam integer FIRST_FU = link_first(wp_gi);
      // verilator lint_off UNUSEDSIGNAL
      // with no link the source code is unused; with one link the data chain is unused
      wire [USP_F_WP_SRC_W-1:0] xwr_src_d;
      // OR chains over the FU outputs; an absent link passes the chain through untouched
      wire [(USP_NFU+1)*USP_DATA_W-1:0] xwr_or_data_d;
      // verilator lint_on UNUSEDSIGNAL
      wire [USP_NFU:0] xwr_or_hit_d;

      assign xwr_src_d = top_wsrc_d[wp_gi*USP_F_WP_SRC_W+:USP_F_WP_SRC_W];
      assign xwr_or_data_d[0+:USP_DATA_W] = {USP_DATA_W{1'b0}};
      assign xwr_or_hit_d[0] = 1'b0;

      for (fu_gi = 0; fu_gi < USP_NFU; fu_gi = fu_gi + 1) begin : g_fu
        if (LINK_MASK[USP_LINK_WR_BASE+USP_NFU*wp_gi+fu_gi]) begin : g_link
          localparam [USP_F_WP_SRC_W-1:0] FU_CODE = USP_WSRC_MAC0 + fu_gi;
          wire xwr_hit_d;
          assign xwr_hit_d = (xwr_src_d == FU_CODE);
          assign xwr_or_hit_d[fu_gi+1] = xwr_or_hit_d[fu_gi] | xwr_hit_d;
          assign xwr_or_data_d[(fu_gi+1)*USP_DATA_W+:USP_DATA_W] =
              xwr_or_data_d[fu_gi*USP_DATA_W+:USP_DATA_W] |
              ({USP_DATA_W{xwr_hit_d}} & xwr_fu_out_q[fu_gi*USP_DATA_W+:USP_DATA_W]);
        end else begin : g_nolink
          assign xwr_or_hit_d[fu_gi+1] = xwr_or_hit_d[fu_gi];
          assign xwr_or_data_d[(fu_gi+1)*USP_DATA_W+:USP_DATA_W] =
              xwr_or_data_d[fu_gi*USP_DATA_W+:USP_DATA_W];
        end
      end

      // The enable decodes the source code in every case; none present gives constant 0.
      assign xwr_wp_en_d[wp_gi] = xwr_or_hit_d[USP_NFU];

      if (NLINK == 1) begin : g_wire
        // a single link: the write value is that FU output, no gating needed
        assign xwr_wp_data_d[wp_gi*USP_DATA_W+:USP_DATA_W] =
            xwr_fu_out_q[FIRST_FU*USP_DATA_W+:USP_DATA_W];
      end else begin : g_andor
        // zero links: the chain is the constant 0; two or more: AND-OR mux
        assign xwr_wp_data_d[wp_gi*USP_DATA_W+:USP_DATA_W] =
            xwr_or_data_d[USP_NFU*USP_DATA_W+:USP_DATA_W];
      end
    end
  endgenerate

endmodule
