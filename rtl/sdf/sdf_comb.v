// Sigma-delta front end comb engine (sigma-delta front end specification, 5.2 and 5.4): the
// combs of all eight channels on a free-running 8-slot schedule, one 33-bit operation per
// pipeline stage, then the +2^32 fix-up with the offset, the arithmetic shift and sat16, and a
// per-channel hold that makes up the request's wait, so that every sample leaves at c_k + 19.
module sdf_comb (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [  7:0] integ_req_q,
    input  wire [ 23:0] integ_age_q,
    input  wire [263:0] integ_snap_q,
    input  wire [  7:0] integ_newest_q,
    input  wire [  7:0] integ_fresh_q,
    input  wire [  7:0] integ_emit_q,
    input  wire [  7:0] integ_first_q,
    input  wire [ 23:0] regs_df_ord,
    input  wire [ 39:0] regs_df_shift,
    input  wire [255:0] regs_df_ofs,
    output wire [  7:0] comb_ack,
    output reg  [  7:0] comb_valid_q,
    output reg  [127:0] comb_data_q,
    output reg  [  7:0] comb_sat_q,
    output reg  [  7:0] comb_first_q
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "sdf_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer COMB_NST = SDF_DF_ORD_MAX;  // comb stages
  localparam integer COMB_NP = COMB_NST + 1;  // pipeline registers at a+1 .. a+5
  localparam integer COMB_W = SDF_DF_ACC_W;
  localparam integer COMB_OW = SDF_F_DF_ORD_W;
  localparam integer COMB_CW = SDF_CH_W;
  localparam [COMB_W-1:0] COMB_MIN33 = {1'b1, {COMB_W - 1{1'b0}}};  // -2^32 in 33 bits
  localparam [SDF_DATA_W-1:0] COMB_SAT_MAX = {1'b0, {SDF_DATA_W - 1{1'b1}}};  // 32767
  localparam [SDF_DATA_W-1:0] COMB_SAT_MIN = {1'b1, {SDF_DATA_W - 1{1'b0}}};  // -32768
  localparam integer COMB_AW = SDF_AGE_W;
  localparam [COMB_AW-1:0] COMB_AGE_MAX = SDF_AGE_MAX[COMB_AW-1:0];
  localparam [COMB_AW-1:0] COMB_HOLD_LAST = 1;  // the hold releases when its count is 1

  reg  [                COMB_CW-1:0] comb_slot_q;
  // Pipeline register p holds the value after comb stage p (p = 0: the channel's snapshot).
  reg  [                COMB_NP-1:0] comb_p_vld_q;
  reg  [        COMB_NP*COMB_CW-1:0] comb_p_chan_q;
  reg  [         COMB_NP*COMB_W-1:0] comb_p_d_q;
  reg  [                COMB_NP-1:0] comb_p_newest_q;
  reg  [               COMB_NST-1:0] comb_p_fresh_q;  // first output: zero history
  reg  [                COMB_NP-1:0] comb_p_emit_q;
  reg  [                COMB_NP-1:0] comb_p_first_q;
  reg  [       COMB_NST*COMB_OW-1:0] comb_p_ord_q;
  reg  [   COMB_NP*SDF_DF_OFS_W-1:0] comb_p_ofs_q;
  reg  [ COMB_NP*SDF_DF_SHIFT_W-1:0] comb_p_shift_q;
  reg  [        COMB_NP*COMB_AW-1:0] comb_p_age_q;  // cycles the request waited for its slot
  // History z_s of every channel: stage s reads and rewrites its own entry.
  reg  [COMB_NST*SDF_NCH*COMB_W-1:0] comb_hist_q;
  // Offset stage (a+6)
  reg                                comb_f_vld_q;
  reg  [                COMB_CW-1:0] comb_f_chan_q;
  reg                                comb_f_emit_q;
  reg                                comb_f_first_q;
  reg  [         SDF_DF_SHIFT_W-1:0] comb_f_shift_q;
  reg  [          SDF_DF_DIFF_W-1:0] comb_f_diff_q;
  reg  [                COMB_AW-1:0] comb_f_age_q;
  // Hold (a+7 .. c+19): one result per channel waiting for the fixed leaving edge.
  reg  [                SDF_NCH-1:0] comb_h_vld_q;
  reg  [        SDF_NCH*COMB_AW-1:0] comb_h_cnt_q;  // edges left until it leaves
  reg  [     SDF_NCH*SDF_DATA_W-1:0] comb_h_data_q;
  reg  [                SDF_NCH-1:0] comb_h_sat_q;
  reg  [                SDF_NCH-1:0] comb_h_first_q;

  wire [                SDF_NCH-1:0] comb_slot_hot;
  wire                               comb_take;
  wire [        COMB_NST*COMB_W-1:0] comb_d_new;
  wire [COMB_NST*SDF_NCH*COMB_W-1:0] comb_hist_next;
  wire [                 COMB_W-1:0] comb_last_d;
  wire [           SDF_DF_OFS_W-1:0] comb_last_ofs;
  wire                               comb_fixup;
  wire [           SDF_DF_RAW_W-1:0] comb_raw;
  wire [          SDF_DF_DIFF_W-1:0] comb_diff;
  wire [          SDF_DF_DIFF_W-1:0] comb_shifted;
  wire                               comb_sat;
  wire [             SDF_DATA_W-1:0] comb_data;
  wire                               comb_result;
  wire                               comb_direct;

  // ---------------------------------------------------------------- schedule
  genvar ch;
  generate
    for (ch = 0; ch < SDF_NCH; ch = ch + 1) begin : g_slot
      assign comb_slot_hot[ch] = (comb_slot_q == ch);
    end
  endgenerate
  assign comb_ack  = integ_req_q & comb_slot_hot;
  assign comb_take = |comb_ack;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comb_slot_q <= {COMB_CW{1'b0}};
    end else begin
      comb_slot_q <= comb_slot_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------- comb stages
  // Stages above N pass the value; a first output reads zero history.
  genvar st;
  generate
    for (st = 0; st < COMB_NST; st = st + 1) begin : g_stage
      wire [COMB_CW-1:0] comb_st_chan;
      wire [COMB_W-1:0] comb_st_d;
      wire [COMB_W-1:0] comb_st_z;
      wire [SDF_NCH*COMB_W-1:0] comb_st_hist;
      assign comb_st_chan = comb_p_chan_q[st*COMB_CW+:COMB_CW];
      assign comb_st_d = comb_p_d_q[st*COMB_W+:COMB_W];
      assign comb_st_hist = comb_hist_q[st*SDF_NCH*COMB_W+:SDF_NCH*COMB_W];
      assign comb_st_z = comb_p_fresh_q[st] ? {COMB_W{1'b0}}
          : comb_st_hist[comb_st_chan*COMB_W+:COMB_W];
      assign comb_d_new[st*COMB_W+:COMB_W] = (st < comb_p_ord_q[st*COMB_OW+:COMB_OW])
          ? comb_st_d - comb_st_z : comb_st_d;
      // write-back: z_s of the channel becomes this output's stage input
      for (ch = 0; ch < SDF_NCH; ch = ch + 1) begin : g_hist
        assign comb_hist_next[(st*SDF_NCH+ch)*COMB_W+:COMB_W] =
            (comb_p_vld_q[st] && (comb_st_chan == ch)) ? comb_st_d
            : comb_hist_q[(st*SDF_NCH+ch)*COMB_W+:COMB_W];
      end
    end
  endgenerate

  // a+1: the served channel's snapshot, tags and settings; a+2 .. a+5: comb stage p + 1. The
  // data move every cycle and are read only with their valid flag.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comb_p_vld_q    <= {COMB_NP{1'b0}};
      comb_p_chan_q   <= {COMB_NP * COMB_CW{1'b0}};
      comb_p_d_q      <= {COMB_NP * COMB_W{1'b0}};
      comb_p_newest_q <= {COMB_NP{1'b0}};
      comb_p_fresh_q  <= {COMB_NST{1'b0}};
      comb_p_emit_q   <= {COMB_NP{1'b0}};
      comb_p_first_q  <= {COMB_NP{1'b0}};
      comb_p_ord_q    <= {COMB_NST * COMB_OW{1'b0}};
      comb_p_ofs_q    <= {COMB_NP * SDF_DF_OFS_W{1'b0}};
      comb_p_shift_q  <= {COMB_NP * SDF_DF_SHIFT_W{1'b0}};
      comb_p_age_q    <= {COMB_NP * COMB_AW{1'b0}};
      comb_hist_q     <= {COMB_NST * SDF_NCH * COMB_W{1'b0}};
    end else begin
      comb_p_vld_q <= {comb_p_vld_q[COMB_NST-1:0], comb_take};
      comb_p_chan_q <= {comb_p_chan_q[COMB_NST*COMB_CW-1:0], comb_slot_q};
      comb_p_d_q <= {comb_d_new, integ_snap_q[comb_slot_q*COMB_W+:COMB_W]};
      comb_p_newest_q <= {comb_p_newest_q[COMB_NST-1:0], integ_newest_q[comb_slot_q]};
      comb_p_fresh_q <= {comb_p_fresh_q[COMB_NST-2:0], integ_fresh_q[comb_slot_q]};
      comb_p_emit_q <= {comb_p_emit_q[COMB_NST-1:0], integ_emit_q[comb_slot_q]};
      comb_p_first_q <= {comb_p_first_q[COMB_NST-1:0], integ_first_q[comb_slot_q]};
      comb_p_ord_q <= {
        comb_p_ord_q[(COMB_NST-1)*COMB_OW-1:0], regs_df_ord[comb_slot_q*COMB_OW+:COMB_OW]
      };
      comb_p_ofs_q <= {
        comb_p_ofs_q[COMB_NST*SDF_DF_OFS_W-1:0], regs_df_ofs[comb_slot_q*SDF_DF_OFS_W+:SDF_DF_OFS_W]
      };
      comb_p_shift_q <= {
        comb_p_shift_q[COMB_NST*SDF_DF_SHIFT_W-1:0],
        regs_df_shift[comb_slot_q*SDF_DF_SHIFT_W+:SDF_DF_SHIFT_W]
      };
      comb_p_age_q <= {
        comb_p_age_q[COMB_NST*COMB_AW-1:0], integ_age_q[comb_slot_q*COMB_AW+:COMB_AW]
      };
      comb_hist_q <= comb_hist_next;
    end
  end

  // ---------------------------------------------------------------- a+6: fix-up and offset
  // -2^32 with the newest bit +1 can only be +2^32 (all bits +1, N = 4, R = 256).
  assign comb_last_d = comb_p_d_q[COMB_NST*COMB_W+:COMB_W];
  assign comb_last_ofs = comb_p_ofs_q[COMB_NST*SDF_DF_OFS_W+:SDF_DF_OFS_W];
  assign comb_fixup = comb_p_newest_q[COMB_NST] && (comb_last_d == COMB_MIN33);
  assign comb_raw = {comb_last_d[COMB_W-1] && !comb_fixup, comb_last_d};
  assign comb_diff = {comb_raw[SDF_DF_RAW_W-1], comb_raw}
      - {{SDF_DF_DIFF_W - SDF_DF_OFS_W{comb_last_ofs[SDF_DF_OFS_W-1]}}, comb_last_ofs};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comb_f_vld_q   <= 1'b0;
      comb_f_chan_q  <= {COMB_CW{1'b0}};
      comb_f_emit_q  <= 1'b0;
      comb_f_first_q <= 1'b0;
      comb_f_shift_q <= {SDF_DF_SHIFT_W{1'b0}};
      comb_f_diff_q  <= {SDF_DF_DIFF_W{1'b0}};
      comb_f_age_q   <= {COMB_AW{1'b0}};
    end else begin
      comb_f_vld_q <= comb_p_vld_q[COMB_NST];
      if (comb_p_vld_q[COMB_NST]) begin
        comb_f_chan_q  <= comb_p_chan_q[COMB_NST*COMB_CW+:COMB_CW];
        comb_f_emit_q  <= comb_p_emit_q[COMB_NST];
        comb_f_first_q <= comb_p_first_q[COMB_NST];
        comb_f_shift_q <= comb_p_shift_q[COMB_NST*SDF_DF_SHIFT_W+:SDF_DF_SHIFT_W];
        comb_f_diff_q  <= comb_diff;
        comb_f_age_q   <= comb_p_age_q[COMB_NST*COMB_AW+:COMB_AW];
      end
    end
  end

  // ---------------------------------------------------------------- a+7: shift, sat16
  assign comb_shifted = $signed(comb_f_diff_q) >>> comb_f_shift_q;
  // In range exactly when the bits from the Q15 sign bit up are all equal.
  assign comb_sat = !(&comb_shifted[SDF_DF_DIFF_W-1:SDF_DATA_W-1])
      && (|comb_shifted[SDF_DF_DIFF_W-1:SDF_DATA_W-1]);
  assign comb_data = !comb_sat ? comb_shifted[SDF_DATA_W-1:0]
      : comb_shifted[SDF_DF_DIFF_W-1] ? COMB_SAT_MIN
      : COMB_SAT_MAX;

  // ---------------------------------------------------------------- a+7 .. c+19: hold
  // Outputs whose window reaches before bit 0 only fill the history. A result that waited the
  // longest (age 7, a+7 = c+19) goes straight to its channel's output register; any other waits
  // 7 - age edges in its channel's hold. One channel's results are at least 15 edges apart, so
  // neither the hold nor the output register of a channel is ever asked for twice at once.
  assign comb_result = comb_f_vld_q && comb_f_emit_q;
  assign comb_direct = comb_result && (comb_f_age_q == COMB_AGE_MAX);

  generate
    for (ch = 0; ch < SDF_NCH; ch = ch + 1) begin : g_out
      wire comb_here;  // this channel's result is at a+7 in this cycle
      wire comb_release;  // this channel's held result leaves at this edge
      assign comb_here = comb_result && (comb_f_chan_q == ch);
      assign comb_release = comb_h_vld_q[ch] && (comb_h_cnt_q[ch*COMB_AW+:COMB_AW] == COMB_HOLD_LAST);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          comb_h_vld_q[ch] <= 1'b0;
          comb_h_cnt_q[ch*COMB_AW+:COMB_AW] <= {COMB_AW{1'b0}};
          comb_h_data_q[ch*SDF_DATA_W+:SDF_DATA_W] <= {SDF_DATA_W{1'b0}};
          comb_h_sat_q[ch] <= 1'b0;
          comb_h_first_q[ch] <= 1'b0;
        end else if (comb_here && !comb_direct) begin
          comb_h_vld_q[ch] <= 1'b1;
          comb_h_cnt_q[ch*COMB_AW+:COMB_AW] <= COMB_AGE_MAX - comb_f_age_q;
          comb_h_data_q[ch*SDF_DATA_W+:SDF_DATA_W] <= comb_data;
          comb_h_sat_q[ch] <= comb_sat;
          comb_h_first_q[ch] <= comb_f_first_q;
        end else if (comb_release) begin
          comb_h_vld_q[ch] <= 1'b0;
        end else if (comb_h_vld_q[ch]) begin
          comb_h_cnt_q[ch*COMB_AW+:COMB_AW] <= comb_h_cnt_q[ch*COMB_AW+:COMB_AW] - 1'b1;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          comb_valid_q[ch] <= 1'b0;
          comb_data_q[ch*SDF_DATA_W+:SDF_DATA_W] <= {SDF_DATA_W{1'b0}};
          comb_sat_q[ch] <= 1'b0;
          comb_first_q[ch] <= 1'b0;
        end else begin
          comb_valid_q[ch] <= (comb_here && comb_direct) || comb_release;
          if (comb_here && comb_direct) begin
            comb_data_q[ch*SDF_DATA_W+:SDF_DATA_W] <= comb_data;
            comb_sat_q[ch] <= comb_sat;
            comb_first_q[ch] <= comb_f_first_q;
          end else if (comb_release) begin
            comb_data_q[ch*SDF_DATA_W+:SDF_DATA_W] <= comb_h_data_q[ch*SDF_DATA_W+:SDF_DATA_W];
            comb_sat_q[ch] <= comb_h_sat_q[ch];
            comb_first_q[ch] <= comb_h_first_q[ch];
          end
        end
      end
    end
  endgenerate

endmodule
