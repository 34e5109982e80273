// Band-energy alarm register bank (band-energy alarm specification, sections 8 and 9): APB4
// slave without wait states, band settings locked while a channel runs, sticky status with
// write one to clear, counters, the HI shadow of 36-bit reads and the level interrupt.
module bea_regs (
    input  wire        clk,
    input  wire        rst_n,
    // APB4 slave
    input  wire        PSEL,
    input  wire        PENABLE,
    input  wire        PWRITE,
    input  wire [11:0] PADDR,
    input  wire [31:0] PWDATA,
    input  wire [ 3:0] PSTRB,
    // verilator lint_off UNUSEDSIGNAL
    // no protected registers: the protection type does not change any access
    input  wire [ 2:0] PPROT,
    // verilator lint_on UNUSEDSIGNAL
    output wire [31:0] PRDATA,
    output wire        PREADY,
    output wire        PSLVERR,
    // storage
    input  wire [35:0] mem_apb_rd_data,
    output wire        regs_mem_wr_en,
    output reg  [63:0] regs_mem_word_q,
    output reg  [ 2:0] regs_mem_reg_q,
    output wire [31:0] regs_mem_wr_data,
    // status sources
    input  wire [ 7:0] avg_primed_q,
    input  wire [63:0] avg_clr_q,
    input  wire [63:0] lvl_warn_q,
    input  wire [63:0] lvl_alarm_q,
    input  wire [ 7:0] lvl_pin_warn_q,
    input  wire [ 7:0] lvl_pin_alarm_q,
    input  wire        lvl_dec_valid_q,
    input  wire [ 2:0] lvl_dec_chan_q,
    input  wire        lvl_dec_bad_q,
    input  wire        in_seq_err_q,
    input  wire        tap_outside_q,
    input  wire        tap_overlap_q,
    input  wire        tap_stray_q,
    output reg         regs_irq_q,
    // commands and settings
    output wire        regs_maxclr_wr,
    output wire [ 2:0] regs_maxclr_chan,
    output wire [ 7:0] regs_maxclr_mask,
    output reg  [ 7:0] regs_en,
    output reg  [ 7:0] regs_src,
    output reg         regs_tap_en,
    output reg  [25:0] regs_tap_base,
    output reg  [25:0] regs_tap_stride,
    output reg  [ 3:0] regs_tap_chans
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "bea_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer REGS_DW = BEA_APB_DW;
  localparam [REGS_DW-1:0] REGS_ZERO = {REGS_DW{1'b0}};
  localparam [BEA_CNT_W-1:0] REGS_CNT_MAX = {BEA_CNT_W{1'b1}};
  localparam [BEA_F_CNT_OVERLAP_W-1:0] REGS_CNT8_MAX = {BEA_F_CNT_OVERLAP_W{1'b1}};
  localparam [6:0] REGS_PERCH_CNT = BEA_A_CNT[11:5];
  localparam [6:0] REGS_PERCH_LEVELS = BEA_A_LEVELS[11:5];
  localparam [6:0] REGS_PERCH_MAXCLR = BEA_A_MAXCLR[11:5];
  localparam [BEA_CHANS_W-1:0] REGS_CHANS_MAX = BEA_NCH[BEA_CHANS_W-1:0];
  localparam [BEA_DEB_W-1:0] REGS_DEB_ZERO = {BEA_DEB_W{1'b0}};
  // decoded address flags
  localparam integer REGS_H_ALIGNED = 0;
  localparam integer REGS_H_ID = 1;
  localparam integer REGS_H_CTRL = 2;
  localparam integer REGS_H_TAP_BASE = 3;
  localparam integer REGS_H_TAP_STRIDE = 4;
  localparam integer REGS_H_TAP_CHANS = 5;
  localparam integer REGS_H_STATUS = 6;
  localparam integer REGS_H_IRQ_EN = 7;
  localparam integer REGS_H_LIVE = 8;
  localparam integer REGS_H_TAP_CNT = 9;
  localparam integer REGS_H_HI = 10;
  localparam integer REGS_H_CNT = 11;
  localparam integer REGS_H_LEVELS = 12;
  localparam integer REGS_H_MAXCLR = 13;
  localparam integer REGS_H_BAND = 14;
  localparam integer REGS_H_VALUE = 15;  // ENERGY, AVG or MAX of a band
  localparam integer REGS_H_BAND_CFG = 16;  // BAND of a band
  localparam integer REGS_H_N = 17;

  // ---------------------------------------------------------------- state
  reg     [            REGS_DW-1:0] regs_prdata_q;
  reg                               regs_ready_q;  // second access cycle
  reg                               regs_wr_go_q;  // a judged write acts at the next edge
  reg     [         BEA_APB_AW-2:2] regs_addr_q;  // channel, band and register number
  reg                               regs_write_q;
  reg     [            REGS_DW-1:0] regs_wdata_q;
  reg     [                    3:0] regs_strb_q;
  wire    [           BEA_CH_W-1:0] regs_band_chan;
  wire    [         BEA_BAND_W-1:0] regs_band_idx;
  reg                               regs_pslverr_q;
  reg     [           BEA_ST_W-1:0] regs_status_q;
  reg     [           BEA_ST_W-1:0] regs_irq_en_q;
  reg     [            BEA_NCH-1:0] regs_warn_prev_q;
  reg     [            BEA_NCH-1:0] regs_alarm_prev_q;
  reg     [           BEA_HI_W-1:0] regs_hi_q;
  reg     [BEA_F_CNT_OUTSIDE_W-1:0] regs_outside_cnt_q;
  reg     [BEA_F_CNT_OVERLAP_W-1:0] regs_overlap_cnt_q;
  reg     [  BEA_F_CNT_STRAY_W-1:0] regs_stray_cnt_q;
  reg     [  BEA_NCH*BEA_CNT_W-1:0] regs_frames_q;
  reg     [  BEA_NCH*BEA_CNT_W-1:0] regs_bad_q;

  // ---------------------------------------------------------------- decode
  wire                              regs_setup;
  wire                              regs_access;
  wire    [            REGS_DW-1:0] regs_wmask;
  wire                              regs_aligned;
  wire                              regs_hit_id;
  wire                              regs_hit_ctrl;
  wire                              regs_hit_tap_base;
  wire                              regs_hit_tap_stride;
  wire                              regs_hit_tap_chans;
  wire                              regs_hit_status;
  wire                              regs_hit_irq_en;
  wire                              regs_hit_live;
  wire                              regs_hit_tap_cnt;
  wire                              regs_hit_hi;
  wire                              regs_hit_cnt;
  wire                              regs_hit_levels;
  wire                              regs_hit_maxclr;
  wire                              regs_hit_band;
  wire                              regs_hit_tap_cfg;
  wire                              regs_mapped;
  wire    [           BEA_CH_W-1:0] regs_perch_idx;
  wire    [            BEA_NCH-1:0] regs_perch_sel;
  wire                              regs_band_is_cfg;
  reg     [           REGS_H_N-1:0] regs_hit_q;  // decoded address flags, REGS_H_*
  reg     [            BEA_NCH-1:0] regs_perch_oh_q;  // channel of a per-channel register, one-hot
  reg                               regs_busy_q;  // access phase of a transfer
  integer                           perch;
  integer                           perch_oh;  // its own index: one loop variable per process
  wire                              regs_band_value;  // ENERGY, AVG or MAX (read-only)
  wire                              regs_err_unmapped;
  wire                              regs_err_read_only;
  wire                              regs_err_locked;
  wire                              regs_err_range;
  wire                              regs_err;
  wire                              regs_wr;
  wire                              regs_rd_judged;
  // ---------------------------------------------------------------- words
  wire    [            REGS_DW-1:0] regs_ctrl_w;
  wire    [            REGS_DW-1:0] regs_tap_base_w;
  wire    [            REGS_DW-1:0] regs_tap_stride_w;
  wire    [            REGS_DW-1:0] regs_tap_chans_w;
  wire    [            REGS_DW-1:0] regs_status_w;
  wire    [            REGS_DW-1:0] regs_irq_en_w;
  wire    [            REGS_DW-1:0] regs_live_w;
  wire    [            REGS_DW-1:0] regs_tap_cnt_w;
  wire    [            REGS_DW-1:0] regs_hi_w;
  reg     [            REGS_DW-1:0] regs_cnt_w;
  reg     [            REGS_DW-1:0] regs_levels_w;
  wire    [            BEA_E_W-1:0] regs_value;  // ENERGY, AVG or MAX as read (0 unless PRIMED)
  wire    [            REGS_DW-1:0] regs_band_w;
  wire    [            REGS_DW-1:0] regs_rd_word;
  // verilator lint_off UNUSEDSIGNAL
  // reserved bits of a merged word are not stored
  wire    [            REGS_DW-1:0] regs_w1c;
  wire    [            REGS_DW-1:0] regs_ctrl_new;
  wire    [            REGS_DW-1:0] regs_tap_base_new;
  wire    [            REGS_DW-1:0] regs_tap_stride_new;
  wire    [            REGS_DW-1:0] regs_tap_chans_new;
  wire    [            REGS_DW-1:0] regs_irq_en_new;
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_off UNUSEDSIGNAL
  // only the debounce counts of a merged BAND word are range-checked
  wire    [            REGS_DW-1:0] regs_band_new;
  // verilator lint_on UNUSEDSIGNAL
  reg     [            REGS_DW-1:0] regs_old_q;  // band word read in the first access cycle
  wire    [           BEA_ST_W-1:0] regs_status_set;
  wire    [            BEA_NCH-1:0] regs_bad_set;

  // A transfer is a setup cycle and two access cycles: the first (PREADY 0) decodes the
  // address registered at the end of setup, the second (PREADY 1) ends the transfer.
  assign regs_setup = PSEL && !PENABLE;
  assign regs_access = PSEL && PENABLE && !regs_ready_q;
  assign regs_wmask = {
    {8{regs_strb_q[3]}}, {8{regs_strb_q[2]}}, {8{regs_strb_q[1]}}, {8{regs_strb_q[0]}}
  };

  // The address is decoded at the end of setup into flags (REGS_H_*); in the access phase each
  // flag is used through a gate with regs_busy_q, never as a flop driving the read and write
  // muxes directly.
  assign regs_aligned = regs_busy_q && regs_hit_q[REGS_H_ALIGNED];
  assign regs_hit_id = regs_busy_q && regs_hit_q[REGS_H_ID];
  assign regs_hit_ctrl = regs_busy_q && regs_hit_q[REGS_H_CTRL];
  assign regs_hit_tap_base = regs_busy_q && regs_hit_q[REGS_H_TAP_BASE];
  assign regs_hit_tap_stride = regs_busy_q && regs_hit_q[REGS_H_TAP_STRIDE];
  assign regs_hit_tap_chans = regs_busy_q && regs_hit_q[REGS_H_TAP_CHANS];
  assign regs_hit_status = regs_busy_q && regs_hit_q[REGS_H_STATUS];
  assign regs_hit_irq_en = regs_busy_q && regs_hit_q[REGS_H_IRQ_EN];
  assign regs_hit_live = regs_busy_q && regs_hit_q[REGS_H_LIVE];
  assign regs_hit_tap_cnt = regs_busy_q && regs_hit_q[REGS_H_TAP_CNT];
  assign regs_hit_hi = regs_busy_q && regs_hit_q[REGS_H_HI];
  assign regs_hit_cnt = regs_busy_q && regs_hit_q[REGS_H_CNT];
  assign regs_hit_levels = regs_busy_q && regs_hit_q[REGS_H_LEVELS];
  assign regs_hit_maxclr = regs_busy_q && regs_hit_q[REGS_H_MAXCLR];
  assign regs_hit_band = regs_busy_q && regs_hit_q[REGS_H_BAND];
  assign regs_band_value = regs_busy_q && regs_hit_q[REGS_H_VALUE];
  assign regs_band_is_cfg = regs_busy_q && regs_hit_q[REGS_H_BAND_CFG];
  assign regs_hit_tap_cfg = regs_hit_tap_base || regs_hit_tap_stride || regs_hit_tap_chans;
  assign regs_mapped = regs_hit_id || regs_hit_ctrl || regs_hit_tap_cfg || regs_hit_status
      || regs_hit_irq_en || regs_hit_live || regs_hit_tap_cnt || regs_hit_hi || regs_hit_cnt
      || regs_hit_levels || regs_hit_maxclr || regs_hit_band;
  assign regs_perch_idx = regs_addr_q[4:2];
  assign regs_perch_sel = {BEA_NCH{regs_busy_q}} & regs_perch_oh_q;
  assign regs_band_chan = regs_addr_q[10:8];
  assign regs_band_idx = regs_addr_q[7:5];

  // Range checks look at the fields as they would be after the write (unstrobed lanes kept).
  assign regs_tap_chans_new = (regs_tap_chans_w & ~regs_wmask) | (regs_wdata_q & regs_wmask);
  assign regs_band_new = (mem_apb_rd_data[REGS_DW-1:0] & ~regs_wmask) | (regs_wdata_q & regs_wmask);

  assign regs_err_unmapped = !regs_aligned || !regs_mapped;
  assign regs_err_read_only = regs_write_q && (regs_hit_id || regs_hit_live || regs_hit_hi
      || regs_hit_levels || (regs_hit_band && regs_band_value));
  assign regs_err_locked = regs_write_q && ((regs_hit_band && !regs_band_value
      && regs_en[regs_band_chan]) || (regs_hit_tap_cfg && regs_tap_en));
  assign regs_err_range = regs_write_q && ((regs_hit_tap_chans
      && ((regs_tap_chans_new[BEA_CHANS_W-1:0] == {BEA_CHANS_W{1'b0}})
      || (regs_tap_chans_new[BEA_CHANS_W-1:0] > REGS_CHANS_MAX)))
      || (regs_band_is_cfg
      && ((regs_band_new[BEA_F_W_NSET_LSB+:BEA_DEB_W] == REGS_DEB_ZERO)
      || (regs_band_new[BEA_F_W_NCLR_LSB+:BEA_DEB_W] == REGS_DEB_ZERO)
      || (regs_band_new[BEA_F_A_NSET_LSB+:BEA_DEB_W] == REGS_DEB_ZERO)
      || (regs_band_new[BEA_F_A_NCLR_LSB+:BEA_DEB_W] == REGS_DEB_ZERO))));
  assign regs_err = regs_err_unmapped || regs_err_read_only || regs_err_locked || regs_err_range;

  // The first access cycle judges the transfer; a write acts at the edge that ends the access
  // phase (the second access cycle), and only without an error.
  assign regs_wr = regs_wr_go_q;
  assign regs_rd_judged = regs_access && !regs_write_q && !regs_err;

  // ---------------------------------------------------------------- read words
  assign regs_ctrl_w = ({{REGS_DW - BEA_NCH{1'b0}}, regs_en} << BEA_F_EN_LSB)
      | ({{REGS_DW - BEA_NCH{1'b0}}, regs_src} << BEA_F_SRC_LSB)
      | ({{REGS_DW - 1{1'b0}}, regs_tap_en} << BEA_F_TAP_EN);
  assign regs_tap_base_w = {regs_tap_base, {BEA_SLOT_LSB{1'b0}}};
  assign regs_tap_stride_w = {regs_tap_stride, {BEA_SLOT_LSB{1'b0}}};
  assign regs_tap_chans_w = {{REGS_DW - BEA_CHANS_W{1'b0}}, regs_tap_chans};
  assign regs_status_w = {{REGS_DW - BEA_ST_W{1'b0}}, regs_status_q};
  assign regs_irq_en_w = {{REGS_DW - BEA_ST_W{1'b0}}, regs_irq_en_q};
  assign regs_live_w = ({{REGS_DW - BEA_NCH{1'b0}}, lvl_pin_warn_q} << BEA_F_LIVE_WARN_LSB)
      | ({{REGS_DW - BEA_NCH{1'b0}}, lvl_pin_alarm_q} << BEA_F_LIVE_ALARM_LSB);
  assign regs_tap_cnt_w = ({{REGS_DW - BEA_F_CNT_OUTSIDE_W{1'b0}}, regs_outside_cnt_q}
      << BEA_F_CNT_OUTSIDE_LSB)
      | ({{REGS_DW - BEA_F_CNT_OVERLAP_W{1'b0}}, regs_overlap_cnt_q} << BEA_F_CNT_OVERLAP_LSB)
      | ({{REGS_DW - BEA_F_CNT_STRAY_W{1'b0}}, regs_stray_cnt_q} << BEA_F_CNT_STRAY_LSB);
  assign regs_hi_w = {{REGS_DW - BEA_HI_W{1'b0}}, regs_hi_q};
  always @(*) begin
    regs_cnt_w = REGS_ZERO;
    regs_levels_w = REGS_ZERO;
    for (perch = 0; perch < BEA_NCH; perch = perch + 1) begin
      regs_cnt_w = regs_cnt_w | ({REGS_DW{regs_perch_sel[perch]}}
          & {regs_bad_q[perch*BEA_CNT_W+:BEA_CNT_W], regs_frames_q[perch*BEA_CNT_W+:BEA_CNT_W]});
      regs_levels_w = regs_levels_w | ({REGS_DW{regs_perch_sel[perch]}}
          & {{REGS_DW - 2 * BEA_NBAND{1'b0}}, lvl_alarm_q[perch*BEA_NBAND+:BEA_NBAND],
             lvl_warn_q[perch*BEA_NBAND+:BEA_NBAND]});
    end
  end

  // ENERGY, AVG and MAX read 0 until PRIMED, MAX also while its clear is pending.
  assign regs_value = (avg_primed_q[regs_band_chan] && !((regs_mem_reg_q == BEA_R_MAX)
      && avg_clr_q[{regs_band_chan, regs_band_idx}])) ? mem_apb_rd_data : {BEA_E_W{1'b0}};
  assign regs_band_w = regs_band_value ? regs_value[REGS_DW-1:0] : mem_apb_rd_data[REGS_DW-1:0];

  // MAXCLR reads 0.
  assign regs_rd_word = (regs_hit_id ? BEA_ID_VALUE : REGS_ZERO)
      | (regs_hit_ctrl ? regs_ctrl_w : REGS_ZERO)
      | (regs_hit_tap_base ? regs_tap_base_w : REGS_ZERO)
      | (regs_hit_tap_stride ? regs_tap_stride_w : REGS_ZERO)
      | (regs_hit_tap_chans ? regs_tap_chans_w : REGS_ZERO)
      | (regs_hit_status ? regs_status_w : REGS_ZERO)
      | (regs_hit_irq_en ? regs_irq_en_w : REGS_ZERO)
      | (regs_hit_live ? regs_live_w : REGS_ZERO)
      | (regs_hit_tap_cnt ? regs_tap_cnt_w : REGS_ZERO)
      | (regs_hit_hi ? regs_hi_w : REGS_ZERO)
      | (regs_hit_cnt ? regs_cnt_w : REGS_ZERO)
      | (regs_hit_levels ? regs_levels_w : REGS_ZERO)
      | (regs_hit_band ? regs_band_w : REGS_ZERO);

  // ---------------------------------------------------------------- write data
  assign regs_ctrl_new = (regs_ctrl_w & ~regs_wmask) | (regs_wdata_q & regs_wmask);
  assign regs_tap_base_new = (regs_tap_base_w & ~regs_wmask) | (regs_wdata_q & regs_wmask);
  assign regs_tap_stride_new = (regs_tap_stride_w & ~regs_wmask) | (regs_wdata_q & regs_wmask);
  assign regs_irq_en_new = (regs_irq_en_w & ~regs_wmask) | (regs_wdata_q & regs_wmask);
  assign regs_w1c = regs_wdata_q & regs_wmask;

  assign regs_mem_wr_en = regs_wr && regs_hit_band;
  // The write takes the old word registered in the first access cycle (BAND and thresholds
  // change only by this write), so that the read network is not in front of the write fanout.
  assign regs_mem_wr_data = (regs_old_q & ~regs_wmask) | (regs_wdata_q & regs_wmask);
  assign regs_maxclr_wr = regs_wr && regs_hit_maxclr;
  assign regs_maxclr_chan = regs_perch_idx;
  assign regs_maxclr_mask = regs_w1c[BEA_NBAND-1:0];

  // ---------------------------------------------------------------- APB response
  // The end of setup registers the address, data and strobes (stable through the access phase)
  // and the one-hot band word select. PRDATA and PSLVERR are loaded at the end of the first
  // access cycle and cleared at the end of the second; writes and errors return zero data. A
  // read of ENERGY, AVG or MAX loads HI.
  integer word;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_addr_q     <= {BEA_APB_AW - 3{1'b0}};
      regs_write_q    <= 1'b0;
      regs_wdata_q    <= REGS_ZERO;
      regs_strb_q     <= 4'd0;
      regs_mem_word_q <= {BEA_NBANDS_ALL{1'b0}};
      regs_mem_reg_q  <= {BEA_A_REG_W{1'b0}};
      regs_hit_q      <= {REGS_H_N{1'b0}};
      regs_perch_oh_q <= {BEA_NCH{1'b0}};
    end else if (regs_setup) begin
      regs_addr_q    <= PADDR[BEA_APB_AW-2:2];
      regs_write_q   <= PWRITE;
      regs_wdata_q   <= PWDATA;
      regs_strb_q    <= PSTRB;
      regs_mem_reg_q <= PADDR[BEA_A_REG_W+1:2];
      regs_hit_q[REGS_H_ALIGNED] <= (PADDR[1:0] == 2'b00);
      regs_hit_q[REGS_H_ID] <= (PADDR == BEA_A_ID);
      regs_hit_q[REGS_H_CTRL] <= (PADDR == BEA_A_CTRL);
      regs_hit_q[REGS_H_TAP_BASE] <= (PADDR == BEA_A_TAP_BASE);
      regs_hit_q[REGS_H_TAP_STRIDE] <= (PADDR == BEA_A_TAP_STRIDE);
      regs_hit_q[REGS_H_TAP_CHANS] <= (PADDR == BEA_A_TAP_CHANS);
      regs_hit_q[REGS_H_STATUS] <= (PADDR == BEA_A_STATUS);
      regs_hit_q[REGS_H_IRQ_EN] <= (PADDR == BEA_A_IRQ_EN);
      regs_hit_q[REGS_H_LIVE] <= (PADDR == BEA_A_LIVE);
      regs_hit_q[REGS_H_TAP_CNT] <= (PADDR == BEA_A_TAP_CNT);
      regs_hit_q[REGS_H_HI] <= (PADDR == BEA_A_HI);
      // The per-channel groups and band blocks start at multiples of their size, so the
      // channel, band and register numbers are address bits.
      regs_hit_q[REGS_H_CNT] <= (PADDR[11:5] == REGS_PERCH_CNT);
      regs_hit_q[REGS_H_LEVELS] <= (PADDR[11:5] == REGS_PERCH_LEVELS);
      regs_hit_q[REGS_H_MAXCLR] <= (PADDR[11:5] == REGS_PERCH_MAXCLR);
      regs_hit_q[REGS_H_BAND] <= PADDR[BEA_APB_AW-1];
      regs_hit_q[REGS_H_VALUE] <= PADDR[BEA_APB_AW-1] && (PADDR[4:2] >= BEA_R_ENERGY);
      regs_hit_q[REGS_H_BAND_CFG] <= PADDR[BEA_APB_AW-1] && (PADDR[4:2] == BEA_R_BAND);
      for (perch_oh = 0; perch_oh < BEA_NCH; perch_oh = perch_oh + 1) begin
        regs_perch_oh_q[perch_oh] <= (PADDR[4:2] == perch_oh[BEA_CH_W-1:0]);
      end
      for (word = 0; word < BEA_NBANDS_ALL; word = word + 1) begin
        regs_mem_word_q[word] <= PADDR[BEA_APB_AW-1] && (PADDR[10:5] == word[5:0]);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_prdata_q  <= REGS_ZERO;
      regs_pslverr_q <= 1'b0;
      regs_ready_q   <= 1'b0;
      regs_wr_go_q   <= 1'b0;
      regs_busy_q    <= 1'b0;
      regs_hi_q      <= {BEA_HI_W{1'b0}};
      regs_old_q     <= REGS_ZERO;
    end else begin
      regs_prdata_q  <= regs_rd_judged ? regs_rd_word : REGS_ZERO;
      regs_pslverr_q <= regs_access && regs_err;
      regs_ready_q   <= regs_access;
      // busy from the end of setup to the end of the access phase
      regs_busy_q    <= regs_setup || (regs_busy_q && !regs_ready_q);
      regs_wr_go_q   <= regs_access && regs_write_q && !regs_err;
      if (regs_access) begin
        regs_old_q <= mem_apb_rd_data[REGS_DW-1:0];
      end
      if (regs_rd_judged && regs_hit_band && regs_band_value) begin
        regs_hi_q <= regs_value[BEA_E_W-1:REGS_DW];
      end
    end
  end

  assign PRDATA  = regs_prdata_q;
  assign PSLVERR = regs_pslverr_q;
  assign PREADY  = regs_ready_q;

  // ---------------------------------------------------------------- settings
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_en         <= BEA_R_CTRL_RST[BEA_F_EN_LSB+:BEA_NCH];
      regs_src        <= BEA_R_CTRL_RST[BEA_F_SRC_LSB+:BEA_NCH];
      regs_tap_en     <= BEA_R_CTRL_RST[BEA_F_TAP_EN];
      regs_tap_base   <= {BEA_SLOT_W{1'b0}};
      regs_tap_stride <= {BEA_SLOT_W{1'b0}};
      regs_tap_chans  <= BEA_R_TAP_CHANS_RST[BEA_CHANS_W-1:0];
      regs_irq_en_q   <= {BEA_ST_W{1'b0}};
    end else begin
      if (regs_wr && regs_hit_ctrl) begin
        regs_en     <= regs_ctrl_new[BEA_F_EN_LSB+:BEA_NCH];
        regs_src    <= regs_ctrl_new[BEA_F_SRC_LSB+:BEA_NCH];
        regs_tap_en <= regs_ctrl_new[BEA_F_TAP_EN];
      end
      if (regs_wr && regs_hit_tap_base) begin
        regs_tap_base <= regs_tap_base_new[REGS_DW-1:BEA_SLOT_LSB];
      end
      if (regs_wr && regs_hit_tap_stride) begin
        regs_tap_stride <= regs_tap_stride_new[REGS_DW-1:BEA_SLOT_LSB];
      end
      if (regs_wr && regs_hit_tap_chans) begin
        regs_tap_chans <= regs_tap_chans_new[BEA_CHANS_W-1:0];
      end
      if (regs_wr && regs_hit_irq_en) begin
        regs_irq_en_q <= regs_irq_en_new[BEA_ST_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------- status, counters, interrupt
  genvar ch;
  generate
    for (ch = 0; ch < BEA_NCH; ch = ch + 1) begin : g_ch
      wire regs_dec_ch;
      wire regs_cnt_clr;
      assign regs_dec_ch = lvl_dec_valid_q && (lvl_dec_chan_q == ch);
      assign regs_bad_set[ch] = regs_dec_ch && lvl_dec_bad_q;
      assign regs_cnt_clr = regs_wr && regs_hit_cnt && regs_perch_sel[ch];
      // A count at the edge of the clearing write counts after the clear.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          regs_frames_q[ch*BEA_CNT_W+:BEA_CNT_W] <= {BEA_CNT_W{1'b0}};
          regs_bad_q[ch*BEA_CNT_W+:BEA_CNT_W] <= {BEA_CNT_W{1'b0}};
        end else begin
          if (regs_dec_ch && !lvl_dec_bad_q) begin
            regs_frames_q[ch*BEA_CNT_W+:BEA_CNT_W] <= regs_cnt_clr ? {{BEA_CNT_W - 1{1'b0}}, 1'b1}
                : regs_frames_q[ch*BEA_CNT_W+:BEA_CNT_W] + 1'b1;
          end else if (regs_cnt_clr) begin
            regs_frames_q[ch*BEA_CNT_W+:BEA_CNT_W] <= {BEA_CNT_W{1'b0}};
          end
          if (regs_bad_set[ch]) begin
            if (regs_cnt_clr) begin
              regs_bad_q[ch*BEA_CNT_W+:BEA_CNT_W] <= {{BEA_CNT_W - 1{1'b0}}, 1'b1};
            end else if (regs_bad_q[ch*BEA_CNT_W+:BEA_CNT_W] != REGS_CNT_MAX) begin
              regs_bad_q[ch*BEA_CNT_W+:BEA_CNT_W] <= regs_bad_q[ch*BEA_CNT_W+:BEA_CNT_W] + 1'b1;
            end
          end else if (regs_cnt_clr) begin
            regs_bad_q[ch*BEA_CNT_W+:BEA_CNT_W] <= {BEA_CNT_W{1'b0}};
          end
        end
      end
    end
  endgenerate

  assign regs_status_set = ({{BEA_ST_W - BEA_NCH{1'b0}}, lvl_pin_warn_q & ~regs_warn_prev_q}
      << BEA_F_ST_WARN_LSB)
      | ({{BEA_ST_W - BEA_NCH{1'b0}}, lvl_pin_alarm_q & ~regs_alarm_prev_q} << BEA_F_ST_ALARM_LSB)
      | ({{BEA_ST_W - BEA_NCH{1'b0}}, regs_bad_set} << BEA_F_ST_BAD_LSB)
      | ({{BEA_ST_W - 1{1'b0}}, in_seq_err_q} << BEA_F_ST_SEQ)
      | ({{BEA_ST_W - 1{1'b0}}, tap_outside_q} << BEA_F_ST_OUTSIDE)
      | ({{BEA_ST_W - 1{1'b0}}, tap_overlap_q} << BEA_F_ST_OVERLAP)
      | ({{BEA_ST_W - 1{1'b0}}, tap_stray_q} << BEA_F_ST_STRAY);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_status_q      <= {BEA_ST_W{1'b0}};
      regs_warn_prev_q   <= {BEA_NCH{1'b0}};
      regs_alarm_prev_q  <= {BEA_NCH{1'b0}};
      regs_outside_cnt_q <= {BEA_F_CNT_OUTSIDE_W{1'b0}};
      regs_overlap_cnt_q <= {BEA_F_CNT_OVERLAP_W{1'b0}};
      regs_stray_cnt_q   <= {BEA_F_CNT_STRAY_W{1'b0}};
      regs_irq_q         <= 1'b0;
    end else begin
      // A status bit that sets in the edge of its clearing write stays set.
      regs_status_q <= (regs_status_q & ~((regs_wr && regs_hit_status)
          ? regs_w1c[BEA_ST_W-1:0] : {BEA_ST_W{1'b0}})) | regs_status_set;
      regs_warn_prev_q <= lvl_pin_warn_q;
      regs_alarm_prev_q <= lvl_pin_alarm_q;
      if (regs_wr && regs_hit_tap_cnt) begin
        regs_outside_cnt_q <= {{BEA_F_CNT_OUTSIDE_W - 1{1'b0}}, tap_outside_q};
        regs_overlap_cnt_q <= {{BEA_F_CNT_OVERLAP_W - 1{1'b0}}, tap_overlap_q};
        regs_stray_cnt_q   <= {{BEA_F_CNT_STRAY_W - 1{1'b0}}, tap_stray_q};
      end else begin
        if (tap_outside_q && (regs_outside_cnt_q != REGS_CNT_MAX)) begin
          regs_outside_cnt_q <= regs_outside_cnt_q + 1'b1;
        end
        if (tap_overlap_q && (regs_overlap_cnt_q != REGS_CNT8_MAX)) begin
          regs_overlap_cnt_q <= regs_overlap_cnt_q + 1'b1;
        end
        if (tap_stray_q && (regs_stray_cnt_q != REGS_CNT8_MAX)) begin
          regs_stray_cnt_q <= regs_stray_cnt_q + 1'b1;
        end
      end
      regs_irq_q <= |(regs_status_q & regs_irq_en_q);
    end
  end

endmodule
