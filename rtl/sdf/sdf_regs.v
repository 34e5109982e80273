// Sigma-delta front end register bank (sigma-delta front end specification, section 9): APB4
// slave without wait states, structural settings locked while a channel runs, live settings
// staged in next sets that the filters' boundaries commit, sticky status with write one to
// clear, interrupt enables, decode-error counters, the level interrupt and the sync event.
module sdf_regs (
    input  wire         clk,
    input  wire         rst_n,
    // APB4 slave
    input  wire         PSEL,
    input  wire         PENABLE,
    input  wire         PWRITE,
    input  wire [ 11:0] PADDR,
    input  wire [ 31:0] PWDATA,
    input  wire [  3:0] PSTRB,
    // verilator lint_off UNUSEDSIGNAL
    // no protected registers: the protection type does not change any access
    input  wire [  2:0] PPROT,
    // verilator lint_on UNUSEDSIGNAL
    output wire [ 31:0] PRDATA,
    output wire         PREADY,
    output wire         PSLVERR,
    // status sources
    input  wire         sync_pin_q,
    input  wire [  7:0] evf_hi,
    input  wire [  7:0] evf_lo,
    input  wire [  7:0] sup_loss_q,
    input  wire [  7:0] sup_stuck_q,
    input  wire [  7:0] sup_mderr_q,
    input  wire [  7:0] fifo_drop_q,
    input  wire [  4:0] fifo_level_q,
    input  wire [  7:0] comb_valid_q,
    input  wire [127:0] comb_data_q,
    input  wire [  7:0] comb_sat_q,
    // boundaries of the staged sets
    input  wire [  7:0] integ_bound_q,
    input  wire [  7:0] cmp_bound_q,
    output reg          regs_irq_q,
    // settings
    output reg          regs_mclk_en,
    output reg  [  5:0] regs_mclk_div,
    output reg  [  7:0] regs_ch_en,
    output reg  [  7:0] regs_df_run,
    output reg  [  7:0] regs_cmp_run,
    output reg  [  7:0] regs_sync_en,
    output reg          regs_sync_pulse,
    output reg  [ 15:0] regs_mode,
    output reg  [  7:0] regs_ckpol,
    output reg  [ 55:0] regs_sdly,
    output reg  [ 63:0] regs_mper,
    output reg  [ 23:0] regs_df_ord,
    output reg  [ 63:0] regs_df_ratio_m1,
    output reg  [ 39:0] regs_df_shift,
    output reg  [255:0] regs_df_ofs,
    output reg  [ 15:0] regs_cmp_ord,
    output reg  [ 39:0] regs_cmp_ratio_m1,
    output reg  [127:0] regs_cmp_hyst,
    output reg  [127:0] regs_thr_hi,
    output reg  [127:0] regs_thr_lo,
    output reg  [  7:0] regs_evf_hi_en,
    output reg  [ 39:0] regs_evf_hi_w_m1,
    output reg  [ 39:0] regs_evf_hi_t_m1,
    output reg  [  7:0] regs_evf_lo_en,
    output reg  [ 39:0] regs_evf_lo_w_m1,
    output reg  [ 39:0] regs_evf_lo_t_m1,
    output reg  [127:0] regs_timeout,
    output reg  [ 63:0] regs_stuck_n
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "sdf_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer REGS_DW = SDF_APB_DW;
  localparam integer REGS_CW = SDF_CH_W;
  localparam integer REGS_DORD_W = SDF_F_DF_ORD_W;
  localparam integer REGS_DRAT_W = SDF_F_DF_RATIO_W;
  localparam integer REGS_CORD_W = SDF_F_CMP_ORD_W;
  localparam integer REGS_CRAT_W = SDF_F_CMP_RATIO_W;
  localparam integer REGS_EW = SDF_EVF_F_W;
  localparam integer REGS_MW = SDF_MODE_W;
  localparam integer REGS_THR_LVL_W = SDF_FIFO_LVL_W;
  localparam [REGS_DORD_W-1:0] REGS_DF_ORD_MIN = SDF_DF_ORD_MIN[REGS_DORD_W-1:0];
  localparam [REGS_DORD_W-1:0] REGS_DF_ORD_MAX = SDF_DF_ORD_MAX[REGS_DORD_W-1:0];
  localparam integer REGS_DF_RATIO_M1_MIN_I = SDF_DF_RATIO_MIN - 1;
  localparam [REGS_DRAT_W-1:0] REGS_DF_RATIO_M1_MIN = REGS_DF_RATIO_M1_MIN_I[REGS_DRAT_W-1:0];
  localparam [SDF_MPER_W-1:0] REGS_MPER_MIN = SDF_MPER_MIN[SDF_MPER_W-1:0];
  localparam [SDF_MDERR_W-1:0] REGS_MDERR_MAX = {SDF_MDERR_W{1'b1}};
  localparam [REGS_DW-1:0] REGS_ZERO = {REGS_DW{1'b0}};
  // write selects, taken at the end of the setup phase: per channel, and global
  localparam integer REGS_WS_CTRL = 0;
  localparam integer REGS_WS_CLK = 1;
  localparam integer REGS_WS_DF = 2;
  localparam integer REGS_WS_OFS = 3;
  localparam integer REGS_WS_CMP = 4;
  localparam integer REGS_WS_THR = 5;
  localparam integer REGS_WS_SUP = 6;
  localparam integer REGS_WS_EVF = 7;
  localparam integer REGS_WS_MDEC = 8;
  localparam integer REGS_NWS = 9;
  localparam integer REGS_GS_GCTRL = 0;
  localparam integer REGS_GS_SYNC = 1;
  localparam integer REGS_GS_FIFO_CTRL = 2;
  localparam integer REGS_GS_STATUS = 3;
  localparam integer REGS_GS_STATUS2 = 4;
  localparam integer REGS_GS_IRQ_EN = 5;
  localparam integer REGS_GS_IRQ_EN2 = 6;
  localparam integer REGS_NGS = 7;

  // ---------------------------------------------------------------- state
  reg  [           REGS_DW-1:0] regs_prdata_q;
  reg                           regs_pslverr_q;
  reg  [    REGS_THR_LVL_W-1:0] regs_fifo_thr_q;
  reg  [           REGS_DW-1:0] regs_status_q;
  reg  [           SDF_NCH-1:0] regs_status2_ovf_q;
  reg  [           SDF_NCH-1:0] regs_status2_mderr_q;
  reg  [           REGS_DW-1:0] regs_irq_en_q;
  reg  [             SDF_NCH:0] regs_irq_en2_q;  // 7:0 OVF, 8 FIFO level
  reg  [           SDF_NCH-1:0] regs_irq_en2_mderr_q;
  reg  [           REGS_DW-1:0] regs_live_prev_q;  // live flags one edge earlier
  reg                           regs_pin_prev_q;  // synchronized sync pin one edge earlier
  reg  [           SDF_NCH-1:0] regs_df_en_q;
  reg  [           SDF_NCH-1:0] regs_cmp_en_q;
  reg  [SDF_NCH*SDF_DATA_W-1:0] regs_data_q;
  // The write of a transfer acts in its access phase from selects registered in its setup phase,
  // so that the address decode and the access checks do not reach the registers' enables.
  reg  [  SDF_NCH*REGS_NWS-1:0] regs_wsel_q;
  reg  [          REGS_NGS-1:0] regs_gsel_q;
  reg  [           SDF_NCH-1:0] regs_data_sat_q;

  // ---------------------------------------------------------------- decode
  wire                          regs_setup;
  wire                          regs_access;
  wire [           REGS_DW-1:0] regs_wmask;
  wire                          regs_aligned;
  wire                          regs_hit_id;
  wire                          regs_hit_gctrl;
  wire                          regs_hit_sync_cmd;
  wire                          regs_hit_fifo_ctrl;
  wire                          regs_hit_fifo_stat;
  wire                          regs_hit_irq_sum;
  wire                          regs_hit_status;
  wire                          regs_hit_status2;
  wire                          regs_hit_irq_en;
  wire                          regs_hit_irq_en2;
  wire                          regs_hit_live;
  wire                          regs_in_ch;  // first channel block
  wire                          regs_in_ch2;  // second channel block
  wire                          regs_hit_ch2;  // a register of the second block
  wire                          regs_mapped;
  wire [           REGS_CW-1:0] regs_ch_idx;
  wire [    SDF_A_CH_OFS_W-1:0] regs_ch_off;
  wire                          regs_o_clk;
  wire                          regs_o_df;
  wire                          regs_o_cmp;
  wire                          regs_o_sup;
  wire                          regs_o_data;
  wire                          regs_o2_pend;
  wire                          regs_o2_evf;
  wire                          regs_o2_df_nxt;
  wire                          regs_o2_df_ofs_nxt;
  wire                          regs_o2_cmp_nxt;
  wire                          regs_o2_cmp_thr_nxt;
  wire                          regs_o2_mdec;
  wire [           SDF_NCH-1:0] regs_ch_lock_err;  // per channel: a locked field would change
  wire [           SDF_NCH-1:0] regs_ch_range_err;  // per channel: a field out of range
  wire                          regs_err_unmapped;
  wire                          regs_err_read_only;
  wire                          regs_err_locked;
  wire                          regs_err_range;
  wire                          regs_err;
  wire                          regs_wr_ok;  // setup phase of a write that will act
  wire [  SDF_NCH*REGS_NWS-1:0] regs_wsel;
  wire [          REGS_NGS-1:0] regs_gsel;
  wire [  SDF_NCH*REGS_NWS-1:0] regs_ws;  // channel register written at this edge
  wire [          REGS_NGS-1:0] regs_gs;  // global register written at this edge
  wire [           SDF_NCH-1:0] regs_sel_ch;
  // ---------------------------------------------------------------- read words
  wire [           REGS_DW-1:0] regs_live;
  wire [           REGS_DW-1:0] regs_live_rise;
  wire                          regs_fifo_cond;
  wire [           SDF_NCH-1:0] regs_ch_sum;
  wire [           REGS_DW-1:0] regs_rd_global;
  wire [   SDF_NCH*REGS_DW-1:0] regs_ch_rd_word;
  wire [           REGS_DW-1:0] regs_rd_word;
  wire [           REGS_DW-1:0] regs_w1c;
  wire [           REGS_DW-1:0] regs_gctrl_w;
  wire [           REGS_DW-1:0] regs_fifo_ctrl_w;
  wire [           REGS_DW-1:0] regs_fifo_stat_w;
  wire [           REGS_DW-1:0] regs_irq_sum_w;
  wire [           REGS_DW-1:0] regs_status2_w;
  wire [           REGS_DW-1:0] regs_irq_en2_w;
  wire [           REGS_DW-1:0] regs_irq_en_new;
  // verilator lint_off UNUSEDSIGNAL
  // reserved bits of a merged word are not stored
  wire [           REGS_DW-1:0] regs_gctrl_new;
  wire [           REGS_DW-1:0] regs_fifo_ctrl_new;
  wire [           REGS_DW-1:0] regs_irq_en2_new;
  // verilator lint_on UNUSEDSIGNAL

  // A transfer is a setup cycle followed by one access cycle (PREADY is always 1).
  assign regs_setup = PSEL && !PENABLE;
  assign regs_access = PSEL && PENABLE;
  assign regs_wmask = {{8{PSTRB[3]}}, {8{PSTRB[2]}}, {8{PSTRB[1]}}, {8{PSTRB[0]}}};

  assign regs_aligned = (PADDR[1:0] == 2'b00);
  assign regs_hit_id = (PADDR == SDF_A_ID);
  assign regs_hit_gctrl = (PADDR == SDF_A_GCTRL);
  assign regs_hit_sync_cmd = (PADDR == SDF_A_SYNC_CMD);
  assign regs_hit_fifo_ctrl = (PADDR == SDF_A_FIFO_CTRL);
  assign regs_hit_fifo_stat = (PADDR == SDF_A_FIFO_STAT);
  assign regs_hit_irq_sum = (PADDR == SDF_A_IRQ_SUM);
  assign regs_hit_status = (PADDR == SDF_A_STATUS);
  assign regs_hit_status2 = (PADDR == SDF_A_STATUS2);
  assign regs_hit_irq_en = (PADDR == SDF_A_IRQ_EN);
  assign regs_hit_irq_en2 = (PADDR == SDF_A_IRQ_EN2);
  assign regs_hit_live = (PADDR == SDF_A_LIVE);
  assign regs_in_ch = (PADDR >= SDF_A_CH_BASE) && (PADDR < SDF_A_CH_END);
  assign regs_in_ch2 = (PADDR >= SDF_A_CH2_BASE) && (PADDR < SDF_A_CH2_END);

  // The blocks start at a multiple of their total size, so the channel index and offset are
  // address bits; every aligned offset of the first block is a register, offsets up to 0x18
  // of the second.
  assign regs_ch_idx = PADDR[SDF_A_CH_OFS_W+:REGS_CW];
  assign regs_ch_off = PADDR[SDF_A_CH_OFS_W-1:0];
  assign regs_o_clk = regs_in_ch && (regs_ch_off == SDF_O_CLK);
  assign regs_o_df = regs_in_ch && (regs_ch_off == SDF_O_DF);
  assign regs_o_cmp = regs_in_ch && (regs_ch_off == SDF_O_CMP);
  assign regs_o_sup = regs_in_ch && (regs_ch_off == SDF_O_SUP);
  assign regs_o_data = regs_in_ch && (regs_ch_off == SDF_O_DATA);
  assign regs_o2_pend = regs_in_ch2 && (regs_ch_off == SDF_O2_PEND);
  assign regs_o2_evf = regs_in_ch2 && (regs_ch_off == SDF_O2_EVF);
  assign regs_o2_df_nxt = regs_in_ch2 && (regs_ch_off == SDF_O2_DF_NXT);
  assign regs_o2_df_ofs_nxt = regs_in_ch2 && (regs_ch_off == SDF_O2_DF_OFS_NXT);
  assign regs_o2_cmp_nxt = regs_in_ch2 && (regs_ch_off == SDF_O2_CMP_NXT);
  assign regs_o2_cmp_thr_nxt = regs_in_ch2 && (regs_ch_off == SDF_O2_CMP_THR_NXT);
  assign regs_o2_mdec = regs_in_ch2 && (regs_ch_off == SDF_O2_MDEC);
  assign regs_hit_ch2 = regs_o2_pend || regs_o2_evf || regs_o2_df_nxt || regs_o2_df_ofs_nxt
      || regs_o2_cmp_nxt || regs_o2_cmp_thr_nxt || regs_o2_mdec;
  assign regs_mapped = regs_hit_id || regs_hit_gctrl || regs_hit_sync_cmd || regs_hit_fifo_ctrl
      || regs_hit_fifo_stat || regs_hit_irq_sum || regs_hit_status || regs_hit_status2
      || regs_hit_irq_en || regs_hit_irq_en2 || regs_hit_live || regs_in_ch || regs_hit_ch2;

  assign regs_err_unmapped = !regs_aligned || !regs_mapped;
  assign regs_err_read_only = PWRITE && (regs_hit_id || regs_hit_fifo_stat || regs_hit_irq_sum
      || regs_hit_live || regs_o_data || regs_o2_pend || regs_o2_df_nxt || regs_o2_df_ofs_nxt
      || regs_o2_cmp_nxt || regs_o2_cmp_thr_nxt);
  assign regs_err_locked = PWRITE && regs_ch_lock_err[regs_ch_idx];
  assign regs_err_range = PWRITE && regs_ch_range_err[regs_ch_idx];
  assign regs_err = regs_err_unmapped || regs_err_read_only || regs_err_locked || regs_err_range;

  // A write acts at the edge that ends its access phase, only without an error, and only in
  // the access phase that follows its setup phase (the selects are flops of the setup phase).
  assign regs_wr_ok = regs_setup && PWRITE && !regs_err;
  assign regs_gsel[REGS_GS_GCTRL] = regs_wr_ok && regs_hit_gctrl;
  assign regs_gsel[REGS_GS_SYNC] = regs_wr_ok && regs_hit_sync_cmd;
  assign regs_gsel[REGS_GS_FIFO_CTRL] = regs_wr_ok && regs_hit_fifo_ctrl;
  assign regs_gsel[REGS_GS_STATUS] = regs_wr_ok && regs_hit_status;
  assign regs_gsel[REGS_GS_STATUS2] = regs_wr_ok && regs_hit_status2;
  assign regs_gsel[REGS_GS_IRQ_EN] = regs_wr_ok && regs_hit_irq_en;
  assign regs_gsel[REGS_GS_IRQ_EN2] = regs_wr_ok && regs_hit_irq_en2;

  genvar ch;
  generate
    for (ch = 0; ch < SDF_NCH; ch = ch + 1) begin : g_wr
      wire regs_wr_this;
      assign regs_sel_ch[ch] = (regs_ch_idx == ch);
      assign regs_wr_this = regs_wr_ok && regs_sel_ch[ch];
      assign regs_wsel[ch*REGS_NWS+REGS_WS_CTRL] = regs_wr_this && regs_in_ch
          && (regs_ch_off == SDF_O_CTRL);
      assign regs_wsel[ch*REGS_NWS+REGS_WS_CLK] = regs_wr_this && regs_o_clk;
      assign regs_wsel[ch*REGS_NWS+REGS_WS_DF] = regs_wr_this && regs_o_df;
      assign regs_wsel[ch*REGS_NWS+REGS_WS_OFS] = regs_wr_this && regs_in_ch
          && (regs_ch_off == SDF_O_DF_OFS);
      assign regs_wsel[ch*REGS_NWS+REGS_WS_CMP] = regs_wr_this && regs_o_cmp;
      assign regs_wsel[ch*REGS_NWS+REGS_WS_THR] = regs_wr_this && regs_in_ch
          && (regs_ch_off == SDF_O_CMP_THR);
      assign regs_wsel[ch*REGS_NWS+REGS_WS_SUP] = regs_wr_this && regs_o_sup;
      assign regs_wsel[ch*REGS_NWS+REGS_WS_EVF] = regs_wr_this && regs_o2_evf;
      assign regs_wsel[ch*REGS_NWS+REGS_WS_MDEC] = regs_wr_this && regs_o2_mdec;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_wsel_q <= {SDF_NCH * REGS_NWS{1'b0}};
      regs_gsel_q <= {REGS_NGS{1'b0}};
    end else begin
      regs_wsel_q <= regs_wsel;
      regs_gsel_q <= regs_gsel;
    end
  end

  assign regs_ws = regs_wsel_q & {SDF_NCH * REGS_NWS{regs_access}};
  assign regs_gs = regs_gsel_q & {REGS_NGS{regs_access}};

  // ---------------------------------------------------------------- read words
  assign regs_live = ({{REGS_DW - SDF_NCH{1'b0}}, evf_hi} << SDF_F_ST_CMP_HI_LSB)
      | ({{REGS_DW - SDF_NCH{1'b0}}, evf_lo} << SDF_F_ST_CMP_LO_LSB)
      | ({{REGS_DW - SDF_NCH{1'b0}}, sup_loss_q} << SDF_F_ST_LOSS_LSB)
      | ({{REGS_DW - SDF_NCH{1'b0}}, sup_stuck_q} << SDF_F_ST_STUCK_LSB);
  assign regs_live_rise = regs_live & ~regs_live_prev_q;
  assign regs_fifo_cond = regs_irq_en2_q[SDF_F_IE2_FIFO]
      && (regs_fifo_thr_q != {REGS_THR_LVL_W{1'b0}}) && (fifo_level_q >= regs_fifo_thr_q);

  generate
    for (ch = 0; ch < SDF_NCH; ch = ch + 1) begin : g_sum
      assign regs_ch_sum[ch] = (regs_status_q[SDF_F_ST_CMP_HI_LSB+ch]
          && regs_irq_en_q[SDF_F_ST_CMP_HI_LSB+ch]) || (regs_status_q[SDF_F_ST_CMP_LO_LSB+ch]
          && regs_irq_en_q[SDF_F_ST_CMP_LO_LSB+ch]) || (regs_status_q[SDF_F_ST_LOSS_LSB+ch]
          && regs_irq_en_q[SDF_F_ST_LOSS_LSB+ch]) || (regs_status_q[SDF_F_ST_STUCK_LSB+ch]
          && regs_irq_en_q[SDF_F_ST_STUCK_LSB+ch]) || (regs_status2_ovf_q[ch]
          && regs_irq_en2_q[SDF_F_ST2_OVF_LSB+ch]) || (regs_status2_mderr_q[ch]
          && regs_irq_en2_mderr_q[ch]);
    end
  endgenerate

  assign regs_gctrl_w = ({{REGS_DW - 1{1'b0}}, regs_mclk_en} << SDF_F_MCLK_EN)
      | ({{REGS_DW - SDF_MCLK_DIV_W{1'b0}}, regs_mclk_div} << SDF_F_MCLK_DIV_LSB);
  assign regs_fifo_ctrl_w = {{REGS_DW - REGS_THR_LVL_W{1'b0}}, regs_fifo_thr_q}
      << SDF_F_FIFO_THR_LSB;
  assign regs_fifo_stat_w = {{REGS_DW - SDF_FIFO_LVL_W{1'b0}}, fifo_level_q}
      << SDF_F_FIFO_LEVEL_LSB;
  assign regs_irq_sum_w = ({{REGS_DW - 1{1'b0}}, regs_fifo_cond} << SDF_F_SUM_FIFO)
      | {{REGS_DW - SDF_NCH{1'b0}}, regs_ch_sum};
  assign regs_status2_w = ({{REGS_DW - SDF_NCH{1'b0}}, regs_status2_ovf_q} << SDF_F_ST2_OVF_LSB)
      | ({{REGS_DW - SDF_NCH{1'b0}}, regs_status2_mderr_q} << SDF_F_ST2_MDERR_LSB);
  assign regs_irq_en2_w = {{REGS_DW - SDF_NCH - 1{1'b0}}, regs_irq_en2_q}
      | ({{REGS_DW - SDF_NCH{1'b0}}, regs_irq_en2_mderr_q} << SDF_F_ST2_MDERR_LSB);

  // SYNC_CMD reads 0.
  assign regs_rd_global = (regs_hit_id ? SDF_ID_VALUE : REGS_ZERO)
      | (regs_hit_gctrl ? regs_gctrl_w : REGS_ZERO)
      | (regs_hit_fifo_ctrl ? regs_fifo_ctrl_w : REGS_ZERO)
      | (regs_hit_fifo_stat ? regs_fifo_stat_w : REGS_ZERO)
      | (regs_hit_irq_sum ? regs_irq_sum_w : REGS_ZERO)
      | (regs_hit_status ? regs_status_q : REGS_ZERO)
      | (regs_hit_status2 ? regs_status2_w : REGS_ZERO)
      | (regs_hit_irq_en ? regs_irq_en_q : REGS_ZERO)
      | (regs_hit_irq_en2 ? regs_irq_en2_w : REGS_ZERO)
      | (regs_hit_live ? regs_live : REGS_ZERO);

  // Write data: strobed lanes from PWDATA, the others kept; W1C clears the strobed ones.
  assign regs_gctrl_new = (regs_gctrl_w & ~regs_wmask) | (PWDATA & regs_wmask);
  assign regs_fifo_ctrl_new = (regs_fifo_ctrl_w & ~regs_wmask) | (PWDATA & regs_wmask);
  assign regs_irq_en_new = (regs_irq_en_q & ~regs_wmask) | (PWDATA & regs_wmask);
  assign regs_irq_en2_new = (regs_irq_en2_w & ~regs_wmask) | (PWDATA & regs_wmask);
  assign regs_w1c = PWDATA & regs_wmask;

  generate
    for (ch = 0; ch < SDF_NCH; ch = ch + 1) begin : g_ch
      // next sets (shadows), their pending flags and the decode-error count
      reg  [SDF_DF_SHIFT_W-1:0] regs_df_shift_nxt_q;
      reg  [  SDF_DF_OFS_W-1:0] regs_df_ofs_nxt_q;
      reg                       regs_df_pend_q;
      reg  [    SDF_HYST_W-1:0] regs_cmp_hyst_nxt_q;
      reg  [     SDF_THR_W-1:0] regs_thr_hi_nxt_q;
      reg  [     SDF_THR_W-1:0] regs_thr_lo_nxt_q;
      reg                       regs_cmp_pend_q;
      reg  [   SDF_MDERR_W-1:0] regs_mderr_cnt_q;

      wire [       REGS_DW-1:0] regs_ctrl_w;
      wire [       REGS_DW-1:0] regs_clk_w;
      wire [       REGS_DW-1:0] regs_df_w;
      wire [       REGS_DW-1:0] regs_df_nxt_w;
      wire [       REGS_DW-1:0] regs_cmp_w;
      wire [       REGS_DW-1:0] regs_cmp_nxt_w;
      wire [       REGS_DW-1:0] regs_thr_w;
      wire [       REGS_DW-1:0] regs_thr_nxt_w;
      wire [       REGS_DW-1:0] regs_sup_w;
      wire [       REGS_DW-1:0] regs_data_w;
      wire [       REGS_DW-1:0] regs_pend_w;
      wire [       REGS_DW-1:0] regs_evf_w;
      wire [       REGS_DW-1:0] regs_mdec_w;
      wire [   REGS_DORD_W-1:0] regs_df_ord_ch;
      wire [   REGS_DRAT_W-1:0] regs_df_ratio_ch;
      wire [   REGS_CORD_W-1:0] regs_cmp_ord_ch;
      wire [   REGS_CRAT_W-1:0] regs_cmp_ratio_ch;
      wire                      regs_df_commit;
      wire                      regs_cmp_commit;
      wire                      regs_mderr_clr;
      wire [   SDF_MDERR_W-1:0] regs_mderr_base;

      assign regs_df_ord_ch = regs_df_ord[ch*REGS_DORD_W+:REGS_DORD_W];
      assign regs_df_ratio_ch = regs_df_ratio_m1[ch*REGS_DRAT_W+:REGS_DRAT_W];
      assign regs_cmp_ord_ch = regs_cmp_ord[ch*REGS_CORD_W+:REGS_CORD_W];
      assign regs_cmp_ratio_ch = regs_cmp_ratio_m1[ch*REGS_CRAT_W+:REGS_CRAT_W];

      assign regs_ctrl_w = ({{REGS_DW - 1{1'b0}}, regs_ch_en[ch]} << SDF_F_EN)
          | ({{REGS_DW - 1{1'b0}}, regs_df_en_q[ch]} << SDF_F_DF_EN)
          | ({{REGS_DW - 1{1'b0}}, regs_cmp_en_q[ch]} << SDF_F_CMP_EN)
          | ({{REGS_DW - 1{1'b0}}, regs_sync_en[ch]} << SDF_F_SYNC_EN);
      assign regs_clk_w = ({{REGS_DW - 1{1'b0}}, regs_mode[ch*REGS_MW]} << SDF_F_MODE)
          | ({{REGS_DW - 1{1'b0}}, regs_ckpol[ch]} << SDF_F_CKPOL)
          | ({{REGS_DW - 1{1'b0}}, regs_mode[ch*REGS_MW+1]} << SDF_F_MAN)
          | ({{REGS_DW - SDF_SDLY_W{1'b0}}, regs_sdly[ch*SDF_SDLY_W+:SDF_SDLY_W]}
             << SDF_F_SDLY_LSB)
          | ({{REGS_DW - SDF_MPER_W{1'b0}}, regs_mper[ch*SDF_MPER_W+:SDF_MPER_W]}
             << SDF_F_MPER_LSB);
      assign regs_df_w = ({{REGS_DW - REGS_DORD_W{1'b0}}, regs_df_ord_ch} << SDF_F_DF_ORD_LSB)
          | ({{REGS_DW - REGS_DRAT_W{1'b0}}, regs_df_ratio_ch} << SDF_F_DF_RATIO_LSB)
          | ({{REGS_DW - SDF_DF_SHIFT_W{1'b0}}, regs_df_shift[ch*SDF_DF_SHIFT_W+:SDF_DF_SHIFT_W]}
             << SDF_F_DF_SHIFT_LSB);
      assign regs_df_nxt_w = ({{REGS_DW - REGS_DORD_W{1'b0}}, regs_df_ord_ch}
          << SDF_F_DF_ORD_LSB)
          | ({{REGS_DW - REGS_DRAT_W{1'b0}}, regs_df_ratio_ch} << SDF_F_DF_RATIO_LSB)
          | ({{REGS_DW - SDF_DF_SHIFT_W{1'b0}}, regs_df_shift_nxt_q} << SDF_F_DF_SHIFT_LSB);
      assign regs_cmp_w = ({{REGS_DW - REGS_CORD_W{1'b0}}, regs_cmp_ord_ch} << SDF_F_CMP_ORD_LSB)
          | ({{REGS_DW - REGS_CRAT_W{1'b0}}, regs_cmp_ratio_ch} << SDF_F_CMP_RATIO_LSB)
          | ({{REGS_DW - SDF_HYST_W{1'b0}}, regs_cmp_hyst[ch*SDF_HYST_W+:SDF_HYST_W]}
             << SDF_F_HYST_LSB);
      assign regs_cmp_nxt_w = ({{REGS_DW - REGS_CORD_W{1'b0}}, regs_cmp_ord_ch}
          << SDF_F_CMP_ORD_LSB)
          | ({{REGS_DW - REGS_CRAT_W{1'b0}}, regs_cmp_ratio_ch} << SDF_F_CMP_RATIO_LSB)
          | ({{REGS_DW - SDF_HYST_W{1'b0}}, regs_cmp_hyst_nxt_q} << SDF_F_HYST_LSB);
      assign regs_thr_w = ({{REGS_DW - SDF_THR_W{1'b0}}, regs_thr_lo[ch*SDF_THR_W+:SDF_THR_W]}
          << SDF_F_THR_LO_LSB)
          | ({{REGS_DW - SDF_THR_W{1'b0}}, regs_thr_hi[ch*SDF_THR_W+:SDF_THR_W]}
             << SDF_F_THR_HI_LSB);
      assign regs_thr_nxt_w = ({{REGS_DW - SDF_THR_W{1'b0}}, regs_thr_lo_nxt_q}
          << SDF_F_THR_LO_LSB)
          | ({{REGS_DW - SDF_THR_W{1'b0}}, regs_thr_hi_nxt_q} << SDF_F_THR_HI_LSB);
      assign regs_sup_w = ({{REGS_DW - SDF_TIMEOUT_W{1'b0}},
          regs_timeout[ch*SDF_TIMEOUT_W+:SDF_TIMEOUT_W]} << SDF_F_TIMEOUT_LSB)
          | ({{REGS_DW - SDF_STUCK_W{1'b0}}, regs_stuck_n[ch*SDF_STUCK_W+:SDF_STUCK_W]}
             << SDF_F_STUCK_N_LSB);
      assign regs_data_w = ({{REGS_DW - SDF_DATA_W{1'b0}}, regs_data_q[ch*SDF_DATA_W+:SDF_DATA_W]}
          << SDF_F_DATA_LSB) | ({{REGS_DW - 1{1'b0}}, regs_data_sat_q[ch]} << SDF_F_DATA_SAT);
      assign regs_pend_w = ({{REGS_DW - 1{1'b0}}, regs_df_pend_q} << SDF_F_PEND_DF)
          | ({{REGS_DW - 1{1'b0}}, regs_cmp_pend_q} << SDF_F_PEND_CMP);
      assign regs_evf_w = ({{REGS_DW - REGS_EW{1'b0}}, regs_evf_hi_w_m1[ch*REGS_EW+:REGS_EW]}
          << SDF_F_EVF_HI_W_LSB)
          | ({{REGS_DW - REGS_EW{1'b0}}, regs_evf_hi_t_m1[ch*REGS_EW+:REGS_EW]}
             << SDF_F_EVF_HI_T_LSB)
          | ({{REGS_DW - 1{1'b0}}, regs_evf_hi_en[ch]} << SDF_F_EVF_HI_EN)
          | ({{REGS_DW - REGS_EW{1'b0}}, regs_evf_lo_w_m1[ch*REGS_EW+:REGS_EW]}
             << SDF_F_EVF_LO_W_LSB)
          | ({{REGS_DW - REGS_EW{1'b0}}, regs_evf_lo_t_m1[ch*REGS_EW+:REGS_EW]}
             << SDF_F_EVF_LO_T_LSB)
          | ({{REGS_DW - 1{1'b0}}, regs_evf_lo_en[ch]} << SDF_F_EVF_LO_EN);
      assign regs_mdec_w = {{REGS_DW - SDF_MDERR_W{1'b0}}, regs_mderr_cnt_q} << SDF_F_MDEC_CNT_LSB;

      // Read: a one-hot select per channel and register keeps every select net small.
      assign regs_ch_rd_word[ch*REGS_DW+:REGS_DW] = {REGS_DW{regs_sel_ch[ch]}} & (
          ((regs_in_ch && (regs_ch_off == SDF_O_CTRL)) ? regs_ctrl_w : REGS_ZERO)
          | (regs_o_clk ? regs_clk_w : REGS_ZERO)
          | (regs_o_df ? regs_df_w : REGS_ZERO)
          | ((regs_in_ch && (regs_ch_off == SDF_O_DF_OFS))
             ? regs_df_ofs[ch*SDF_DF_OFS_W+:SDF_DF_OFS_W] : REGS_ZERO)
          | (regs_o_cmp ? regs_cmp_w : REGS_ZERO)
          | ((regs_in_ch && (regs_ch_off == SDF_O_CMP_THR)) ? regs_thr_w : REGS_ZERO)
          | (regs_o_sup ? regs_sup_w : REGS_ZERO)
          | (regs_o_data ? regs_data_w : REGS_ZERO)
          | (regs_o2_pend ? regs_pend_w : REGS_ZERO)
          | (regs_o2_evf ? regs_evf_w : REGS_ZERO)
          | (regs_o2_df_nxt ? regs_df_nxt_w : REGS_ZERO)
          | (regs_o2_df_ofs_nxt ? regs_df_ofs_nxt_q : REGS_ZERO)
          | (regs_o2_cmp_nxt ? regs_cmp_nxt_w : REGS_ZERO)
          | (regs_o2_cmp_thr_nxt ? regs_thr_nxt_w : REGS_ZERO)
          | (regs_o2_mdec ? regs_mdec_w : REGS_ZERO));

      // Write data: strobed lanes from PWDATA, the others kept; a live register merges into its
      // next set, which equals the set in force when nothing is pending.
      // verilator lint_off UNUSEDSIGNAL
      // reserved bits of a merged word are not stored
      wire [REGS_DW-1:0] regs_ctrl_new;
      wire [REGS_DW-1:0] regs_clk_new;
      wire [REGS_DW-1:0] regs_df_new;
      wire [REGS_DW-1:0] regs_cmp_new;
      wire [REGS_DW-1:0] regs_sup_new;
      wire [REGS_DW-1:0] regs_evf_new;
      // verilator lint_on UNUSEDSIGNAL
      wire [REGS_DW-1:0] regs_ofs_new;
      wire [REGS_DW-1:0] regs_thr_new;
      assign regs_ctrl_new = (regs_ctrl_w & ~regs_wmask) | (PWDATA & regs_wmask);
      assign regs_clk_new = (regs_clk_w & ~regs_wmask) | (PWDATA & regs_wmask);
      assign regs_df_new = (regs_df_nxt_w & ~regs_wmask) | (PWDATA & regs_wmask);
      assign regs_ofs_new = (regs_df_ofs_nxt_q & ~regs_wmask) | (PWDATA & regs_wmask);
      assign regs_cmp_new = (regs_cmp_nxt_w & ~regs_wmask) | (PWDATA & regs_wmask);
      assign regs_thr_new = (regs_thr_nxt_w & ~regs_wmask) | (PWDATA & regs_wmask);
      assign regs_sup_new = (regs_sup_w & ~regs_wmask) | (PWDATA & regs_wmask);
      assign regs_evf_new = (regs_evf_w & ~regs_wmask) | (PWDATA & regs_wmask);

      // Structural fields change only with the channel stopped; range checks on merged words.
      assign regs_ch_lock_err[ch] = regs_ch_en[ch] && (regs_o_clk || regs_o_sup || regs_o2_evf
          || (regs_o_df && ((regs_df_new[SDF_F_DF_ORD_LSB+:REGS_DORD_W] != regs_df_ord_ch)
          || (regs_df_new[SDF_F_DF_RATIO_LSB+:REGS_DRAT_W] != regs_df_ratio_ch)))
          || (regs_o_cmp && ((regs_cmp_new[SDF_F_CMP_ORD_LSB+:REGS_CORD_W] != regs_cmp_ord_ch)
          || (regs_cmp_new[SDF_F_CMP_RATIO_LSB+:REGS_CRAT_W] != regs_cmp_ratio_ch))));
      assign regs_ch_range_err[ch] = (regs_o_df
          && ((regs_df_new[SDF_F_DF_ORD_LSB+:REGS_DORD_W] < REGS_DF_ORD_MIN)
          || (regs_df_new[SDF_F_DF_ORD_LSB+:REGS_DORD_W] > REGS_DF_ORD_MAX)
          || (regs_df_new[SDF_F_DF_RATIO_LSB+:REGS_DRAT_W] < REGS_DF_RATIO_M1_MIN)))
          || (regs_o_cmp && (regs_cmp_new[SDF_F_CMP_ORD_LSB+:REGS_CORD_W] == {REGS_CORD_W{1'b0}}))
          || (regs_o_clk && regs_clk_new[SDF_F_MAN] && (regs_clk_new[SDF_F_MODE]
          || (regs_clk_new[SDF_F_MPER_LSB+:SDF_MPER_W] < REGS_MPER_MIN)))
          || (regs_o2_evf && ((regs_evf_new[SDF_F_EVF_HI_T_LSB+:REGS_EW]
          > regs_evf_new[SDF_F_EVF_HI_W_LSB+:REGS_EW]) || (regs_evf_new[SDF_F_EVF_LO_T_LSB+:REGS_EW]
          > regs_evf_new[SDF_F_EVF_LO_W_LSB+:REGS_EW])));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          regs_ch_en[ch] <= SDF_R_CTRL[SDF_F_EN];
          regs_df_en_q[ch] <= SDF_R_CTRL[SDF_F_DF_EN];
          regs_cmp_en_q[ch] <= SDF_R_CTRL[SDF_F_CMP_EN];
          regs_sync_en[ch] <= SDF_R_CTRL[SDF_F_SYNC_EN];
          regs_df_run[ch] <= SDF_R_CTRL[SDF_F_EN] && SDF_R_CTRL[SDF_F_DF_EN];
          regs_cmp_run[ch] <= SDF_R_CTRL[SDF_F_EN] && SDF_R_CTRL[SDF_F_CMP_EN];
        end else if (regs_ws[ch*REGS_NWS+REGS_WS_CTRL]) begin
          regs_ch_en[ch] <= regs_ctrl_new[SDF_F_EN];
          regs_df_en_q[ch] <= regs_ctrl_new[SDF_F_DF_EN];
          regs_cmp_en_q[ch] <= regs_ctrl_new[SDF_F_CMP_EN];
          regs_sync_en[ch] <= regs_ctrl_new[SDF_F_SYNC_EN];
          regs_df_run[ch] <= regs_ctrl_new[SDF_F_EN] && regs_ctrl_new[SDF_F_DF_EN];
          regs_cmp_run[ch] <= regs_ctrl_new[SDF_F_EN] && regs_ctrl_new[SDF_F_CMP_EN];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          regs_mode[ch*REGS_MW+:REGS_MW] <= {SDF_R_CLK[SDF_F_MAN], SDF_R_CLK[SDF_F_MODE]};
          regs_ckpol[ch] <= SDF_R_CLK[SDF_F_CKPOL];
          regs_sdly[ch*SDF_SDLY_W+:SDF_SDLY_W] <= SDF_R_CLK[SDF_F_SDLY_LSB+:SDF_SDLY_W];
          regs_mper[ch*SDF_MPER_W+:SDF_MPER_W] <= SDF_R_CLK[SDF_F_MPER_LSB+:SDF_MPER_W];
        end else if (regs_ws[ch*REGS_NWS+REGS_WS_CLK]) begin
          regs_mode[ch*REGS_MW+:REGS_MW] <= {regs_clk_new[SDF_F_MAN], regs_clk_new[SDF_F_MODE]};
          regs_ckpol[ch] <= regs_clk_new[SDF_F_CKPOL];
          regs_sdly[ch*SDF_SDLY_W+:SDF_SDLY_W] <= regs_clk_new[SDF_F_SDLY_LSB+:SDF_SDLY_W];
          regs_mper[ch*SDF_MPER_W+:SDF_MPER_W] <= regs_clk_new[SDF_F_MPER_LSB+:SDF_MPER_W];
        end
      end

      // DF structure: unchanged by an accepted write while EN = 1 (the lock check).
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          regs_df_ord[ch*REGS_DORD_W+:REGS_DORD_W] <= SDF_R_DF[SDF_F_DF_ORD_LSB+:REGS_DORD_W];
          regs_df_ratio_m1[ch*REGS_DRAT_W+:REGS_DRAT_W] <=
              SDF_R_DF[SDF_F_DF_RATIO_LSB+:REGS_DRAT_W];
        end else if (regs_ws[ch*REGS_NWS+REGS_WS_DF]) begin
          regs_df_ord[ch*REGS_DORD_W+:REGS_DORD_W] <= regs_df_new[SDF_F_DF_ORD_LSB+:REGS_DORD_W];
          regs_df_ratio_m1[ch*REGS_DRAT_W+:REGS_DRAT_W] <=
              regs_df_new[SDF_F_DF_RATIO_LSB+:REGS_DRAT_W];
        end
      end

      // Offset set: a write goes to the next set, and to the set in force too while the filter
      // does not run; a running filter's boundary, or its stop, commits a pending set. A write
      // at the commit edge is pending for the next boundary.
      assign regs_df_commit = regs_df_pend_q && (integ_bound_q[ch] || !regs_df_run[ch]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          regs_df_shift_nxt_q <= SDF_R_DF[SDF_F_DF_SHIFT_LSB+:SDF_DF_SHIFT_W];
          regs_df_ofs_nxt_q <= SDF_R_DF_OFS;
          regs_df_pend_q <= 1'b0;
          regs_df_shift[ch*SDF_DF_SHIFT_W+:SDF_DF_SHIFT_W] <=
              SDF_R_DF[SDF_F_DF_SHIFT_LSB+:SDF_DF_SHIFT_W];
          regs_df_ofs[ch*SDF_DF_OFS_W+:SDF_DF_OFS_W] <= SDF_R_DF_OFS;
        end else begin
          if (regs_df_commit) begin
            regs_df_shift[ch*SDF_DF_SHIFT_W+:SDF_DF_SHIFT_W] <= regs_df_shift_nxt_q;
            regs_df_ofs[ch*SDF_DF_OFS_W+:SDF_DF_OFS_W] <= regs_df_ofs_nxt_q;
            regs_df_pend_q <= 1'b0;
          end
          if (regs_ws[ch*REGS_NWS+REGS_WS_DF]) begin
            regs_df_shift_nxt_q <= regs_df_new[SDF_F_DF_SHIFT_LSB+:SDF_DF_SHIFT_W];
            if (regs_df_run[ch]) begin
              regs_df_pend_q <= 1'b1;
            end else begin
              regs_df_shift[ch*SDF_DF_SHIFT_W+:SDF_DF_SHIFT_W] <=
                  regs_df_new[SDF_F_DF_SHIFT_LSB+:SDF_DF_SHIFT_W];
            end
          end
          if (regs_ws[ch*REGS_NWS+REGS_WS_OFS]) begin
            regs_df_ofs_nxt_q <= regs_ofs_new;
            if (regs_df_run[ch]) begin
              regs_df_pend_q <= 1'b1;
            end else begin
              regs_df_ofs[ch*SDF_DF_OFS_W+:SDF_DF_OFS_W] <= regs_ofs_new;
            end
          end
        end
      end

      // CMP structure: unchanged by an accepted write while EN = 1 (the lock check).
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          regs_cmp_ord[ch*REGS_CORD_W+:REGS_CORD_W] <= SDF_R_CMP[SDF_F_CMP_ORD_LSB+:REGS_CORD_W];
          regs_cmp_ratio_m1[ch*REGS_CRAT_W+:REGS_CRAT_W] <=
              SDF_R_CMP[SDF_F_CMP_RATIO_LSB+:REGS_CRAT_W];
        end else if (regs_ws[ch*REGS_NWS+REGS_WS_CMP]) begin
          regs_cmp_ord[ch*REGS_CORD_W+:REGS_CORD_W] <= regs_cmp_new[SDF_F_CMP_ORD_LSB+:REGS_CORD_W];
          regs_cmp_ratio_m1[ch*REGS_CRAT_W+:REGS_CRAT_W] <=
              regs_cmp_new[SDF_F_CMP_RATIO_LSB+:REGS_CRAT_W];
        end
      end

      // Threshold set: as the offset set, with the comparator's compare boundaries.
      assign regs_cmp_commit = regs_cmp_pend_q && (cmp_bound_q[ch] || !regs_cmp_run[ch]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          regs_cmp_hyst_nxt_q <= SDF_R_CMP[SDF_F_HYST_LSB+:SDF_HYST_W];
          regs_thr_lo_nxt_q <= SDF_R_CMP_THR[SDF_F_THR_LO_LSB+:SDF_THR_W];
          regs_thr_hi_nxt_q <= SDF_R_CMP_THR[SDF_F_THR_HI_LSB+:SDF_THR_W];
          regs_cmp_pend_q <= 1'b0;
          regs_cmp_hyst[ch*SDF_HYST_W+:SDF_HYST_W] <= SDF_R_CMP[SDF_F_HYST_LSB+:SDF_HYST_W];
          regs_thr_lo[ch*SDF_THR_W+:SDF_THR_W] <= SDF_R_CMP_THR[SDF_F_THR_LO_LSB+:SDF_THR_W];
          regs_thr_hi[ch*SDF_THR_W+:SDF_THR_W] <= SDF_R_CMP_THR[SDF_F_THR_HI_LSB+:SDF_THR_W];
        end else begin
          if (regs_cmp_commit) begin
            regs_cmp_hyst[ch*SDF_HYST_W+:SDF_HYST_W] <= regs_cmp_hyst_nxt_q;
            regs_thr_lo[ch*SDF_THR_W+:SDF_THR_W] <= regs_thr_lo_nxt_q;
            regs_thr_hi[ch*SDF_THR_W+:SDF_THR_W] <= regs_thr_hi_nxt_q;
            regs_cmp_pend_q <= 1'b0;
          end
          if (regs_ws[ch*REGS_NWS+REGS_WS_CMP]) begin
            regs_cmp_hyst_nxt_q <= regs_cmp_new[SDF_F_HYST_LSB+:SDF_HYST_W];
            if (regs_cmp_run[ch]) begin
              regs_cmp_pend_q <= 1'b1;
            end else begin
              regs_cmp_hyst[ch*SDF_HYST_W+:SDF_HYST_W] <= regs_cmp_new[SDF_F_HYST_LSB+:SDF_HYST_W];
            end
          end
          if (regs_ws[ch*REGS_NWS+REGS_WS_THR]) begin
            regs_thr_lo_nxt_q <= regs_thr_new[SDF_F_THR_LO_LSB+:SDF_THR_W];
            regs_thr_hi_nxt_q <= regs_thr_new[SDF_F_THR_HI_LSB+:SDF_THR_W];
            if (regs_cmp_run[ch]) begin
              regs_cmp_pend_q <= 1'b1;
            end else begin
              regs_thr_lo[ch*SDF_THR_W+:SDF_THR_W] <= regs_thr_new[SDF_F_THR_LO_LSB+:SDF_THR_W];
              regs_thr_hi[ch*SDF_THR_W+:SDF_THR_W] <= regs_thr_new[SDF_F_THR_HI_LSB+:SDF_THR_W];
            end
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          regs_timeout[ch*SDF_TIMEOUT_W+:SDF_TIMEOUT_W] <=
              SDF_R_SUP[SDF_F_TIMEOUT_LSB+:SDF_TIMEOUT_W];
          regs_stuck_n[ch*SDF_STUCK_W+:SDF_STUCK_W] <= SDF_R_SUP[SDF_F_STUCK_N_LSB+:SDF_STUCK_W];
        end else if (regs_ws[ch*REGS_NWS+REGS_WS_SUP]) begin
          regs_timeout[ch*SDF_TIMEOUT_W+:SDF_TIMEOUT_W] <=
              regs_sup_new[SDF_F_TIMEOUT_LSB+:SDF_TIMEOUT_W];
          regs_stuck_n[ch*SDF_STUCK_W+:SDF_STUCK_W] <= regs_sup_new[SDF_F_STUCK_N_LSB+:SDF_STUCK_W];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          regs_evf_hi_w_m1[ch*REGS_EW+:REGS_EW] <= SDF_R_EVF[SDF_F_EVF_HI_W_LSB+:REGS_EW];
          regs_evf_hi_t_m1[ch*REGS_EW+:REGS_EW] <= SDF_R_EVF[SDF_F_EVF_HI_T_LSB+:REGS_EW];
          regs_evf_hi_en[ch] <= SDF_R_EVF[SDF_F_EVF_HI_EN];
          regs_evf_lo_w_m1[ch*REGS_EW+:REGS_EW] <= SDF_R_EVF[SDF_F_EVF_LO_W_LSB+:REGS_EW];
          regs_evf_lo_t_m1[ch*REGS_EW+:REGS_EW] <= SDF_R_EVF[SDF_F_EVF_LO_T_LSB+:REGS_EW];
          regs_evf_lo_en[ch] <= SDF_R_EVF[SDF_F_EVF_LO_EN];
        end else if (regs_ws[ch*REGS_NWS+REGS_WS_EVF]) begin
          regs_evf_hi_w_m1[ch*REGS_EW+:REGS_EW] <= regs_evf_new[SDF_F_EVF_HI_W_LSB+:REGS_EW];
          regs_evf_hi_t_m1[ch*REGS_EW+:REGS_EW] <= regs_evf_new[SDF_F_EVF_HI_T_LSB+:REGS_EW];
          regs_evf_hi_en[ch] <= regs_evf_new[SDF_F_EVF_HI_EN];
          regs_evf_lo_w_m1[ch*REGS_EW+:REGS_EW] <= regs_evf_new[SDF_F_EVF_LO_W_LSB+:REGS_EW];
          regs_evf_lo_t_m1[ch*REGS_EW+:REGS_EW] <= regs_evf_new[SDF_F_EVF_LO_T_LSB+:REGS_EW];
          regs_evf_lo_en[ch] <= regs_evf_new[SDF_F_EVF_LO_EN];
        end
      end

      // Decode errors: a write of MDEC clears the count; an error at that edge still counts.
      assign regs_mderr_clr  = regs_ws[ch*REGS_NWS+REGS_WS_MDEC];
      assign regs_mderr_base = regs_mderr_clr ? {SDF_MDERR_W{1'b0}} : regs_mderr_cnt_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          regs_mderr_cnt_q <= SDF_R_MDEC[SDF_F_MDEC_CNT_LSB+:SDF_MDERR_W];
        end else if (sup_mderr_q[ch] && (regs_mderr_base != REGS_MDERR_MAX)) begin
          regs_mderr_cnt_q <= regs_mderr_base + 1'b1;
        end else begin
          regs_mderr_cnt_q <= regs_mderr_base;
        end
      end

      // DATA follows every emitted sample of its channel, whether the FIFO keeps it or not.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          regs_data_q[ch*SDF_DATA_W+:SDF_DATA_W] <= {SDF_DATA_W{1'b0}};
          regs_data_sat_q[ch] <= 1'b0;
        end else if (comb_valid_q[ch]) begin
          regs_data_q[ch*SDF_DATA_W+:SDF_DATA_W] <= comb_data_q[ch*SDF_DATA_W+:SDF_DATA_W];
          regs_data_sat_q[ch] <= comb_sat_q[ch];
        end
      end
    end
  endgenerate

  // Global and channel selects are exclusive by address.
  function [REGS_DW-1:0] regs_or_words;
    input [SDF_NCH*REGS_DW-1:0] words;
    integer idx;
    begin
      regs_or_words = REGS_ZERO;
      for (idx = 0; idx < SDF_NCH; idx = idx + 1) begin
        regs_or_words = regs_or_words | words[idx*REGS_DW+:REGS_DW];
      end
    end
  endfunction

  assign regs_rd_word = regs_rd_global | regs_or_words(regs_ch_rd_word);

  // ---------------------------------------------------------------- APB response
  // PRDATA and PSLVERR are loaded at the end of the setup phase and cleared at the end of the
  // access phase; writes and errors return zero data (a read's only errors are the address's).
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_prdata_q  <= REGS_ZERO;
      regs_pslverr_q <= 1'b0;
    end else begin
      regs_prdata_q  <= (regs_setup && !PWRITE && !regs_err_unmapped) ? regs_rd_word : REGS_ZERO;
      regs_pslverr_q <= regs_setup && regs_err;
    end
  end

  assign PRDATA  = regs_prdata_q;
  assign PSLVERR = regs_pslverr_q;
  assign PREADY  = 1'b1;

  // ---------------------------------------------------------------- global registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_mclk_en         <= SDF_R_GCTRL[SDF_F_MCLK_EN];
      regs_mclk_div        <= SDF_R_GCTRL[SDF_F_MCLK_DIV_LSB+:SDF_MCLK_DIV_W];
      regs_fifo_thr_q      <= {REGS_THR_LVL_W{1'b0}};
      regs_irq_en_q        <= REGS_ZERO;
      regs_irq_en2_q       <= {SDF_NCH + 1{1'b0}};
      regs_irq_en2_mderr_q <= {SDF_NCH{1'b0}};
      regs_status_q        <= REGS_ZERO;
      regs_status2_ovf_q   <= {SDF_NCH{1'b0}};
      regs_status2_mderr_q <= {SDF_NCH{1'b0}};
      regs_live_prev_q     <= REGS_ZERO;
      regs_pin_prev_q      <= 1'b0;
      regs_sync_pulse      <= 1'b0;
      regs_irq_q           <= 1'b0;
    end else begin
      if (regs_gs[REGS_GS_GCTRL]) begin
        regs_mclk_en  <= regs_gctrl_new[SDF_F_MCLK_EN];
        regs_mclk_div <= regs_gctrl_new[SDF_F_MCLK_DIV_LSB+:SDF_MCLK_DIV_W];
      end
      if (regs_gs[REGS_GS_FIFO_CTRL]) begin
        regs_fifo_thr_q <= regs_fifo_ctrl_new[SDF_F_FIFO_THR_LSB+:REGS_THR_LVL_W];
      end
      if (regs_gs[REGS_GS_IRQ_EN]) begin
        regs_irq_en_q <= regs_irq_en_new;
      end
      if (regs_gs[REGS_GS_IRQ_EN2]) begin
        regs_irq_en2_q       <= regs_irq_en2_new[SDF_NCH:0];
        regs_irq_en2_mderr_q <= regs_irq_en2_new[SDF_F_ST2_MDERR_LSB+:SDF_NCH];
      end
      // A status bit that sets in the edge of its clearing write stays set.
      regs_status_q <= (regs_status_q & ~((regs_gs[REGS_GS_STATUS]) ? regs_w1c : REGS_ZERO))
          | regs_live_rise;
      regs_status2_ovf_q <= (regs_status2_ovf_q & ~((regs_gs[REGS_GS_STATUS2])
          ? regs_w1c[SDF_F_ST2_OVF_LSB+:SDF_NCH] : {SDF_NCH{1'b0}})) | fifo_drop_q;
      regs_status2_mderr_q <= (regs_status2_mderr_q & ~((regs_gs[REGS_GS_STATUS2])
          ? regs_w1c[SDF_F_ST2_MDERR_LSB+:SDF_NCH] : {SDF_NCH{1'b0}})) | sup_mderr_q;
      regs_live_prev_q <= regs_live;
      regs_pin_prev_q <= sync_pin_q;
      regs_sync_pulse <= (sync_pin_q && !regs_pin_prev_q)
          || (regs_gs[REGS_GS_SYNC] && regs_w1c[SDF_F_SW_SYNC]);
      regs_irq_q <= (|(regs_status_q & regs_irq_en_q))
          || (|(regs_status2_ovf_q & regs_irq_en2_q[SDF_F_ST2_OVF_LSB+:SDF_NCH]))
          || (|(regs_status2_mderr_q & regs_irq_en2_mderr_q)) || regs_fifo_cond;
    end
  end

endmodule
