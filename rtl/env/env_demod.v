// Envelope demodulator mode unit (envelope demodulator specification, sections 5.3 and 7.3):
// full-wave |u|, the Q15 value v for the Hilbert delay line, the CORDIC operands I and Q, and
// the demodulator output d handed to the low-pass cascade.
module env_demod (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [ 1:0] seq_mode_q,
    input  wire        seq_u_src_q,
    input  wire        seq_dem_ld_q,
    input  wire        seq_cor_go_q,
    input  wire        seq_dl_wr_q,
    input  wire [19:0] mac_res_q,
    input  wire [15:0] seq_x_q,
    input  wire [15:0] hil_i_q,
    input  wire [19:0] cor_mag_q,
    output wire [19:0] dem_d,
    output wire [15:0] dem_v,
    output wire        dem_cor_valid,
    output wire [15:0] dem_cor_i,
    output wire [15:0] dem_cor_q,
    output wire        dem_sat
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "env_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer DEM_VR_W = ENV_DW + 1;  // u + 8 without overflow
  localparam [ENV_DW-1:0] DEM_MAX = {1'b0, {ENV_DW - 1{1'b1}}};
  localparam [ENV_V_W-1:0] DEM_V_MAX = {1'b0, {ENV_V_W - 1{1'b1}}};
  localparam [ENV_V_W-1:0] DEM_V_MIN = {1'b1, {ENV_V_W - 1{1'b0}}};

  reg  [              ENV_DW-1:0] dem_abs_q;

  wire [              ENV_DW-1:0] dem_u;
  wire [              ENV_DW-1:0] dem_abs;
  wire                            dem_abs_clamp;
  // verilator lint_off UNUSEDSIGNAL
  // the rounding keeps the bits above the 4 dropped fraction bits only
  wire [            DEM_VR_W-1:0] dem_v_sum;
  // verilator lint_on UNUSEDSIGNAL
  wire [DEM_VR_W-ENV_V_SHIFT-1:0] dem_v_rnd;  // 17 bits signed
  wire                            dem_v_clamp;
  wire                            dem_q_over;
  wire                            dem_q_under;

  // u is the band-pass output, or s0 = 16 x when there is no band-pass section.
  assign dem_u = seq_u_src_q ? {seq_x_q, {ENV_XSHIFT{1'b0}}} : mac_res_q;

  // |u| clamps only for u = -2^19.
  assign dem_abs_clamp = (dem_u == {1'b1, {ENV_DW - 1{1'b0}}});
  assign dem_abs = dem_abs_clamp ? DEM_MAX : (dem_u[ENV_DW-1] ? (~dem_u + 1'b1) : dem_u);

  // v = sat16(rnd(u, 4)): only the top rounds up to +2^15.
  assign dem_v_sum = {dem_u[ENV_DW-1], dem_u} + {{DEM_VR_W - ENV_V_SHIFT{1'b0}}, 1'b1,
                                                 {ENV_V_SHIFT - 1{1'b0}}};
  assign dem_v_rnd = dem_v_sum[DEM_VR_W-1:ENV_V_SHIFT];
  assign dem_v_clamp = (dem_v_rnd[DEM_VR_W-ENV_V_SHIFT-1] != dem_v_rnd[ENV_V_W-1]);
  assign dem_v = dem_v_clamp ? DEM_V_MAX : dem_v_rnd[ENV_V_W-1:0];

  // Q = sat16 of the Hilbert sum (Q15 in a 20-bit word).
  assign dem_q_over = !mac_res_q[ENV_DW-1] && (mac_res_q[ENV_DW-2:ENV_V_W-1] != {ENV_DW - ENV_V_W{1'b0}});
  assign dem_q_under = mac_res_q[ENV_DW-1] && (mac_res_q[ENV_DW-2:ENV_V_W-1] != {ENV_DW - ENV_V_W{1'b1}});
  assign dem_cor_q = dem_q_over ? DEM_V_MAX : (dem_q_under ? DEM_V_MIN : mac_res_q[ENV_V_W-1:0]);
  assign dem_cor_i = hil_i_q;
  assign dem_cor_valid = seq_cor_go_q;

  assign dem_d = (seq_mode_q == ENV_MODE_AMAG) ? cor_mag_q : dem_abs_q;
  assign dem_sat = (seq_dem_ld_q && dem_abs_clamp) || (seq_dl_wr_q && dem_v_clamp) ||
      (seq_cor_go_q && (dem_q_over || dem_q_under));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dem_abs_q <= {ENV_DW{1'b0}};
    end else if (seq_dem_ld_q) begin
      dem_abs_q <= dem_abs;
    end
  end

endmodule
