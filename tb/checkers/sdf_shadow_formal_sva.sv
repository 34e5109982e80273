// Concurrent-SVA twins of the staged-set properties (formal/sdf_shadow_props.sv, H1..H4),
// bound to sdf_regs with the same model of the update rule: the sets in force are the model's,
// change only at a boundary, a stop or a stopped filter's write, only to the whole staged set,
// and PEND is the model's. fsva_* count commits and staged writes for the bench.
module sdf_shadow_formal_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         PSEL,
    input logic         PENABLE,
    input logic         PWRITE,
    input logic [ 11:0] PADDR,
    input logic [ 31:0] PWDATA,
    input logic [  3:0] PSTRB,
    input logic [  2:0] PPROT,
    input logic         regs_err,
    input logic [  7:0] integ_bound_q,
    input logic [  7:0] cmp_bound_q,
    input logic [  7:0] regs_df_run,
    input logic [  7:0] regs_cmp_run,
    input logic [ 39:0] regs_df_shift,
    input logic [255:0] regs_df_ofs,
    input logic [127:0] regs_cmp_hyst,
    input logic [127:0] regs_thr_hi,
    input logic [127:0] regs_thr_lo,
    input logic [  7:0] dut_df_pend,
    input logic [  7:0] dut_cmp_pend
);
  `include "sdf_defs.vh"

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
  assign wr_ok   = rst_n && access && PWRITE && !regs_err;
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
  logic                    prev_valid_q;
  logic        [7:0]       prev_df_edge;
  logic        [7:0]       prev_cmp_edge;
  logic        [7:0]       prev_df_stopped_wr;
  logic        [7:0]       prev_cmp_stopped_wr;
  logic        [7:0][36:0] prev_df_set;
  logic        [7:0][47:0] prev_cmp_set;
  logic        [7:0][36:0] prev_df_nxt;
  logic        [7:0][47:0] prev_cmp_nxt;
  int unsigned             fsva_staged = 0;  // writes staged while the filter ran
  int unsigned             fsva_commits = 0;  // pending sets committed at a boundary
  int unsigned             fsva_stop_commits = 0;  // pending sets committed at a stop

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid_q <= 1'b0;
    end else begin
      prev_valid_q <= 1'b1;
      for (int c = 0; c < 8; c++) begin
        if (wr_ok && wr_blk1 && wr_ch == 3'(c) && (wr_off == SDF_O_DF_OFS || wr_off == SDF_O_DF ||
            wr_off == SDF_O_CMP_THR || wr_off == SDF_O_CMP) &&
            ((wr_off < SDF_O_CMP) ? regs_df_run[c] : regs_cmp_run[c]))
          fsva_staged <= fsva_staged + 1;
        if ((m_df_pend_q[c] && integ_bound_q[c]) || (m_cmp_pend_q[c] && cmp_bound_q[c]))
          fsva_commits <= fsva_commits + 1;
        if ((m_df_pend_q[c] && !regs_df_run[c]) || (m_cmp_pend_q[c] && !regs_cmp_run[c]))
          fsva_stop_commits <= fsva_stop_commits + 1;
      end
    end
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

  // H1
  a_in_force :
  assert property (@(posedge clk) disable iff (!rst_n) in_force_ok)
  else $error("sdf_shadow_formal_sva: a set in force differs from the update rule's");
  // H2
  a_change_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) !prev_valid_q || change_ok)
  else $error("sdf_shadow_formal_sva: a set in force changed inside a window");
  // H3
  a_whole_set :
  assert property (@(posedge clk) disable iff (!rst_n) !prev_valid_q || whole_ok)
  else $error("sdf_shadow_formal_sva: a mix of old and new values in force");
  // H4
  a_pend :
  assert property (@(posedge clk) disable iff (!rst_n) pend_ok)
  else $error("sdf_shadow_formal_sva: PEND differs from the update rule's");
endmodule
