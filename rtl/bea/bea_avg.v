// Band-energy alarm average and max-hold (band-energy alarm specification, sections 5.2, 5.4
// and 10.5): reads a channel's AVG and MAX rows, forms E - E_avg and the new maximum (a1), adds
// the shifted difference and writes ENERGY, AVG and MAX at the update edge (a2).
module bea_avg (
    input  wire          clk,
    input  wire          rst_n,
    // merged frame result (zero when not valid)
    input  wire          top_frm_valid,
    input  wire [   2:0] top_frm_chan,
    input  wire          top_frm_bad,
    input  wire [ 287:0] top_frm_energy,
    input  wire [  63:0] top_frm_row,
    // settings and commands
    input  wire [   7:0] regs_en,
    input  wire          regs_maxclr_wr,
    input  wire [   2:0] regs_maxclr_chan,
    input  wire [   7:0] regs_maxclr_mask,
    // verilator lint_off UNUSEDSIGNAL
    // AVG_A and BEN are used here; the other BAND fields are for bea_energy and bea_level
    input  wire [2047:0] mem_band_cfg,
    // verilator lint_on UNUSEDSIGNAL
    // rows of the frame's channel, read with top_frm_row
    input  wire [ 287:0] mem_avg_row,
    input  wire [ 287:0] mem_max_row,
    // row writes at the update edge
    output wire [  63:0] avg_wr_sel,
    output wire [ 287:0] avg_wr_e,
    output wire [ 287:0] avg_wr_avg,
    output wire [ 287:0] avg_wr_max,
    // state for the register bank
    output reg  [   7:0] avg_primed_q,
    output reg  [  63:0] avg_clr_q,
    // to bea_level
    output reg           avg_out_valid_q,
    output reg  [   2:0] avg_out_chan_q,
    output reg           avg_out_bad_q,
    output reg  [ 287:0] avg_out_avg_q,
    output wire [ 127:0] avg_out_sel
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "bea_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer AVG_NB = BEA_NBAND;
  localparam integer AVG_ROWS = BEA_NRAM_ROWS;
  localparam integer AVG_ROW_W = AVG_NB * BEA_E_W;
  localparam integer AVG_THR_COLS = 2 * BEA_NBAND;
  localparam integer AVG_NW = AVG_ROWS * AVG_NB;  // 64 band words

  // ---------------------------------------------------------------- a1 registers
  reg                              avg_valid_a1_q;
  reg     [          BEA_CH_W-1:0] avg_chan_a1_q;
  reg                              avg_bad_a1_q;
  reg     [            AVG_NB-1:0] avg_primed_a1_q;  // one copy per band, for its 36 muxes
  reg     [         AVG_ROW_W-1:0] avg_e_a1_q;
  reg     [         AVG_ROW_W-1:0] avg_old_a1_q;
  reg     [         AVG_ROW_W-1:0] avg_max_a1_q;  // new max-hold
  reg     [ AVG_NB*BEA_DIFF_W-1:0] avg_diff_a1_q;
  reg     [AVG_NB*BEA_AVG_A_W-1:0] avg_shift_a1_q;
  reg     [            AVG_NB-1:0] avg_clr_a1_q;  // clears taken by this spectrum
  reg     [            AVG_NW-1:0] avg_wr_sel_q;  // word selects of a good spectrum's row
  reg     [        2*AVG_ROWS-1:0] avg_out_row_q;  // l1 threshold row: SET and CLR copies

  reg                              avg_primed_now;
  reg     [            AVG_NB-1:0] avg_clr_now;
  reg     [AVG_NB*BEA_AVG_A_W-1:0] avg_shift;
  wire    [         AVG_ROW_W-1:0] avg_max_new;
  wire    [ AVG_NB*BEA_DIFF_W-1:0] avg_diff;
  wire    [         AVG_ROW_W-1:0] avg_new;

  // Channel state and AVG_A through the one-hot row selects (row r of band b at r*8 + b).
  integer                          row;
  integer                          col;
  always @(*) begin
    avg_primed_now = 1'b0;
    avg_clr_now = {AVG_NB{1'b0}};
    avg_shift = {AVG_NB * BEA_AVG_A_W{1'b0}};
    for (row = 0; row < AVG_ROWS; row = row + 1) begin
      avg_primed_now = avg_primed_now || (top_frm_row[row*AVG_NB] && avg_primed_q[row]);
      avg_clr_now = avg_clr_now | (top_frm_row[row*AVG_NB+:AVG_NB] & avg_clr_q[row*AVG_NB+:AVG_NB]);
      for (col = 0; col < AVG_NB; col = col + 1) begin
        avg_shift[col*BEA_AVG_A_W+:BEA_AVG_A_W] = avg_shift[col*BEA_AVG_A_W+:BEA_AVG_A_W]
            | ({BEA_AVG_A_W{top_frm_row[row*AVG_NB+col]}}
            & mem_band_cfg[(row*AVG_NB+col)*BEA_CFG_W+BEA_F_AVG_A_LSB+:BEA_AVG_A_W]);
      end
    end
  end

  genvar band;
  generate
    for (band = 0; band < AVG_NB; band = band + 1) begin : g_band
      wire [BEA_E_W-1:0] avg_e;
      wire [BEA_E_W-1:0] avg_old;
      wire [BEA_E_W-1:0] avg_max_old;
      assign avg_e = top_frm_energy[band*BEA_E_W+:BEA_E_W];
      assign avg_old = mem_avg_row[band*BEA_E_W+:BEA_E_W];
      assign avg_max_old = mem_max_row[band*BEA_E_W+:BEA_E_W];

      // a1: the stored maximum counts only after PRIMED and without a pending clear.
      assign avg_max_new[band*BEA_E_W+:BEA_E_W] =
          (avg_primed_now && !avg_clr_now[band] && (avg_max_old >= avg_e)) ? avg_max_old : avg_e;
      assign avg_diff[band*BEA_DIFF_W+:BEA_DIFF_W] = {1'b0, avg_e} - {1'b0, avg_old};

      // a2: E_avg + ((E - E_avg) >>> A), exact; the sum stays within [0, 2^35].
      wire signed [BEA_DIFF_W-1:0] avg_step;
      // verilator lint_off UNUSEDSIGNAL
      // bit 36 of the sum is always 0 (section 5.2)
      wire        [BEA_DIFF_W-1:0] avg_sum;
      // verilator lint_on UNUSEDSIGNAL
      assign avg_step = $signed(
          avg_diff_a1_q[band*BEA_DIFF_W+:BEA_DIFF_W]
      ) >>> avg_shift_a1_q[band*BEA_AVG_A_W+:BEA_AVG_A_W];
      assign avg_sum = {1'b0, avg_old_a1_q[band*BEA_E_W+:BEA_E_W]} + avg_step;
      assign avg_new[band*BEA_E_W+:BEA_E_W] = avg_primed_a1_q[band] ? avg_sum[BEA_E_W-1:0]
          : avg_e_a1_q[band*BEA_E_W+:BEA_E_W];

      // PRIMED at a1, a copy per band kept apart in synthesis (keep): merged, the copies would
      // make one flop with the loads of all the bands.
      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          avg_primed_a1_q[band] <= 1'b0;
        end else begin
          avg_primed_a1_q[band] <= avg_primed_now;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      avg_valid_a1_q <= 1'b0;
      avg_chan_a1_q  <= {BEA_CH_W{1'b0}};
      avg_bad_a1_q   <= 1'b0;
      avg_e_a1_q     <= {AVG_ROW_W{1'b0}};
      avg_old_a1_q   <= {AVG_ROW_W{1'b0}};
      avg_max_a1_q   <= {AVG_ROW_W{1'b0}};
      avg_diff_a1_q  <= {AVG_NB * BEA_DIFF_W{1'b0}};
      avg_shift_a1_q <= {AVG_NB * BEA_AVG_A_W{1'b0}};
      avg_clr_a1_q   <= {AVG_NB{1'b0}};
    end else begin
      avg_valid_a1_q <= top_frm_valid;
      avg_chan_a1_q <= top_frm_chan;
      avg_bad_a1_q <= top_frm_bad;
      avg_e_a1_q <= top_frm_energy;
      avg_old_a1_q <= mem_avg_row;
      avg_max_a1_q <= avg_max_new;
      avg_diff_a1_q <= avg_diff;
      avg_shift_a1_q <= avg_shift;
      // A clear written in this same cycle (edge U - 1) stays pending for the next spectrum,
      // although this one takes the earlier clear of the band.
      avg_clr_a1_q    <= avg_clr_now & ~((regs_maxclr_wr && (regs_maxclr_chan == top_frm_chan))
          ? regs_maxclr_mask : {AVG_NB{1'b0}});
    end
  end

  // ---------------------------------------------------------------- a2: update edge
  assign avg_wr_e   = avg_e_a1_q;
  assign avg_wr_avg = avg_new;
  assign avg_wr_max = avg_max_a1_q;

  // The select flops are copies, one per word (writes) and one per threshold column kind
  // (reads), kept apart in synthesis (keep): the copies have equal inputs, and merged they would
  // be one net per row with the loads of the whole row. The synthesis also reduces the equal
  // bits of a kept multi-bit register to one, so each copy is a one-bit always block.
  genvar ch;
  genvar thr;
  generate
    for (ch = 0; ch < AVG_ROWS; ch = ch + 1) begin : g_sel
      for (band = 0; band < AVG_NB; band = band + 1) begin : g_wr
        // ENERGY, AVG and MAX word (row r, band b) at r*8 + b, written at U for a good spectrum
        // (bad spectra write no row): each select drives its word's enables in the three arrays.
        (* keep *)
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            avg_wr_sel_q[ch*AVG_NB+band] <= 1'b0;
          end else begin
            avg_wr_sel_q[ch*AVG_NB+band] <= top_frm_valid && !top_frm_bad && (top_frm_chan == ch);
          end
        end
      end
      // Threshold words of bea_level's l1 stage: row r, column j at r*16 + j, the row of the
      // channel last in a1. The compares are used only with avg_out_valid_q, so the select needs
      // no qualifier but the band enable: a disabled band's thresholds are not read (its levels
      // stay 0). The row flop has a SET and a CLR copy, so that each column's select is a gate
      // of its own, driving the 64 gates of its threshold in both arrays.
      for (thr = 0; thr < 2; thr = thr + 1) begin : g_out
        (* keep *)
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            avg_out_row_q[2*ch+thr] <= 1'b0;
          end else begin
            avg_out_row_q[2*ch+thr] <= (avg_chan_a1_q == ch);
          end
        end
        for (band = 0; band < AVG_NB; band = band + 1) begin : g_thr
          assign avg_out_sel[ch*AVG_THR_COLS+2*band+thr] =
              avg_out_row_q[2*ch+thr] && mem_band_cfg[(ch*AVG_NB+band)*BEA_CFG_W+BEA_F_BEN];
        end
      end
    end
  endgenerate
  assign avg_wr_sel = avg_wr_sel_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      avg_out_valid_q <= 1'b0;
      avg_out_chan_q  <= {BEA_CH_W{1'b0}};
      avg_out_bad_q   <= 1'b0;
      avg_out_avg_q   <= {AVG_ROW_W{1'b0}};
    end else begin
      avg_out_valid_q <= avg_valid_a1_q;
      avg_out_chan_q  <= avg_chan_a1_q;
      avg_out_bad_q   <= avg_bad_a1_q;
      avg_out_avg_q   <= avg_new;
    end
  end

  // PRIMED clears at every edge ending a cycle with EN = 0 (section 5.4), over an update. A
  // clear written at the update edge itself stays pending for the next spectrum.
  generate
    for (ch = 0; ch < BEA_NCH; ch = ch + 1) begin : g_ch
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          avg_primed_q[ch] <= 1'b0;
          avg_clr_q[ch*AVG_NB+:AVG_NB] <= {AVG_NB{1'b0}};
        end else begin
          avg_primed_q[ch] <= regs_en[ch] && (avg_primed_q[ch] || avg_wr_sel[ch*AVG_NB]);
          avg_clr_q[ch*AVG_NB+:AVG_NB] <= (avg_clr_q[ch*AVG_NB+:AVG_NB]
              & ~(avg_wr_sel[ch*AVG_NB+:AVG_NB] & avg_clr_a1_q))
              | ((regs_maxclr_wr && (regs_maxclr_chan == ch)) ? regs_maxclr_mask : {AVG_NB{1'b0}});
        end
      end
    end
  endgenerate

endmodule
