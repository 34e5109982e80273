// Formal property wrapper of the staged live settings in sdf_regs (sigma-delta front end
// specification, sections 5.5, 6.5 and 9.4): per channel, the offset set (DF_OFS, DF.SHIFT) and
// the threshold set (THR_HI, THR_LO, HYST) in force follow a model of the update rule: a write
// while the filter runs goes to the next set and sets PEND; the whole next set becomes in force
// at the filter's next boundary (integ_bound_q, cmp_bound_q) or when it stops; a write while it
// does not run changes both at once. So no mix of old and new values is ever in force, and a set
// in force changes only at a boundary, a stop or a write to a stopped filter. The APB master,
// the boundaries and the status sources are free inputs; which writes are accepted is taken from
// the register bank's error decision (the access rules are the sdf_regs proof's).
// The concurrent-SVA twin is tb/checkers/sdf_shadow_formal_sva.sv.
module sdf_shadow_props (
    input logic         clk,
    input logic         rst_n,
    input logic         PSEL,
    input logic         PENABLE,
    input logic         PWRITE,
    input logic [ 11:0] PADDR,
    input logic [ 31:0] PWDATA,
    input logic [  3:0] PSTRB,
    input logic [  2:0] PPROT,
    input logic         sync_pin_q,
    input logic [  7:0] evf_hi,
    input logic [  7:0] evf_lo,
    input logic [  7:0] sup_loss_q,
    input logic [  7:0] sup_stuck_q,
    input logic [  7:0] sup_mderr_q,
    input logic [  7:0] fifo_drop_q,
    input logic [  4:0] fifo_level_q,
    input logic [  7:0] comb_valid_q,
    input logic [127:0] comb_data_q,
    input logic [  7:0] comb_sat_q,
    input logic [  7:0] integ_bound_q,
    input logic [  7:0] cmp_bound_q
);
  `include "sdf_defs.vh"

  logic [ 31:0] PRDATA;
  logic         PREADY;
  logic         PSLVERR;
  logic         regs_irq_q;
  logic         regs_mclk_en;
  logic [  5:0] regs_mclk_div;
  logic [  7:0] regs_ch_en;
  logic [  7:0] regs_df_run;
  logic [  7:0] regs_cmp_run;
  logic [  7:0] regs_sync_en;
  logic         regs_sync_pulse;
  logic [ 15:0] regs_mode;
  logic [  7:0] regs_ckpol;
  logic [ 55:0] regs_sdly;
  logic [ 63:0] regs_mper;
  logic [ 23:0] regs_df_ord;
  logic [ 63:0] regs_df_ratio_m1;
  logic [ 39:0] regs_df_shift;
  logic [255:0] regs_df_ofs;
  logic [ 15:0] regs_cmp_ord;
  logic [ 39:0] regs_cmp_ratio_m1;
  logic [127:0] regs_cmp_hyst;
  logic [127:0] regs_thr_hi;
  logic [127:0] regs_thr_lo;
  logic [  7:0] regs_evf_hi_en;
  logic [ 39:0] regs_evf_hi_w_m1;
  logic [ 39:0] regs_evf_hi_t_m1;
  logic [  7:0] regs_evf_lo_en;
  logic [ 39:0] regs_evf_lo_w_m1;
  logic [ 39:0] regs_evf_lo_t_m1;
  logic [127:0] regs_timeout;
  logic [ 63:0] regs_stuck_n;

  sdf_regs u_dut (.*);

  // ------------------------------------------------------------ APB transfer
  logic        setup;
  logic        access;
  logic        wr_ok;  // a write that acts at the edge ending this cycle
  logic [ 2:0] wr_ch;
  logic [ 4:0] wr_off;
  logic        wr_blk1;
  logic [31:0] wmask;
  assign setup   = PSEL && !PENABLE;
  assign access  = PSEL && PENABLE;
  // Which writes are accepted is the access rules' business (the sdf_regs proof): here a write
  // acts when the register bank's own error decision for the transfer on the bus is 0.
  assign wr_ok   = rst_n && access && PWRITE && !u_dut.regs_err;
  assign wr_ch   = PADDR[7:5];
  assign wr_off  = PADDR[4:0];
  assign wr_blk1 = (PADDR >= SDF_A_CH_BASE) && (PADDR < SDF_A_CH_END) && (PADDR[1:0] == 2'b00);
  assign wmask   = {{8{PSTRB[3]}}, {8{PSTRB[2]}}, {8{PSTRB[1]}}, {8{PSTRB[0]}}};

  // ------------------------------------------------------------ model of the update rule
  // Per channel: the next sets (as written, strobed lanes merged) and the sets in force.
  logic [7:0][31:0] m_ofs_nxt_q;
  logic [7:0][ 4:0] m_shift_nxt_q;
  logic [7:0][31:0] m_ofs_q;
  logic [7:0][ 4:0] m_shift_q;
  logic [7:0]       m_df_pend_q;
  logic [7:0][15:0] m_hyst_nxt_q;
  logic [7:0][31:0] m_thr_nxt_q;  // THR_HI 31:16, THR_LO 15:0
  logic [7:0][15:0] m_hyst_q;
  logic [7:0][31:0] m_thr_q;
  logic [7:0]       m_cmp_pend_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < 8; c++) begin
        m_ofs_nxt_q[c]   <= SDF_R_DF_OFS;
        m_shift_nxt_q[c] <= SDF_R_DF[SDF_F_DF_SHIFT_LSB+:5];
        m_ofs_q[c]       <= SDF_R_DF_OFS;
        m_shift_q[c]     <= SDF_R_DF[SDF_F_DF_SHIFT_LSB+:5];
        m_df_pend_q[c]   <= 1'b0;
        m_hyst_nxt_q[c]  <= SDF_R_CMP[SDF_F_HYST_LSB+:16];
        m_thr_nxt_q[c]   <= SDF_R_CMP_THR;
        m_hyst_q[c]      <= SDF_R_CMP[SDF_F_HYST_LSB+:16];
        m_thr_q[c]       <= SDF_R_CMP_THR;
        m_cmp_pend_q[c]  <= 1'b0;
      end
    end else begin
      for (int c = 0; c < 8; c++) begin
        logic [31:0] df_word;
        logic [31:0] cmp_word;
        logic [31:0] merged;
        logic        df_wr;
        logic        cmp_wr;
        logic [31:0] ofs_new;
        logic [ 4:0] shift_new;
        logic [31:0] thr_new;
        logic [15:0] hyst_new;
        df_word = {11'd0, m_shift_nxt_q[c], 16'd0};
        cmp_word = {m_hyst_nxt_q[c], 16'd0};
        ofs_new = m_ofs_nxt_q[c];
        shift_new = m_shift_nxt_q[c];
        thr_new = m_thr_nxt_q[c];
        hyst_new = m_hyst_nxt_q[c];
        df_wr = 1'b0;
        cmp_wr = 1'b0;
        if (wr_ok && wr_blk1 && wr_ch == 3'(c)) begin
          if (wr_off == SDF_O_DF_OFS) begin
            ofs_new = (m_ofs_nxt_q[c] & ~wmask) | (PWDATA & wmask);
            df_wr   = 1'b1;
          end
          if (wr_off == SDF_O_DF) begin
            merged = (df_word & ~wmask) | (PWDATA & wmask);
            shift_new = merged[SDF_F_DF_SHIFT_LSB+:5];
            df_wr = 1'b1;
          end
          if (wr_off == SDF_O_CMP_THR) begin
            thr_new = (m_thr_nxt_q[c] & ~wmask) | (PWDATA & wmask);
            cmp_wr  = 1'b1;
          end
          if (wr_off == SDF_O_CMP) begin
            merged   = (cmp_word & ~wmask) | (PWDATA & wmask);
            hyst_new = merged[SDF_F_HYST_LSB+:16];
            cmp_wr   = 1'b1;
          end
        end
        // commit with the state before the edge, then the write
        if (m_df_pend_q[c] && (integ_bound_q[c] || !regs_df_run[c])) begin
          m_ofs_q[c] <= m_ofs_nxt_q[c];
          m_shift_q[c] <= m_shift_nxt_q[c];
          m_df_pend_q[c] <= 1'b0;
        end
        if (df_wr) begin
          m_ofs_nxt_q[c]   <= ofs_new;
          m_shift_nxt_q[c] <= shift_new;
          if (regs_df_run[c]) begin
            m_df_pend_q[c] <= 1'b1;
          end else begin
            m_ofs_q[c]   <= ofs_new;
            m_shift_q[c] <= shift_new;
          end
        end
        if (m_cmp_pend_q[c] && (cmp_bound_q[c] || !regs_cmp_run[c])) begin
          m_thr_q[c] <= m_thr_nxt_q[c];
          m_hyst_q[c] <= m_hyst_nxt_q[c];
          m_cmp_pend_q[c] <= 1'b0;
        end
        if (cmp_wr) begin
          m_thr_nxt_q[c]  <= thr_new;
          m_hyst_nxt_q[c] <= hyst_new;
          if (regs_cmp_run[c]) begin
            m_cmp_pend_q[c] <= 1'b1;
          end else begin
            m_thr_q[c]  <= thr_new;
            m_hyst_q[c] <= hyst_new;
          end
        end
      end
    end
  end

  // ------------------------------------------------------------ history
  logic              past_valid;
  logic              prev_rst_n;
  logic              prev_setup;
  logic [51:0]       prev_transfer;
  logic [51:0]       transfer;
  logic [ 7:0]       prev_df_edge;  // a boundary or no run in the cycle before
  logic [ 7:0]       prev_cmp_edge;
  logic [ 7:0]       prev_df_stopped_wr;  // a write to a stopped filter's offset set
  logic [ 7:0]       prev_cmp_stopped_wr;
  logic [ 7:0][36:0] prev_df_set;
  logic [ 7:0][47:0] prev_cmp_set;
  logic [ 7:0][36:0] prev_df_nxt;
  logic [ 7:0][47:0] prev_cmp_nxt;
  assign transfer = {PADDR, PWRITE, PWDATA, PSTRB, PPROT};

  initial past_valid = 1'b0;
  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
    prev_rst_n <= rst_n;
    prev_setup <= setup;
    prev_transfer <= transfer;
    for (int c = 0; c < 8; c++) begin
      prev_df_edge[c] <= integ_bound_q[c] || !regs_df_run[c];
      prev_cmp_edge[c] <= cmp_bound_q[c] || !regs_cmp_run[c];
      prev_df_stopped_wr[c] <= wr_ok && wr_blk1 && wr_ch == 3'(c) && !regs_df_run[c] &&
          (wr_off == SDF_O_DF_OFS || wr_off == SDF_O_DF);
      prev_cmp_stopped_wr[c] <= wr_ok && wr_blk1 && wr_ch == 3'(c) && !regs_cmp_run[c] &&
          (wr_off == SDF_O_CMP_THR || wr_off == SDF_O_CMP);
      prev_df_set[c] <= {regs_df_ofs[32*c+:32], regs_df_shift[5*c+:5]};
      prev_cmp_set[c] <= {regs_thr_hi[16*c+:16], regs_thr_lo[16*c+:16], regs_cmp_hyst[16*c+:16]};
      prev_df_nxt[c] <= {m_ofs_nxt_q[c], m_shift_nxt_q[c]};
      prev_cmp_nxt[c] <= {m_thr_nxt_q[c], m_hyst_nxt_q[c]};
    end
  end

  // ------------------------------------------------------------ assumptions (inputs only)
  // Verification starts from reset; afterwards reset may come at any cycle. APB4 master: a
  // setup cycle is followed by the access cycle of the same transfer, and an access cycle
  // follows a setup cycle.
  always_comb if (!past_valid) assume (!rst_n);
  always_comb
    assume (!(past_valid && rst_n && prev_rst_n && prev_setup) ||
            (access && (transfer == prev_transfer)));
  always_comb assume (!(rst_n && access) || (past_valid && prev_rst_n && prev_setup));

  // ------------------------------------------------------------ the design's pending flags and
  // next sets (inside its per-channel generate blocks)
  logic [7:0]       dut_df_pend;
  logic [7:0]       dut_cmp_pend;
  logic [7:0][31:0] dut_ofs_nxt;
  logic [7:0][ 4:0] dut_shift_nxt;
  logic [7:0][15:0] dut_thr_hi_nxt;
  logic [7:0][15:0] dut_thr_lo_nxt;
  logic [7:0][15:0] dut_hyst_nxt;
  for (genvar gc = 0; gc < 8; gc++) begin : g_probe
    assign dut_df_pend[gc] = u_dut.g_ch[gc].regs_df_pend_q;
    assign dut_cmp_pend[gc] = u_dut.g_ch[gc].regs_cmp_pend_q;
    assign dut_ofs_nxt[gc] = u_dut.g_ch[gc].regs_df_ofs_nxt_q;
    assign dut_shift_nxt[gc] = u_dut.g_ch[gc].regs_df_shift_nxt_q;
    assign dut_thr_hi_nxt[gc] = u_dut.g_ch[gc].regs_thr_hi_nxt_q;
    assign dut_thr_lo_nxt[gc] = u_dut.g_ch[gc].regs_thr_lo_nxt_q;
    assign dut_hyst_nxt[gc] = u_dut.g_ch[gc].regs_cmp_hyst_nxt_q;
  end

  // ------------------------------------------------------------ properties
  logic in_force_ok;
  logic change_ok;
  logic whole_ok;
  logic pend_ok;
  always_comb begin
    in_force_ok = 1'b1;
    change_ok = 1'b1;
    whole_ok = 1'b1;
    pend_ok = 1'b1;
    for (int c = 0; c < 8; c++) begin
      // the sets in force are the model's
      if (regs_df_ofs[32*c+:32] != m_ofs_q[c] || regs_df_shift[5*c+:5] != m_shift_q[c])
        in_force_ok = 1'b0;
      if (regs_thr_hi[16*c+:16] != m_thr_q[c][31:16] || regs_thr_lo[16*c+:16] != m_thr_q[c][15:0] ||
          regs_cmp_hyst[16*c+:16] != m_hyst_q[c])
        in_force_ok = 1'b0;
      // a set in force changes only at a boundary, a stop or a write to a stopped filter ...
      if ({regs_df_ofs[32*c+:32], regs_df_shift[5*c+:5]} != prev_df_set[c] &&
          !(prev_df_edge[c] || prev_df_stopped_wr[c]))
        change_ok = 1'b0;
      if ({regs_thr_hi[16*c+:16], regs_thr_lo[16*c+:16], regs_cmp_hyst[16*c+:16]} != prev_cmp_set[c]
          && !(prev_cmp_edge[c] || prev_cmp_stopped_wr[c]))
        change_ok = 1'b0;
      // ... and at a boundary or a stop only to the whole next set that was staged
      if ({regs_df_ofs[32*c+:32], regs_df_shift[5*c+:5]} != prev_df_set[c] && !prev_df_stopped_wr[c]
          && {regs_df_ofs[32*c+:32], regs_df_shift[5*c+:5]} != prev_df_nxt[c])
        whole_ok = 1'b0;
      if ({regs_thr_hi[16*c+:16], regs_thr_lo[16*c+:16], regs_cmp_hyst[16*c+:16]} != prev_cmp_set[c]
          && !prev_cmp_stopped_wr[c] && {regs_thr_hi[16*c+:16], regs_thr_lo[16*c+:16],
                                          regs_cmp_hyst[16*c+:16]} != prev_cmp_nxt[c])
        whole_ok = 1'b0;
      if (dut_df_pend[c] != m_df_pend_q[c] || dut_cmp_pend[c] != m_cmp_pend_q[c]) pend_ok = 1'b0;
    end
  end

  // H1 The offset and threshold sets in force are the model's (the update rule of 5.5, 6.5).
  p_in_force :
  assert property (@(posedge clk) !rst_n || in_force_ok);
  // H2 A set in force changes only at its filter's boundary, at a stop or by a write while the
  // filter does not run: never inside a window.
  p_change_at_boundary :
  assert property (@(posedge clk) !(past_valid && rst_n && prev_rst_n) || change_ok);
  // H3 A committed set is the whole staged next set: no mix of old and new values.
  p_whole_set :
  assert property (@(posedge clk) !(past_valid && rst_n && prev_rst_n) || whole_ok);
  // H4 PEND (9.4) is the model's: a staged set awaits its boundary.
  p_pend :
  assert property (@(posedge clk) !rst_n || pend_ok);

  // ------------------------------------------------------------ lemmas (proved as well)
  // The design's next sets are the model's; with nothing pending the next set is the one in
  // force.
  logic nxt_ok;
  always_comb begin
    nxt_ok = 1'b1;
    for (int c = 0; c < 8; c++) begin
      if (!m_df_pend_q[c] && (m_ofs_q[c] != m_ofs_nxt_q[c] || m_shift_q[c] != m_shift_nxt_q[c]))
        nxt_ok = 1'b0;
      if (!m_cmp_pend_q[c] && (m_thr_q[c] != m_thr_nxt_q[c] || m_hyst_q[c] != m_hyst_nxt_q[c]))
        nxt_ok = 1'b0;
      if (dut_ofs_nxt[c] != m_ofs_nxt_q[c] || dut_shift_nxt[c] != m_shift_nxt_q[c] ||
          dut_thr_hi_nxt[c] != m_thr_nxt_q[c][31:16] || dut_thr_lo_nxt[c] != m_thr_nxt_q[c][15:0] ||
          dut_hyst_nxt[c] != m_hyst_nxt_q[c])
        nxt_ok = 1'b0;
    end
  end
  l_next_sets :
  assert property (@(posedge clk) !rst_n || nxt_ok);

endmodule
