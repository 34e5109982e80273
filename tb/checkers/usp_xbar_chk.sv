// Bound checker for usp_xbar_rd and usp_xbar_wr (spec 4.9, 6.2): an enable is high exactly
// for a select code naming a present link, and then the data equals the selected source.
// Bound to either crossbar; the ports of the other crossbar are tied to zero.
module usp_xbar_chk #(
    parameter [32:0] LINK_MASK = {33{1'b1}}
) (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] rf_rd_data_d,
    input logic [17:0] top_sel_d,
    input logic [95:0] xrd_in_data_d,
    input logic [ 5:0] xrd_in_en_d,
    input logic [15:0] mac0_out_q,
    input logic [15:0] mac1_out_q,
    input logic [15:0] alu_out_q,
    input logic [ 8:0] top_wsrc_d,
    input logic [47:0] xwr_wp_data_d,
    input logic [ 2:0] xwr_wp_en_d
);
  `include "usp_defs.vh"

  wire [47:0] fu_out = {alu_out_q, mac1_out_q, mac0_out_q};

  for (genvar fu_in = 0; fu_in < USP_NFUIN; fu_in++) begin : g_rd
    wire [2:0] code = top_sel_d[3*fu_in+:3];
    wire [1:0] port = 2'(code - 3'd1);
    wire code_ok = (code >= 3'd1) && (code <= 3'd4);
    wire link_ok = code_ok && LINK_MASK[4*fu_in+int'(port)];

    rd_enable_a :
    assert property (@(posedge clk) disable iff (!rst_n) xrd_in_en_d[fu_in] == link_ok)
    else
      $fatal(
          1,
          "usp_xbar_chk: FU input %0d code %0d enable %b, link %b",
          fu_in,
          code,
          xrd_in_en_d[fu_in],
          link_ok
      );

    rd_data_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     xrd_in_en_d[fu_in] |->
                     (xrd_in_data_d[16*fu_in+:16] == rf_rd_data_d[16*int'(port)+:16]))
    else $fatal(1, "usp_xbar_chk: FU input %0d data differs from read port %0d", fu_in, code - 1);
  end

  for (genvar wport = 0; wport < USP_NWPORT; wport++) begin : g_wr
    wire [2:0] code = top_wsrc_d[3*wport+:3];
    wire [1:0] fu = 2'(code - 3'd1);
    wire code_ok = (code >= 3'd1) && (code <= 3'd3);
    wire link_ok = code_ok && LINK_MASK[USP_LINK_WR_BASE+3*wport+int'(fu)];

    wr_enable_a :
    assert property (@(posedge clk) disable iff (!rst_n) xwr_wp_en_d[wport] == link_ok)
    else
      $fatal(
          1,
          "usp_xbar_chk: write port %0d code %0d enable %b, link %b",
          wport,
          code,
          xwr_wp_en_d[wport],
          link_ok
      );

    wr_data_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     xwr_wp_en_d[wport] |->
                     (xwr_wp_data_d[16*wport+:16] == fu_out[16*int'(fu)+:16]))
    else $fatal(1, "usp_xbar_chk: write port %0d data differs from FU %0d", wport, code - 1);
  end

endmodule
