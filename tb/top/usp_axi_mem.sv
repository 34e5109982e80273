// AXI4 memory slave model for the usp_top testbench: a word array with programmable first-beat
// latency, per-beat waits, random ready, per-burst injected errors (an early RLAST that ends the
// burst or that the rest of the burst follows anyway), stray R beats, exact placement of the last
// beat of a frame fetch against the read budget, a W stall and a B delay on chosen write bursts.
// Checks the master side of the bus rules (specification section 10) so that the Icarus build,
// which has no bound checkers, checks too.
module usp_axi_mem #(
    parameter integer WORDS = 65536,
    parameter integer MAX_BURSTS = 4096
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [ 31:0] tb_cycle,
    // AR
    input  logic [ 31:0] m_axi_araddr,
    input  logic [  7:0] m_axi_arlen,
    input  logic [  2:0] m_axi_arsize,
    input  logic [  1:0] m_axi_arburst,
    input  logic [  3:0] m_axi_arid,
    input  logic         m_axi_arlock,
    input  logic [  3:0] m_axi_arcache,
    input  logic [  2:0] m_axi_arprot,
    input  logic         m_axi_arvalid,
    output logic         m_axi_arready,
    // R
    output logic [ 31:0] m_axi_rdata,
    output logic [  1:0] m_axi_rresp,
    output logic [  3:0] m_axi_rid,
    output logic         m_axi_rlast,
    output logic         m_axi_rvalid,
    input  logic         m_axi_rready,
    // AW
    input  logic [ 31:0] m_axi_awaddr,
    input  logic [  7:0] m_axi_awlen,
    input  logic [  2:0] m_axi_awsize,
    input  logic [  1:0] m_axi_awburst,
    input  logic [  3:0] m_axi_awid,
    input  logic         m_axi_awlock,
    input  logic [  3:0] m_axi_awcache,
    input  logic [  2:0] m_axi_awprot,
    input  logic         m_axi_awvalid,
    output logic         m_axi_awready,
    // W
    input  logic [ 31:0] m_axi_wdata,
    input  logic [  3:0] m_axi_wstrb,
    input  logic         m_axi_wlast,
    input  logic         m_axi_wvalid,
    output logic         m_axi_wready,
    // B
    output logic [  1:0] m_axi_bresp,
    output logic [  3:0] m_axi_bid,
    output logic         m_axi_bvalid,
    input  logic         m_axi_bready,
    // backdoor slot writes from the sensor (16 words)
    input  logic         bd_wr_en,
    input  logic [ 31:0] bd_wr_addr,
    input  logic [511:0] bd_wr_data,
    // accepted ticks from the interval monitor, for budget placement
    input  logic         acc_tick_valid,
    input  logic [ 31:0] acc_tick_cycle,
    // completed read bursts
    output logic         rd_burst_done,
    output logic         rd_burst_is_fetch,
    output logic [ 31:0] rd_burst_addr,
    output logic         rd_burst_err,
    output logic [ 31:0] rd_burst_ar_cycle,
    output logic [ 31:0] rd_burst_last_cycle,
    // an R beat taken while the master has no burst outstanding (stray, or after an early RLAST)
    output logic         rd_stray_hs,
    // completed write bursts (all W beats and AW received)
    output logic         wr_burst_done,
    output logic [ 31:0] wr_burst_addr,
    output logic [511:0] wr_burst_data,
    // B handshake carrying an injected error
    output logic         b_err_hs
);
  `include "usp_defs.vh"

  // error kinds for read bursts (frame fetches and loader bursts)
  localparam integer ERR_NONE = 0;
  localparam integer ERR_SLVERR = 1;
  localparam integer ERR_DECERR = 2;
  localparam integer ERR_EXOKAY = 3;
  localparam integer ERR_BAD_ID = 4;
  localparam integer ERR_LAST_EARLY = 5;
  localparam integer ERR_LAST_MISSING = 6;
  localparam integer ERR_LAST_CUT = 7;  // early RLAST, and the slave sends no more of the burst

  logic [31:0] mem[0:WORDS-1];

  // ------------------------------------------------------------ configuration (set by the test)
  integer ar_ready_pct;
  integer aw_ready_pct;
  integer w_ready_pct;
  integer first_lat_min;
  integer first_lat_max;
  integer beat_wait_min;
  integer beat_wait_max;
  integer b_lat_min;
  integer b_lat_max;
  logic [31:0] img_lo;  // byte range of the program image: reads there are loader bursts
  logic [31:0] img_hi;
  integer fetch_err_kind[0:MAX_BURSTS-1];
  integer fetch_err_beat[0:MAX_BURSTS-1];
  integer fetch_late_ofs[0:MAX_BURSTS-1];  // last beat at T(prev tick) + ofs; 0 = normal
  integer load_err_kind[0:MAX_BURSTS-1];
  integer write_err_kind[0:MAX_BURSTS-1];  // 1 SLVERR, 2 DECERR, 3 EXOKAY, 4 BID
  // W stall: WREADY low for write burst w_stall_burst until w_stall_ofs cycles after accepted
  // tick w_stall_tick; B delay: the B of write burst b_delay_burst comes b_delay_cycles later.
  integer w_stall_burst;
  integer w_stall_tick;
  integer w_stall_ofs;
  integer b_delay_burst;
  integer b_delay_cycles;
  // stray R beats to send while no read burst is outstanding (ARREADY low meanwhile)
  integer stray_pending;

  // ------------------------------------------------------------ counters since restart
  integer fetch_count;
  integer load_count;
  integer write_count;
  integer tick_count;
  integer tick_pos[0:MAX_BURSTS-1];
  integer load_next_addr;  // loader reads the image in order
  integer total_ar;
  integer late_placed;
  integer strays_sent;  // R beats the master must take as stray
  integer cut_bursts;  // read bursts ended by an early RLAST
  integer w_stall_cycles;  // cycles WREADY was held low by the stall
  integer checks;

  // ------------------------------------------------------------ read state
  logic rd_active;
  logic rd_fetch;
  integer rd_index;
  logic [31:0] rd_addr;
  integer rd_len;
  integer rd_beat;
  integer rd_wait;
  integer rd_kind;
  integer rd_err_beat;
  integer rd_target;
  logic rd_any_err;
  integer rd_ar_cycle;
  logic rd_tail;  // the master ended this burst at an early RLAST: the rest are stray beats
  logic stray_on_bus;
  // AR stability
  logic ar_waiting;
  logic [56:0] ar_saved;

  // ------------------------------------------------------------ write state
  logic aw_got;
  logic [31:0] aw_addr_q;
  integer w_count;
  logic w_done;
  logic [511:0] w_buf;
  logic b_sched;
  integer b_wait;
  integer b_kind;
  logic aw_waiting;
  logic [56:0] aw_saved;
  logic w_waiting;
  logic [36:0] w_saved;

  function automatic integer rand_range(input integer lo, input integer hi);
    if (hi <= lo) rand_range = lo;
    else rand_range = lo + ($urandom % (hi - lo + 1));
  endfunction

  function automatic logic rand_pct(input integer pct);
    rand_pct = ($urandom % 100) < pct;
  endfunction

  function automatic integer word_index(input logic [31:0] byte_addr);
    if (byte_addr >= 4 * WORDS) begin
      $fatal(1, "usp_axi_mem: access at 0x%08h outside the memory", byte_addr);
    end
    word_index = {2'b00, byte_addr[31:2]};
  endfunction

  task automatic clear_injections();
    integer i;
    for (i = 0; i < MAX_BURSTS; i = i + 1) begin
      fetch_err_kind[i] = ERR_NONE;
      fetch_err_beat[i] = 0;
      fetch_late_ofs[i] = 0;
      load_err_kind[i]  = ERR_NONE;
      write_err_kind[i] = ERR_NONE;
    end
    w_stall_burst  = -1;
    w_stall_tick   = 0;
    w_stall_ofs    = 0;
    b_delay_burst  = -1;
    b_delay_cycles = 0;
  endtask

  // New engine run (reset or enable rise): burst and tick numbering start again.
  task automatic restart();
    fetch_count    = 0;
    load_count     = 0;
    write_count    = 0;
    tick_count     = 0;
    load_next_addr = img_lo;
  endtask

  task automatic fill_pattern(input logic [31:0] salt);
    integer i;
    for (i = 0; i < WORDS; i = i + 1) mem[i] = {16'hBAD0 ^ salt[15:0], i[15:0]};
  endtask

  initial begin
    integer seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    seed = seed + 101;
    void'($urandom(seed));
    ar_ready_pct = 100;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    first_lat_min = 0;
    first_lat_max = 0;
    beat_wait_min = 0;
    beat_wait_max = 0;
    b_lat_min = 0;
    b_lat_max = 0;
    img_lo = 0;
    img_hi = 0;
    total_ar = 0;
    late_placed = 0;
    strays_sent = 0;
    cut_bursts = 0;
    w_stall_cycles = 0;
    stray_pending = 0;
    checks = 0;
    clear_injections();
    restart();
  end

  // ------------------------------------------------------------ address channel checks
  task automatic check_addr_attr(input logic [31:0] addr, input logic [7:0] len,
                                 input logic [2:0] size, input logic [1:0] burst,
                                 input logic [3:0] id, input logic lock, input logic [3:0] cache,
                                 input logic [2:0] prot, input logic is_read);
    if (len > 8'd15)
      $fatal(1, "usp_axi_mem: %s burst of %0d beats", is_read ? "read" : "write", len + 1);
    if (size != USP_AXI_SIZE_4B || burst != USP_AXI_BURST_INCR || id != 4'd0 || lock ||
        cache != USP_AXI_CACHE || prot != USP_AXI_PROT)
      $fatal(
          1,
          "usp_axi_mem: %s attributes size %0d burst %0d id %0d lock %0d cache %0d prot %0d",
          is_read ? "AR" : "AW",
          size,
          burst,
          id,
          lock,
          cache,
          prot
      );
    if (addr[1:0] != 2'b00) $fatal(1, "usp_axi_mem: unaligned address 0x%08h", addr);
    if ({1'b0, addr[11:0]} + 13'd4 * ({5'd0, len} + 13'd1) > 13'd4096)
      $fatal(1, "usp_axi_mem: burst at 0x%08h of %0d beats crosses 4 KB", addr, len + 1);
    checks = checks + 1;
  endtask

  // ------------------------------------------------------------ read channel
  always @(posedge clk or negedge rst_n) begin : read_channel
    logic rv;
    logic accepted_last;
    logic [31:0] stray_bits;
    integer i;
    if (!rst_n) begin
      m_axi_arready <= 1'b0;
      m_axi_rvalid <= 1'b0;
      m_axi_rdata <= 32'd0;
      m_axi_rresp <= 2'd0;
      m_axi_rid <= 4'd0;
      m_axi_rlast <= 1'b0;
      rd_burst_done <= 1'b0;
      rd_burst_is_fetch <= 1'b0;
      rd_burst_addr <= 32'd0;
      rd_burst_err <= 1'b0;
      rd_burst_ar_cycle <= 32'd0;
      rd_burst_last_cycle <= 32'd0;
      rd_stray_hs <= 1'b0;
      rd_active = 1'b0;
      rd_tail = 1'b0;
      stray_on_bus = 1'b0;
      stray_pending = 0;
      ar_waiting = 1'b0;
      restart();
    end else begin
      if (bd_wr_en) begin
        for (i = 0; i < 16; i = i + 1) mem[word_index(bd_wr_addr)+i] = bd_wr_data[32*i+:32];
      end
      if (acc_tick_valid) begin
        tick_pos[tick_count] = acc_tick_cycle;
        tick_count = tick_count + 1;
      end
      rv = m_axi_rvalid;
      rd_burst_done <= 1'b0;
      rd_stray_hs   <= 1'b0;
      accepted_last = 1'b0;
      // AR payload must hold while ARVALID waits for ARREADY
      if (ar_waiting) begin
        if (!m_axi_arvalid) $fatal(1, "usp_axi_mem: ARVALID dropped before ARREADY");
        if ({m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arid, m_axi_arlock,
             m_axi_arcache, m_axi_arprot} != ar_saved)
          $fatal(1, "usp_axi_mem: AR payload changed while waiting for ARREADY");
      end
      ar_waiting = m_axi_arvalid && !m_axi_arready;
      ar_saved = {
        m_axi_araddr,
        m_axi_arlen,
        m_axi_arsize,
        m_axi_arburst,
        m_axi_arid,
        m_axi_arlock,
        m_axi_arcache,
        m_axi_arprot
      };
      // R beat handshake
      if (rv && m_axi_rready && stray_on_bus) begin
        rv = 1'b0;
        stray_on_bus = 1'b0;
        stray_pending = stray_pending - 1;
        strays_sent = strays_sent + 1;
        rd_stray_hs <= 1'b1;
      end else if (rv && m_axi_rready) begin
        if (!rd_active) $fatal(1, "usp_axi_mem: R beat without a burst");
        rv = 1'b0;
        if (rd_tail) begin
          strays_sent = strays_sent + 1;
          rd_stray_hs <= 1'b1;
        end
        if (rd_beat == rd_len || (m_axi_rlast && rd_kind == ERR_LAST_CUT)) begin
          if (rd_beat != rd_len) cut_bursts = cut_bursts + 1;
          if (rd_target >= 0 && tb_cycle != rd_target)
            $fatal(
                1,
                "usp_axi_mem: last beat of fetch %0d at %0d, placed for %0d",
                rd_index,
                tb_cycle,
                rd_target
            );
          if (rd_target >= 0) late_placed = late_placed + 1;
          rd_burst_done <= 1'b1;
          rd_burst_is_fetch <= rd_fetch;
          rd_burst_addr <= rd_addr;
          rd_burst_err <= rd_any_err;
          rd_burst_ar_cycle <= rd_ar_cycle;
          rd_burst_last_cycle <= tb_cycle;
          rd_active = 1'b0;
          rd_tail = 1'b0;
          accepted_last = 1'b1;
        end else begin
          // After an early RLAST the master has ended the burst (specification 6.8).
          if (m_axi_rlast) rd_tail = 1'b1;
          rd_beat = rd_beat + 1;
          rd_wait = rand_range(beat_wait_min, beat_wait_max);
        end
      end
      // AR handshake: one read burst outstanding at most (a new AR in the cycle of the last
      // beat is allowed)
      if (m_axi_arvalid && m_axi_arready) begin
        if (rd_active) $fatal(1, "usp_axi_mem: second read burst while one is outstanding");
        if (stray_on_bus) $fatal(1, "usp_axi_mem: AR taken while a stray beat is on the bus");
        check_addr_attr(m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arid,
                        m_axi_arlock, m_axi_arcache, m_axi_arprot, 1'b1);
        void'(word_index(m_axi_araddr + {22'd0, m_axi_arlen, 2'b00}));
        total_ar = total_ar + 1;
        rd_active = 1'b1;
        rd_addr = m_axi_araddr;
        rd_len = {24'd0, m_axi_arlen};
        rd_beat = 0;
        rd_wait = rand_range(first_lat_min, first_lat_max);
        rd_any_err = 1'b0;
        rd_ar_cycle = tb_cycle;
        rd_target = -1;
        rd_tail = 1'b0;
        rd_fetch = !(m_axi_araddr >= img_lo && m_axi_araddr < img_hi);
        if (rd_fetch) begin
          if (m_axi_arlen != 8'd15 || m_axi_araddr[5:0] != 6'd0)
            $fatal(
                1, "usp_axi_mem: frame fetch at 0x%08h of %0d beats", m_axi_araddr, m_axi_arlen + 1
            );
          rd_index = fetch_count;
          rd_kind = fetch_err_kind[fetch_count];
          rd_err_beat = fetch_err_beat[fetch_count];
          if (fetch_late_ofs[fetch_count] != 0) begin
            if (fetch_count == 0 || tick_count < fetch_count)
              $fatal(1, "usp_axi_mem: placed fetch %0d has no tick", fetch_count);
            rd_target = tick_pos[fetch_count-1] + fetch_late_ofs[fetch_count];
          end
          fetch_count = fetch_count + 1;
        end else begin
          if (m_axi_araddr != load_next_addr)
            $fatal(
                1,
                "usp_axi_mem: loader read at 0x%08h, image continues at 0x%08h",
                m_axi_araddr,
                load_next_addr
            );
          load_next_addr = load_next_addr + 4 * ({24'd0, m_axi_arlen} + 1);
          rd_index = load_count;
          rd_kind = load_err_kind[load_count];
          rd_err_beat = rand_range(0, {24'd0, m_axi_arlen});
          load_count = load_count + 1;
        end
      end
      // a stray beat while no burst is outstanding, with random payload
      if (!rd_active && !rv && stray_pending > 0) begin
        stray_bits = $urandom;
        rv = 1'b1;
        stray_on_bus = 1'b1;
        m_axi_rdata <= $urandom;
        m_axi_rresp <= stray_bits[1:0];
        m_axi_rid   <= (stray_bits[9:8] == 2'd0) ? stray_bits[7:4] : 4'd0;
        m_axi_rlast <= stray_bits[12];
      end
      // present the next beat
      if (rd_active && !rv) begin
        if (rd_beat == rd_len && rd_target >= 0) begin
          if (tb_cycle + 1 > rd_target)
            $fatal(
                1, "usp_axi_mem: fetch %0d cannot meet its placement at %0d", rd_index, rd_target
            );
          if (tb_cycle + 1 == rd_target) rd_wait = 0;
          else rd_wait = 1;
        end
        if (rd_wait > 0) begin
          rd_wait = rd_wait - 1;
        end else begin
          rv = 1'b1;
          m_axi_rdata <= mem[word_index(rd_addr+4*rd_beat)];
          m_axi_rresp <= USP_AXI_RESP_OKAY;
          m_axi_rid   <= 4'd0;
          m_axi_rlast <= (rd_beat == rd_len);
          if (rd_beat == rd_err_beat) begin
            case (rd_kind)
              ERR_SLVERR: m_axi_rresp <= USP_AXI_RESP_SLVERR;
              ERR_DECERR: m_axi_rresp <= USP_AXI_RESP_DECERR;
              ERR_EXOKAY: m_axi_rresp <= USP_AXI_RESP_EXOKAY;
              ERR_BAD_ID: m_axi_rid <= 4'd1;
              ERR_LAST_EARLY, ERR_LAST_CUT: m_axi_rlast <= 1'b1;
              default: ;
            endcase
            if (rd_kind != ERR_NONE && rd_kind != ERR_LAST_MISSING) rd_any_err = 1'b1;
          end
          if (rd_beat == rd_len && rd_kind == ERR_LAST_MISSING) begin
            m_axi_rlast <= 1'b0;
            rd_any_err = 1'b1;
          end
        end
      end
      m_axi_rvalid  <= rv;
      m_axi_arready <= rand_pct(ar_ready_pct) && stray_pending == 0;
    end
  end

  // ------------------------------------------------------------ write channel
  always @(posedge clk or negedge rst_n) begin : write_channel
    logic   bv;
    integer i;
    if (!rst_n) begin
      m_axi_awready <= 1'b0;
      m_axi_wready <= 1'b0;
      m_axi_bvalid <= 1'b0;
      m_axi_bresp <= 2'd0;
      m_axi_bid <= 4'd0;
      wr_burst_done <= 1'b0;
      wr_burst_addr <= 32'd0;
      wr_burst_data <= 512'd0;
      b_err_hs <= 1'b0;
      aw_got = 1'b0;
      w_count = 0;
      w_done = 1'b0;
      b_sched = 1'b0;
      aw_waiting = 1'b0;
      w_waiting = 1'b0;
    end else begin
      bv = m_axi_bvalid;
      wr_burst_done <= 1'b0;
      b_err_hs <= 1'b0;
      if (aw_waiting) begin
        if (!m_axi_awvalid) $fatal(1, "usp_axi_mem: AWVALID dropped before AWREADY");
        if ({m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awid, m_axi_awlock,
             m_axi_awcache, m_axi_awprot} != aw_saved)
          $fatal(1, "usp_axi_mem: AW payload changed while waiting for AWREADY");
      end
      aw_waiting = m_axi_awvalid && !m_axi_awready;
      aw_saved = {
        m_axi_awaddr,
        m_axi_awlen,
        m_axi_awsize,
        m_axi_awburst,
        m_axi_awid,
        m_axi_awlock,
        m_axi_awcache,
        m_axi_awprot
      };
      if (w_waiting) begin
        if (!m_axi_wvalid) $fatal(1, "usp_axi_mem: WVALID dropped before WREADY");
        if ({m_axi_wdata, m_axi_wstrb, m_axi_wlast} != w_saved)
          $fatal(1, "usp_axi_mem: W payload changed while waiting for WREADY");
      end
      w_waiting = m_axi_wvalid && !m_axi_wready;
      w_saved   = {m_axi_wdata, m_axi_wstrb, m_axi_wlast};
      // B handshake closes the burst; AW and W in this cycle belong to the next one
      if (bv && m_axi_bready) begin
        bv = 1'b0;
        if (b_kind != 0) b_err_hs <= 1'b1;
        aw_got = 1'b0;
        w_count = 0;
        w_done = 1'b0;
        b_sched = 1'b0;
        write_count = write_count + 1;
      end
      if (m_axi_awvalid && m_axi_awready) begin
        if (aw_got) $fatal(1, "usp_axi_mem: second write burst while one is outstanding");
        check_addr_attr(m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awid,
                        m_axi_awlock, m_axi_awcache, m_axi_awprot, 1'b0);
        if (m_axi_awlen != 8'd15 || m_axi_awaddr[5:0] != 6'd0)
          $fatal(
              1, "usp_axi_mem: spectrum write at 0x%08h of %0d beats", m_axi_awaddr, m_axi_awlen + 1
          );
        void'(word_index(m_axi_awaddr + 60));
        aw_got = 1'b1;
        aw_addr_q = m_axi_awaddr;
      end
      if (m_axi_wvalid && m_axi_wready) begin
        if (w_done) $fatal(1, "usp_axi_mem: W beat after WLAST of the outstanding burst");
        if (m_axi_wstrb != 4'hF) $fatal(1, "usp_axi_mem: WSTRB 0x%h", m_axi_wstrb);
        if (m_axi_wlast != (w_count == 15))
          $fatal(1, "usp_axi_mem: WLAST %0d on beat %0d", m_axi_wlast, w_count);
        w_buf[32*w_count+:32] = m_axi_wdata;
        w_count = w_count + 1;
        if (m_axi_wlast) w_done = 1'b1;
        checks = checks + 1;
      end
      if (aw_got && w_done && !b_sched) begin
        for (i = 0; i < 16; i = i + 1) mem[word_index(aw_addr_q)+i] = w_buf[32*i+:32];
        wr_burst_done <= 1'b1;
        wr_burst_addr <= aw_addr_q;
        wr_burst_data <= w_buf;
        b_sched = 1'b1;
        b_wait  = rand_range(b_lat_min, b_lat_max);
        if (write_count == b_delay_burst) b_wait = b_wait + b_delay_cycles;
        b_kind = write_err_kind[write_count];
      end else if (b_sched && !bv) begin
        if (b_wait > 0) begin
          b_wait = b_wait - 1;
        end else begin
          bv = 1'b1;
          m_axi_bid <= (b_kind == 4) ? 4'd1 : 4'd0;
          case (b_kind)
            1: m_axi_bresp <= USP_AXI_RESP_SLVERR;
            2: m_axi_bresp <= USP_AXI_RESP_DECERR;
            3: m_axi_bresp <= USP_AXI_RESP_EXOKAY;
            default: m_axi_bresp <= USP_AXI_RESP_OKAY;
          endcase
        end
      end
      m_axi_bvalid  <= bv;
      m_axi_awready <= rand_pct(aw_ready_pct);
      if (write_count == w_stall_burst &&
          !(tick_count > w_stall_tick && tb_cycle + 1 >= tick_pos[w_stall_tick] + w_stall_ofs)) begin
        m_axi_wready <= 1'b0;
        w_stall_cycles = w_stall_cycles + 1;
      end else begin
        m_axi_wready <= rand_pct(w_ready_pct);
      end
    end
  end

  // nothing outstanding on either channel
  function automatic logic idle();
    idle = !rd_active && !stray_on_bus && !aw_got && w_count == 0 && !b_sched;
  endfunction

endmodule
