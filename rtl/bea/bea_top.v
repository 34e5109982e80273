// Band-energy alarm top (band-energy alarm specification, sections 1 to 3 and 10.1): pins,
// reset synchronizer, the two sources with their band sums, the source select of the frame
// results and the shared decision pipeline with its storage and register bank.
module bea_top (
    input  wire        clk,
    input  wire        rst_n,
    // bin stream
    input  wire        bea_in_valid,
    output wire        bea_in_ready,
    input  wire [15:0] bea_in_bin,
    input  wire [ 4:0] bea_in_index,
    input  wire [ 2:0] bea_in_chan,
    input  wire        bea_in_last,
    input  wire        bea_in_bad,
    // engine write channels, observed
    input  wire [31:0] tap_awaddr,
    input  wire [ 7:0] tap_awlen,
    input  wire [ 2:0] tap_awsize,
    input  wire [ 1:0] tap_awburst,
    input  wire [ 3:0] tap_awid,
    input  wire        tap_awvalid,
    input  wire        tap_awready,
    input  wire [31:0] tap_wdata,
    input  wire [ 3:0] tap_wstrb,
    input  wire        tap_wlast,
    input  wire        tap_wvalid,
    input  wire        tap_wready,
    input  wire [ 1:0] tap_bresp,
    input  wire [ 3:0] tap_bid,
    input  wire        tap_bvalid,
    input  wire        tap_bready,
    // APB4 slave
    input  wire        PSEL,
    input  wire        PENABLE,
    input  wire        PWRITE,
    input  wire [11:0] PADDR,
    input  wire [31:0] PWDATA,
    input  wire [ 3:0] PSTRB,
    input  wire [ 2:0] PPROT,
    output wire [31:0] PRDATA,
    output wire        PREADY,
    output wire        PSLVERR,
    // levels, decision strobe, interrupt
    output wire [ 7:0] bea_warn,
    output wire [ 7:0] bea_alarm,
    output wire        bea_dec_valid,
    output wire [ 2:0] bea_dec_chan,
    output wire        bea_dec_bad,
    output wire        bea_irq
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "bea_defs.vh"
  // verilator lint_on UNUSEDPARAM

  // ---------------------------------------------------------------- wires
  wire                        rsync_rst_n;
  // bea_regs
  wire [         BEA_NCH-1:0] regs_en;
  wire [         BEA_NCH-1:0] regs_src;
  wire                        regs_tap_en;
  wire [      BEA_SLOT_W-1:0] regs_tap_base;
  wire [      BEA_SLOT_W-1:0] regs_tap_stride;
  wire [     BEA_CHANS_W-1:0] regs_tap_chans;
  wire                        regs_mem_wr_en;
  wire [  BEA_NBANDS_ALL-1:0] regs_mem_word_q;
  wire [     BEA_A_REG_W-1:0] regs_mem_reg_q;
  wire [      BEA_APB_DW-1:0] regs_mem_wr_data;
  wire                        regs_maxclr_wr;
  wire [        BEA_CH_W-1:0] regs_maxclr_chan;
  wire [       BEA_NBAND-1:0] regs_maxclr_mask;
  wire                        regs_irq_q;
  // bea_in
  wire                        in_tok_valid_q;
  wire                        in_tok_close_q;
  wire [      BEA_PAIR_W-1:0] in_tok_idx_q;
  wire [       BEA_BIN_W-1:0] in_tok_x0_q;
  wire [       BEA_BIN_W-1:0] in_tok_x1_q;
  wire [        BEA_CH_W-1:0] in_tok_chan_q;
  wire                        in_tok_bad_q;
  wire                        in_tok_ok_q;
  wire                        in_seq_err_q;
  // bea_axitap
  wire                        tap_b_hs;
  wire                        tap_tok_valid_q;
  wire                        tap_tok_close_q;
  wire [      BEA_PAIR_W-1:0] tap_tok_idx_q;
  wire [       BEA_BIN_W-1:0] tap_tok_x0_q;
  wire [       BEA_BIN_W-1:0] tap_tok_x1_q;
  wire [        BEA_CH_W-1:0] tap_tok_chan_q;
  wire                        tap_tok_bad_q;
  wire                        tap_tok_ok_q;
  wire                        tap_outside_q;
  wire                        tap_overlap_q;
  wire                        tap_stray_q;
  // bea_energy, both instances
  wire                        en_in_res_valid_q;
  wire [        BEA_CH_W-1:0] en_in_res_chan_q;
  wire                        en_in_res_bad_q;
  wire [  BEA_NBANDS_ALL-1:0] en_in_res_row_q;
  wire [     BEA_ROW_E_W-1:0] en_in_res_energy_q;
  wire                        en_tap_res_valid_q;
  wire [        BEA_CH_W-1:0] en_tap_res_chan_q;
  wire                        en_tap_res_bad_q;
  wire [  BEA_NBANDS_ALL-1:0] en_tap_res_row_q;
  wire [     BEA_ROW_E_W-1:0] en_tap_res_energy_q;
  // source select
  wire [  BEA_NBANDS_ALL-1:0] top_frm_row;
  wire                        top_frm_valid;
  wire [        BEA_CH_W-1:0] top_frm_chan;
  wire                        top_frm_bad;
  wire [     BEA_ROW_E_W-1:0] top_frm_energy;
  // bea_avg
  wire [  BEA_NBANDS_ALL-1:0] avg_wr_sel;
  wire [2*BEA_NBANDS_ALL-1:0] avg_out_sel;
  wire [     BEA_ROW_E_W-1:0] avg_wr_e;
  wire [     BEA_ROW_E_W-1:0] avg_wr_avg;
  wire [     BEA_ROW_E_W-1:0] avg_wr_max;
  wire [         BEA_NCH-1:0] avg_primed_q;
  wire [  BEA_NBANDS_ALL-1:0] avg_clr_q;
  wire                        avg_out_valid_q;
  wire [        BEA_CH_W-1:0] avg_out_chan_q;
  wire                        avg_out_bad_q;
  wire [     BEA_ROW_E_W-1:0] avg_out_avg_q;
  // bea_level
  wire [  BEA_NBANDS_ALL-1:0] lvl_warn_q;
  wire [  BEA_NBANDS_ALL-1:0] lvl_alarm_q;
  wire [         BEA_NCH-1:0] lvl_pin_warn_q;
  wire [         BEA_NCH-1:0] lvl_pin_alarm_q;
  wire                        lvl_dec_valid_q;
  wire [        BEA_CH_W-1:0] lvl_dec_chan_q;
  wire                        lvl_dec_bad_q;
  // bea_mem
  wire [         BEA_E_W-1:0] mem_apb_rd_data;
  wire [   BEA_CFG_ALL_W-1:0] mem_band_cfg;
  wire [     BEA_ROW_E_W-1:0] mem_avg_row;
  wire [     BEA_ROW_E_W-1:0] mem_max_row;
  wire [   BEA_ROW_THR_W-1:0] mem_warn_row;
  wire [   BEA_ROW_THR_W-1:0] mem_alarm_row;

  // ---------------------------------------------------------------- reset
  bea_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_n      (rst_n),
      .rsync_rst_n(rsync_rst_n)
  );

  // ---------------------------------------------------------------- sources
  bea_in u_in (
      .clk           (clk),
      .rst_n         (rsync_rst_n),
      .bea_in_valid  (bea_in_valid),
      .bea_in_ready  (bea_in_ready),
      .bea_in_bin    (bea_in_bin),
      .bea_in_index  (bea_in_index),
      .bea_in_chan   (bea_in_chan),
      .bea_in_last   (bea_in_last),
      .bea_in_bad    (bea_in_bad),
      .tap_b_hs      (tap_b_hs),
      .regs_en       (regs_en),
      .regs_src      (regs_src),
      .in_tok_valid_q(in_tok_valid_q),
      .in_tok_close_q(in_tok_close_q),
      .in_tok_idx_q  (in_tok_idx_q),
      .in_tok_x0_q   (in_tok_x0_q),
      .in_tok_x1_q   (in_tok_x1_q),
      .in_tok_chan_q (in_tok_chan_q),
      .in_tok_bad_q  (in_tok_bad_q),
      .in_tok_ok_q   (in_tok_ok_q),
      .in_seq_err_q  (in_seq_err_q)
  );

  bea_axitap u_axitap (
      .clk            (clk),
      .rst_n          (rsync_rst_n),
      .tap_awaddr     (tap_awaddr),
      .tap_awlen      (tap_awlen),
      .tap_awsize     (tap_awsize),
      .tap_awburst    (tap_awburst),
      .tap_awid       (tap_awid),
      .tap_awvalid    (tap_awvalid),
      .tap_awready    (tap_awready),
      .tap_wdata      (tap_wdata),
      .tap_wstrb      (tap_wstrb),
      .tap_wlast      (tap_wlast),
      .tap_wvalid     (tap_wvalid),
      .tap_wready     (tap_wready),
      .tap_bresp      (tap_bresp),
      .tap_bid        (tap_bid),
      .tap_bvalid     (tap_bvalid),
      .tap_bready     (tap_bready),
      .regs_en        (regs_en),
      .regs_src       (regs_src),
      .regs_tap_en    (regs_tap_en),
      .regs_tap_base  (regs_tap_base),
      .regs_tap_stride(regs_tap_stride),
      .regs_tap_chans (regs_tap_chans),
      .tap_b_hs       (tap_b_hs),
      .tap_tok_valid_q(tap_tok_valid_q),
      .tap_tok_close_q(tap_tok_close_q),
      .tap_tok_idx_q  (tap_tok_idx_q),
      .tap_tok_x0_q   (tap_tok_x0_q),
      .tap_tok_x1_q   (tap_tok_x1_q),
      .tap_tok_chan_q (tap_tok_chan_q),
      .tap_tok_bad_q  (tap_tok_bad_q),
      .tap_tok_ok_q   (tap_tok_ok_q),
      .tap_outside_q  (tap_outside_q),
      .tap_overlap_q  (tap_overlap_q),
      .tap_stray_q    (tap_stray_q)
  );

  // ---------------------------------------------------------------- band sums
  bea_energy u_energy_in (
      .clk            (clk),
      .rst_n          (rsync_rst_n),
      .tok_valid      (in_tok_valid_q),
      .tok_close      (in_tok_close_q),
      .tok_idx        (in_tok_idx_q),
      .tok_x0         (in_tok_x0_q),
      .tok_x1         (in_tok_x1_q),
      .tok_chan       (in_tok_chan_q),
      .tok_bad        (in_tok_bad_q),
      .tok_ok         (in_tok_ok_q),
      .mem_band_cfg   (mem_band_cfg),
      .en_res_valid_q (en_in_res_valid_q),
      .en_res_chan_q  (en_in_res_chan_q),
      .en_res_bad_q   (en_in_res_bad_q),
      .en_res_energy_q(en_in_res_energy_q),
      .en_res_row_q   (en_in_res_row_q)
  );

  bea_energy u_energy_tap (
      .clk            (clk),
      .rst_n          (rsync_rst_n),
      .tok_valid      (tap_tok_valid_q),
      .tok_close      (tap_tok_close_q),
      .tok_idx        (tap_tok_idx_q),
      .tok_x0         (tap_tok_x0_q),
      .tok_x1         (tap_tok_x1_q),
      .tok_chan       (tap_tok_chan_q),
      .tok_bad        (tap_tok_bad_q),
      .tok_ok         (tap_tok_ok_q),
      .mem_band_cfg   (mem_band_cfg),
      .en_res_valid_q (en_tap_res_valid_q),
      .en_res_chan_q  (en_tap_res_chan_q),
      .en_res_bad_q   (en_tap_res_bad_q),
      .en_res_energy_q(en_tap_res_energy_q),
      .en_res_row_q   (en_tap_res_row_q)
  );

  // ---------------------------------------------------------------- source select
  // Each result is zero except in the cycle after a processed spectrum's close, and the two
  // never meet in one cycle (the stream pauses in the cycle after each B, sections 4.3 and 7):
  // the select is an OR.
  assign top_frm_valid  = en_in_res_valid_q || en_tap_res_valid_q;
  assign top_frm_chan   = en_in_res_chan_q | en_tap_res_chan_q;
  assign top_frm_bad    = en_in_res_bad_q || en_tap_res_bad_q;
  assign top_frm_energy = en_in_res_energy_q | en_tap_res_energy_q;
  assign top_frm_row    = en_in_res_row_q | en_tap_res_row_q;

  // ---------------------------------------------------------------- decision pipeline
  bea_avg u_avg (
      .clk             (clk),
      .rst_n           (rsync_rst_n),
      .top_frm_valid   (top_frm_valid),
      .top_frm_chan    (top_frm_chan),
      .top_frm_bad     (top_frm_bad),
      .top_frm_energy  (top_frm_energy),
      .top_frm_row     (top_frm_row),
      .regs_en         (regs_en),
      .regs_maxclr_wr  (regs_maxclr_wr),
      .regs_maxclr_chan(regs_maxclr_chan),
      .regs_maxclr_mask(regs_maxclr_mask),
      .mem_band_cfg    (mem_band_cfg),
      .mem_avg_row     (mem_avg_row),
      .mem_max_row     (mem_max_row),
      .avg_wr_sel      (avg_wr_sel),
      .avg_wr_e        (avg_wr_e),
      .avg_wr_avg      (avg_wr_avg),
      .avg_wr_max      (avg_wr_max),
      .avg_primed_q    (avg_primed_q),
      .avg_clr_q       (avg_clr_q),
      .avg_out_valid_q (avg_out_valid_q),
      .avg_out_chan_q  (avg_out_chan_q),
      .avg_out_bad_q   (avg_out_bad_q),
      .avg_out_avg_q   (avg_out_avg_q),
      .avg_out_sel     (avg_out_sel)
  );

  bea_level u_level (
      .clk            (clk),
      .rst_n          (rsync_rst_n),
      .avg_out_valid_q(avg_out_valid_q),
      .avg_out_chan_q (avg_out_chan_q),
      .avg_out_bad_q  (avg_out_bad_q),
      .avg_out_avg_q  (avg_out_avg_q),
      .regs_en        (regs_en),
      .mem_band_cfg   (mem_band_cfg),
      .mem_warn_row   (mem_warn_row),
      .mem_alarm_row  (mem_alarm_row),
      .lvl_warn_q     (lvl_warn_q),
      .lvl_alarm_q    (lvl_alarm_q),
      .lvl_pin_warn_q (lvl_pin_warn_q),
      .lvl_pin_alarm_q(lvl_pin_alarm_q),
      .lvl_dec_valid_q(lvl_dec_valid_q),
      .lvl_dec_chan_q (lvl_dec_chan_q),
      .lvl_dec_bad_q  (lvl_dec_bad_q)
  );

  bea_mem u_mem (
      .clk             (clk),
      .rst_n           (rsync_rst_n),
      .regs_mem_wr_en  (regs_mem_wr_en),
      .regs_mem_word_q (regs_mem_word_q),
      .regs_mem_reg_q  (regs_mem_reg_q),
      .regs_mem_wr_data(regs_mem_wr_data),
      .mem_apb_rd_data (mem_apb_rd_data),
      .mem_band_cfg    (mem_band_cfg),
      .top_frm_row     (top_frm_row),
      .mem_avg_row     (mem_avg_row),
      .mem_max_row     (mem_max_row),
      .avg_wr_sel      (avg_wr_sel),
      .avg_wr_e        (avg_wr_e),
      .avg_wr_avg      (avg_wr_avg),
      .avg_wr_max      (avg_wr_max),
      .avg_out_sel     (avg_out_sel),
      .mem_warn_row    (mem_warn_row),
      .mem_alarm_row   (mem_alarm_row)
  );

  // ---------------------------------------------------------------- register bank
  bea_regs u_regs (
      .clk             (clk),
      .rst_n           (rsync_rst_n),
      .PSEL            (PSEL),
      .PENABLE         (PENABLE),
      .PWRITE          (PWRITE),
      .PADDR           (PADDR),
      .PWDATA          (PWDATA),
      .PSTRB           (PSTRB),
      .PPROT           (PPROT),
      .PRDATA          (PRDATA),
      .PREADY          (PREADY),
      .PSLVERR         (PSLVERR),
      .mem_apb_rd_data (mem_apb_rd_data),
      .regs_mem_wr_en  (regs_mem_wr_en),
      .regs_mem_word_q (regs_mem_word_q),
      .regs_mem_reg_q  (regs_mem_reg_q),
      .regs_mem_wr_data(regs_mem_wr_data),
      .avg_primed_q    (avg_primed_q),
      .avg_clr_q       (avg_clr_q),
      .lvl_warn_q      (lvl_warn_q),
      .lvl_alarm_q     (lvl_alarm_q),
      .lvl_pin_warn_q  (lvl_pin_warn_q),
      .lvl_pin_alarm_q (lvl_pin_alarm_q),
      .lvl_dec_valid_q (lvl_dec_valid_q),
      .lvl_dec_chan_q  (lvl_dec_chan_q),
      .lvl_dec_bad_q   (lvl_dec_bad_q),
      .in_seq_err_q    (in_seq_err_q),
      .tap_outside_q   (tap_outside_q),
      .tap_overlap_q   (tap_overlap_q),
      .tap_stray_q     (tap_stray_q),
      .regs_irq_q      (regs_irq_q),
      .regs_maxclr_wr  (regs_maxclr_wr),
      .regs_maxclr_chan(regs_maxclr_chan),
      .regs_maxclr_mask(regs_maxclr_mask),
      .regs_en         (regs_en),
      .regs_src        (regs_src),
      .regs_tap_en     (regs_tap_en),
      .regs_tap_base   (regs_tap_base),
      .regs_tap_stride (regs_tap_stride),
      .regs_tap_chans  (regs_tap_chans)
  );

  // ---------------------------------------------------------------- outputs
  assign bea_warn      = lvl_pin_warn_q;
  assign bea_alarm     = lvl_pin_alarm_q;
  assign bea_dec_valid = lvl_dec_valid_q;
  assign bea_dec_chan  = lvl_dec_chan_q;
  assign bea_dec_bad   = lvl_dec_bad_q;
  assign bea_irq       = regs_irq_q;

endmodule
