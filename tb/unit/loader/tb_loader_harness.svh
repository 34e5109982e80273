// verilog_syntax: parse-as-module-body
// Loader test harness shared by tb_loader and tb_loader_abort: the real usp_axi_rd, the AXI
// slave model, usp_loader (trimmed mask), usp_imem and both usp_coef_mem, their bound checkers
// and the clock. Included inside the bench module after usp_defs.vh and the link mask.

logic clk;
logic rst_n;

// AXI read channel between usp_axi_rd and the slave model.
logic [31:0] m_axi_araddr;
logic [7:0] m_axi_arlen;
logic [2:0] m_axi_arsize;
logic [1:0] m_axi_arburst;
logic [3:0] m_axi_arid;
logic m_axi_arlock;
logic [3:0] m_axi_arcache;
logic [2:0] m_axi_arprot;
logic m_axi_arvalid;
logic m_axi_arready;
logic [31:0] m_axi_rdata;
logic [1:0] m_axi_rresp;
logic [3:0] m_axi_rid;
logic m_axi_rlast;
logic m_axi_rvalid;
logic m_axi_rready;
int beat_seq;
int beat_index;
int beat_len;
logic beat_bad;
logic beat_end;

logic ctrl_load_start;
logic ctrl_load_abort;
logic [31:0] ctrl_prog_base;
logic ldr_ar_req;
logic [31:0] ldr_ar_addr;
logic [3:0] ldr_ar_len;
logic ldr_r_ready;
logic axrd_ldr_ack;
logic axrd_ldr_valid;
logic [31:0] axrd_ldr_data;
logic axrd_ldr_err;
logic axrd_ldr_last;
logic ldr_imem_wr_en;
logic [8:0] ldr_imem_wr_addr;
logic [159:0] ldr_imem_wr_data;
logic ldr_coef0_wr_en;
logic ldr_coef1_wr_en;
logic [9:0] ldr_coef_wr_addr;
logic [15:0] ldr_coef_wr_data;
logic ldr_done;
logic ldr_fail;
logic [3:0] ldr_err_code;
logic [8:0] ldr_err_index;
logic ldr_busy;
logic [5:0] ldr_rsz;
logic axrd_fetch_done;
logic axrd_fetch_err;
logic axrd_ibank_wr_en;
logic axrd_ibank_wr_bank;
logic [3:0] axrd_ibank_wr_beat;
logic [31:0] axrd_ibank_wr_data;
logic axrd_idle;
logic axrd_stray;

// Engine-side read ports of the memories, used to read the load back.
logic seq_imem_rd_en;
logic [8:0] seq_imem_addr_f0;
logic [159:0] imem_rd_data_f;
logic mac_coef_rd_en[2];
logic [9:0] mac_coef_addr[2];
logic [15:0] coef_rd_data[2];

usp_axi_rd u_axi_rd (
    .clk               (clk),
    .rst_n             (rst_n),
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
    .ctrl_fetch_start  (1'b0),
    .ctrl_fetch_addr   (32'd0),
    .ctrl_fetch_bank   (1'b0),
    .ctrl_fetch_close  (1'b0),
    .axrd_fetch_done   (axrd_fetch_done),
    .axrd_fetch_err    (axrd_fetch_err),
    .axrd_ibank_wr_en  (axrd_ibank_wr_en),
    .axrd_ibank_wr_bank(axrd_ibank_wr_bank),
    .axrd_ibank_wr_beat(axrd_ibank_wr_beat),
    .axrd_ibank_wr_data(axrd_ibank_wr_data),
    .axrd_idle         (axrd_idle),
    .axrd_stray        (axrd_stray)
);

usp_loader #(
    .LINK_MASK(USP_LINK_MASK)
) u_loader (
    .clk             (clk),
    .rst_n           (rst_n),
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
    .mac_coef_rd_en_d(mac_coef_rd_en[0]),
    .mac_coef_addr_d (mac_coef_addr[0]),
    .coef_rd_data_e1 (coef_rd_data[0])
);

usp_coef_mem u_coef1 (
    .clk             (clk),
    .ldr_coef_wr_en  (ldr_coef1_wr_en),
    .ldr_coef_wr_addr(ldr_coef_wr_addr),
    .ldr_coef_wr_data(ldr_coef_wr_data),
    .mac_coef_rd_en_d(mac_coef_rd_en[1]),
    .mac_coef_addr_d (mac_coef_addr[1]),
    .coef_rd_data_e1 (coef_rd_data[1])
);

tb_axi_rd_slave u_slave (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rdata  (m_axi_rdata),
    .m_axi_rresp  (m_axi_rresp),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rlast  (m_axi_rlast),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .beat_seq     (beat_seq),
    .beat_index   (beat_index),
    .beat_len     (beat_len),
    .beat_bad     (beat_bad),
    .beat_end     (beat_end)
);

bind usp_axi_rd usp_axi_chk u_axi_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arid   (m_axi_arid),
    .m_axi_arlock (m_axi_arlock),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arprot (m_axi_arprot),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rdata  (m_axi_rdata),
    .m_axi_rresp  (m_axi_rresp),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rlast  (m_axi_rlast),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .m_axi_awaddr (32'd0),
    .m_axi_awlen  (8'd0),
    .m_axi_awsize (3'd2),
    .m_axi_awburst(2'd1),
    .m_axi_awid   (4'd0),
    .m_axi_awlock (1'b0),
    .m_axi_awcache(4'b0011),
    .m_axi_awprot (3'd0),
    .m_axi_awvalid(1'b0),
    .m_axi_awready(1'b0),
    .m_axi_wdata  (32'd0),
    .m_axi_wstrb  (4'hF),
    .m_axi_wlast  (1'b0),
    .m_axi_wvalid (1'b0),
    .m_axi_wready (1'b0),
    .m_axi_bresp  (2'd0),
    .m_axi_bid    (4'd0),
    .m_axi_bvalid (1'b0),
    .m_axi_bready (1'b0)
);

bind usp_loader usp_loader_chk u_loader_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .ctrl_load_start (ctrl_load_start),
    .ctrl_load_abort (ctrl_load_abort),
    .ldr_ar_req      (ldr_ar_req),
    .ldr_ar_addr     (ldr_ar_addr),
    .ldr_ar_len      (ldr_ar_len),
    .axrd_ldr_ack    (axrd_ldr_ack),
    .axrd_ldr_valid  (axrd_ldr_valid),
    .axrd_ldr_data   (axrd_ldr_data),
    .ldr_imem_wr_en  (ldr_imem_wr_en),
    .ldr_imem_wr_addr(ldr_imem_wr_addr),
    .ldr_coef0_wr_en (ldr_coef0_wr_en),
    .ldr_coef1_wr_en (ldr_coef1_wr_en),
    .ldr_coef_wr_addr(ldr_coef_wr_addr),
    .ldr_done        (ldr_done),
    .ldr_fail        (ldr_fail),
    .ldr_busy        (ldr_busy)
);

initial clk = 1'b0;
always #5 clk = ~clk;
