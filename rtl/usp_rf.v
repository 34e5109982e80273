// usp_rf: 32 x 16 register file in flops, four combinational read ports and three write
// ports written at the end of the cycle (engine specification, section 6.1).
// Data only: no reset.
module usp_rf (
    input  wire        clk,
    input  wire [19:0] top_ra_d,
    output wire [63:0] rf_rd_data_d,
    input  wire [ 2:0] xwr_wp_en_d,
    input  wire [14:0] top_wdst_d,
    input  wire [47:0] xwr_wp_data_d
);
  // verilator lint_off UNUSEDPARAM
  // project-wide definitions: each unit uses only a subset of them
  `include "usp_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer RF_IDX_W = 5;  // register index width inside the file

  reg  [USP_NREG*USP_DATA_W-1:0] rf_regs_q;
  wire [           USP_NREG-1:0] rf_wr_hit_d;
  wire [USP_NREG*USP_DATA_W-1:0] rf_wr_val_d;

  genvar reg_gi;
  genvar port_gi;

  // Read ports: plain 32:1 selection before this cycle's writes (transport rule, 4.2).
  generate
    for (port_gi = 0; port_gi < USP_NRPORT; port_gi = port_gi + 1) begin : g_rd
      // bit offset of the addressed register: index times the 16-bit data width
      wire [RF_IDX_W+3:0] rf_rd_lsb_d;
      assign rf_rd_lsb_d = {top_ra_d[port_gi*RF_IDX_W+:RF_IDX_W], 4'b0000};
      assign rf_rd_data_d[port_gi*USP_DATA_W+:USP_DATA_W] = rf_regs_q[rf_rd_lsb_d+:USP_DATA_W];
    end
  endgenerate

  // Write decode per register. The loader rejects two ports to one register; should it
  // happen anyway, the highest-numbered port wins so the result stays deterministic.
  generate
    for (reg_gi = 0; reg_gi < USP_NREG; reg_gi = reg_gi + 1) begin : g_wr
      localparam [RF_IDX_W-1:0] REG_IDX = reg_gi;
      wire [USP_NWPORT-1:0] rf_port_hit_d;
      for (port_gi = 0; port_gi < USP_NWPORT; port_gi = port_gi + 1) begin : g_port
        assign rf_port_hit_d[port_gi] = xwr_wp_en_d[port_gi] &&
            (top_wdst_d[port_gi*RF_IDX_W+:RF_IDX_W] == REG_IDX);
      end
      assign rf_wr_hit_d[reg_gi] = |rf_port_hit_d;
      assign rf_wr_val_d[reg_gi*USP_DATA_W+:USP_DATA_W] =
          rf_port_hit_d[2] ? xwr_wp_data_d[2*USP_DATA_W+:USP_DATA_W] :
          rf_port_hit_d[1] ? xwr_wp_data_d[1*USP_DATA_W+:USP_DATA_W] :
                             xwr_wp_data_d[0*USP_DATA_W+:USP_DATA_W];
    end
  endgenerate

  integer reg_idx;
  always @(posedge clk) begin
    for (reg_idx = 0; reg_idx < USP_NREG; reg_idx = reg_idx + 1) begin
      if (rf_wr_hit_d[reg_idx]) begin
        rf_regs_q[reg_idx*USP_DATA_W+:USP_DATA_W] <= rf_wr_val_d[reg_idx*USP_DATA_W+:USP_DATA_W];
      end
    end
  end

endmodule
