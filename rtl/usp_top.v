// ubiety-spectra top level (specification sections 2, 3 and 6): pins, reset synchronizer,
// unit wiring and instruction field slicing. The link mask comes from the include path.
module usp_top (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        enable,
    input  wire        frame_tick,
    input  wire [31:0] cfg_prog_base,
    input  wire [31:0] cfg_in_base,
    input  wire [31:0] cfg_out_base,
    input  wire [31:0] cfg_frame_stride,
    input  wire [ 3:0] cfg_channels,
    output wire        result_valid,
    output wire        result_frame_bad,
    output wire [ 2:0] result_channel,
    output wire        result_sat,
    output wire        status_ready,
    output wire        status_busy,
    output wire [ 3:0] status_err_code,
    output wire [ 8:0] status_err_index,
    output wire        status_overrun,
    output wire        status_sat,
    output wire        status_wr_err,
    output wire        status_rd_fault,
    // AXI4 read address and data
    output wire [31:0] m_axi_araddr,
    output wire [ 7:0] m_axi_arlen,
    output wire [ 2:0] m_axi_arsize,
    output wire [ 1:0] m_axi_arburst,
    output wire [ 3:0] m_axi_arid,
    output wire        m_axi_arlock,
    output wire [ 3:0] m_axi_arcache,
    output wire [ 2:0] m_axi_arprot,
    output wire        m_axi_arvalid,
    input  wire        m_axi_arready,
    input  wire [31:0] m_axi_rdata,
    input  wire [ 1:0] m_axi_rresp,
    input  wire [ 3:0] m_axi_rid,
    input  wire        m_axi_rlast,
    input  wire        m_axi_rvalid,
    output wire        m_axi_rready,
    // AXI4 write address, data and response
    output wire [31:0] m_axi_awaddr,
    output wire [ 7:0] m_axi_awlen,
    output wire [ 2:0] m_axi_awsize,
    output wire [ 1:0] m_axi_awburst,
    output wire [ 3:0] m_axi_awid,
    output wire        m_axi_awlock,
    output wire [ 3:0] m_axi_awcache,
    output wire [ 2:0] m_axi_awprot,
    output wire        m_axi_awvalid,
    input  wire        m_axi_awready,
    output wire [31:0] m_axi_wdata,
    output wire [ 3:0] m_axi_wstrb,
    output wire        m_axi_wlast,
    output wire        m_axi_wvalid,
    input  wire        m_axi_wready,
    input  wire [ 1:0] m_axi_bresp,
    input  wire [ 3:0] m_axi_bid,
    input  wire        m_axi_bvalid,
    output wire        m_axi_bready
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset of them
  `include "usp_defs.vh"
  // verilator lint_on UNUSEDPARAM
  `include "usp_link_mask.vh"

  localparam integer TOP_REG_W = USP_RF_IDX_W;  // register index width used by the file and the moves

  genvar port_gi;

  // ------------------------------------------------------------ nets
  wire         rsync_rst_n;

  // controller
  wire         ctrl_load_start;
  wire         ctrl_load_abort;
  wire [ 31:0] ctrl_prog_base;
  wire         ctrl_fetch_start;
  wire [ 31:0] ctrl_fetch_addr;
  wire         ctrl_fetch_bank;
  wire         ctrl_fetch_close;
  wire         ctrl_drain_start;
  wire         ctrl_drain_bank;
  wire [ 31:0] ctrl_drain_addr;
  wire         ctrl_ibank_sel;
  wire         ctrl_ibank_zero;
  wire         ctrl_obank_sel;
  wire         ctrl_seq_start;
  // verilator lint_off UNUSEDSIGNAL
  // state code for the bound checkers
  wire [  2:0] ctrl_state;
  // verilator lint_on UNUSEDSIGNAL

  // loader
  wire         ldr_ar_req;
  wire [ 31:0] ldr_ar_addr;
  wire [  3:0] ldr_ar_len;
  wire         ldr_r_ready;
  wire         ldr_imem_wr_en;
  wire [  8:0] ldr_imem_wr_addr;
  wire [159:0] ldr_imem_wr_data;
  wire         ldr_coef0_wr_en;
  wire         ldr_coef1_wr_en;
  wire [  9:0] ldr_coef_wr_addr;
  wire [ 15:0] ldr_coef_wr_data;
  wire         ldr_done;
  wire         ldr_fail;
  wire [  3:0] ldr_err_code;
  wire [  8:0] ldr_err_index;
  wire         ldr_busy;
  wire [  5:0] ldr_rsz;

  // AXI read master
  wire         axrd_ldr_ack;
  wire         axrd_ldr_valid;
  wire [ 31:0] axrd_ldr_data;
  wire         axrd_ldr_err;
  wire         axrd_ldr_last;
  wire         axrd_fetch_done;
  wire         axrd_fetch_err;
  wire         axrd_ibank_wr_en;
  wire         axrd_ibank_wr_bank;
  wire [  3:0] axrd_ibank_wr_beat;
  wire [ 31:0] axrd_ibank_wr_data;
  wire         axrd_idle;
  wire         axrd_stray;

  // AXI write master
  wire         axwr_obank_rd_bank;
  wire [  3:0] axwr_obank_rd_beat;
  wire [  1:0] axwr_bank_busy;
  wire         axwr_err;
  wire         axwr_idle;

  // banks
  wire [ 15:0] ibank_rd_data_e1;
  wire [ 31:0] obank_rd_data;

  // sequencer and instruction memory
  wire         seq_imem_rd_en;
  wire [  8:0] seq_imem_addr_f0;
  wire [159:0] imem_rd_data_f;
  // verilator lint_off UNUSEDSIGNAL
  // the top slices the datapath fields only: register-code bit 5, the sequencer fields and
  // the reserved bit act at load time; the PC is for the bound checkers
  wire [159:0] seq_ir_d;
  wire [  8:0] seq_pc_d;
  // verilator lint_on UNUSEDSIGNAL
  wire         seq_valid_d;
  wire         seq_end_d;
  wire         seq_busy;

  // instruction fields in D
  wire [ 19:0] top_ra_d;
  wire [ 17:0] top_sel_d;
  wire [  8:0] top_wsrc_d;
  wire [ 14:0] top_wdst_d;
  wire [  1:0] top_mac0_acc_d;
  wire         top_mac0_src_d;
  wire [  1:0] top_mac0_ptr_d;
  wire         top_mac0_cap_d;
  wire [  4:0] top_mac0_shift_d;
  wire [  9:0] top_mac0_imm_d;
  wire [  1:0] top_mac1_acc_d;
  wire         top_mac1_src_d;
  wire [  1:0] top_mac1_ptr_d;
  wire         top_mac1_cap_d;
  wire [  4:0] top_mac1_shift_d;
  wire [  9:0] top_mac1_imm_d;
  wire [  3:0] top_alu_op_d;
  wire [  1:0] top_alu_am_d;
  wire [ 15:0] top_alu_imm_d;
  wire [  4:0] top_rstep_d;

  // rotating register base: physical register indices
  wire [ 19:0] rot_ra_d;
  wire [ 14:0] rot_wdst_d;
  // verilator lint_off UNUSEDSIGNAL
  // current base, for the bound checkers
  wire [  4:0] rot_rrb_q;
  // verilator lint_on UNUSEDSIGNAL

  // register file and crossbars
  wire [ 63:0] rf_rd_data_d;
  wire [ 95:0] xrd_in_data_d;
  wire [  5:0] xrd_in_en_d;
  wire [ 47:0] xwr_wp_data_d;
  wire [  2:0] xwr_wp_en_d;

  // function units and coefficient memories
  wire         mac0_coef_rd_en_d;
  wire [  9:0] mac0_coef_addr_d;
  wire [ 15:0] coef0_rd_data_e1;
  wire [ 15:0] mac0_out_q;
  wire         mac0_sat_q;
  wire         mac1_coef_rd_en_d;
  wire [  9:0] mac1_coef_addr_d;
  wire [ 15:0] coef1_rd_data_e1;
  wire [ 15:0] mac1_out_q;
  wire         mac1_sat_q;
  wire [  4:0] alu_ld_addr_e1;
  wire         alu_st_en_e1;
  wire [  4:0] alu_st_addr_e1;
  wire [ 15:0] alu_st_data_e1;
  wire [ 15:0] alu_out_q;
  wire         alu_sat_q;

  // ------------------------------------------------------------ instruction field slicing
  generate
    for (port_gi = 0; port_gi < USP_NRPORT; port_gi = port_gi + 1) begin : g_ra
      assign top_ra_d[TOP_REG_W*port_gi+:TOP_REG_W] =
          seq_ir_d[USP_F_RA_LSB+USP_F_RA_W*port_gi+:TOP_REG_W];
    end
    for (port_gi = 0; port_gi < USP_NWPORT; port_gi = port_gi + 1) begin : g_wp
      assign top_wsrc_d[USP_F_WP_SRC_W*port_gi+:USP_F_WP_SRC_W] =
          seq_ir_d[USP_F_WP_LSB+USP_F_WP_STRIDE*port_gi+USP_F_WP_SRC_OFS+:USP_F_WP_SRC_W];
      assign top_wdst_d[TOP_REG_W*port_gi+:TOP_REG_W] =
          seq_ir_d[USP_F_WP_LSB+USP_F_WP_STRIDE*port_gi+USP_F_WP_DST_OFS+:TOP_REG_W];
    end
  endgenerate

  assign top_sel_d = seq_ir_d[USP_F_SEL_LSB+:USP_NFUIN*USP_F_SEL_W];

  assign top_mac0_acc_d = seq_ir_d[USP_F_MAC_LSB+USP_F_MAC_ACC_OFS+:USP_F_MAC_ACC_W];
  assign top_mac0_src_d = seq_ir_d[USP_F_MAC_LSB+USP_F_MAC_SRC_OFS];
  assign top_mac0_ptr_d = seq_ir_d[USP_F_MAC_LSB+USP_F_MAC_PTR_OFS+:USP_F_MAC_PTR_W];
  assign top_mac0_cap_d = seq_ir_d[USP_F_MAC_LSB+USP_F_MAC_CAP_OFS];
  assign top_mac0_shift_d = seq_ir_d[USP_F_MAC_LSB+USP_F_MAC_SH_OFS+:USP_F_MAC_SH_W];
  assign top_mac0_imm_d = seq_ir_d[USP_F_MAC_LSB+USP_F_MAC_IMM_OFS+:USP_F_MAC_IMM_W];

  assign top_mac1_acc_d =
      seq_ir_d[USP_F_MAC_LSB+USP_F_MAC_STRIDE+USP_F_MAC_ACC_OFS+:USP_F_MAC_ACC_W];
  assign top_mac1_src_d = seq_ir_d[USP_F_MAC_LSB+USP_F_MAC_STRIDE+USP_F_MAC_SRC_OFS];
  assign top_mac1_ptr_d =
      seq_ir_d[USP_F_MAC_LSB+USP_F_MAC_STRIDE+USP_F_MAC_PTR_OFS+:USP_F_MAC_PTR_W];
  assign top_mac1_cap_d = seq_ir_d[USP_F_MAC_LSB+USP_F_MAC_STRIDE+USP_F_MAC_CAP_OFS];
  assign top_mac1_shift_d =
      seq_ir_d[USP_F_MAC_LSB+USP_F_MAC_STRIDE+USP_F_MAC_SH_OFS+:USP_F_MAC_SH_W];
  assign top_mac1_imm_d =
      seq_ir_d[USP_F_MAC_LSB+USP_F_MAC_STRIDE+USP_F_MAC_IMM_OFS+:USP_F_MAC_IMM_W];

  assign top_alu_op_d = seq_ir_d[USP_F_ALU_LSB+USP_F_ALU_OP_OFS+:USP_F_ALU_OP_W];
  assign top_alu_am_d = seq_ir_d[USP_F_ALU_LSB+USP_F_ALU_AM_OFS+:USP_F_ALU_AM_W];
  assign top_alu_imm_d = seq_ir_d[USP_F_ALU_LSB+USP_F_ALU_IMM_OFS+:USP_F_ALU_IMM_W];

  assign top_rstep_d = seq_ir_d[USP_F_ROT_LSB+:USP_F_ROT_W];

  // ------------------------------------------------------------ reset
  usp_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_n      (rst_n),
      .rsync_rst_n(rsync_rst_n)
  );

  // ------------------------------------------------------------ control
  usp_ctrl u_ctrl (
      .clk             (clk),
      .rst_n           (rsync_rst_n),
      .enable          (enable),
      .frame_tick      (frame_tick),
      .cfg_prog_base   (cfg_prog_base),
      .cfg_in_base     (cfg_in_base),
      .cfg_out_base    (cfg_out_base),
      .cfg_frame_stride(cfg_frame_stride),
      .cfg_channels    (cfg_channels),
      .result_valid    (result_valid),
      .result_frame_bad(result_frame_bad),
      .result_channel  (result_channel),
      .result_sat      (result_sat),
      .status_ready    (status_ready),
      .status_busy     (status_busy),
      .status_err_code (status_err_code),
      .status_err_index(status_err_index),
      .status_overrun  (status_overrun),
      .status_sat      (status_sat),
      .status_wr_err   (status_wr_err),
      .status_rd_fault (status_rd_fault),
      .ctrl_load_start (ctrl_load_start),
      .ctrl_load_abort (ctrl_load_abort),
      .ctrl_prog_base  (ctrl_prog_base),
      .ldr_done        (ldr_done),
      .ldr_fail        (ldr_fail),
      .ldr_err_code    (ldr_err_code),
      .ldr_err_index   (ldr_err_index),
      .ldr_busy        (ldr_busy),
      .ctrl_fetch_start(ctrl_fetch_start),
      .ctrl_fetch_addr (ctrl_fetch_addr),
      .ctrl_fetch_bank (ctrl_fetch_bank),
      .ctrl_fetch_close(ctrl_fetch_close),
      .axrd_fetch_done (axrd_fetch_done),
      .axrd_fetch_err  (axrd_fetch_err),
      .axrd_idle       (axrd_idle),
      .axrd_stray      (axrd_stray),
      .ctrl_drain_start(ctrl_drain_start),
      .ctrl_drain_bank (ctrl_drain_bank),
      .ctrl_drain_addr (ctrl_drain_addr),
      .axwr_bank_busy  (axwr_bank_busy),
      .axwr_err        (axwr_err),
      .axwr_idle       (axwr_idle),
      .ctrl_ibank_sel  (ctrl_ibank_sel),
      .ctrl_ibank_zero (ctrl_ibank_zero),
      .ctrl_obank_sel  (ctrl_obank_sel),
      .ctrl_seq_start  (ctrl_seq_start),
      .seq_end_d       (seq_end_d),
      .seq_busy        (seq_busy),
      .mac0_sat_q      (mac0_sat_q),
      .mac1_sat_q      (mac1_sat_q),
      .alu_sat_q       (alu_sat_q),
      .ctrl_state      (ctrl_state)
  );

  usp_loader #(
      .LINK_MASK(USP_LINK_MASK)
  ) u_loader (
      .clk             (clk),
      .rst_n           (rsync_rst_n),
      .ctrl_load_start (ctrl_load_start),
      .ctrl_load_abort (ctrl_load_abort),
      .ctrl_prog_base  (ctrl_prog_base),
      .ldr_ar_req      (ldr_ar_req),
      .ldr_ar_addr     (ldr_ar_addr),
      .ldr_ar_len      (ldr_ar_len),
      .ldr_r_ready     (ldr_r_ready),
      .axrd_ldr_ack    (axrd_ldr_ack),
      .axrd_ldr_valid  (axrd_ldr_valid),
      .axrd_ldr_data   (axrd_ldr_data),
      .axrd_ldr_err    (axrd_ldr_err),
      .axrd_ldr_last   (axrd_ldr_last),
      .ldr_imem_wr_en  (ldr_imem_wr_en),
      .ldr_imem_wr_addr(ldr_imem_wr_addr),
      .ldr_imem_wr_data(ldr_imem_wr_data),
      .ldr_coef0_wr_en (ldr_coef0_wr_en),
      .ldr_coef1_wr_en (ldr_coef1_wr_en),
      .ldr_coef_wr_addr(ldr_coef_wr_addr),
      .ldr_coef_wr_data(ldr_coef_wr_data),
      .ldr_done        (ldr_done),
      .ldr_fail        (ldr_fail),
      .ldr_err_code    (ldr_err_code),
      .ldr_err_index   (ldr_err_index),
      .ldr_busy        (ldr_busy),
      .ldr_rsz         (ldr_rsz)
  );

  // ------------------------------------------------------------ AXI masters
  usp_axi_rd u_axi_rd (
      .clk               (clk),
      .rst_n             (rsync_rst_n),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (m_axi_arsize),
      .m_axi_arburst     (m_axi_arburst),
      .m_axi_arid        (m_axi_arid),
      .m_axi_arlock      (m_axi_arlock),
      .m_axi_arcache     (m_axi_arcache),
      .m_axi_arprot      (m_axi_arprot),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (m_axi_arready),
      .m_axi_rdata       (m_axi_rdata),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rid         (m_axi_rid),
      .m_axi_rlast       (m_axi_rlast),
      .m_axi_rvalid      (m_axi_rvalid),
      .m_axi_rready      (m_axi_rready),
      .ldr_ar_req        (ldr_ar_req),
      .ldr_ar_addr       (ldr_ar_addr),
      .ldr_ar_len        (ldr_ar_len),
      .ldr_r_ready       (ldr_r_ready),
      .axrd_ldr_ack      (axrd_ldr_ack),
      .axrd_ldr_valid    (axrd_ldr_valid),
      .axrd_ldr_data     (axrd_ldr_data),
      .axrd_ldr_err      (axrd_ldr_err),
      .axrd_ldr_last     (axrd_ldr_last),
      .ctrl_fetch_start  (ctrl_fetch_start),
      .ctrl_fetch_addr   (ctrl_fetch_addr),
      .ctrl_fetch_bank   (ctrl_fetch_bank),
      .ctrl_fetch_close  (ctrl_fetch_close),
      .axrd_fetch_done   (axrd_fetch_done),
      .axrd_fetch_err    (axrd_fetch_err),
      .axrd_ibank_wr_en  (axrd_ibank_wr_en),
      .axrd_ibank_wr_bank(axrd_ibank_wr_bank),
      .axrd_ibank_wr_beat(axrd_ibank_wr_beat),
      .axrd_ibank_wr_data(axrd_ibank_wr_data),
      .axrd_idle         (axrd_idle),
      .axrd_stray        (axrd_stray)
  );

  usp_axi_wr u_axi_wr (
      .clk               (clk),
      .rst_n             (rsync_rst_n),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awlock      (m_axi_awlock),
      .m_axi_awcache     (m_axi_awcache),
      .m_axi_awprot      (m_axi_awprot),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (m_axi_awready),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (m_axi_wready),
      .m_axi_bresp       (m_axi_bresp),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready),
      .ctrl_drain_start  (ctrl_drain_start),
      .ctrl_drain_bank   (ctrl_drain_bank),
      .ctrl_drain_addr   (ctrl_drain_addr),
      .axwr_obank_rd_bank(axwr_obank_rd_bank),
      .axwr_obank_rd_beat(axwr_obank_rd_beat),
      .obank_rd_data     (obank_rd_data),
      .axwr_bank_busy    (axwr_bank_busy),
      .axwr_err          (axwr_err),
      .axwr_idle         (axwr_idle)
  );

  // ------------------------------------------------------------ frame banks
  usp_ibank u_ibank (
      .clk               (clk),
      .axrd_ibank_wr_en  (axrd_ibank_wr_en),
      .axrd_ibank_wr_bank(axrd_ibank_wr_bank),
      .axrd_ibank_wr_beat(axrd_ibank_wr_beat),
      .axrd_ibank_wr_data(axrd_ibank_wr_data),
      .ctrl_ibank_sel    (ctrl_ibank_sel),
      .ctrl_ibank_zero   (ctrl_ibank_zero),
      .alu_ld_addr_e1    (alu_ld_addr_e1),
      .ibank_rd_data_e1  (ibank_rd_data_e1)
  );

  usp_obank u_obank (
      .clk               (clk),
      .alu_st_en_e1      (alu_st_en_e1),
      .ctrl_obank_sel    (ctrl_obank_sel),
      .alu_st_addr_e1    (alu_st_addr_e1),
      .alu_st_data_e1    (alu_st_data_e1),
      .axwr_obank_rd_bank(axwr_obank_rd_bank),
      .axwr_obank_rd_beat(axwr_obank_rd_beat),
      .obank_rd_data     (obank_rd_data)
  );

  // ------------------------------------------------------------ sequencer and memories
  usp_seq u_seq (
      .clk             (clk),
      .rst_n           (rsync_rst_n),
      .ctrl_seq_start  (ctrl_seq_start),
      .seq_imem_rd_en  (seq_imem_rd_en),
      .seq_imem_addr_f0(seq_imem_addr_f0),
      .imem_rd_data_f  (imem_rd_data_f),
      .seq_ir_d        (seq_ir_d),
      .seq_pc_d        (seq_pc_d),
      .seq_valid_d     (seq_valid_d),
      .seq_end_d       (seq_end_d),
      .seq_busy        (seq_busy)
  );

  usp_imem u_imem (
      .clk             (clk),
      .ldr_imem_wr_en  (ldr_imem_wr_en),
      .ldr_imem_wr_addr(ldr_imem_wr_addr),
      .ldr_imem_wr_data(ldr_imem_wr_data),
      .seq_imem_rd_en  (seq_imem_rd_en),
      .seq_imem_addr_f0(seq_imem_addr_f0),
      .imem_rd_data_f  (imem_rd_data_f)
  );

  usp_coef_mem u_coef0 (
      .clk             (clk),
      .ldr_coef_wr_en  (ldr_coef0_wr_en),
      .ldr_coef_wr_addr(ldr_coef_wr_addr),
      .ldr_coef_wr_data(ldr_coef_wr_data),
      .mac_coef_rd_en_d(mac0_coef_rd_en_d),
      .mac_coef_addr_d (mac0_coef_addr_d),
      .coef_rd_data_e1 (coef0_rd_data_e1)
  );

  usp_coef_mem u_coef1 (
      .clk             (clk),
      .ldr_coef_wr_en  (ldr_coef1_wr_en),
      .ldr_coef_wr_addr(ldr_coef_wr_addr),
      .ldr_coef_wr_data(ldr_coef_wr_data),
      .mac_coef_rd_en_d(mac1_coef_rd_en_d),
      .mac_coef_addr_d (mac1_coef_addr_d),
      .coef_rd_data_e1 (coef1_rd_data_e1)
  );

  // ------------------------------------------------------------ register file and links
  // The register file alone sees physical indices; everything else keeps the logical codes.
  usp_rot u_rot (
      .clk           (clk),
      .rst_n         (rsync_rst_n),
      .ldr_rsz       (ldr_rsz),
      .ctrl_seq_start(ctrl_seq_start),
      .seq_valid_d   (seq_valid_d),
      .top_rstep_d   (top_rstep_d),
      .top_ra_d      (top_ra_d),
      .top_wdst_d    (top_wdst_d),
      .rot_ra_d      (rot_ra_d),
      .rot_wdst_d    (rot_wdst_d),
      .rot_rrb_q     (rot_rrb_q)
  );

  usp_rf u_rf (
      .clk          (clk),
      .top_ra_d     (rot_ra_d),
      .rf_rd_data_d (rf_rd_data_d),
      .xwr_wp_en_d  (xwr_wp_en_d),
      .top_wdst_d   (rot_wdst_d),
      .xwr_wp_data_d(xwr_wp_data_d)
  );

  usp_xbar_rd #(
      .LINK_MASK(USP_LINK_MASK)
  ) u_xbar_rd (
      .rf_rd_data_d (rf_rd_data_d),
      .top_sel_d    (top_sel_d),
      .xrd_in_data_d(xrd_in_data_d),
      .xrd_in_en_d  (xrd_in_en_d)
  );

  usp_xbar_wr #(
      .LINK_MASK(USP_LINK_MASK)
  ) u_xbar_wr (
      .mac0_out_q   (mac0_out_q),
      .mac1_out_q   (mac1_out_q),
      .alu_out_q    (alu_out_q),
      .top_wsrc_d   (top_wsrc_d),
      .xwr_wp_data_d(xwr_wp_data_d),
      .xwr_wp_en_d  (xwr_wp_en_d)
  );

  // ------------------------------------------------------------ function units
  usp_mac u_mac0 (
      .clk             (clk),
      .rst_n           (rsync_rst_n),
      .xrd_a_en_d      (xrd_in_en_d[USP_IN_MAC0_A]),
      .xrd_a_d         (xrd_in_data_d[USP_DATA_W*USP_IN_MAC0_A+:USP_DATA_W]),
      .xrd_b_en_d      (xrd_in_en_d[USP_IN_MAC0_B]),
      .xrd_b_d         (xrd_in_data_d[USP_DATA_W*USP_IN_MAC0_B+:USP_DATA_W]),
      .top_acc_d       (top_mac0_acc_d),
      .top_src_d       (top_mac0_src_d),
      .top_ptr_d       (top_mac0_ptr_d),
      .top_cap_d       (top_mac0_cap_d),
      .top_shift_d     (top_mac0_shift_d),
      .top_imm_d       (top_mac0_imm_d),
      .mac_coef_rd_en_d(mac0_coef_rd_en_d),
      .mac_coef_addr_d (mac0_coef_addr_d),
      .coef_rd_data_e1 (coef0_rd_data_e1),
      .mac_out_q       (mac0_out_q),
      .mac_sat_q       (mac0_sat_q)
  );

  usp_mac u_mac1 (
      .clk             (clk),
      .rst_n           (rsync_rst_n),
      .xrd_a_en_d      (xrd_in_en_d[USP_IN_MAC1_A]),
      .xrd_a_d         (xrd_in_data_d[USP_DATA_W*USP_IN_MAC1_A+:USP_DATA_W]),
      .xrd_b_en_d      (xrd_in_en_d[USP_IN_MAC1_B]),
      .xrd_b_d         (xrd_in_data_d[USP_DATA_W*USP_IN_MAC1_B+:USP_DATA_W]),
      .top_acc_d       (top_mac1_acc_d),
      .top_src_d       (top_mac1_src_d),
      .top_ptr_d       (top_mac1_ptr_d),
      .top_cap_d       (top_mac1_cap_d),
      .top_shift_d     (top_mac1_shift_d),
      .top_imm_d       (top_mac1_imm_d),
      .mac_coef_rd_en_d(mac1_coef_rd_en_d),
      .mac_coef_addr_d (mac1_coef_addr_d),
      .coef_rd_data_e1 (coef1_rd_data_e1),
      .mac_out_q       (mac1_out_q),
      .mac_sat_q       (mac1_sat_q)
  );

  usp_alu u_alu (
      .clk             (clk),
      .rst_n           (rsync_rst_n),
      .xrd_a_en_d      (xrd_in_en_d[USP_IN_ALU_A]),
      .xrd_a_d         (xrd_in_data_d[USP_DATA_W*USP_IN_ALU_A+:USP_DATA_W]),
      .xrd_b_en_d      (xrd_in_en_d[USP_IN_ALU_B]),
      .xrd_b_d         (xrd_in_data_d[USP_DATA_W*USP_IN_ALU_B+:USP_DATA_W]),
      .top_op_d        (top_alu_op_d),
      .top_am_d        (top_alu_am_d),
      .top_imm_d       (top_alu_imm_d),
      .alu_ld_addr_e1  (alu_ld_addr_e1),
      .ibank_rd_data_e1(ibank_rd_data_e1),
      .alu_st_en_e1    (alu_st_en_e1),
      .alu_st_addr_e1  (alu_st_addr_e1),
      .alu_st_data_e1  (alu_st_data_e1),
      .alu_out_q       (alu_out_q),
      .alu_sat_q       (alu_sat_q)
  );

endmodule
