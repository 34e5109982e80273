// Band-energy alarm levels (band-energy alarm specification, sections 5.3 and 10.6): threshold
// compares of the new averages (l1), then the warning and alarm debounce of every band, the
// per-channel pins and the decision strobe (l2, the decision edge).
module bea_level (
    input  wire          clk,
    input  wire          rst_n,
    // from bea_avg
    input  wire          avg_out_valid_q,
    input  wire [   2:0] avg_out_chan_q,
    input  wire          avg_out_bad_q,
    // verilator lint_off UNUSEDSIGNAL
    // bits 3:0 of an average are below the thresholds' unit of 16
    input  wire [ 287:0] avg_out_avg_q,
    // verilator lint_on UNUSEDSIGNAL
    // settings
    input  wire [   7:0] regs_en,
    // verilator lint_off UNUSEDSIGNAL
    // BEN and the debounce counts are used here; LO, HI and AVG_A elsewhere
    input  wire [2047:0] mem_band_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [ 511:0] mem_warn_row,
    input  wire [ 511:0] mem_alarm_row,
    // levels, pins, decision strobe
    output reg  [  63:0] lvl_warn_q,
    output reg  [  63:0] lvl_alarm_q,
    output reg  [   7:0] lvl_pin_warn_q,
    output reg  [   7:0] lvl_pin_alarm_q,
    output reg           lvl_dec_valid_q,
    output reg  [   2:0] lvl_dec_chan_q,
    output reg           lvl_dec_bad_q
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "bea_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer LVL_NB = BEA_NBAND;
  localparam integer LVL_NALL = BEA_NBANDS_ALL;
  localparam [BEA_DEB_W-1:0] LVL_RUN_ZERO = {BEA_DEB_W{1'b0}};

  // ---------------------------------------------------------------- l1 registers
  reg                           lvl_valid_l1_q;
  reg  [          BEA_CH_W-1:0] lvl_chan_l1_q;
  reg                           lvl_bad_l1_q;
  reg  [           BEA_NCH-1:0] lvl_upd_l1_q;  // channel updated by a good spectrum
  reg  [            LVL_NB-1:0] lvl_wset_l1_q;  // V >= 16 WARN_SET
  reg  [            LVL_NB-1:0] lvl_wclr_l1_q;  // V < 16 WARN_CLR
  reg  [            LVL_NB-1:0] lvl_aset_l1_q;  // V >= 16 ALARM_SET
  reg  [            LVL_NB-1:0] lvl_aclr_l1_q;  // V < 16 ALARM_CLR
  // run counts of every band
  reg  [LVL_NALL*BEA_DEB_W-1:0] lvl_wrun_q;
  reg  [LVL_NALL*BEA_DEB_W-1:0] lvl_arun_q;

  wire [            LVL_NB-1:0] lvl_wset;
  wire [            LVL_NB-1:0] lvl_wclr;
  wire [            LVL_NB-1:0] lvl_aset;
  wire [            LVL_NB-1:0] lvl_aclr;
  wire [          LVL_NALL-1:0] lvl_warn_d;
  wire [          LVL_NALL-1:0] lvl_alarm_d;

  genvar band;
  generate
    for (band = 0; band < LVL_NB; band = band + 1) begin : g_cmp
      wire [BEA_THR_W-1:0] lvl_v;
      assign lvl_v = avg_out_avg_q[band*BEA_E_W+BEA_THR_SHIFT+:BEA_THR_W];
      assign lvl_wset[band] = lvl_v >= mem_warn_row[band*2*BEA_THR_W+:BEA_THR_W];
      assign lvl_wclr[band] = lvl_v < mem_warn_row[(band*2+1)*BEA_THR_W+:BEA_THR_W];
      assign lvl_aset[band] = lvl_v >= mem_alarm_row[band*2*BEA_THR_W+:BEA_THR_W];
      assign lvl_aclr[band] = lvl_v < mem_alarm_row[(band*2+1)*BEA_THR_W+:BEA_THR_W];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lvl_valid_l1_q <= 1'b0;
      lvl_upd_l1_q   <= {BEA_NCH{1'b0}};
      lvl_chan_l1_q  <= {BEA_CH_W{1'b0}};
      lvl_bad_l1_q   <= 1'b0;
      lvl_wset_l1_q  <= {LVL_NB{1'b0}};
      lvl_wclr_l1_q  <= {LVL_NB{1'b0}};
      lvl_aset_l1_q  <= {LVL_NB{1'b0}};
      lvl_aclr_l1_q  <= {LVL_NB{1'b0}};
    end else begin
      lvl_valid_l1_q <= avg_out_valid_q;
      lvl_upd_l1_q   <= (avg_out_valid_q && !avg_out_bad_q) ? (8'd1 << avg_out_chan_q) : 8'd0;
      lvl_chan_l1_q  <= avg_out_chan_q;
      lvl_bad_l1_q   <= avg_out_bad_q;
      lvl_wset_l1_q  <= lvl_wset;
      lvl_wclr_l1_q  <= lvl_wclr;
      lvl_aset_l1_q  <= lvl_aset;
      lvl_aclr_l1_q  <= lvl_aclr;
    end
  end

  // ---------------------------------------------------------------- l2: debounce (decision edge)
  genvar ch;
  generate
    for (ch = 0; ch < BEA_NCH; ch = ch + 1) begin : g_ch
      wire lvl_upd;
      assign lvl_upd = lvl_upd_l1_q[ch];
      for (band = 0; band < LVL_NB; band = band + 1) begin : g_band
        localparam integer LVL_I = ch * LVL_NB + band;
        wire [BEA_CFG_W-1:0] lvl_cfg;
        wire                 lvl_live;  // channel enabled and band enabled
        wire [BEA_DEB_W-1:0] lvl_w_nset;
        wire [BEA_DEB_W-1:0] lvl_w_nclr;
        wire [BEA_DEB_W-1:0] lvl_a_nset;
        wire [BEA_DEB_W-1:0] lvl_a_nclr;
        wire [  BEA_DEB_W:0] lvl_wrun_inc;
        wire [  BEA_DEB_W:0] lvl_arun_inc;
        wire                 lvl_w_cond;  // the condition of the table for the current ACT
        wire                 lvl_a_cond;
        wire                 lvl_w_done;  // the run reaches its count: ACT toggles
        wire                 lvl_a_done;
        assign lvl_cfg = mem_band_cfg[LVL_I*BEA_CFG_W+:BEA_CFG_W];
        assign lvl_live = regs_en[ch] && lvl_cfg[BEA_F_BEN];
        assign lvl_w_nset = lvl_cfg[BEA_F_W_NSET_LSB+:BEA_DEB_W];
        assign lvl_w_nclr = lvl_cfg[BEA_F_W_NCLR_LSB+:BEA_DEB_W];
        assign lvl_a_nset = lvl_cfg[BEA_F_A_NSET_LSB+:BEA_DEB_W];
        assign lvl_a_nclr = lvl_cfg[BEA_F_A_NCLR_LSB+:BEA_DEB_W];
        assign lvl_wrun_inc = {1'b0, lvl_wrun_q[LVL_I*BEA_DEB_W+:BEA_DEB_W]} + 1'b1;
        assign lvl_arun_inc = {1'b0, lvl_arun_q[LVL_I*BEA_DEB_W+:BEA_DEB_W]} + 1'b1;
        assign lvl_w_cond = lvl_warn_q[LVL_I] ? lvl_wclr_l1_q[band] : lvl_wset_l1_q[band];
        assign lvl_a_cond = lvl_alarm_q[LVL_I] ? lvl_aclr_l1_q[band] : lvl_aset_l1_q[band];
        assign lvl_w_done = lvl_wrun_inc >= {1'b0, lvl_warn_q[LVL_I] ? lvl_w_nclr : lvl_w_nset};
        assign lvl_a_done = lvl_arun_inc >= {1'b0, lvl_alarm_q[LVL_I] ? lvl_a_nclr : lvl_a_nset};
        assign lvl_warn_d[LVL_I] = lvl_live
            && (lvl_upd ? (lvl_warn_q[LVL_I] ^ (lvl_w_cond && lvl_w_done)) : lvl_warn_q[LVL_I]);
        assign lvl_alarm_d[LVL_I] = lvl_live
            && (lvl_upd ? (lvl_alarm_q[LVL_I] ^ (lvl_a_cond && lvl_a_done)) : lvl_alarm_q[LVL_I]);

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            lvl_wrun_q[LVL_I*BEA_DEB_W+:BEA_DEB_W] <= LVL_RUN_ZERO;
            lvl_arun_q[LVL_I*BEA_DEB_W+:BEA_DEB_W] <= LVL_RUN_ZERO;
          end else if (!lvl_live) begin
            lvl_wrun_q[LVL_I*BEA_DEB_W+:BEA_DEB_W] <= LVL_RUN_ZERO;
            lvl_arun_q[LVL_I*BEA_DEB_W+:BEA_DEB_W] <= LVL_RUN_ZERO;
          end else if (lvl_upd) begin
            lvl_wrun_q[LVL_I*BEA_DEB_W+:BEA_DEB_W] <= (!lvl_w_cond || lvl_w_done) ? LVL_RUN_ZERO
                : lvl_wrun_inc[BEA_DEB_W-1:0];
            lvl_arun_q[LVL_I*BEA_DEB_W+:BEA_DEB_W] <= (!lvl_a_cond || lvl_a_done) ? LVL_RUN_ZERO
                : lvl_arun_inc[BEA_DEB_W-1:0];
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          lvl_pin_warn_q[ch]  <= 1'b0;
          lvl_pin_alarm_q[ch] <= 1'b0;
        end else begin
          lvl_pin_warn_q[ch]  <= |lvl_warn_d[ch*LVL_NB+:LVL_NB];
          lvl_pin_alarm_q[ch] <= |lvl_alarm_d[ch*LVL_NB+:LVL_NB];
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lvl_warn_q      <= {LVL_NALL{1'b0}};
      lvl_alarm_q     <= {LVL_NALL{1'b0}};
      lvl_dec_valid_q <= 1'b0;
      lvl_dec_chan_q  <= {BEA_CH_W{1'b0}};
      lvl_dec_bad_q   <= 1'b0;
    end else begin
      lvl_warn_q      <= lvl_warn_d;
      lvl_alarm_q     <= lvl_alarm_d;
      lvl_dec_valid_q <= lvl_valid_l1_q;
      lvl_dec_chan_q  <= lvl_chan_l1_q;
      lvl_dec_bad_q   <= lvl_bad_l1_q;
    end
  end

endmodule
