// Envelope demodulator multiply-accumulate pipeline (envelope demodulator specification,
// section 7.1): operand select, 24 x 20 multiplier in two registered stages, exact 46-bit
// accumulation, round to nearest (ties up) by 2^22 and saturation to 20 bits.
module env_mac (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        seq_op_valid_q,
    input  wire        seq_op_first_q,
    input  wire        seq_op_last_q,
    input  wire        seq_op_neg_q,
    input  wire [ 1:0] seq_op_csel_q,
    input  wire [ 2:0] seq_op_dsel_q,
    input  wire        seq_op_dzero_q,
    input  wire        seq_op_wr_q,
    input  wire [ 6:0] seq_op_waddr_q,
    input  wire [23:0] cmem_rd_data,
    input  wire [23:0] hil_coef,
    input  wire [19:0] smem_rd_data,
    input  wire [16:0] hil_diff,
    input  wire [19:0] dem_d,
    input  wire [15:0] seq_x_q,
    output reg  [19:0] mac_data_e1,
    output reg  [19:0] mac_res_q,
    output reg         mac_res_valid_q,
    output reg         mac_sat_q,
    output reg         mac_wr_q,
    output reg  [ 6:0] mac_waddr_q
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "env_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer MAC_HI_W = ENV_DW - ENV_MUL_LO_W;  // signed upper data bits
  localparam integer MAC_RND_W = ENV_ACC_W - ENV_CFRAC;  // rounded accumulator, 24 bits
  localparam [ENV_ACC_W-1:0] MAC_HALF = {
    {ENV_ACC_W - ENV_CFRAC{1'b0}}, 1'b1, {ENV_CFRAC - 1{1'b0}}
  };
  localparam signed [MAC_RND_W-1:0] MAC_MAX = {{MAC_RND_W - ENV_DW + 1{1'b0}}, {ENV_DW - 1{1'b1}}};
  localparam signed [MAC_RND_W-1:0] MAC_MIN = {{MAC_RND_W - ENV_DW + 1{1'b1}}, {ENV_DW - 1{1'b0}}};

  // ---------------------------------------------------------------- operand select (issue cycle)
  reg  [ENV_CW-1:0] mac_cmux;
  reg  [ENV_DW-1:0] mac_dmux;
  wire [ENV_DW-1:0] mac_x_s0;
  wire [ENV_DW-1:0] mac_diff_ext;

  assign mac_x_s0 = {seq_x_q, {ENV_XSHIFT{1'b0}}};
  assign mac_diff_ext = {{ENV_DW - ENV_DIFF_W{hil_diff[ENV_DIFF_W-1]}}, hil_diff};

  always @(*) begin
    case (seq_op_dsel_q)
      ENV_DSEL_FWD: mac_dmux = mac_res_q;
      ENV_DSEL_S0:  mac_dmux = mac_x_s0;
      ENV_DSEL_DEM: mac_dmux = dem_d;
      ENV_DSEL_HIL: mac_dmux = mac_diff_ext;
      default:      mac_dmux = smem_rd_data;
    endcase
    if (seq_op_dzero_q) begin
      mac_dmux = {ENV_DW{1'b0}};
    end
  end

  // The square takes the data operand times 8 as its coefficient: u^2 / 2^19 after rounding.
  always @(*) begin
    case (seq_op_csel_q)
      ENV_CSEL_HIL: mac_cmux = hil_coef;
      ENV_CSEL_SQR: mac_cmux = {mac_dmux[ENV_DW-1], mac_dmux, {ENV_SQ_SHIFT{1'b0}}};
      default: mac_cmux = cmem_rd_data;
    endcase
  end

  // ---------------------------------------------------------------- pipeline control
  // Per stage: valid, first, last, neg and the write tag travel with the operands.
  reg                   mac_v_e1;
  reg                   mac_v_e2;
  reg                   mac_v_e3;
  reg [            3:0] mac_ctl_e1;  // first, last, neg, wr
  reg [            3:0] mac_ctl_e2;
  reg [            3:0] mac_ctl_e3;
  reg [ENV_SMEM_AW-1:0] mac_waddr_e1;
  reg [ENV_SMEM_AW-1:0] mac_waddr_e2;
  reg [ENV_SMEM_AW-1:0] mac_waddr_e3;
  reg                   mac_acc_done_e4;
  reg                   mac_acc_wr_e4;
  reg [ENV_SMEM_AW-1:0] mac_waddr_e4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_v_e1        <= 1'b0;
      mac_v_e2        <= 1'b0;
      mac_v_e3        <= 1'b0;
      mac_ctl_e1      <= 4'd0;
      mac_ctl_e2      <= 4'd0;
      mac_ctl_e3      <= 4'd0;
      mac_waddr_e1    <= {ENV_SMEM_AW{1'b0}};
      mac_waddr_e2    <= {ENV_SMEM_AW{1'b0}};
      mac_waddr_e3    <= {ENV_SMEM_AW{1'b0}};
      mac_acc_done_e4 <= 1'b0;
      mac_acc_wr_e4   <= 1'b0;
      mac_waddr_e4    <= {ENV_SMEM_AW{1'b0}};
      mac_res_valid_q <= 1'b0;
      mac_wr_q        <= 1'b0;
      mac_waddr_q     <= {ENV_SMEM_AW{1'b0}};
    end else begin
      mac_v_e1        <= seq_op_valid_q;
      mac_ctl_e1      <= {seq_op_first_q, seq_op_last_q, seq_op_neg_q, seq_op_wr_q};
      mac_waddr_e1    <= seq_op_waddr_q;
      mac_v_e2        <= mac_v_e1;
      mac_ctl_e2      <= mac_ctl_e1;
      mac_waddr_e2    <= mac_waddr_e1;
      mac_v_e3        <= mac_v_e2;
      mac_ctl_e3      <= mac_ctl_e2;
      mac_waddr_e3    <= mac_waddr_e2;
      mac_acc_done_e4 <= mac_v_e3 && mac_ctl_e3[2];
      mac_acc_wr_e4   <= mac_ctl_e3[0];
      mac_waddr_e4    <= mac_waddr_e3;
      mac_res_valid_q <= mac_acc_done_e4;
      mac_wr_q        <= mac_acc_done_e4 && mac_acc_wr_e4;
      mac_waddr_q     <= mac_waddr_e4;
    end
  end

  // ---------------------------------------------------------------- datapath
  reg signed  [    ENV_CW-1:0] mac_coef_e1;
  reg signed  [  ENV_PP_W-1:0] mac_pp_hi_e2;
  reg signed  [  ENV_PP_W-1:0] mac_pp_lo_e2;
  reg signed  [ENV_PROD_W-1:0] mac_prod_e3;
  reg signed  [ ENV_ACC_W-1:0] mac_acc_e4;

  wire signed [  MAC_HI_W-1:0] mac_data_hi;
  wire signed [ENV_MUL_LO_W:0] mac_data_lo;  // zero-extended, one sign bit
  wire signed [ ENV_ACC_W-1:0] mac_prod_ext;
  wire signed [ ENV_ACC_W-1:0] mac_addend;
  wire signed [ ENV_ACC_W-1:0] mac_acc_base;
  // verilator lint_off UNUSEDSIGNAL
  // the rounding keeps the bits above the 22 fraction bits only
  wire        [ ENV_ACC_W-1:0] mac_acc_half;
  // verilator lint_on UNUSEDSIGNAL
  wire signed [ MAC_RND_W-1:0] mac_rnd;
  wire                         mac_over;
  wire                         mac_under;

  assign mac_data_hi = $signed(mac_data_e1[ENV_DW-1:ENV_MUL_LO_W]);
  assign mac_data_lo = {1'b0, mac_data_e1[ENV_MUL_LO_W-1:0]};
  assign mac_prod_ext = {{ENV_ACC_W - ENV_PROD_W{mac_prod_e3[ENV_PROD_W-1]}}, mac_prod_e3};
  assign mac_addend = mac_ctl_e3[1] ? -mac_prod_ext : mac_prod_ext;
  assign mac_acc_base = mac_ctl_e3[3] ? {ENV_ACC_W{1'b0}} : mac_acc_e4;
  assign mac_acc_half = mac_acc_e4 + MAC_HALF;
  assign mac_rnd = mac_acc_half[ENV_ACC_W-1:ENV_CFRAC];
  assign mac_over = (mac_rnd > MAC_MAX);
  assign mac_under = (mac_rnd < MAC_MIN);

  // Operand and product registers carry data only; the valid bits above qualify them.
  always @(posedge clk) begin
    mac_coef_e1 <= mac_cmux;
    mac_data_e1 <= mac_dmux;
    mac_pp_hi_e2 <= mac_coef_e1 * mac_data_hi;
    mac_pp_lo_e2 <= mac_coef_e1 * mac_data_lo;
    mac_prod_e3  <= {mac_pp_hi_e2, {ENV_MUL_LO_W{1'b0}}} +
        {{ENV_PROD_W - ENV_PP_W{mac_pp_lo_e2[ENV_PP_W-1]}}, mac_pp_lo_e2};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_acc_e4 <= {ENV_ACC_W{1'b0}};
      mac_res_q  <= {ENV_DW{1'b0}};
      mac_sat_q  <= 1'b0;
    end else begin
      if (mac_v_e3) begin
        mac_acc_e4 <= mac_acc_base + mac_addend;
      end
      if (mac_acc_done_e4) begin
        if (mac_over) begin
          mac_res_q <= MAC_MAX[ENV_DW-1:0];
        end else if (mac_under) begin
          mac_res_q <= MAC_MIN[ENV_DW-1:0];
        end else begin
          mac_res_q <= mac_rnd[ENV_DW-1:0];
        end
        mac_sat_q <= mac_over || mac_under;
      end else begin
        mac_sat_q <= 1'b0;
      end
    end
  end

endmodule
