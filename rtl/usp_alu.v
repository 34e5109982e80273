// usp_alu: 16-bit ALU with saturating ops, shifts, input-bank loads and output-bank stores
// (engine specification, sections 4.6 and 6.4). Operands and pointers in D, result and
// store in E1.
module usp_alu (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        xrd_a_en_d,
    input  wire [15:0] xrd_a_d,
    input  wire        xrd_b_en_d,
    input  wire [15:0] xrd_b_d,
    input  wire [ 3:0] top_op_d,
    input  wire [ 1:0] top_am_d,
    input  wire [15:0] top_imm_d,
    output reg  [ 4:0] alu_ld_addr_e1,
    input  wire [15:0] ibank_rd_data_e1,
    output reg         alu_st_en_e1,
    output reg  [ 4:0] alu_st_addr_e1,
    output wire [15:0] alu_st_data_e1,
    output reg  [15:0] alu_out_q,
    output reg         alu_sat_q
);
  // verilator lint_off UNUSEDPARAM
  // project-wide definitions: each unit uses only a subset of them
  `include "usp_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer ALU_SH_W = 4;  // shift amount s = imm[3:0]
  localparam integer ALU_WIDE_W = 32;  // a * 2^15 at full precision fits in 32 bits
  localparam [USP_DATA_W-1:0] ALU_SAT_MAX = 16'h7FFF;
  localparam [USP_DATA_W-1:0] ALU_SAT_MIN = 16'h8000;

  // ---------------------------------------------------------------- stage D
  reg  [    USP_DATA_W-1:0] alu_a_e1;
  reg  [    USP_DATA_W-1:0] alu_b_e1;
  reg  [USP_F_ALU_OP_W-1:0] alu_op_e1;
  reg  [    USP_DATA_W-1:0] alu_imm_e1;

  reg  [   USP_BANK_AW-1:0] alu_ld_ptr_q;
  reg  [   USP_BANK_AW-1:0] alu_st_ptr_q;
  wire [   USP_BANK_AW-1:0] alu_imm_addr_d;
  wire                      alu_is_ld_d;
  wire                      alu_is_st_d;
  reg  [   USP_BANK_AW-1:0] alu_mem_ptr_d;
  reg  [   USP_BANK_AW-1:0] alu_mem_addr_d;
  reg  [   USP_BANK_AW-1:0] alu_mem_ptr_nxt_d;

  assign alu_imm_addr_d = top_imm_d[USP_BANK_AW-1:0];
  assign alu_is_ld_d    = (top_op_d == USP_ALU_LD);
  assign alu_is_st_d    = (top_op_d == USP_ALU_ST);

  // One address path serves both pointers: an instruction is either an LD or an ST.
  always @(*) begin
    alu_mem_ptr_d = alu_is_st_d ? alu_st_ptr_q : alu_ld_ptr_q;
    case (top_am_d)
      USP_AM_PINC: begin
        alu_mem_addr_d    = alu_mem_ptr_d;
        alu_mem_ptr_nxt_d = alu_mem_ptr_d + 1'b1;
      end
      USP_AM_PSET: begin
        alu_mem_addr_d    = alu_imm_addr_d;
        alu_mem_ptr_nxt_d = alu_imm_addr_d + 1'b1;
      end
      // IMM, and code 3, which the loader rejects
      default: begin
        alu_mem_addr_d    = alu_imm_addr_d;
        alu_mem_ptr_nxt_d = alu_mem_ptr_d;
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alu_ld_ptr_q   <= {USP_BANK_AW{1'b0}};
      alu_st_ptr_q   <= {USP_BANK_AW{1'b0}};
      alu_ld_addr_e1 <= {USP_BANK_AW{1'b0}};
      alu_st_addr_e1 <= {USP_BANK_AW{1'b0}};
      alu_st_en_e1   <= 1'b0;
      alu_op_e1      <= USP_ALU_NOP;
    end else begin
      if (alu_is_ld_d) begin
        alu_ld_ptr_q   <= alu_mem_ptr_nxt_d;
        alu_ld_addr_e1 <= alu_mem_addr_d;
      end
      if (alu_is_st_d) begin
        alu_st_ptr_q   <= alu_mem_ptr_nxt_d;
        alu_st_addr_e1 <= alu_mem_addr_d;
      end
      alu_st_en_e1 <= alu_is_st_d;
      alu_op_e1    <= top_op_d;
    end
  end

  // Operand registers hold when the select is NONE (transport rule, 4.2); data, not reset.
  always @(posedge clk) begin
    if (xrd_a_en_d) begin
      alu_a_e1 <= xrd_a_d;
    end
    if (xrd_b_en_d) begin
      alu_b_e1 <= xrd_b_d;
    end
    alu_imm_e1 <= top_imm_d;
  end

  // ---------------------------------------------------------------- stage E1
  // A store writes operand A to the output bank at the end of E1.
  assign alu_st_data_e1 = alu_a_e1;

  wire [  ALU_SH_W-1:0] alu_shamt_e1;
  wire [  USP_DATA_W:0] alu_sum_e1;
  wire [  USP_DATA_W:0] alu_diff_e1;
  wire [USP_DATA_W-1:0] alu_sra_e1;
  wire [ALU_WIDE_W-1:0] alu_sls_wide_e1;
  wire                  alu_sls_fits_e1;
  wire [USP_DATA_W-1:0] alu_satn_max_e1;
  wire [USP_DATA_W-1:0] alu_satn_hi_e1;
  wire                  alu_satn_fits_e1;

  assign alu_shamt_e1 = alu_imm_e1[ALU_SH_W-1:0];
  // 17-bit sum and difference: the extra bit tells whether a 16-bit result clamps
  assign alu_sum_e1 = {alu_a_e1[USP_DATA_W-1], alu_a_e1} + {alu_b_e1[USP_DATA_W-1], alu_b_e1};
  assign alu_diff_e1 = {alu_a_e1[USP_DATA_W-1], alu_a_e1} - {alu_b_e1[USP_DATA_W-1], alu_b_e1};
  assign alu_sra_e1 = $unsigned($signed(alu_a_e1) >>> alu_shamt_e1);
  // a * 2^s at full precision; it fits 16 bits when bits 31..15 all equal the sign
  assign alu_sls_wide_e1 = {{(ALU_WIDE_W - USP_DATA_W) {alu_a_e1[USP_DATA_W-1]}}, alu_a_e1} <<
      alu_shamt_e1;
  assign alu_sls_fits_e1 = (&alu_sls_wide_e1[ALU_WIDE_W-1:USP_DATA_W-1]) ||
      !(|alu_sls_wide_e1[ALU_WIDE_W-1:USP_DATA_W-1]);
  // SATN: a fits s + 1 bits when a >>> s is 0 or -1; the range is [-2^s, 2^s - 1]
  assign alu_satn_max_e1 = ({{(USP_DATA_W - 1) {1'b0}}, 1'b1} << alu_shamt_e1) - 1'b1;
  assign alu_satn_hi_e1 = alu_sra_e1;
  assign alu_satn_fits_e1 = (&alu_satn_hi_e1) || !(|alu_satn_hi_e1);

  reg                  alu_wr_e1;
  reg                  alu_clamp_e1;
  reg [USP_DATA_W-1:0] alu_res_e1;

  always @(*) begin
    alu_wr_e1    = 1'b1;
    alu_clamp_e1 = 1'b0;
    alu_res_e1   = alu_a_e1;
    case (alu_op_e1)
      USP_ALU_ADD: alu_res_e1 = alu_sum_e1[USP_DATA_W-1:0];
      USP_ALU_SUB: alu_res_e1 = alu_diff_e1[USP_DATA_W-1:0];
      USP_ALU_ADDS: begin
        alu_clamp_e1 = (alu_sum_e1[USP_DATA_W] != alu_sum_e1[USP_DATA_W-1]);
        if (alu_clamp_e1) begin
          alu_res_e1 = alu_sum_e1[USP_DATA_W] ? ALU_SAT_MIN : ALU_SAT_MAX;
        end else begin
          alu_res_e1 = alu_sum_e1[USP_DATA_W-1:0];
        end
      end
      USP_ALU_SUBS: begin
        alu_clamp_e1 = (alu_diff_e1[USP_DATA_W] != alu_diff_e1[USP_DATA_W-1]);
        if (alu_clamp_e1) begin
          alu_res_e1 = alu_diff_e1[USP_DATA_W] ? ALU_SAT_MIN : ALU_SAT_MAX;
        end else begin
          alu_res_e1 = alu_diff_e1[USP_DATA_W-1:0];
        end
      end
      USP_ALU_SRA: alu_res_e1 = alu_sra_e1;
      USP_ALU_SLS: begin
        alu_clamp_e1 = !alu_sls_fits_e1;
        if (alu_clamp_e1) begin
          alu_res_e1 = alu_a_e1[USP_DATA_W-1] ? ALU_SAT_MIN : ALU_SAT_MAX;
        end else begin
          alu_res_e1 = alu_sls_wide_e1[USP_DATA_W-1:0];
        end
      end
      USP_ALU_SATN: begin
        alu_clamp_e1 = !alu_satn_fits_e1;
        if (alu_clamp_e1) begin
          alu_res_e1 = alu_a_e1[USP_DATA_W-1] ? ~alu_satn_max_e1 : alu_satn_max_e1;
        end else begin
          alu_res_e1 = alu_a_e1;
        end
      end
      USP_ALU_MOV: alu_res_e1 = alu_a_e1;
      USP_ALU_LDI: alu_res_e1 = alu_imm_e1;
      USP_ALU_LD: alu_res_e1 = ibank_rd_data_e1;
      // NOP and ST leave the output register; codes 12..15 are rejected and act as NOP
      default: alu_wr_e1 = 1'b0;
    endcase
  end

  // The output register is data state (not reset).
  always @(posedge clk) begin
    if (alu_wr_e1) begin
      alu_out_q <= alu_res_e1;
    end
  end

  // One-cycle pulse in the cycle after a clamping op.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alu_sat_q <= 1'b0;
    end else begin
      alu_sat_q <= alu_clamp_e1;
    end
  end

endmodule
