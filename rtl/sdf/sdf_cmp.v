// Sigma-delta front end comparator filter of one channel (sigma-delta front end
// specification, section 6): sinc 1..3 with ratio 1..32 in 16-bit integrators and combs, one
// operation per stage, the over and under decisions of each flag for the event filters and the
// HI and LO flags with hysteresis, seven edges after the capture.
module sdf_cmp (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        regs_run,
    input  wire [ 1:0] regs_ord,
    input  wire [ 4:0] regs_ratio_m1,
    input  wire [15:0] regs_thr_hi,
    input  wire [15:0] regs_thr_lo,
    input  wire [15:0] regs_hyst,
    input  wire        cap_valid_q,
    input  wire        cap_bit_q,
    output wire        cmp_bound_q,
    output reg         cmp_dec_q,
    output reg         cmp_hi_over_q,
    output reg         cmp_hi_under_q,
    output reg         cmp_lo_over_q,
    output reg         cmp_lo_under_q,
    output reg         cmp_hi_q,
    output reg         cmp_lo_q
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "sdf_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer CMP_NST = SDF_CMP_ORD_MAX;  // integrator stages, also comb stages
  localparam integer CMP_W = SDF_CMP_ACC_W;
  localparam integer CMP_OW = SDF_F_CMP_ORD_W;
  localparam integer CMP_RATIO_W = SDF_F_CMP_RATIO_W;
  localparam integer CMP_OUTS_W = 2;  // output index m, saturating at Nc (<= 3)
  localparam [CMP_W-1:0] CMP_PLUS_ONE = 1;
  localparam [CMP_W-1:0] CMP_MINUS_ONE = {CMP_W{1'b1}};
  localparam [CMP_W-1:0] CMP_MIN16 = {1'b1, {CMP_W - 1{1'b0}}};  // -2^15 in 16 bits

  reg                      cmp_restart_q;  // the next bit taken is bit 0
  reg  [  CMP_RATIO_W-1:0] cmp_phase_q;
  reg  [   CMP_OUTS_W-1:0] cmp_outs_q;
  // Integrator stage s holds I_(s+1), or for s >= Nc the value passed on from stage s - 1.
  reg  [CMP_NST*CMP_W-1:0] cmp_acc_q;
  reg  [      CMP_NST-1:0] cmp_tag_vld_q;
  reg  [      CMP_NST-2:0] cmp_tag_bit0_q;
  reg  [      CMP_NST-1:0] cmp_tag_bit_q;
  reg  [      CMP_NST-1:0] cmp_tag_last_q;
  reg  [      CMP_NST-1:0] cmp_tag_mzero_q;
  reg  [      CMP_NST-1:0] cmp_tag_cmpd_q;  // output m >= Nc - 1: compared
  // Comb register p holds the value after comb stage p + 1 of an output.
  reg  [      CMP_NST-1:0] cmp_c_vld_q;
  reg  [CMP_NST*CMP_W-1:0] cmp_c_d_q;
  reg  [      CMP_NST-1:0] cmp_c_bit_q;
  reg  [      CMP_NST-2:0] cmp_c_mzero_q;
  reg  [      CMP_NST-1:0] cmp_c_cmpd_q;
  reg  [CMP_NST*CMP_W-1:0] cmp_hist_q;

  wire                     cmp_take;
  wire [  CMP_RATIO_W-1:0] cmp_phase;
  wire [   CMP_OUTS_W-1:0] cmp_outs;
  wire                     cmp_last;
  wire [   CMP_OUTS_W-1:0] cmp_ord_m1;
  wire                     cmp_cmpd;
  wire [      CMP_NST-1:0] cmp_stage_en;
  wire [      CMP_NST-1:0] cmp_stage_bit0;
  wire [CMP_NST*CMP_W-1:0] cmp_acc_in;
  wire [CMP_NST*CMP_W-1:0] cmp_acc_new;
  wire [CMP_NST*CMP_W-1:0] cmp_acc_next;
  wire [CMP_NST*CMP_W-1:0] cmp_hist_next;
  wire [      CMP_NST-1:0] cmp_comb_en;
  wire [      CMP_NST-1:0] cmp_comb_mzero;
  wire [CMP_NST*CMP_W-1:0] cmp_comb_in;
  wire [CMP_NST*CMP_W-1:0] cmp_comb_new;
  wire [        CMP_W-1:0] cmp_last_d;
  wire                     cmp_fixup;
  wire [SDF_CMP_CMP_W-1:0] cmp_value;
  wire [SDF_CMP_CMP_W-1:0] cmp_thr_hi;
  wire [SDF_CMP_CMP_W-1:0] cmp_thr_lo;
  wire [SDF_CMP_CMP_W-1:0] cmp_hyst;
  wire [SDF_CMP_CMP_W-1:0] cmp_hi_clear_at;
  wire [SDF_CMP_CMP_W-1:0] cmp_lo_clear_at;
  wire                     cmp_compare;
  wire                     cmp_hi_over;
  wire                     cmp_hi_under;
  wire                     cmp_lo_over;
  wire                     cmp_lo_under;

  // ---------------------------------------------------------------- stage 0: bit, decimation
  assign cmp_take   = cap_valid_q && regs_run;
  assign cmp_phase  = cmp_restart_q ? {CMP_RATIO_W{1'b0}} : cmp_phase_q;
  assign cmp_outs   = cmp_restart_q ? {CMP_OUTS_W{1'b0}} : cmp_outs_q;
  assign cmp_last   = (cmp_phase == regs_ratio_m1);
  assign cmp_ord_m1 = regs_ord - 2'd1;
  assign cmp_cmpd   = (cmp_outs >= cmp_ord_m1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_restart_q <= 1'b1;
      cmp_phase_q   <= {CMP_RATIO_W{1'b0}};
      cmp_outs_q    <= {CMP_OUTS_W{1'b0}};
    end else begin
      // the comparator restarts from zero whenever its run condition rises
      cmp_restart_q <= !regs_run || (cmp_restart_q && !cmp_take);
      if (cmp_take) begin
        cmp_phase_q <= cmp_last ? {CMP_RATIO_W{1'b0}} : cmp_phase + 1'b1;
        if (cmp_last && (cmp_outs != regs_ord)) begin
          cmp_outs_q <= cmp_outs + 1'b1;
        end else begin
          cmp_outs_q <= cmp_outs;
        end
      end
    end
  end

  // ---------------------------------------------------------------- integrators, c+1 .. c+3
  assign cmp_stage_en[0] = cmp_take;
  assign cmp_stage_bit0[0] = cmp_restart_q;
  assign cmp_acc_in[0+:CMP_W] = cap_bit_q ? CMP_PLUS_ONE : CMP_MINUS_ONE;

  genvar st;
  generate
    for (st = 1; st < CMP_NST; st = st + 1) begin : g_en
      assign cmp_stage_en[st] = cmp_tag_vld_q[st-1] && regs_run;
      assign cmp_stage_bit0[st] = cmp_tag_bit0_q[st-1];
      assign cmp_acc_in[st*CMP_W+:CMP_W] = cmp_acc_q[(st-1)*CMP_W+:CMP_W];
    end
    for (st = 0; st < CMP_NST; st = st + 1) begin : g_acc
      wire [CMP_W-1:0] cmp_old;
      assign cmp_old = cmp_stage_bit0[st] ? {CMP_W{1'b0}} : cmp_acc_q[st*CMP_W+:CMP_W];
      assign cmp_acc_new[st*CMP_W+:CMP_W] = (st < regs_ord)
          ? cmp_old + cmp_acc_in[st*CMP_W+:CMP_W] : cmp_acc_in[st*CMP_W+:CMP_W];
      assign cmp_acc_next[st*CMP_W+:CMP_W] = cmp_stage_en[st]
          ? cmp_acc_new[st*CMP_W+:CMP_W] : cmp_acc_q[st*CMP_W+:CMP_W];
    end
  endgenerate

  // Tags move one stage per cycle; only the valid flag is gated, so a tag is read only with it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_acc_q       <= {CMP_NST * CMP_W{1'b0}};
      cmp_tag_vld_q   <= {CMP_NST{1'b0}};
      cmp_tag_bit0_q  <= {CMP_NST - 1{1'b0}};
      cmp_tag_bit_q   <= {CMP_NST{1'b0}};
      cmp_tag_last_q  <= {CMP_NST{1'b0}};
      cmp_tag_mzero_q <= {CMP_NST{1'b0}};
      cmp_tag_cmpd_q  <= {CMP_NST{1'b0}};
    end else begin
      cmp_acc_q       <= cmp_acc_next;
      cmp_tag_vld_q   <= cmp_stage_en;
      cmp_tag_bit0_q  <= {cmp_tag_bit0_q[CMP_NST-3:0], cmp_restart_q};
      cmp_tag_bit_q   <= {cmp_tag_bit_q[CMP_NST-2:0], cap_bit_q};
      cmp_tag_last_q  <= {cmp_tag_last_q[CMP_NST-2:0], cmp_last};
      cmp_tag_mzero_q <= {cmp_tag_mzero_q[CMP_NST-2:0], cmp_outs == {CMP_OUTS_W{1'b0}}};
      cmp_tag_cmpd_q  <= {cmp_tag_cmpd_q[CMP_NST-2:0], cmp_cmpd};
    end
  end

  // ---------------------------------------------------------------- combs, c+4 .. c+6
  // Only the last bit of a window enters; stages above Nc pass the value; a first output
  // (m = 0) reads zero history.
  assign cmp_comb_en[0] = cmp_tag_vld_q[CMP_NST-1] && cmp_tag_last_q[CMP_NST-1] && regs_run;
  assign cmp_comb_mzero[0] = cmp_tag_mzero_q[CMP_NST-1];
  assign cmp_comb_in[0+:CMP_W] = cmp_acc_q[(CMP_NST-1)*CMP_W+:CMP_W];

  generate
    for (st = 1; st < CMP_NST; st = st + 1) begin : g_comb_en
      assign cmp_comb_en[st] = cmp_c_vld_q[st-1] && regs_run;
      assign cmp_comb_mzero[st] = cmp_c_mzero_q[st-1];
      assign cmp_comb_in[st*CMP_W+:CMP_W] = cmp_c_d_q[(st-1)*CMP_W+:CMP_W];
    end
    for (st = 0; st < CMP_NST; st = st + 1) begin : g_comb
      wire [CMP_W-1:0] cmp_z;
      assign cmp_z = cmp_comb_mzero[st] ? {CMP_W{1'b0}} : cmp_hist_q[st*CMP_W+:CMP_W];
      assign cmp_comb_new[st*CMP_W+:CMP_W] = (st < regs_ord)
          ? cmp_comb_in[st*CMP_W+:CMP_W] - cmp_z : cmp_comb_in[st*CMP_W+:CMP_W];
      // write-back: z_s becomes this output's stage input
      assign cmp_hist_next[st*CMP_W+:CMP_W] = cmp_comb_en[st]
          ? cmp_comb_in[st*CMP_W+:CMP_W] : cmp_hist_q[st*CMP_W+:CMP_W];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_c_vld_q   <= {CMP_NST{1'b0}};
      cmp_c_d_q     <= {CMP_NST * CMP_W{1'b0}};
      cmp_c_bit_q   <= {CMP_NST{1'b0}};
      cmp_c_mzero_q <= {CMP_NST - 1{1'b0}};
      cmp_c_cmpd_q  <= {CMP_NST{1'b0}};
      cmp_hist_q    <= {CMP_NST * CMP_W{1'b0}};
    end else begin
      cmp_c_vld_q   <= cmp_comb_en;
      cmp_c_d_q     <= cmp_comb_new;
      cmp_c_bit_q   <= {cmp_c_bit_q[CMP_NST-2:0], cmp_tag_bit_q[CMP_NST-1]};
      cmp_c_mzero_q <= cmp_comb_mzero[CMP_NST-2:0];
      cmp_c_cmpd_q  <= {cmp_c_cmpd_q[CMP_NST-2:0], cmp_tag_cmpd_q[CMP_NST-1]};
      cmp_hist_q    <= cmp_hist_next;
    end
  end

  // ---------------------------------------------------------------- c+7: fix-up, compare
  // -2^15 with the newest bit +1 can only be +2^15 (all bits +1, Nc = 3, Rc = 32).
  assign cmp_last_d = cmp_c_d_q[(CMP_NST-1)*CMP_W+:CMP_W];
  assign cmp_fixup = cmp_c_bit_q[CMP_NST-1] && (cmp_last_d == CMP_MIN16);
  assign cmp_value = {{SDF_CMP_CMP_W - CMP_W{cmp_last_d[CMP_W-1] && !cmp_fixup}}, cmp_last_d};
  assign cmp_thr_hi = {{SDF_CMP_CMP_W - SDF_THR_W{regs_thr_hi[SDF_THR_W-1]}}, regs_thr_hi};
  assign cmp_thr_lo = {{SDF_CMP_CMP_W - SDF_THR_W{regs_thr_lo[SDF_THR_W-1]}}, regs_thr_lo};
  assign cmp_hyst = {{SDF_CMP_CMP_W - SDF_HYST_W{1'b0}}, regs_hyst};
  assign cmp_hi_clear_at = cmp_thr_hi - cmp_hyst;
  assign cmp_lo_clear_at = cmp_thr_lo + cmp_hyst;
  assign cmp_compare = cmp_c_vld_q[CMP_NST-1] && cmp_c_cmpd_q[CMP_NST-1];

  assign cmp_hi_over = ($signed(cmp_value) >= $signed(cmp_thr_hi));
  assign cmp_hi_under = ($signed(cmp_value) < $signed(cmp_hi_clear_at));
  assign cmp_lo_over = ($signed(cmp_value) <= $signed(cmp_thr_lo));
  assign cmp_lo_under = ($signed(cmp_value) > $signed(cmp_lo_clear_at));

  // Every output at the compare stage, compared or not, is a boundary of the threshold set: the
  // register bank commits a staged set at this compare edge, after this output has used the old.
  assign cmp_bound_q = cmp_c_vld_q[CMP_NST-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_hi_q <= 1'b0;
      cmp_lo_q <= 1'b0;
    end else if (!regs_run) begin
      cmp_hi_q <= 1'b0;
      cmp_lo_q <= 1'b0;
    end else if (cmp_compare) begin
      if (!cmp_hi_q && cmp_hi_over) begin
        cmp_hi_q <= 1'b1;
      end else if (cmp_hi_q && cmp_hi_under) begin
        cmp_hi_q <= 1'b0;
      end
      if (!cmp_lo_q && cmp_lo_over) begin
        cmp_lo_q <= 1'b1;
      end else if (cmp_lo_q && cmp_lo_under) begin
        cmp_lo_q <= 1'b0;
      end
    end
  end

  // Decisions of the compared output for the event filters, with their one-cycle strobe.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_dec_q      <= 1'b0;
      cmp_hi_over_q  <= 1'b0;
      cmp_hi_under_q <= 1'b0;
      cmp_lo_over_q  <= 1'b0;
      cmp_lo_under_q <= 1'b0;
    end else begin
      cmp_dec_q <= regs_run && cmp_compare;
      if (cmp_compare) begin
        cmp_hi_over_q  <= cmp_hi_over;
        cmp_hi_under_q <= cmp_hi_under;
        cmp_lo_over_q  <= cmp_lo_over;
        cmp_lo_under_q <= cmp_lo_under;
      end
    end
  end

endmodule
