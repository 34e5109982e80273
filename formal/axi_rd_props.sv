// Formal property wrapper of usp_axi_rd (specification sections 6.8, 9 and 10): AR handshake
// hold, one read burst outstanding, ARLEN range, no 4 KB crossing, RREADY high while idle, no
// AR for a closed fetch (a start with a close in its own cycle included), a start with the
// slot free presents its AR in the next cycle.
// Each property is one expression over hand-kept history registers; assumptions constrain
// the inputs only. The concurrent-SVA twin is tb/checkers/usp_axi_rd_formal_sva.sv.
module axi_rd_props (
    input logic        clk,
    input logic        rst_n,
    input logic        m_axi_arready,
    input logic [31:0] m_axi_rdata,
    input logic [ 1:0] m_axi_rresp,
    input logic [ 3:0] m_axi_rid,
    input logic        m_axi_rlast,
    input logic        m_axi_rvalid,
    input logic        ldr_ar_req,
    input logic [31:0] ldr_ar_addr,
    input logic [ 3:0] ldr_ar_len,
    input logic        ldr_r_ready,
    input logic        ctrl_fetch_start,
    input logic [31:0] ctrl_fetch_addr,
    input logic        ctrl_fetch_bank,
    input logic        ctrl_fetch_close
);
  `include "usp_defs.vh"

  logic [31:0] m_axi_araddr;
  logic [ 7:0] m_axi_arlen;
  logic [ 2:0] m_axi_arsize;
  logic [ 1:0] m_axi_arburst;
  logic [ 3:0] m_axi_arid;
  logic        m_axi_arlock;
  logic [ 3:0] m_axi_arcache;
  logic [ 2:0] m_axi_arprot;
  logic        m_axi_arvalid;
  logic        m_axi_rready;
  logic        axrd_ldr_ack;
  logic        axrd_ldr_valid;
  logic [31:0] axrd_ldr_data;
  logic        axrd_ldr_err;
  logic        axrd_ldr_last;
  logic        axrd_fetch_done;
  logic        axrd_fetch_err;
  logic        axrd_ibank_wr_en;
  logic        axrd_ibank_wr_bank;
  logic [ 3:0] axrd_ibank_wr_beat;
  logic [31:0] axrd_ibank_wr_data;
  logic        axrd_idle;

  usp_axi_rd u_dut (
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
      .axrd_stray        ()
  );

  // ------------------------------------------------------------ history
  logic        past_valid;
  logic        prev_rst_n;
  logic        prev_ar_wait;  // ARVALID high and ARREADY low in the previous cycle
  logic [56:0] prev_ar_payload;
  logic [56:0] ar_payload;
  logic        prev_ldr_req;

  assign ar_payload = {
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arid,
    m_axi_arlock,
    m_axi_arcache,
    m_axi_arprot
  };

  initial past_valid = 1'b0;
  always_ff @(posedge clk) begin
    past_valid      <= 1'b1;
    prev_rst_n      <= rst_n;
    prev_ar_wait    <= m_axi_arvalid && !m_axi_arready;
    prev_ar_payload <= ar_payload;
    prev_ldr_req    <= ldr_ar_req;
  end

  // ------------------------------------------------------------ bus model
  // Read bursts issued (AR handshakes) minus bursts completed (section 6.8: at the first beat
  // with RLAST or the ARLEN + 1 -th beat, whichever comes first).
  logic       ar_hs;
  logic       r_hs;
  logic       env_rd_done;
  logic [1:0] env_rd_cnt_q;
  logic [3:0] env_rd_len_q;
  logic [3:0] env_rd_beat_q;

  assign ar_hs = m_axi_arvalid && m_axi_arready;
  assign r_hs = m_axi_rvalid && m_axi_rready;
  assign env_rd_done = r_hs && (env_rd_cnt_q != 2'd0) &&
      ((env_rd_beat_q == env_rd_len_q) || m_axi_rlast);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      env_rd_cnt_q  <= 2'd0;
      env_rd_len_q  <= 4'd0;
      env_rd_beat_q <= 4'd0;
    end else begin
      if (ar_hs && !env_rd_done && (env_rd_cnt_q != 2'd3)) begin
        env_rd_cnt_q <= env_rd_cnt_q + 2'd1;
      end else if (env_rd_done && !ar_hs) begin
        env_rd_cnt_q <= env_rd_cnt_q - 2'd1;
      end
      if (ar_hs && ((env_rd_cnt_q == 2'd0) || env_rd_done)) begin
        env_rd_len_q  <= m_axi_arlen[3:0];
        env_rd_beat_q <= 4'd0;
      end else if (r_hs && (env_rd_cnt_q != 2'd0)) begin
        env_rd_beat_q <= env_rd_done ? 4'd0 : env_rd_beat_q + 4'd1;
      end
    end
  end

  // Fetch requests (sections 6.8 and 9): a close cancels a fetch whose AR has not been
  // presented, and a close in the cycle of a start cancels that start. From a close until
  // the next start without a close no fetch AR may be presented; one presented already (AR
  // waiting for ARREADY) is not new. A new AR in a cycle with a loader request in it or in
  // the cycle before may be the loader's and is left out.
  logic env_fetch_none_q;
  logic new_ar;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      env_fetch_none_q <= 1'b1;
    end else if (ctrl_fetch_close) begin
      env_fetch_none_q <= 1'b1;
    end else if (ctrl_fetch_start) begin
      env_fetch_none_q <= 1'b0;
    end
  end
  assign new_ar = m_axi_arvalid && !(prev_rst_n && prev_ar_wait);

  // A start without a close while no AR is presented, no burst is outstanding and the loader
  // does not request: the slot is free for it.
  logic        start_free;
  logic        prev_start_free;
  logic [31:0] prev_start_addr;
  assign start_free = ctrl_fetch_start && !ctrl_fetch_close && !ldr_ar_req && !m_axi_arvalid &&
      (env_rd_cnt_q == 2'd0);
  always_ff @(posedge clk) begin
    prev_start_free <= start_free;
    prev_start_addr <= ctrl_fetch_addr;
  end

  // ------------------------------------------------------------ assumptions (inputs only)
  // Verification starts from reset.
  always_comb if (!past_valid) assume (!rst_n);
  // Section 10 (AXI4): a slave returns R beats only for a burst whose AR was handshaken.
  always_comb assume (!rst_n || !m_axi_rvalid || (env_rd_cnt_q != 2'd0));
  // Sections 9 and 10: frame bursts start 64-byte aligned (cfg_in_base and cfg_frame_stride
  // are multiples of 64, checked in CONFIG).
  always_comb assume (!ctrl_fetch_start || (ctrl_fetch_addr[5:0] == 6'd0));
  // Section 7: loader requests are word aligned and never cross a 4 KB page (the loader
  // proof, loader_props, shows this as a guarantee).
  always_comb
    assume (!ldr_ar_req ||
            ((ldr_ar_addr[1:0] == 2'd0) && (({1'b0, ldr_ar_addr[11:2]} + {7'd0, ldr_ar_len})
                                            <= 11'd1023)));

  // ------------------------------------------------------------ properties
  // P1 ARVALID stays high with a stable payload until ARREADY.
  p_ar_hold :
  assert property (@(posedge clk)
      !(past_valid && rst_n && prev_rst_n && prev_ar_wait) ||
      (m_axi_arvalid && (ar_payload == prev_ar_payload)));
  // P2 At most one read burst outstanding; no AR is presented while one is.
  p_rd_one :
  assert property (@(posedge clk)
      !rst_n || ((env_rd_cnt_q <= 2'd1) && (!m_axi_arvalid || (env_rd_cnt_q == 2'd0))));
  // P3 ARLEN is at most 15 (16 beats).
  p_arlen :
  assert property (@(posedge clk) !rst_n || !m_axi_arvalid || (m_axi_arlen <= 8'd15));
  // P4 No burst crosses a 4 KB boundary.
  p_no_4k :
  assert property (@(posedge clk)
      !rst_n || !m_axi_arvalid ||
      (({1'b0, m_axi_araddr[11:2]} + {3'd0, m_axi_arlen}) <= 11'd1023));
  // P5 Section 6.8: from the second cycle out of reset RREADY is high while no burst is
  // outstanding, so a stray beat is taken.
  p_rready :
  assert property (@(posedge clk) !(rst_n && prev_rst_n) || (env_rd_cnt_q != 2'd0) || m_axi_rready);
  // P6 Sections 6.8 and 9: no AR for a fetch closed before its AR was presented, nor for a
  // start with a close in its own cycle (the frame-0 fetch judged by a tick in its start
  // cycle), whether the slot was free or busy at that start.
  p_no_ar_closed :
  assert property (@(posedge clk)
      !(rst_n && env_fetch_none_q && new_ar && !ldr_ar_req && !prev_ldr_req));
  // P7 Sections 6.8 and 9: a start without a close while no AR is presented and no burst is
  // outstanding presents its 16-beat AR at its address in the next cycle (the frame-1 fetch
  // after a cancelled frame-0 start goes out at once).
  p_ar_at_once :
  assert property (@(posedge clk)
      !(past_valid && rst_n && prev_rst_n && prev_start_free) ||
      (m_axi_arvalid && (m_axi_araddr == prev_start_addr) && (m_axi_arlen == 8'd15)));

endmodule
