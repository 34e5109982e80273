// ubiety-spectra AXI4 read master (specification section 6.8): loader bursts and 16-beat
// frame fetches into the input banks, one burst outstanding, AR channel registered. A burst
// ends at its first RLAST or its expected beat count; beats with no burst are dropped.
module usp_axi_rd (
    input  wire        clk,
    input  wire        rst_n,
    // AR channel
    output reg  [31:0] m_axi_araddr,
    output reg  [ 7:0] m_axi_arlen,
    output reg  [ 2:0] m_axi_arsize,
    output reg  [ 1:0] m_axi_arburst,
    output reg  [ 3:0] m_axi_arid,
    output reg         m_axi_arlock,
    output reg  [ 3:0] m_axi_arcache,
    output reg  [ 2:0] m_axi_arprot,
    output reg         m_axi_arvalid,
    input  wire        m_axi_arready,
    // R channel
    input  wire [31:0] m_axi_rdata,
    input  wire [ 1:0] m_axi_rresp,
    input  wire [ 3:0] m_axi_rid,
    input  wire        m_axi_rlast,
    input  wire        m_axi_rvalid,
    output wire        m_axi_rready,
    // loader client
    input  wire        ldr_ar_req,
    input  wire [31:0] ldr_ar_addr,
    input  wire [ 3:0] ldr_ar_len,
    input  wire        ldr_r_ready,
    output reg         axrd_ldr_ack,
    output wire        axrd_ldr_valid,
    output wire [31:0] axrd_ldr_data,
    output wire        axrd_ldr_err,
    output wire        axrd_ldr_last,
    // frame fetch client
    input  wire        ctrl_fetch_start,
    input  wire [31:0] ctrl_fetch_addr,
    input  wire        ctrl_fetch_bank,
    input  wire        ctrl_fetch_close,
    output reg         axrd_fetch_done,
    output reg         axrd_fetch_err,
    // input bank write port
    output wire        axrd_ibank_wr_en,
    output wire        axrd_ibank_wr_bank,
    output wire [ 3:0] axrd_ibank_wr_beat,
    output wire [31:0] axrd_ibank_wr_data,
    output wire        axrd_idle,
    output reg         axrd_stray
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "usp_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer AXRD_FETCH_LEN = USP_BEATS - 1;  // frame fetch ARLEN

  // Burst slot: AR presented (arvalid) or R beats outstanding (rd_act). One at a time.
  reg         axrd_rd_act_q;  // AR accepted, R beats of the burst still expected
  reg         axrd_cur_ldr_q;  // the burst in the slot belongs to the loader
  reg         axrd_cur_live_q;  // fetch burst whose beats still fill the bank and flags
  reg         axrd_cur_bank_q;  // input bank of the fetch burst
  reg  [ 3:0] axrd_beat_q;  // index of the next expected beat
  reg  [ 3:0] axrd_len_q;  // beats minus one of the burst in the slot
  // Fetch request waiting for the slot (the slot held a loader or an older fetch burst).
  reg         axrd_fpend_q;
  reg  [31:0] axrd_fpend_addr_q;
  reg         axrd_fpend_bank_q;
  reg         axrd_rready_en_q;  // out of reset: RREADY may rise

  wire        axrd_slot_free;
  wire        axrd_fetch_req;
  wire [31:0] axrd_fetch_addr;
  wire        axrd_fetch_bank;
  wire        axrd_issue_fetch;
  wire        axrd_issue_ldr;
  wire        axrd_ar_hs;
  wire        axrd_r_hs;
  wire        axrd_burst_beat;
  wire        axrd_burst_end;
  wire        axrd_last_exp;
  wire        axrd_beat_bad;
  wire        axrd_fetch_beat;

  assign axrd_slot_free = !m_axi_arvalid && !axrd_rd_act_q;

  // A start pulse is served in its own cycle when the slot is free; a close cancels a fetch
  // that has not reached the AR channel yet, a start in the same cycle included.
  assign axrd_fetch_req = (ctrl_fetch_start || axrd_fpend_q) && !ctrl_fetch_close;
  assign axrd_fetch_addr = ctrl_fetch_start ? ctrl_fetch_addr : axrd_fpend_addr_q;
  assign axrd_fetch_bank = ctrl_fetch_start ? ctrl_fetch_bank : axrd_fpend_bank_q;
  assign axrd_issue_fetch = axrd_slot_free && axrd_fetch_req;
  assign axrd_issue_ldr = axrd_slot_free && !axrd_fetch_req && ldr_ar_req && !axrd_ldr_ack;

  // RREADY comes from flops only, never from an R input: low in reset, then high except while
  // a loader burst is outstanding and the loader throttles, so beats with no burst
  // outstanding are taken too.
  assign m_axi_rready = axrd_rready_en_q && (!(axrd_rd_act_q && axrd_cur_ldr_q) || ldr_r_ready);

  assign axrd_ar_hs = m_axi_arvalid && m_axi_arready;
  assign axrd_r_hs = m_axi_rvalid && m_axi_rready;
  assign axrd_burst_beat = axrd_r_hs && axrd_rd_act_q;
  assign axrd_last_exp = (axrd_beat_q == axrd_len_q);
  // The first RLAST or the expected count ends the burst; a mismatch is an error of the beat.
  assign axrd_burst_end = axrd_burst_beat && (axrd_last_exp || m_axi_rlast);
  assign axrd_beat_bad = (m_axi_rresp != USP_AXI_RESP_OKAY) || (m_axi_rid != {USP_AXI_ID_W{1'b0}})
      || (m_axi_rlast != axrd_last_exp);

  // Loader beats pass straight through, one valid pulse per accepted beat.
  assign axrd_ldr_valid = axrd_burst_beat && axrd_cur_ldr_q;
  assign axrd_ldr_data = m_axi_rdata;
  assign axrd_ldr_err = axrd_beat_bad;
  assign axrd_ldr_last = axrd_last_exp || m_axi_rlast;

  // A fetch beat counts unless the fetch was closed or superseded, this cycle included.
  assign axrd_fetch_beat = axrd_burst_beat && !axrd_cur_ldr_q && axrd_cur_live_q &&
      !ctrl_fetch_close && !ctrl_fetch_start;
  assign axrd_ibank_wr_en = axrd_fetch_beat;
  assign axrd_ibank_wr_bank = axrd_cur_bank_q;
  assign axrd_ibank_wr_beat = axrd_beat_q;
  assign axrd_ibank_wr_data = m_axi_rdata;

  assign axrd_idle = axrd_slot_free && !axrd_fpend_q && !ldr_ar_req;

  // AR channel and burst slot
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_arvalid   <= 1'b0;
      m_axi_araddr    <= 32'd0;
      m_axi_arlen     <= 8'd0;
      m_axi_arsize    <= 3'd0;
      m_axi_arburst   <= 2'd0;
      m_axi_arid      <= 4'd0;
      m_axi_arlock    <= 1'b0;
      m_axi_arcache   <= 4'd0;
      m_axi_arprot    <= 3'd0;
      axrd_ldr_ack    <= 1'b0;
      axrd_rd_act_q   <= 1'b0;
      axrd_cur_ldr_q  <= 1'b0;
      axrd_cur_live_q <= 1'b0;
      axrd_cur_bank_q <= 1'b0;
      axrd_beat_q     <= 4'd0;
      axrd_len_q      <= 4'd0;
    end else begin
      // Fixed attributes: zero in reset, constant afterwards.
      m_axi_arsize  <= USP_AXI_SIZE_4B;
      m_axi_arburst <= USP_AXI_BURST_INCR;
      m_axi_arid    <= {USP_AXI_ID_W{1'b0}};
      m_axi_arlock  <= 1'b0;
      m_axi_arcache <= USP_AXI_CACHE;
      m_axi_arprot  <= USP_AXI_PROT;
      axrd_ldr_ack  <= axrd_issue_ldr;
      if (axrd_issue_fetch) begin
        m_axi_arvalid   <= 1'b1;
        m_axi_araddr    <= axrd_fetch_addr;
        m_axi_arlen     <= AXRD_FETCH_LEN[7:0];
        axrd_len_q      <= AXRD_FETCH_LEN[3:0];
        axrd_cur_ldr_q  <= 1'b0;
        axrd_cur_live_q <= 1'b1;
        axrd_cur_bank_q <= axrd_fetch_bank;
      end else if (axrd_issue_ldr) begin
        m_axi_arvalid   <= 1'b1;
        m_axi_araddr    <= ldr_ar_addr;
        m_axi_arlen     <= {4'd0, ldr_ar_len};
        axrd_len_q      <= ldr_ar_len;
        axrd_cur_ldr_q  <= 1'b1;
        axrd_cur_live_q <= 1'b0;
      end else begin
        if (axrd_ar_hs) begin
          m_axi_arvalid <= 1'b0;
          axrd_rd_act_q <= 1'b1;
          axrd_beat_q   <= 4'd0;
        end
        if (axrd_burst_beat) begin
          axrd_beat_q <= axrd_beat_q + 4'd1;
          if (axrd_burst_end) begin
            axrd_rd_act_q <= 1'b0;
          end
        end
        // A close, or a newer start, turns the burst in the slot into one to drain.
        if (ctrl_fetch_close || ctrl_fetch_start) begin
          axrd_cur_live_q <= 1'b0;
        end
      end
    end
  end

  // Pending fetch request, fetch status flags, stray-beat pulse and RREADY enable
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axrd_fpend_q      <= 1'b0;
      axrd_fpend_addr_q <= 32'd0;
      axrd_fpend_bank_q <= 1'b0;
      axrd_fetch_done   <= 1'b0;
      axrd_fetch_err    <= 1'b0;
      axrd_stray        <= 1'b0;
      axrd_rready_en_q  <= 1'b0;
    end else begin
      axrd_rready_en_q <= 1'b1;
      // a beat with no burst outstanding is accepted, dropped and reported
      axrd_stray <= axrd_r_hs && !axrd_rd_act_q;
      if (ctrl_fetch_start) begin
        axrd_fpend_addr_q <= ctrl_fetch_addr;
        axrd_fpend_bank_q <= ctrl_fetch_bank;
      end
      if (axrd_issue_fetch || ctrl_fetch_close) begin
        axrd_fpend_q <= 1'b0;
      end else if (ctrl_fetch_start) begin
        axrd_fpend_q <= 1'b1;
      end
      if (ctrl_fetch_start) begin
        axrd_fetch_done <= 1'b0;
        axrd_fetch_err  <= 1'b0;
      end else if (axrd_fetch_beat) begin
        if (axrd_beat_bad) begin
          axrd_fetch_err <= 1'b1;
        end
        if (axrd_last_exp) begin
          axrd_fetch_done <= 1'b1;
        end
      end
    end
  end

endmodule
