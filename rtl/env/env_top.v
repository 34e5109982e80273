// Envelope demodulator top (envelope demodulator specification, sections 1 to 3): pins, reset
// synchronizer and the wiring of the input FIFO, sequencer, shared MAC, Hilbert branch,
// demodulator, CORDIC, decimator, memories, output FIFO and register bank.
module env_top (
    input  wire        clk,
    input  wire        rst_n,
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
    // input stream
    input  wire        env_in_valid,
    output wire        env_in_ready,
    input  wire [15:0] env_in_data,
    input  wire [ 2:0] env_in_chan,
    input  wire [ 2:0] env_in_flags,
    // output stream
    output wire        env_out_valid,
    input  wire        env_out_ready,
    output wire [15:0] env_out_data,
    output wire [ 2:0] env_out_chan,
    output wire [ 2:0] env_out_flags,
    output wire        env_irq
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "env_defs.vh"
  // verilator lint_on UNUSEDPARAM

  wire        rsync_rst_n;

  // input FIFO
  wire        in_valid_q;
  wire [15:0] in_data_q;
  wire [ 2:0] in_chan_q;
  wire [ 2:0] in_flags_q;
  wire [ 3:0] in_level_q;
  wire        in_mem_wr_en;
  wire [ 2:0] in_mem_wr_addr;
  wire [21:0] in_mem_wr_data;
  wire [ 2:0] in_mem_rd_addr;
  wire [21:0] imem_rd_data;

  // register bank
  wire [ 7:0] regs_en;
  wire [ 7:0] regs_start;
  wire [15:0] regs_mode;
  wire [15:0] regs_prof;
  wire [23:0] regs_nbp;
  wire [15:0] regs_nlp;
  wire [47:0] regs_dm1;
  wire [39:0] regs_shift;
  wire        regs_irq_q;
  wire        regs_cmem_wr_en;
  wire [ 6:0] regs_cmem_addr;
  wire [23:0] regs_cmem_wr_data;

  // sequencer
  wire        seq_pop;
  wire        seq_op_valid_q;
  wire        seq_op_first_q;
  wire        seq_op_last_q;
  wire        seq_op_neg_q;
  wire [ 1:0] seq_op_csel_q;
  wire [ 2:0] seq_op_dsel_q;
  wire        seq_op_dzero_q;
  wire        seq_op_wr_q;
  wire [ 6:0] seq_op_waddr_q;
  wire [ 6:0] seq_cmem_addr_q;
  wire [ 6:0] seq_smem_raddr_q;
  wire        seq_smem_wr_en;
  wire [ 6:0] seq_smem_waddr;
  wire        seq_hil_rd_q;
  wire [ 2:0] seq_hil_idx_q;
  wire        seq_hil_i_rd_q;
  wire [ 2:0] seq_chan_q;
  wire [ 4:0] seq_wp_q;
  wire [ 4:0] seq_cnt_q;
  wire        seq_dl_wr_q;
  wire [ 1:0] seq_mode_q;
  wire        seq_u_src_q;
  wire        seq_dem_ld_q;
  wire        seq_cor_go_q;
  wire [15:0] seq_x_q;
  wire        seq_fin_valid_q;
  wire [ 2:0] seq_fin_chan_q;
  wire [19:0] seq_fin_data_q;
  wire        seq_fin_sat_q;
  wire        seq_fin_gap_q;
  wire        seq_fin_restart_q;
  wire [ 5:0] seq_fin_dm1_q;
  wire [ 4:0] seq_fin_shift_q;
  wire        seq_busy_q;
  wire [ 1:0] seq_prof_q;

  // memories
  wire [23:0] cmem_rd_data;
  wire [23:0] cmem_apb_data;
  wire [19:0] smem_rd_data;
  wire [15:0] smem_dl_data_a;
  wire [15:0] smem_dl_data_b;

  // MAC, Hilbert, demodulator, CORDIC
  wire [19:0] mac_data_e1;
  wire [19:0] mac_res_q;
  wire        mac_res_valid_q;
  wire        mac_sat_q;
  wire        mac_wr_q;
  wire [ 6:0] mac_waddr_q;
  wire [ 7:0] hil_rd_addr_a;
  wire [ 7:0] hil_rd_addr_b;
  wire [ 7:0] hil_dl_waddr;
  wire [16:0] hil_diff;
  wire [23:0] hil_coef;
  wire [15:0] hil_i_q;
  wire [19:0] dem_d;
  wire [15:0] dem_v;
  wire        dem_cor_valid;
  wire [15:0] dem_cor_i;
  wire [15:0] dem_cor_q;
  wire        dem_sat;
  wire        cor_valid_q;
  wire [19:0] cor_mag_q;
  wire        cor_sat_q;

  // decimator, output FIFO
  wire        dec_valid_q;
  wire [ 2:0] dec_chan_q;
  wire [15:0] dec_data_q;
  wire [ 2:0] dec_flags_q;
  wire [ 7:0] dec_sat_pulse_q;
  wire [ 7:0] out_drop_q;
  wire [ 3:0] out_level_q;
  wire        out_mem_wr_en;
  wire [ 2:0] out_mem_wr_addr;
  wire [21:0] out_mem_wr_data;
  wire [ 2:0] out_mem_rd_addr;
  wire [21:0] omem_rd_data;

  assign env_irq = regs_irq_q;

  env_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_n      (rst_n),
      .rsync_rst_n(rsync_rst_n)
  );

  env_in u_in (
      .clk           (clk),
      .rst_n         (rsync_rst_n),
      .env_in_valid  (env_in_valid),
      .env_in_data   (env_in_data),
      .env_in_chan   (env_in_chan),
      .env_in_flags  (env_in_flags),
      .env_in_ready  (env_in_ready),
      .seq_pop       (seq_pop),
      .in_valid_q    (in_valid_q),
      .in_data_q     (in_data_q),
      .in_chan_q     (in_chan_q),
      .in_flags_q    (in_flags_q),
      .in_level_q    (in_level_q),
      .in_mem_wr_en  (in_mem_wr_en),
      .in_mem_wr_addr(in_mem_wr_addr),
      .in_mem_wr_data(in_mem_wr_data),
      .in_mem_rd_addr(in_mem_rd_addr),
      .imem_rd_data  (imem_rd_data)
  );

  env_fifo_mem #(
      .DEPTH(ENV_IN_DEPTH),
      .AW   (ENV_FIFO_AW),
      .WIDTH(ENV_WORD_W)
  ) u_in_mem (
      .clk         (clk),
      .mem_wr_en   (in_mem_wr_en),
      .mem_wr_addr (in_mem_wr_addr),
      .mem_wr_data (in_mem_wr_data),
      .mem_rd_addr (in_mem_rd_addr),
      .fmem_rd_data(imem_rd_data)
  );

  env_seq u_seq (
      .clk              (clk),
      .rst_n            (rsync_rst_n),
      .in_valid_q       (in_valid_q),
      .in_data_q        (in_data_q),
      .in_chan_q        (in_chan_q),
      .in_flags_q       (in_flags_q),
      .seq_pop          (seq_pop),
      .regs_en          (regs_en),
      .regs_start       (regs_start),
      .regs_mode        (regs_mode),
      .regs_prof        (regs_prof),
      .regs_nbp         (regs_nbp),
      .regs_nlp         (regs_nlp),
      .regs_dm1         (regs_dm1),
      .regs_shift       (regs_shift),
      .mac_res_q        (mac_res_q),
      .mac_res_valid_q  (mac_res_valid_q),
      .mac_sat_q        (mac_sat_q),
      .dem_d            (dem_d),
      .dem_sat          (dem_sat),
      .cor_sat_q        (cor_sat_q),
      .cor_valid_q      (cor_valid_q),
      .seq_op_valid_q   (seq_op_valid_q),
      .seq_op_first_q   (seq_op_first_q),
      .seq_op_last_q    (seq_op_last_q),
      .seq_op_neg_q     (seq_op_neg_q),
      .seq_op_csel_q    (seq_op_csel_q),
      .seq_op_dsel_q    (seq_op_dsel_q),
      .seq_op_dzero_q   (seq_op_dzero_q),
      .seq_op_wr_q      (seq_op_wr_q),
      .seq_op_waddr_q   (seq_op_waddr_q),
      .seq_cmem_addr_q  (seq_cmem_addr_q),
      .seq_smem_raddr_q (seq_smem_raddr_q),
      .seq_smem_wr_en   (seq_smem_wr_en),
      .seq_smem_waddr   (seq_smem_waddr),
      .seq_hil_rd_q     (seq_hil_rd_q),
      .seq_hil_idx_q    (seq_hil_idx_q),
      .seq_hil_i_rd_q   (seq_hil_i_rd_q),
      .seq_chan_q       (seq_chan_q),
      .seq_wp_q         (seq_wp_q),
      .seq_cnt_q        (seq_cnt_q),
      .seq_dl_wr_q      (seq_dl_wr_q),
      .seq_mode_q       (seq_mode_q),
      .seq_u_src_q      (seq_u_src_q),
      .seq_dem_ld_q     (seq_dem_ld_q),
      .seq_cor_go_q     (seq_cor_go_q),
      .seq_x_q          (seq_x_q),
      .seq_fin_valid_q  (seq_fin_valid_q),
      .seq_fin_chan_q   (seq_fin_chan_q),
      .seq_fin_data_q   (seq_fin_data_q),
      .seq_fin_sat_q    (seq_fin_sat_q),
      .seq_fin_gap_q    (seq_fin_gap_q),
      .seq_fin_restart_q(seq_fin_restart_q),
      .seq_fin_dm1_q    (seq_fin_dm1_q),
      .seq_fin_shift_q  (seq_fin_shift_q),
      .seq_busy_q       (seq_busy_q),
      .seq_prof_q       (seq_prof_q)
  );

  env_coef_mem u_coef_mem (
      .clk              (clk),
      .regs_cmem_wr_en  (regs_cmem_wr_en),
      .regs_cmem_addr   (regs_cmem_addr),
      .regs_cmem_wr_data(regs_cmem_wr_data),
      .seq_cmem_addr_q  (seq_cmem_addr_q),
      .cmem_rd_data     (cmem_rd_data),
      .cmem_apb_data    (cmem_apb_data)
  );

  env_state_mem u_state_mem (
      .clk             (clk),
      .seq_smem_raddr_q(seq_smem_raddr_q),
      .smem_rd_data    (smem_rd_data),
      .seq_smem_wr_en  (seq_smem_wr_en),
      .seq_smem_waddr  (seq_smem_waddr),
      .mac_data_e1     (mac_data_e1),
      .mac_res_valid_q (mac_res_valid_q),
      .mac_wr_q        (mac_wr_q),
      .mac_waddr_q     (mac_waddr_q),
      .mac_res_q       (mac_res_q),
      .hil_rd_addr_a   (hil_rd_addr_a),
      .smem_dl_data_a  (smem_dl_data_a),
      .hil_rd_addr_b   (hil_rd_addr_b),
      .smem_dl_data_b  (smem_dl_data_b),
      .seq_dl_wr_q     (seq_dl_wr_q),
      .hil_dl_waddr    (hil_dl_waddr),
      .dem_v           (dem_v)
  );

  env_mac u_mac (
      .clk            (clk),
      .rst_n          (rsync_rst_n),
      .seq_op_valid_q (seq_op_valid_q),
      .seq_op_first_q (seq_op_first_q),
      .seq_op_last_q  (seq_op_last_q),
      .seq_op_neg_q   (seq_op_neg_q),
      .seq_op_csel_q  (seq_op_csel_q),
      .seq_op_dsel_q  (seq_op_dsel_q),
      .seq_op_dzero_q (seq_op_dzero_q),
      .seq_op_wr_q    (seq_op_wr_q),
      .seq_op_waddr_q (seq_op_waddr_q),
      .cmem_rd_data   (cmem_rd_data),
      .hil_coef       (hil_coef),
      .smem_rd_data   (smem_rd_data),
      .hil_diff       (hil_diff),
      .dem_d          (dem_d),
      .seq_x_q        (seq_x_q),
      .mac_data_e1    (mac_data_e1),
      .mac_res_q      (mac_res_q),
      .mac_res_valid_q(mac_res_valid_q),
      .mac_sat_q      (mac_sat_q),
      .mac_wr_q       (mac_wr_q),
      .mac_waddr_q    (mac_waddr_q)
  );

  env_hilbert u_hilbert (
      .clk           (clk),
      .rst_n         (rsync_rst_n),
      .seq_hil_rd_q  (seq_hil_rd_q),
      .seq_hil_idx_q (seq_hil_idx_q),
      .seq_hil_i_rd_q(seq_hil_i_rd_q),
      .seq_chan_q    (seq_chan_q),
      .seq_wp_q      (seq_wp_q),
      .seq_cnt_q     (seq_cnt_q),
      .smem_dl_data_a(smem_dl_data_a),
      .smem_dl_data_b(smem_dl_data_b),
      .hil_rd_addr_a (hil_rd_addr_a),
      .hil_rd_addr_b (hil_rd_addr_b),
      .hil_dl_waddr  (hil_dl_waddr),
      .hil_diff      (hil_diff),
      .hil_coef      (hil_coef),
      .hil_i_q       (hil_i_q)
  );

  env_demod u_demod (
      .clk          (clk),
      .rst_n        (rsync_rst_n),
      .seq_mode_q   (seq_mode_q),
      .seq_u_src_q  (seq_u_src_q),
      .seq_dem_ld_q (seq_dem_ld_q),
      .seq_cor_go_q (seq_cor_go_q),
      .seq_dl_wr_q  (seq_dl_wr_q),
      .mac_res_q    (mac_res_q),
      .seq_x_q      (seq_x_q),
      .hil_i_q      (hil_i_q),
      .cor_mag_q    (cor_mag_q),
      .dem_d        (dem_d),
      .dem_v        (dem_v),
      .dem_cor_valid(dem_cor_valid),
      .dem_cor_i    (dem_cor_i),
      .dem_cor_q    (dem_cor_q),
      .dem_sat      (dem_sat)
  );

  env_cordic u_cordic (
      .clk          (clk),
      .rst_n        (rsync_rst_n),
      .dem_cor_valid(dem_cor_valid),
      .dem_cor_i    (dem_cor_i),
      .dem_cor_q    (dem_cor_q),
      .cor_valid_q  (cor_valid_q),
      .cor_mag_q    (cor_mag_q),
      .cor_sat_q    (cor_sat_q)
  );

  env_dec u_dec (
      .clk              (clk),
      .rst_n            (rsync_rst_n),
      .seq_fin_valid_q  (seq_fin_valid_q),
      .seq_fin_chan_q   (seq_fin_chan_q),
      .seq_fin_data_q   (seq_fin_data_q),
      .seq_fin_sat_q    (seq_fin_sat_q),
      .seq_fin_gap_q    (seq_fin_gap_q),
      .seq_fin_restart_q(seq_fin_restart_q),
      .seq_fin_dm1_q    (seq_fin_dm1_q),
      .seq_fin_shift_q  (seq_fin_shift_q),
      .dec_valid_q      (dec_valid_q),
      .dec_chan_q       (dec_chan_q),
      .dec_data_q       (dec_data_q),
      .dec_flags_q      (dec_flags_q),
      .dec_sat_pulse_q  (dec_sat_pulse_q)
  );

  env_out u_out (
      .clk            (clk),
      .rst_n          (rsync_rst_n),
      .dec_valid_q    (dec_valid_q),
      .dec_chan_q     (dec_chan_q),
      .dec_data_q     (dec_data_q),
      .dec_flags_q    (dec_flags_q),
      .env_out_ready  (env_out_ready),
      .env_out_valid  (env_out_valid),
      .env_out_data   (env_out_data),
      .env_out_chan   (env_out_chan),
      .env_out_flags  (env_out_flags),
      .out_drop_q     (out_drop_q),
      .out_level_q    (out_level_q),
      .out_mem_wr_en  (out_mem_wr_en),
      .out_mem_wr_addr(out_mem_wr_addr),
      .out_mem_wr_data(out_mem_wr_data),
      .out_mem_rd_addr(out_mem_rd_addr),
      .omem_rd_data   (omem_rd_data)
  );

  env_fifo_mem #(
      .DEPTH(ENV_OUT_DEPTH),
      .AW   (ENV_FIFO_AW),
      .WIDTH(ENV_WORD_W)
  ) u_out_mem (
      .clk         (clk),
      .mem_wr_en   (out_mem_wr_en),
      .mem_wr_addr (out_mem_wr_addr),
      .mem_wr_data (out_mem_wr_data),
      .mem_rd_addr (out_mem_rd_addr),
      .fmem_rd_data(omem_rd_data)
  );

  env_regs u_regs (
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
      .in_level_q       (in_level_q),
      .out_level_q      (out_level_q),
      .dec_sat_pulse_q  (dec_sat_pulse_q),
      .out_drop_q       (out_drop_q),
      .seq_busy_q       (seq_busy_q),
      .seq_prof_q       (seq_prof_q),
      .regs_irq_q       (regs_irq_q),
      .cmem_apb_data    (cmem_apb_data),
      .regs_cmem_wr_en  (regs_cmem_wr_en),
      .regs_cmem_addr   (regs_cmem_addr),
      .regs_cmem_wr_data(regs_cmem_wr_data),
      .regs_en          (regs_en),
      .regs_start       (regs_start),
      .regs_mode        (regs_mode),
      .regs_prof        (regs_prof),
      .regs_nbp         (regs_nbp),
      .regs_nlp         (regs_nlp),
      .regs_dm1         (regs_dm1),
      .regs_shift       (regs_shift)
  );

endmodule
