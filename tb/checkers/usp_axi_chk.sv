// AXI4 master protocol checker for the ubiety-spectra bus subset (spec sections 3, 6.8 and 10).
// Ports are named like the usp_top pins so that it binds to usp_top, usp_axi_rd, usp_axi_wr or
// a testbench; unused channels may be tied inactive. Tracks one read and one write burst. A test
// that sends stray R beats on purpose sets stray_ok.
module usp_axi_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] m_axi_araddr,
    input logic [ 7:0] m_axi_arlen,
    input logic [ 2:0] m_axi_arsize,
    input logic [ 1:0] m_axi_arburst,
    input logic [ 3:0] m_axi_arid,
    input logic        m_axi_arlock,
    input logic [ 3:0] m_axi_arcache,
    input logic [ 2:0] m_axi_arprot,
    input logic        m_axi_arvalid,
    input logic        m_axi_arready,
    input logic [31:0] m_axi_rdata,
    input logic [ 1:0] m_axi_rresp,
    input logic [ 3:0] m_axi_rid,
    input logic        m_axi_rlast,
    input logic        m_axi_rvalid,
    input logic        m_axi_rready,
    input logic [31:0] m_axi_awaddr,
    input logic [ 7:0] m_axi_awlen,
    input logic [ 2:0] m_axi_awsize,
    input logic [ 1:0] m_axi_awburst,
    input logic [ 3:0] m_axi_awid,
    input logic        m_axi_awlock,
    input logic [ 3:0] m_axi_awcache,
    input logic [ 2:0] m_axi_awprot,
    input logic        m_axi_awvalid,
    input logic        m_axi_awready,
    input logic [31:0] m_axi_wdata,
    input logic [ 3:0] m_axi_wstrb,
    input logic        m_axi_wlast,
    input logic        m_axi_wvalid,
    input logic        m_axi_wready,
    input logic [ 1:0] m_axi_bresp,
    input logic [ 3:0] m_axi_bid,
    input logic        m_axi_bvalid,
    input logic        m_axi_bready
);
  `include "usp_defs.vh"

  // ------------------------------------------------------------ handshakes
  logic ar_hs;
  logic r_hs;
  logic aw_hs;
  logic w_hs;
  logic b_hs;
  assign ar_hs = m_axi_arvalid && m_axi_arready;
  assign r_hs  = m_axi_rvalid && m_axi_rready;
  assign aw_hs = m_axi_awvalid && m_axi_awready;
  assign w_hs  = m_axi_wvalid && m_axi_wready;
  assign b_hs  = m_axi_bvalid && m_axi_bready;

  logic stray_ok;  // set by a test whose slave sends R beats with no burst outstanding
  initial stray_ok = 1'b0;

  // ------------------------------------------------------------ read burst tracking
  // A burst ends at its first beat with RLAST or on its expected beat count (ARLEN + 1).
  logic       chk_rd_out_q;
  logic [4:0] chk_rd_left_q;
  logic       rd_last_beat;
  assign rd_last_beat = r_hs && chk_rd_out_q && (chk_rd_left_q == 5'd1 || m_axi_rlast);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_rd_out_q  <= 1'b0;
      chk_rd_left_q <= 5'd0;
    end else begin
      if (ar_hs) begin
        chk_rd_out_q  <= 1'b1;
        chk_rd_left_q <= {1'b0, m_axi_arlen[3:0]} + 5'd1;
      end else if (rd_last_beat) begin
        chk_rd_out_q  <= 1'b0;
        chk_rd_left_q <= 5'd0;
      end else if (r_hs && chk_rd_out_q) begin
        chk_rd_left_q <= chk_rd_left_q - 5'd1;
      end
    end
  end

  // ------------------------------------------------------------ write burst tracking
  // From the AW (or first W) of a burst to its B. W may start in the cycle of AW.
  logic       chk_aw_acc_q;
  logic [3:0] chk_aw_len_q;
  logic [4:0] chk_w_cnt_q;
  logic       chk_w_done_q;
  logic       eff_aw_acc;
  logic [4:0] eff_w_cnt;
  logic       eff_w_done;
  logic [3:0] eff_len;
  logic       w_last_exp;

  // A B handshake closes the old burst, so AW and W in that cycle belong to the next one.
  assign eff_aw_acc = chk_aw_acc_q && !b_hs;
  assign eff_w_cnt  = b_hs ? 5'd0 : chk_w_cnt_q;
  assign eff_w_done = chk_w_done_q && !b_hs;
  assign eff_len    = eff_aw_acc ? chk_aw_len_q : m_axi_awlen[3:0];
  assign w_last_exp = (eff_w_cnt == {1'b0, eff_len});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_aw_acc_q <= 1'b0;
      chk_aw_len_q <= 4'd0;
      chk_w_cnt_q  <= 5'd0;
      chk_w_done_q <= 1'b0;
    end else begin
      if (aw_hs) begin
        chk_aw_acc_q <= 1'b1;
        chk_aw_len_q <= m_axi_awlen[3:0];
      end else if (b_hs) begin
        chk_aw_acc_q <= 1'b0;
      end
      if (w_hs) begin
        chk_w_cnt_q  <= eff_w_cnt + 5'd1;
        chk_w_done_q <= w_last_exp;
      end else if (b_hs) begin
        chk_w_cnt_q  <= 5'd0;
        chk_w_done_q <= 1'b0;
      end
    end
  end

  // ------------------------------------------------------------ reset and X
  a_rst_valids_low :
  assert property (@(posedge clk) !rst_n |-> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid)
  else $error("AXI: a VALID is high in reset");

  a_ctrl_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {m_axi_arvalid, m_axi_awvalid, m_axi_wvalid, m_axi_rready, m_axi_bready}
  ))
  else $error("AXI: VALID or READY driven by the master is X");

  a_ar_payload_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> !$isunknown(
      {m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arid, m_axi_arlock}
  ))
  else $error("AXI: AR payload X while ARVALID");

  a_aw_payload_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> !$isunknown(
      {m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awid, m_axi_awlock}
  ))
  else $error("AXI: AW payload X while AWVALID");

  a_w_payload_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> !$isunknown(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else $error("AXI: W payload X while WVALID");

  // ------------------------------------------------------------ VALID held, payload stable
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid)
  else $error("AXI: ARVALID dropped before ARREADY");

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=> $stable(
      {
        m_axi_araddr,
        m_axi_arlen,
        m_axi_arsize,
        m_axi_arburst,
        m_axi_arid,
        m_axi_arlock,
        m_axi_arcache,
        m_axi_arprot
      }
  ))
  else $error("AXI: AR payload changed while ARVALID and not ARREADY");

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid)
  else $error("AXI: AWVALID dropped before AWREADY");

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready |=> $stable(
      {
        m_axi_awaddr,
        m_axi_awlen,
        m_axi_awsize,
        m_axi_awburst,
        m_axi_awid,
        m_axi_awlock,
        m_axi_awcache,
        m_axi_awprot
      }
  ))
  else $error("AXI: AW payload changed while AWVALID and not AWREADY");

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid)
  else $error("AXI: WVALID dropped before WREADY");

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=> $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else $error("AXI: W payload changed while WVALID and not WREADY");

  // ------------------------------------------------------------ AR attributes
  a_ar_len :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_arlen <= 8'd15)
  else $error("AXI: ARLEN over 15");

  a_ar_attr :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arsize == USP_AXI_SIZE_4B && m_axi_arburst == USP_AXI_BURST_INCR &&
      m_axi_arid == 4'd0 && !m_axi_arlock && m_axi_arcache == USP_AXI_CACHE &&
      m_axi_arprot == USP_AXI_PROT)
  else $error("AXI: AR size, burst, id, lock, cache or prot wrong");

  a_ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_araddr[1:0] == 2'b00)
  else $error("AXI: ARADDR not word aligned");

  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> ({1'b0, m_axi_araddr[11:0]} + {7'd0, m_axi_arlen[3:0], 2'b00} + 13'd4) <= 13'd4096)
  else $error("AXI: read burst crosses a 4 KB boundary");

  // ------------------------------------------------------------ AW and W attributes
  a_aw_len :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awlen <= 8'd15)
  else $error("AXI: AWLEN over 15");

  a_aw_attr :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awsize == USP_AXI_SIZE_4B && m_axi_awburst == USP_AXI_BURST_INCR &&
      m_axi_awid == 4'd0 && !m_axi_awlock && m_axi_awcache == USP_AXI_CACHE &&
      m_axi_awprot == USP_AXI_PROT)
  else $error("AXI: AW size, burst, id, lock, cache or prot wrong");

  a_aw_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awaddr[1:0] == 2'b00)
  else $error("AXI: AWADDR not word aligned");

  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> ({1'b0, m_axi_awaddr[11:0]} + {7'd0, m_axi_awlen[3:0], 2'b00} + 13'd4) <= 13'd4096)
  else $error("AXI: write burst crosses a 4 KB boundary");

  a_w_strb :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> m_axi_wstrb == 4'hF)
  else $error("AXI: WSTRB not all ones");

  // ------------------------------------------------------------ outstanding bursts
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> !chk_rd_out_q || rd_last_beat)
  else $error("AXI: ARVALID while a read burst is outstanding");

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> !eff_aw_acc)
  else $error("AXI: AWVALID while a write burst is outstanding");

  a_w_has_aw :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid |-> !eff_w_done && (eff_aw_acc || m_axi_awvalid))
  else $error("AXI: W beat outside a write burst (no AW, or after WLAST)");

  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> m_axi_wlast == w_last_exp)
  else $error("AXI: WLAST not exactly on the last beat of the burst");

  // Slave-side rules, so that a testbench slave model cannot hide a master fault.
  a_r_has_ar :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> chk_rd_out_q || stray_ok)
  else $error("AXI: RVALID without an outstanding read burst");

  a_b_after_w :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid |-> chk_aw_acc_q && chk_w_done_q)
  else $error("AXI: BVALID before AW and the last W beat");

endmodule
