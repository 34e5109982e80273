// usp_mac: 16 x 16 signed multiply-accumulate unit with a 40-bit accumulator, coefficient
// pointer and saturating capture (engine specification, sections 4.5 and 6.3). Stages: D
// operand and pointer, E1 coefficient register, E2 product, E3 accumulate, E4 capture.
module usp_mac (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        xrd_a_en_d,
    input  wire [15:0] xrd_a_d,
    input  wire        xrd_b_en_d,
    input  wire [15:0] xrd_b_d,
    input  wire [ 1:0] top_acc_d,
    input  wire        top_src_d,
    input  wire [ 1:0] top_ptr_d,
    input  wire        top_cap_d,
    input  wire [ 4:0] top_shift_d,
    input  wire [ 9:0] top_imm_d,
    output wire        mac_coef_rd_en_d,
    output wire [ 9:0] mac_coef_addr_d,
    input  wire [15:0] coef_rd_data_e1,
    output reg  [15:0] mac_out_q,
    output reg         mac_sat_q
);
  // verilator lint_off UNUSEDPARAM
  // project-wide definitions: each unit uses only a subset of them
  `include "usp_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam [USP_DATA_W-1:0] MAC_SAT_MAX = 16'h7FFF;
  localparam [USP_DATA_W-1:0] MAC_SAT_MIN = 16'h8000;

  // ---------------------------------------------------------------- stage D
  reg [USP_COEF_AW-1:0] mac_ptr_q;
  reg [USP_COEF_AW-1:0] mac_ptr_nxt_d;

  // SET addresses the immediate; HOLD and INC address the pointer.
  assign mac_coef_addr_d  = (top_ptr_d == USP_PTR_SET) ? top_imm_d : mac_ptr_q;
  // A HOLD instruction's product is never used, and B products need no coefficient.
  assign mac_coef_rd_en_d = (top_acc_d != USP_ACC_HOLD) && (top_src_d == USP_MSRC_COEF);

  always @(*) begin
    case (top_ptr_d)
      USP_PTR_INC: mac_ptr_nxt_d = mac_ptr_q + 1'b1;
      USP_PTR_SET: mac_ptr_nxt_d = top_imm_d + 1'b1;
      // HOLD, and code 3, which the loader rejects
      default:     mac_ptr_nxt_d = mac_ptr_q;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_ptr_q <= {USP_COEF_AW{1'b0}};
    end else begin
      mac_ptr_q <= mac_ptr_nxt_d;
    end
  end

  // Operand registers hold when the select is NONE (transport rule, 4.2).
  reg [USP_DATA_W-1:0] mac_a_e1;
  reg [USP_DATA_W-1:0] mac_b_e1;

  always @(posedge clk) begin
    if (xrd_a_en_d) begin
      mac_a_e1 <= xrd_a_d;
    end
    if (xrd_b_en_d) begin
      mac_b_e1 <= xrd_b_d;
    end
  end

  // ---------------------------------------------------------------- control pipeline
  reg [USP_F_MAC_ACC_W-1:0] mac_acc_e1;
  reg [USP_F_MAC_ACC_W-1:0] mac_acc_e2;
  reg [USP_F_MAC_ACC_W-1:0] mac_acc_e3;
  reg                       mac_src_e1;
  reg                       mac_src_e2;
  reg                       mac_cap_e1;
  reg                       mac_cap_e2;
  reg                       mac_cap_e3;
  reg                       mac_cap_e4;
  reg [ USP_F_MAC_SH_W-1:0] mac_shift_e1;
  reg [ USP_F_MAC_SH_W-1:0] mac_shift_e2;
  reg [ USP_F_MAC_SH_W-1:0] mac_shift_e3;
  reg [ USP_F_MAC_SH_W-1:0] mac_shift_e4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_acc_e1   <= USP_ACC_HOLD;
      mac_acc_e2   <= USP_ACC_HOLD;
      mac_acc_e3   <= USP_ACC_HOLD;
      mac_src_e1   <= USP_MSRC_COEF;
      mac_src_e2   <= USP_MSRC_COEF;
      mac_cap_e1   <= 1'b0;
      mac_cap_e2   <= 1'b0;
      mac_cap_e3   <= 1'b0;
      mac_cap_e4   <= 1'b0;
      mac_shift_e1 <= {USP_F_MAC_SH_W{1'b0}};
      mac_shift_e2 <= {USP_F_MAC_SH_W{1'b0}};
      mac_shift_e3 <= {USP_F_MAC_SH_W{1'b0}};
      mac_shift_e4 <= {USP_F_MAC_SH_W{1'b0}};
    end else begin
      mac_acc_e1   <= top_acc_d;
      mac_acc_e2   <= mac_acc_e1;
      mac_acc_e3   <= mac_acc_e2;
      mac_src_e1   <= top_src_d;
      mac_src_e2   <= mac_src_e1;
      mac_cap_e1   <= top_cap_d;
      mac_cap_e2   <= mac_cap_e1;
      mac_cap_e3   <= mac_cap_e2;
      mac_cap_e4   <= mac_cap_e3;
      mac_shift_e1 <= top_shift_d;
      mac_shift_e2 <= mac_shift_e1;
      mac_shift_e3 <= mac_shift_e2;
      mac_shift_e4 <= mac_shift_e3;
    end
  end

  // ---------------------------------------------------------------- stage E1
  // Nothing but a flop after the RAM output; the RAM holds its data when not read, and only
  // an instruction that read the RAM uses this register in E2.
  reg [USP_DATA_W-1:0] mac_coef_e2;
  reg [USP_DATA_W-1:0] mac_a_e2;
  reg [USP_DATA_W-1:0] mac_b_e2;

  always @(posedge clk) begin
    mac_coef_e2 <= coef_rd_data_e1;
    mac_a_e2    <= mac_a_e1;
    mac_b_e2    <= mac_b_e1;
  end

  // ---------------------------------------------------------------- stage E2
  wire signed [USP_DATA_W-1:0] mac_mul_a_e2;
  wire signed [USP_DATA_W-1:0] mac_mul_b_e2;
  reg signed  [USP_PROD_W-1:0] mac_prod_e3;

  assign mac_mul_a_e2 = $signed(mac_a_e2);
  assign mac_mul_b_e2 = $signed((mac_src_e2 == USP_MSRC_B) ? mac_b_e2 : mac_coef_e2);

  // The product of a HOLD instruction is never used: skip the load to save power.
  always @(posedge clk) begin
    if (mac_acc_e2 != USP_ACC_HOLD) begin
      mac_prod_e3 <= mac_mul_a_e2 * mac_mul_b_e2;
    end
  end

  // ---------------------------------------------------------------- stage E3
  reg  [USP_ACC_W-1:0] mac_acc_q;
  wire [USP_ACC_W-1:0] mac_prod_ext_e3;

  assign mac_prod_ext_e3 = {{(USP_ACC_W - USP_PROD_W) {mac_prod_e3[USP_PROD_W-1]}}, mac_prod_e3};

  // The accumulator is data state (not reset); it wraps modulo 2^40.
  always @(posedge clk) begin
    case (mac_acc_e3)
      USP_ACC_START: mac_acc_q <= mac_prod_ext_e3;
      USP_ACC_ADD:   mac_acc_q <= mac_acc_q + mac_prod_ext_e3;
      USP_ACC_SUB:   mac_acc_q <= mac_acc_q - mac_prod_ext_e3;
      default:       mac_acc_q <= mac_acc_q;
    endcase
  end

  // ---------------------------------------------------------------- stage E4
  wire signed [USP_ACC_W-1:0] mac_acc_sgn_e4;
  wire signed [USP_ACC_W-1:0] mac_shifted_e4;
  wire                        mac_over_e4;
  wire                        mac_under_e4;

  assign mac_acc_sgn_e4 = $signed(mac_acc_q);
  // Arithmetic shift: truncation toward minus infinity.
  assign mac_shifted_e4 = mac_acc_sgn_e4 >>> mac_shift_e4;
  // Fits in 16 bits exactly when bits 39..15 all equal the sign.
  assign mac_over_e4 = !mac_shifted_e4[USP_ACC_W-1] && (|mac_shifted_e4[USP_ACC_W-2:USP_DATA_W-1]);
  assign mac_under_e4 = mac_shifted_e4[USP_ACC_W-1] && !(&mac_shifted_e4[USP_ACC_W-2:USP_DATA_W-1]);

  // The output register is data state (not reset).
  always @(posedge clk) begin
    if (mac_cap_e4) begin
      if (mac_over_e4) begin
        mac_out_q <= MAC_SAT_MAX;
      end else if (mac_under_e4) begin
        mac_out_q <= MAC_SAT_MIN;
      end else begin
        mac_out_q <= mac_shifted_e4[USP_DATA_W-1:0];
      end
    end
  end

  // One-cycle pulse in the cycle after a saturating capture.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_sat_q <= 1'b0;
    end else begin
      mac_sat_q <= mac_cap_e4 && (mac_over_e4 || mac_under_e4);
    end
  end

endmodule
