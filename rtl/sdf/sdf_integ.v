// Sigma-delta front end data-filter integrators of one channel (sigma-delta front end
// specification, 5.2 and 5.3): N cascaded 33-bit integrators at the bit rate, one per pipeline
// stage, decimation count, the snapshot of I_N with its tags that requests the comb, the
// request's age for the comb's fixed latency, and the output boundary for the staged offset set.
module sdf_integ (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        regs_run,
    input  wire        regs_sync_en,
    input  wire        regs_sync_pulse,
    input  wire [ 2:0] regs_ord,
    input  wire [ 7:0] regs_ratio_m1,
    input  wire        cap_valid_q,
    input  wire        cap_bit_q,
    input  wire        comb_ack,
    output reg         integ_req_q,
    output reg  [ 2:0] integ_age_q,
    output reg  [32:0] integ_snap_q,
    output reg         integ_newest_q,
    output reg         integ_fresh_q,
    output reg         integ_emit_q,
    output reg         integ_first_q,
    output reg         integ_bound_q
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "sdf_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer INTEG_NST = SDF_DF_ORD_MAX;  // integrator stages
  localparam integer INTEG_W = SDF_DF_ACC_W;
  localparam integer INTEG_RATIO_W = SDF_F_DF_RATIO_W;
  localparam integer INTEG_OUTS_W = 3;  // output index m, saturating at N (<= 4)
  localparam [INTEG_W-1:0] INTEG_PLUS_ONE = 1;
  localparam [INTEG_W-1:0] INTEG_MINUS_ONE = {INTEG_W{1'b1}};
  localparam [SDF_AGE_W-1:0] INTEG_AGE_MAX = SDF_AGE_MAX[SDF_AGE_W-1:0];

  // Run state: started (not waiting for a sync event), and a (re)start that the next bit opens.
  reg                          integ_started_q;
  reg                          integ_restart_q;
  reg  [    INTEG_RATIO_W-1:0] integ_phase_q;  // index of the next bit in its decimation period
  reg  [     INTEG_OUTS_W-1:0] integ_outs_q;  // index m of the output that the next bit belongs to
  // Integrator stage s holds I_(s+1), or for s >= N the value passed on from stage s - 1.
  reg  [INTEG_NST*INTEG_W-1:0] integ_acc_q;
  // Tags of the bit that the stage took last; each bit moves one stage per cycle.
  reg  [        INTEG_NST-1:0] integ_tag_vld_q;
  reg  [        INTEG_NST-2:0] integ_tag_bit0_q;  // bit 0 after a (re)start: zero old values
  reg  [        INTEG_NST-1:0] integ_tag_bit_q;
  reg  [        INTEG_NST-1:0] integ_tag_last_q;  // last bit of an output window
  reg  [        INTEG_NST-1:0] integ_tag_mzero_q;  // that output is m = 0
  reg  [        INTEG_NST-1:0] integ_tag_emit_q;
  reg  [        INTEG_NST-1:0] integ_tag_first_q;

  wire                         integ_start_evt;
  wire                         integ_sync_evt;
  wire                         integ_take;
  wire                         integ_bit0;
  wire [    INTEG_RATIO_W-1:0] integ_phase;
  wire [     INTEG_OUTS_W-1:0] integ_outs;
  wire                         integ_last;
  wire [                  2:0] integ_ord_m1;
  wire                         integ_emit;
  wire                         integ_first;
  wire [        INTEG_NST-1:0] integ_stage_en;
  wire [        INTEG_NST-1:0] integ_stage_bit0;
  wire [INTEG_NST*INTEG_W-1:0] integ_acc_in;
  wire [INTEG_NST*INTEG_W-1:0] integ_acc_new;
  wire [INTEG_NST*INTEG_W-1:0] integ_acc_next;
  wire                         integ_snap;

  // With SYNC_EN at the start the filter waits for a sync event; clearing SYNC_EN ends the wait.
  assign integ_start_evt = regs_run && !integ_started_q && (!regs_sync_en || regs_sync_pulse);
  assign integ_sync_evt = regs_run && integ_started_q && regs_sync_en && regs_sync_pulse;
  assign integ_take = cap_valid_q && regs_run && (integ_started_q || integ_start_evt);
  assign integ_bit0 = integ_restart_q || integ_start_evt || integ_sync_evt;

  assign integ_phase = integ_bit0 ? {INTEG_RATIO_W{1'b0}} : integ_phase_q;
  assign integ_outs = integ_bit0 ? {INTEG_OUTS_W{1'b0}} : integ_outs_q;
  assign integ_last = (integ_phase == regs_ratio_m1);
  assign integ_ord_m1 = regs_ord - 3'd1;
  assign integ_emit = (integ_outs >= integ_ord_m1);
  assign integ_first = (integ_outs == integ_ord_m1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      integ_started_q <= 1'b0;
      integ_restart_q <= 1'b0;
      integ_phase_q   <= {INTEG_RATIO_W{1'b0}};
      integ_outs_q    <= {INTEG_OUTS_W{1'b0}};
      integ_bound_q   <= 1'b0;
    end else begin
      integ_started_q <= regs_run && (integ_started_q || integ_start_evt);
      integ_restart_q <= regs_run && integ_bit0 && !integ_take;
      // the last bit of every output window, emitted or not, closes an output boundary
      integ_bound_q   <= integ_take && integ_last;
      if (integ_take) begin
        integ_phase_q <= integ_last ? {INTEG_RATIO_W{1'b0}} : integ_phase + 1'b1;
        if (integ_last && (integ_outs != regs_ord)) begin
          integ_outs_q <= integ_outs + 1'b1;
        end else begin
          integ_outs_q <= integ_outs;
        end
      end
    end
  end

  // Stage 0 takes the captured bit, stage s the bit that stage s - 1 took one cycle earlier.
  // A stop (run low for one cycle or more) drops every bit in flight.
  assign integ_stage_en[0] = integ_take;
  assign integ_stage_bit0[0] = integ_bit0;
  assign integ_acc_in[0+:INTEG_W] = cap_bit_q ? INTEG_PLUS_ONE : INTEG_MINUS_ONE;

  genvar st;
  generate
    for (st = 1; st < INTEG_NST; st = st + 1) begin : g_en
      assign integ_stage_en[st] = integ_tag_vld_q[st-1] && regs_run;
      assign integ_stage_bit0[st] = integ_tag_bit0_q[st-1];
      assign integ_acc_in[st*INTEG_W+:INTEG_W] = integ_acc_q[(st-1)*INTEG_W+:INTEG_W];
    end
    for (st = 0; st < INTEG_NST; st = st + 1) begin : g_acc
      wire [INTEG_W-1:0] integ_old;
      wire               integ_active;  // stage st is an integrator of this order
      assign integ_old = integ_stage_bit0[st] ? {INTEG_W{1'b0}} : integ_acc_q[st*INTEG_W+:INTEG_W];
      assign integ_active = (st < regs_ord);
      assign integ_acc_new[st*INTEG_W+:INTEG_W] = integ_active
          ? integ_old + integ_acc_in[st*INTEG_W+:INTEG_W] : integ_acc_in[st*INTEG_W+:INTEG_W];
      assign integ_acc_next[st*INTEG_W+:INTEG_W] = integ_stage_en[st]
          ? integ_acc_new[st*INTEG_W+:INTEG_W] : integ_acc_q[st*INTEG_W+:INTEG_W];
    end
  endgenerate

  // Tags move one stage per cycle; only the valid flag is gated, so a tag is read only with it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      integ_acc_q       <= {INTEG_NST * INTEG_W{1'b0}};
      integ_tag_vld_q   <= {INTEG_NST{1'b0}};
      integ_tag_bit0_q  <= {INTEG_NST - 1{1'b0}};
      integ_tag_bit_q   <= {INTEG_NST{1'b0}};
      integ_tag_last_q  <= {INTEG_NST{1'b0}};
      integ_tag_mzero_q <= {INTEG_NST{1'b0}};
      integ_tag_emit_q  <= {INTEG_NST{1'b0}};
      integ_tag_first_q <= {INTEG_NST{1'b0}};
    end else begin
      integ_acc_q       <= integ_acc_next;
      integ_tag_vld_q   <= integ_stage_en;
      integ_tag_bit0_q  <= {integ_tag_bit0_q[INTEG_NST-3:0], integ_bit0};
      integ_tag_bit_q   <= {integ_tag_bit_q[INTEG_NST-2:0], cap_bit_q};
      integ_tag_last_q  <= {integ_tag_last_q[INTEG_NST-2:0], integ_last};
      integ_tag_mzero_q <= {integ_tag_mzero_q[INTEG_NST-2:0], integ_outs == {INTEG_OUTS_W{1'b0}}};
      integ_tag_emit_q  <= {integ_tag_emit_q[INTEG_NST-2:0], integ_emit};
      integ_tag_first_q <= {integ_tag_first_q[INTEG_NST-2:0], integ_first};
    end
  end

  // Snapshot of I_N (the last stage) at the last bit of a window; the request holds until the
  // comb takes it, and a stop drops it. The age counts the cycles it has waited.
  assign integ_snap = integ_tag_vld_q[INTEG_NST-1] && regs_run && integ_tag_last_q[INTEG_NST-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      integ_age_q <= {SDF_AGE_W{1'b0}};
    end else if (integ_snap) begin
      integ_age_q <= {SDF_AGE_W{1'b0}};
    end else if (integ_req_q && (integ_age_q != INTEG_AGE_MAX)) begin
      integ_age_q <= integ_age_q + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      integ_req_q    <= 1'b0;
      integ_snap_q   <= {INTEG_W{1'b0}};
      integ_newest_q <= 1'b0;
      integ_fresh_q  <= 1'b0;
      integ_emit_q   <= 1'b0;
      integ_first_q  <= 1'b0;
    end else if (integ_snap) begin
      integ_req_q    <= 1'b1;
      integ_snap_q   <= integ_acc_q[(INTEG_NST-1)*INTEG_W+:INTEG_W];
      integ_newest_q <= integ_tag_bit_q[INTEG_NST-1];
      integ_fresh_q  <= integ_tag_mzero_q[INTEG_NST-1];
      integ_emit_q   <= integ_tag_emit_q[INTEG_NST-1];
      integ_first_q  <= integ_tag_first_q[INTEG_NST-1];
    end else if (comb_ack || !regs_run) begin
      integ_req_q <= 1'b0;
    end
  end

endmodule
