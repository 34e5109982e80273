// Envelope demodulator CORDIC vectoring (envelope demodulator specification, sections 7.4 and
// 7.5): magnitude of (|I|, |Q|) in 12 pipelined iterations with six guard bits, gain
// compensation by a two-stage constant multiply, round to Q19 and clamp.
module env_cordic (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        dem_cor_valid,
    input  wire [15:0] dem_cor_i,
    input  wire [15:0] dem_cor_q,
    output reg         cor_valid_q,
    output reg  [19:0] cor_mag_q,
    output reg         cor_sat_q
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "env_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer COR_ABS_W = ENV_V_W + 1;  // |I|, |Q| up to 2^15
  localparam integer COR_HI_W = ENV_COR_W - ENV_COR_MUL_LO_W;
  localparam integer COR_PP_W = ENV_COR_MUL_LO_W + ENV_COR_CK_W;  // 35
  localparam integer COR_PROD_W = ENV_COR_W + ENV_COR_CK_W;  // 47
  localparam integer COR_M_W = COR_PROD_W - ENV_COR_SHIFT;  // 22
  localparam [COR_PROD_W-1:0] COR_HALF = {
    {COR_PROD_W - ENV_COR_SHIFT{1'b0}}, 1'b1, {ENV_COR_SHIFT - 1{1'b0}}
  };
  localparam [COR_M_W-1:0] COR_MAX = {{COR_M_W - ENV_DW + 1{1'b0}}, {ENV_DW - 1{1'b1}}};

  // ---------------------------------------------------------------- stage 0: first quadrant
  wire [COR_ABS_W-1:0] cor_abs_i;
  wire [COR_ABS_W-1:0] cor_abs_q;

  assign cor_abs_i = dem_cor_i[ENV_V_W-1] ? (~{1'b1, dem_cor_i} + 1'b1) : {1'b0, dem_cor_i};
  assign cor_abs_q = dem_cor_q[ENV_V_W-1] ? (~{1'b1, dem_cor_q} + 1'b1) : {1'b0, dem_cor_q};

  // Stage s holds x_s, y_s; valid bits are reset, data is qualified by them.
  reg  [                ENV_COR_N:0] cor_v_q;
  reg  [ENV_COR_W*(ENV_COR_N+1)-1:0] cor_x_q;
  reg  [    ENV_COR_W*ENV_COR_N-1:0] cor_y_q;  // y_12 is not needed

  // Iteration i reads stage i and gives stage i + 1: rotate toward the x axis, the sign of y
  // picks the direction; the shifts are arithmetic (floor).
  wire [    ENV_COR_W*ENV_COR_N-1:0] cor_x_nx;
  wire [ENV_COR_W*(ENV_COR_N-1)-1:0] cor_y_nx;

  genvar it;
  generate
    for (it = 0; it < ENV_COR_N; it = it + 1) begin : g_it
      wire signed [ENV_COR_W-1:0] cor_x;
      wire signed [ENV_COR_W-1:0] cor_y;
      wire signed [ENV_COR_W-1:0] cor_y_sh;

      assign cor_x = cor_x_q[it*ENV_COR_W+:ENV_COR_W];
      assign cor_y = cor_y_q[it*ENV_COR_W+:ENV_COR_W];
      assign cor_y_sh = cor_y >>> it;
      assign cor_x_nx[it*ENV_COR_W+:ENV_COR_W] = cor_y[ENV_COR_W-1] ? (cor_x - cor_y_sh) :
          (cor_x + cor_y_sh);
      if (it < ENV_COR_N - 1) begin : g_y
        wire signed [ENV_COR_W-1:0] cor_x_sh;
        assign cor_x_sh = cor_x >>> it;
        assign cor_y_nx[it*ENV_COR_W+:ENV_COR_W] = cor_y[ENV_COR_W-1] ? (cor_y + cor_x_sh) :
            (cor_y - cor_x_sh);
      end
    end
  endgenerate

  always @(posedge clk) begin
    cor_x_q <= {
      cor_x_nx, {{ENV_COR_W - COR_ABS_W - ENV_COR_G{1'b0}}, cor_abs_i, {ENV_COR_G{1'b0}}}
    };
    cor_y_q <= {
      cor_y_nx, {{ENV_COR_W - COR_ABS_W - ENV_COR_G{1'b0}}, cor_abs_q, {ENV_COR_G{1'b0}}}
    };
  end

  // ---------------------------------------------------------------- gain compensation
  reg  [  COR_PP_W-1:0] cor_pp_lo_q;
  reg  [  COR_PP_W-1:0] cor_pp_hi_q;
  reg  [COR_PROD_W-1:0] cor_prod_q;
  reg                   cor_v_m1_q;
  reg                   cor_v_m2_q;

  wire [ ENV_COR_W-1:0] cor_x_n;
  // verilator lint_off UNUSEDSIGNAL
  // the rounding keeps the bits above the 25 dropped bits only
  wire [COR_PROD_W-1:0] cor_prod_half;
  // verilator lint_on UNUSEDSIGNAL
  wire [   COR_M_W-1:0] cor_m;

  // x_12 is never negative (x only grows), so the multiply is unsigned.
  assign cor_x_n = cor_x_q[ENV_COR_N*ENV_COR_W+:ENV_COR_W];
  assign cor_prod_half = cor_prod_q + COR_HALF;
  assign cor_m = cor_prod_half[COR_PROD_W-1:ENV_COR_SHIFT];

  always @(posedge clk) begin
    cor_pp_lo_q <= cor_x_n[ENV_COR_MUL_LO_W-1:0] * ENV_COR_CK;
    cor_pp_hi_q <= cor_x_n[ENV_COR_W-1:ENV_COR_MUL_LO_W] * ENV_COR_CK;
    cor_prod_q  <= {cor_pp_hi_q, {ENV_COR_MUL_LO_W{1'b0}}} + {{COR_HI_W{1'b0}}, cor_pp_lo_q};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cor_v_q     <= {(ENV_COR_N + 1) {1'b0}};
      cor_v_m1_q  <= 1'b0;
      cor_v_m2_q  <= 1'b0;
      cor_valid_q <= 1'b0;
      cor_mag_q   <= {ENV_DW{1'b0}};
      cor_sat_q   <= 1'b0;
    end else begin
      cor_v_q     <= {cor_v_q[ENV_COR_N-1:0], dem_cor_valid};
      cor_v_m1_q  <= cor_v_q[ENV_COR_N];
      cor_v_m2_q  <= cor_v_m1_q;
      cor_valid_q <= cor_v_m2_q;
      if (cor_v_m2_q) begin
        cor_mag_q <= (cor_m > COR_MAX) ? COR_MAX[ENV_DW-1:0] : cor_m[ENV_DW-1:0];
        cor_sat_q <= (cor_m > COR_MAX);
      end else begin
        cor_sat_q <= 1'b0;
      end
    end
  end

endmodule
