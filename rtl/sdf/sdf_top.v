// Sigma-delta front end top level (sigma-delta front end specification, sections 1 to 3):
// pins, the synchronizers, one clock generator, eight Manchester decoder, capture, integrator,
// comparator, event filter and supervision channels, the shared comb engine, the output FIFO
// and the APB4 register bank.
module sdf_top (
    input  wire        clk,
    input  wire        rst_n,
    // modulators
    input  wire [ 7:0] sdf_mdat,
    input  wire [ 7:0] sdf_mclk_in,
    output wire        sdf_mclk_out,
    input  wire        sdf_sync_in,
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
    // sample stream
    output wire        sdf_out_valid,
    input  wire        sdf_out_ready,
    output wire [15:0] sdf_out_data,
    output wire [ 2:0] sdf_out_chan,
    output wire [ 2:0] sdf_out_flags,
    output wire        sdf_irq
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "sdf_defs.vh"
  // verilator lint_on UNUSEDPARAM

  wire                                 rsync_rst_n;
  wire [               SDF_SYNC_W-1:0] sync_q;
  wire [                  SDF_NCH-1:0] sync_mdat_q;
  wire [                  SDF_NCH-1:0] sync_mclk_q;
  wire                                 sync_pin_q;
  wire                                 clkgen_mclk_q;
  wire [                  SDF_NCH-1:0] clkgen_strobe_q;
  wire [                  SDF_NCH-1:0] mdec_take_q;
  wire [                  SDF_NCH-1:0] mdec_bit_q;
  wire [                  SDF_NCH-1:0] mdec_err_q;
  wire [                  SDF_NCH-1:0] cap_valid_q;
  wire [                  SDF_NCH-1:0] cap_bit_q;
  wire [                  SDF_NCH-1:0] integ_req_q;
  wire [        SDF_NCH*SDF_AGE_W-1:0] integ_age_q;
  wire [                  SDF_NCH-1:0] integ_bound_q;
  wire [     SDF_NCH*SDF_DF_ACC_W-1:0] integ_snap_q;
  wire [                  SDF_NCH-1:0] integ_newest_q;
  wire [                  SDF_NCH-1:0] integ_fresh_q;
  wire [                  SDF_NCH-1:0] integ_emit_q;
  wire [                  SDF_NCH-1:0] integ_first_q;
  wire [                  SDF_NCH-1:0] comb_ack;
  wire [                  SDF_NCH-1:0] comb_valid_q;
  wire [       SDF_NCH*SDF_DATA_W-1:0] comb_data_q;
  wire [                  SDF_NCH-1:0] comb_sat_q;
  wire [                  SDF_NCH-1:0] comb_first_q;
  wire [                  SDF_NCH-1:0] cmp_bound_q;
  wire [                  SDF_NCH-1:0] cmp_dec_q;
  wire [                  SDF_NCH-1:0] cmp_hi_over_q;
  wire [                  SDF_NCH-1:0] cmp_hi_under_q;
  wire [                  SDF_NCH-1:0] cmp_lo_over_q;
  wire [                  SDF_NCH-1:0] cmp_lo_under_q;
  wire [                  SDF_NCH-1:0] cmp_hi_q;
  wire [                  SDF_NCH-1:0] cmp_lo_q;
  wire [                  SDF_NCH-1:0] evf_hi;
  wire [                  SDF_NCH-1:0] evf_lo;
  wire [                  SDF_NCH-1:0] sup_loss_q;
  wire [                  SDF_NCH-1:0] sup_stuck_q;
  wire [                  SDF_NCH-1:0] sup_mderr_q;
  wire [                  SDF_NCH-1:0] fifo_drop_q;
  wire [           SDF_FIFO_LVL_W-1:0] fifo_level_q;
  wire [                  SDF_NCH-1:0] fifo_mem_wr_en;
  wire [      SDF_NCH*SDF_FIFO_AW-1:0] fifo_mem_wr_addr;
  wire [       SDF_NCH*SDF_WORD_W-1:0] fifo_mem_wr_data;
  wire [              SDF_FIFO_AW-1:0] fifo_mem_rd_addr;
  wire [               SDF_WORD_W-1:0] fmem_rd_data;
  wire                                 regs_irq_q;
  wire                                 regs_mclk_en;
  wire [           SDF_MCLK_DIV_W-1:0] regs_mclk_div;
  wire [                  SDF_NCH-1:0] regs_ch_en;
  wire [                  SDF_NCH-1:0] regs_df_run;
  wire [                  SDF_NCH-1:0] regs_cmp_run;
  wire [                  SDF_NCH-1:0] regs_sync_en;
  wire                                 regs_sync_pulse;
  wire [       SDF_NCH*SDF_MODE_W-1:0] regs_mode;
  wire [                  SDF_NCH-1:0] regs_ckpol;
  wire [       SDF_NCH*SDF_SDLY_W-1:0] regs_sdly;
  wire [       SDF_NCH*SDF_MPER_W-1:0] regs_mper;
  wire [   SDF_NCH*SDF_F_DF_ORD_W-1:0] regs_df_ord;
  wire [ SDF_NCH*SDF_F_DF_RATIO_W-1:0] regs_df_ratio_m1;
  wire [   SDF_NCH*SDF_DF_SHIFT_W-1:0] regs_df_shift;
  wire [     SDF_NCH*SDF_DF_OFS_W-1:0] regs_df_ofs;
  wire [  SDF_NCH*SDF_F_CMP_ORD_W-1:0] regs_cmp_ord;
  wire [SDF_NCH*SDF_F_CMP_RATIO_W-1:0] regs_cmp_ratio_m1;
  wire [       SDF_NCH*SDF_HYST_W-1:0] regs_cmp_hyst;
  wire [        SDF_NCH*SDF_THR_W-1:0] regs_thr_hi;
  wire [        SDF_NCH*SDF_THR_W-1:0] regs_thr_lo;
  wire [                  SDF_NCH-1:0] regs_evf_hi_en;
  wire [      SDF_NCH*SDF_EVF_F_W-1:0] regs_evf_hi_w_m1;
  wire [      SDF_NCH*SDF_EVF_F_W-1:0] regs_evf_hi_t_m1;
  wire [                  SDF_NCH-1:0] regs_evf_lo_en;
  wire [      SDF_NCH*SDF_EVF_F_W-1:0] regs_evf_lo_w_m1;
  wire [      SDF_NCH*SDF_EVF_F_W-1:0] regs_evf_lo_t_m1;
  wire [    SDF_NCH*SDF_TIMEOUT_W-1:0] regs_timeout;
  wire [      SDF_NCH*SDF_STUCK_W-1:0] regs_stuck_n;

  sdf_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_n      (rst_n),
      .rsync_rst_n(rsync_rst_n)
  );

  sdf_sync #(
      .WIDTH(SDF_SYNC_W)
  ) u_sync (
      .clk          (clk),
      .rst_n        (rsync_rst_n),
      .sync_async_in({sdf_sync_in, sdf_mclk_in, sdf_mdat}),
      .sync_q       (sync_q)
  );

  assign sync_mdat_q = sync_q[SDF_SYNC_MDAT_LSB+:SDF_NCH];
  assign sync_mclk_q = sync_q[SDF_SYNC_MCLK_LSB+:SDF_NCH];
  assign sync_pin_q  = sync_q[SDF_SYNC_PIN_BIT];

  sdf_clkgen u_clkgen (
      .clk            (clk),
      .rst_n          (rsync_rst_n),
      .regs_mclk_en   (regs_mclk_en),
      .regs_mclk_div  (regs_mclk_div),
      .regs_sdly      (regs_sdly),
      .clkgen_mclk_q  (clkgen_mclk_q),
      .clkgen_strobe_q(clkgen_strobe_q)
  );

  genvar ch;
  generate
    for (ch = 0; ch < SDF_NCH; ch = ch + 1) begin : g_ch
      sdf_mdec u_mdec (
          .clk        (clk),
          .rst_n      (rsync_rst_n),
          .regs_en    (regs_ch_en[ch]),
          .regs_mode  (regs_mode[ch*SDF_MODE_W+:SDF_MODE_W]),
          .regs_ckpol (regs_ckpol[ch]),
          .regs_mper  (regs_mper[ch*SDF_MPER_W+:SDF_MPER_W]),
          .sync_mdat_q(sync_mdat_q[ch]),
          .mdec_take_q(mdec_take_q[ch]),
          .mdec_bit_q (mdec_bit_q[ch]),
          .mdec_err_q (mdec_err_q[ch])
      );

      sdf_capture u_capture (
          .clk            (clk),
          .rst_n          (rsync_rst_n),
          .regs_en        (regs_ch_en[ch]),
          .regs_mode      (regs_mode[ch*SDF_MODE_W+:SDF_MODE_W]),
          .regs_ckpol     (regs_ckpol[ch]),
          .clkgen_strobe_q(clkgen_strobe_q[ch]),
          .sync_mdat_q    (sync_mdat_q[ch]),
          .sync_mclk_q    (sync_mclk_q[ch]),
          .mdec_take_q    (mdec_take_q[ch]),
          .mdec_bit_q     (mdec_bit_q[ch]),
          .cap_valid_q    (cap_valid_q[ch]),
          .cap_bit_q      (cap_bit_q[ch])
      );

      sdf_integ u_integ (
          .clk            (clk),
          .rst_n          (rsync_rst_n),
          .regs_run       (regs_df_run[ch]),
          .regs_sync_en   (regs_sync_en[ch]),
          .regs_sync_pulse(regs_sync_pulse),
          .regs_ord       (regs_df_ord[ch*SDF_F_DF_ORD_W+:SDF_F_DF_ORD_W]),
          .regs_ratio_m1  (regs_df_ratio_m1[ch*SDF_F_DF_RATIO_W+:SDF_F_DF_RATIO_W]),
          .cap_valid_q    (cap_valid_q[ch]),
          .cap_bit_q      (cap_bit_q[ch]),
          .comb_ack       (comb_ack[ch]),
          .integ_req_q    (integ_req_q[ch]),
          .integ_age_q    (integ_age_q[ch*SDF_AGE_W+:SDF_AGE_W]),
          .integ_snap_q   (integ_snap_q[ch*SDF_DF_ACC_W+:SDF_DF_ACC_W]),
          .integ_newest_q (integ_newest_q[ch]),
          .integ_fresh_q  (integ_fresh_q[ch]),
          .integ_emit_q   (integ_emit_q[ch]),
          .integ_first_q  (integ_first_q[ch]),
          .integ_bound_q  (integ_bound_q[ch])
      );

      sdf_cmp u_cmp (
          .clk           (clk),
          .rst_n         (rsync_rst_n),
          .regs_run      (regs_cmp_run[ch]),
          .regs_ord      (regs_cmp_ord[ch*SDF_F_CMP_ORD_W+:SDF_F_CMP_ORD_W]),
          .regs_ratio_m1 (regs_cmp_ratio_m1[ch*SDF_F_CMP_RATIO_W+:SDF_F_CMP_RATIO_W]),
          .regs_thr_hi   (regs_thr_hi[ch*SDF_THR_W+:SDF_THR_W]),
          .regs_thr_lo   (regs_thr_lo[ch*SDF_THR_W+:SDF_THR_W]),
          .regs_hyst     (regs_cmp_hyst[ch*SDF_HYST_W+:SDF_HYST_W]),
          .cap_valid_q   (cap_valid_q[ch]),
          .cap_bit_q     (cap_bit_q[ch]),
          .cmp_bound_q   (cmp_bound_q[ch]),
          .cmp_dec_q     (cmp_dec_q[ch]),
          .cmp_hi_over_q (cmp_hi_over_q[ch]),
          .cmp_hi_under_q(cmp_hi_under_q[ch]),
          .cmp_lo_over_q (cmp_lo_over_q[ch]),
          .cmp_lo_under_q(cmp_lo_under_q[ch]),
          .cmp_hi_q      (cmp_hi_q[ch]),
          .cmp_lo_q      (cmp_lo_q[ch])
      );

      sdf_evf u_evf_hi (
          .clk        (clk),
          .rst_n      (rsync_rst_n),
          .regs_run   (regs_cmp_run[ch]),
          .regs_vote  (regs_evf_hi_en[ch]),
          .regs_w_m1  (regs_evf_hi_w_m1[ch*SDF_EVF_F_W+:SDF_EVF_F_W]),
          .regs_t_m1  (regs_evf_hi_t_m1[ch*SDF_EVF_F_W+:SDF_EVF_F_W]),
          .cmp_dec_q  (cmp_dec_q[ch]),
          .cmp_over_q (cmp_hi_over_q[ch]),
          .cmp_under_q(cmp_hi_under_q[ch]),
          .cmp_flag_q (cmp_hi_q[ch]),
          .evf_flag   (evf_hi[ch])
      );

      sdf_evf u_evf_lo (
          .clk        (clk),
          .rst_n      (rsync_rst_n),
          .regs_run   (regs_cmp_run[ch]),
          .regs_vote  (regs_evf_lo_en[ch]),
          .regs_w_m1  (regs_evf_lo_w_m1[ch*SDF_EVF_F_W+:SDF_EVF_F_W]),
          .regs_t_m1  (regs_evf_lo_t_m1[ch*SDF_EVF_F_W+:SDF_EVF_F_W]),
          .cmp_dec_q  (cmp_dec_q[ch]),
          .cmp_over_q (cmp_lo_over_q[ch]),
          .cmp_under_q(cmp_lo_under_q[ch]),
          .cmp_flag_q (cmp_lo_q[ch]),
          .evf_flag   (evf_lo[ch])
      );

      sdf_supervise u_supervise (
          .clk         (clk),
          .rst_n       (rsync_rst_n),
          .regs_en     (regs_ch_en[ch]),
          .regs_timeout(regs_timeout[ch*SDF_TIMEOUT_W+:SDF_TIMEOUT_W]),
          .regs_stuck_n(regs_stuck_n[ch*SDF_STUCK_W+:SDF_STUCK_W]),
          .cap_valid_q (cap_valid_q[ch]),
          .cap_bit_q   (cap_bit_q[ch]),
          .mdec_err_q  (mdec_err_q[ch]),
          .sup_loss_q  (sup_loss_q[ch]),
          .sup_stuck_q (sup_stuck_q[ch]),
          .sup_mderr_q (sup_mderr_q[ch])
      );
    end
  endgenerate

  sdf_comb u_comb (
      .clk           (clk),
      .rst_n         (rsync_rst_n),
      .integ_req_q   (integ_req_q),
      .integ_age_q   (integ_age_q),
      .integ_snap_q  (integ_snap_q),
      .integ_newest_q(integ_newest_q),
      .integ_fresh_q (integ_fresh_q),
      .integ_emit_q  (integ_emit_q),
      .integ_first_q (integ_first_q),
      .regs_df_ord   (regs_df_ord),
      .regs_df_shift (regs_df_shift),
      .regs_df_ofs   (regs_df_ofs),
      .comb_ack      (comb_ack),
      .comb_valid_q  (comb_valid_q),
      .comb_data_q   (comb_data_q),
      .comb_sat_q    (comb_sat_q),
      .comb_first_q  (comb_first_q)
  );

  sdf_fifo_mem u_fifo_mem (
      .clk             (clk),
      .fifo_mem_wr_en  (fifo_mem_wr_en),
      .fifo_mem_wr_addr(fifo_mem_wr_addr),
      .fifo_mem_wr_data(fifo_mem_wr_data),
      .fifo_mem_rd_addr(fifo_mem_rd_addr),
      .fmem_rd_data    (fmem_rd_data)
  );

  sdf_fifo u_fifo (
      .clk             (clk),
      .rst_n           (rsync_rst_n),
      .comb_valid_q    (comb_valid_q),
      .comb_data_q     (comb_data_q),
      .comb_sat_q      (comb_sat_q),
      .comb_first_q    (comb_first_q),
      .sdf_out_ready   (sdf_out_ready),
      .sdf_out_valid   (sdf_out_valid),
      .sdf_out_data    (sdf_out_data),
      .sdf_out_chan    (sdf_out_chan),
      .sdf_out_flags   (sdf_out_flags),
      .fifo_drop_q     (fifo_drop_q),
      .fifo_level_q    (fifo_level_q),
      .fifo_mem_wr_en  (fifo_mem_wr_en),
      .fifo_mem_wr_addr(fifo_mem_wr_addr),
      .fifo_mem_wr_data(fifo_mem_wr_data),
      .fifo_mem_rd_addr(fifo_mem_rd_addr),
      .fmem_rd_data    (fmem_rd_data)
  );

  sdf_regs u_regs (
      .clk              (clk),
      .rst_n            (rsync_rst_n),
      .PSEL             (PSEL),
      .PENABLE          (PENABLE),
      .PWRITE           (PWRITE),
      .PADDR            (PADDR),
      .PWDATA           (PWDATA),
      .PSTRB            (PSTRB),
      .PPROT            (PPROT),
      .PRDATA           (PRDATA),
      .PREADY           (PREADY),
      .PSLVERR          (PSLVERR),
      .sync_pin_q       (sync_pin_q),
      .evf_hi           (evf_hi),
      .evf_lo           (evf_lo),
      .sup_loss_q       (sup_loss_q),
      .sup_stuck_q      (sup_stuck_q),
      .sup_mderr_q      (sup_mderr_q),
      .fifo_drop_q      (fifo_drop_q),
      .fifo_level_q     (fifo_level_q),
      .comb_valid_q     (comb_valid_q),
      .comb_data_q      (comb_data_q),
      .comb_sat_q       (comb_sat_q),
      .integ_bound_q    (integ_bound_q),
      .cmp_bound_q      (cmp_bound_q),
      .regs_irq_q       (regs_irq_q),
      .regs_mclk_en     (regs_mclk_en),
      .regs_mclk_div    (regs_mclk_div),
      .regs_ch_en       (regs_ch_en),
      .regs_df_run      (regs_df_run),
      .regs_cmp_run     (regs_cmp_run),
      .regs_sync_en     (regs_sync_en),
      .regs_sync_pulse  (regs_sync_pulse),
      .regs_mode        (regs_mode),
      .regs_ckpol       (regs_ckpol),
      .regs_sdly        (regs_sdly),
      .regs_mper        (regs_mper),
      .regs_df_ord      (regs_df_ord),
      .regs_df_ratio_m1 (regs_df_ratio_m1),
      .regs_df_shift    (regs_df_shift),
      .regs_df_ofs      (regs_df_ofs),
      .regs_cmp_ord     (regs_cmp_ord),
      .regs_cmp_ratio_m1(regs_cmp_ratio_m1),
      .regs_cmp_hyst    (regs_cmp_hyst),
      .regs_thr_hi      (regs_thr_hi),
      .regs_thr_lo      (regs_thr_lo),
      .regs_evf_hi_en   (regs_evf_hi_en),
      .regs_evf_hi_w_m1 (regs_evf_hi_w_m1),
      .regs_evf_hi_t_m1 (regs_evf_hi_t_m1),
      .regs_evf_lo_en   (regs_evf_lo_en),
      .regs_evf_lo_w_m1 (regs_evf_lo_w_m1),
      .regs_evf_lo_t_m1 (regs_evf_lo_t_m1),
      .regs_timeout     (regs_timeout),
      .regs_stuck_n     (regs_stuck_n)
  );

  assign sdf_mclk_out = clkgen_mclk_q;
  assign sdf_irq      = regs_irq_q;

endmodule
