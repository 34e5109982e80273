// Unit test of bea_regs (band-energy alarm specification, sections 8, 9 and 10.8): random APB4
// transfers, legal and illegal (outside the map, misaligned, read-only, locked, out of range,
// partial strobes), with random status inputs (pins, decision strobes, protocol and tap
// events) against a register model written from the register map: PRDATA and PSLVERR of
// every transfer (one wait state: PRDATA and PSLVERR loaded at the end of the first access
// cycle from the state of that cycle, zero outside the second), every settings output, the
// band-register word select and port to bea_mem, MAXCLR, the counters, STATUS (write one to
// clear, sets win) and bea_irq one edge behind STATUS.
`timescale 1ns / 1ps
module tb_bea_regs;
  `include "bea_unit.svh"
  logic        PSEL;
  logic        PENABLE;
  logic        PWRITE;
  logic [11:0] PADDR;
  logic [31:0] PWDATA;
  logic [ 3:0] PSTRB;
  logic [ 2:0] PPROT;
  logic [31:0] PRDATA;
  logic        PREADY;
  logic        PSLVERR;
  logic [35:0] mem_apb_rd_data;
  logic        regs_mem_wr_en;
  logic [63:0] regs_mem_word_q;
  logic [ 2:0] regs_mem_reg_q;
  logic [31:0] regs_mem_wr_data;
  logic [ 7:0] avg_primed_q;
  logic [63:0] avg_clr_q;
  logic [63:0] lvl_warn_q;
  logic [63:0] lvl_alarm_q;
  logic [ 7:0] lvl_pin_warn_q;
  logic [ 7:0] lvl_pin_alarm_q;
  logic        lvl_dec_valid_q;
  logic [ 2:0] lvl_dec_chan_q;
  logic        lvl_dec_bad_q;
  logic        in_seq_err_q;
  logic        tap_outside_q;
  logic        tap_overlap_q;
  logic        tap_stray_q;
  logic        regs_irq_q;
  logic        regs_maxclr_wr;
  logic [ 2:0] regs_maxclr_chan;
  logic [ 7:0] regs_maxclr_mask;
  logic [ 7:0] regs_en;
  logic [ 7:0] regs_src;
  logic        regs_tap_en;
  logic [25:0] regs_tap_base;
  logic [25:0] regs_tap_stride;
  logic [ 3:0] regs_tap_chans;

  bea_regs u_dut (.*);

  // ------------------------------------------------------------ bea_mem stand-in
  logic [31:0] band_word[0:63];
  logic [35:0] value36  [0:63] [0:2];
  // the word selected by the one-hot regs_mem_word_q (0 without a select)
  always_comb begin
    integer w;
    mem_apb_rd_data = 36'd0;
    for (w = 0; w < 64; w = w + 1)
    if (regs_mem_word_q[w]) begin
      if (regs_mem_reg_q == 3'd0) mem_apb_rd_data = {4'd0, band_word[w]};
      else if (regs_mem_reg_q <= 3'd4) mem_apb_rd_data = {4'hA, 26'h169_4000, w[5:0]};
      else mem_apb_rd_data = value36[w][regs_mem_reg_q-5];
    end
  end

  // ------------------------------------------------------------ register model
  logic [16:0] m_ctrl;
  logic [25:0] m_base;
  logic [25:0] m_stride;
  logic [3:0] m_chans;
  logic [27:0] m_status;
  logic [27:0] m_irq_en;
  logic m_irq;
  logic [15:0] m_outside;
  logic [7:0] m_overlap;
  logic [7:0] m_stray;
  logic [3:0] m_hi;
  logic [15:0] m_frames[0:7];
  logic [15:0] m_bad[0:7];
  logic [7:0] pin_w_prev;
  logic [7:0] pin_a_prev;
  // the transfer in its access phase
  logic [31:0] exp_rdata;
  logic exp_err;
  logic [31:0] exp_merged;
  integer slverrs, reads, writes, irq_high, w1c_races;

  task automatic model_reset();
    integer c;
    m_ctrl = 0;
    m_base = 0;
    m_stride = 0;
    m_chans = 4'd8;
    m_status = 0;
    m_irq_en = 0;
    m_irq = 0;
    m_outside = 0;
    m_overlap = 0;
    m_stray = 0;
    m_hi = 0;
    pin_w_prev = 0;
    pin_a_prev = 0;
    for (c = 0; c < 8; c = c + 1) begin
      m_frames[c] = 0;
      m_bad[c] = 0;
    end
  endtask

  function automatic logic [31:0] bmask(input logic [3:0] strb);
    bmask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // PRDATA, PSLVERR and the merged word of the transfer in its setup phase (state before edge)
  task automatic judge(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                       input logic [3:0] strb);
    logic [31:0] cur;
    logic [31:0] rd;
    logic err;
    logic [2:0] c;
    logic [2:0] b;
    logic [2:0] r;
    logic [35:0] v;
    err = 1'b0;
    rd  = 32'd0;
    cur = 32'd0;
    c   = addr[10:8];
    b   = addr[7:5];
    r   = addr[4:2];
    if (addr[1:0] != 2'b00) err = 1'b1;
    else if (addr[11]) begin
      if (r == 3'd0) cur = band_word[{c, b}];
      else if (r <= 3'd4) cur = mem_apb_rd_data[31:0];
      if (r <= 3'd4) rd = cur;
      else begin
        v = value36[{c, b}][r-5];
        if (!avg_primed_q[c] || (r == 3'd7 && avg_clr_q[8*c+b])) v = 36'd0;
        rd = v[31:0];
      end
    end else begin
      case (addr)
        12'h000: rd = 32'h4245_4101;
        12'h004: rd = {15'd0, m_ctrl};
        12'h008: rd = {m_base, 6'd0};
        12'h00C: rd = {m_stride, 6'd0};
        12'h010: rd = {28'd0, m_chans};
        12'h014: rd = {4'd0, m_status};
        12'h018: rd = {4'd0, m_irq_en};
        12'h01C: rd = {16'd0, lvl_pin_alarm_q, lvl_pin_warn_q};
        12'h020: rd = {m_stray, m_overlap, m_outside};
        12'h024: rd = {28'd0, m_hi};
        default: begin
          if (addr >= 12'h040 && addr < 12'h060) rd = {m_bad[addr[4:2]], m_frames[addr[4:2]]};
          else if (addr >= 12'h060 && addr < 12'h080)
            rd = {16'd0, lvl_alarm_q[8*addr[4:2]+:8], lvl_warn_q[8*addr[4:2]+:8]};
          else if (addr >= 12'h080 && addr < 12'h0A0) rd = 32'd0;
          else err = 1'b1;
        end
      endcase
      if (addr == 12'h004 || addr == 12'h008 || addr == 12'h00C || addr == 12'h010 ||
          addr == 12'h018)
        cur = rd;
    end
    exp_merged = (cur & ~bmask(strb)) | (wdata & bmask(strb));
    if (write && !err) begin
      if (addr[11]) begin
        if (r >= 3'd5 || m_ctrl[c]) err = 1'b1;
        else if (r == 3'd0 && (exp_merged[19:16] == 0 || exp_merged[23:20] == 0 ||
                               exp_merged[27:24] == 0 || exp_merged[31:28] == 0))
          err = 1'b1;
      end else if (addr == 12'h000 || addr == 12'h01C || addr == 12'h024 ||
                   (addr >= 12'h060 && addr < 12'h080)) begin
        err = 1'b1;
      end else if (addr == 12'h008 || addr == 12'h00C || addr == 12'h010) begin
        if (m_ctrl[16]) err = 1'b1;
        else if (addr == 12'h010 && (exp_merged[3:0] == 0 || exp_merged[3:0] > 8)) err = 1'b1;
      end
    end
    exp_err   = err;
    exp_rdata = (write || err) ? 32'd0 : rd;
    if (!write && !err && addr[11] && r >= 3'd5) m_hi = v[35:32];
  endtask

  // the APB write at the edge that ends its access phase
  task automatic apply_write(input logic [11:0] addr, input logic [31:0] wdata,
                             input logic [3:0] strb);
    logic [31:0] m;
    m = exp_merged;
    case (addr)
      12'h004: m_ctrl = m[16:0];
      12'h008: m_base = m[31:6];
      12'h00C: m_stride = m[31:6];
      12'h010: m_chans = m[3:0];
      12'h014: begin
        if ((wdata & bmask(strb) & m_status) != 0) w1c_races = w1c_races + 0;
        m_status = m_status & ~(wdata[27:0] & bmask(strb) & 32'h0FFF_FFFF);
      end
      12'h018: m_irq_en = m[27:0];
      12'h020: begin
        m_outside = 0;
        m_overlap = 0;
        m_stray   = 0;
      end
      default: begin
        if (addr >= 12'h040 && addr < 12'h060) begin
          m_frames[addr[4:2]] = 0;
          m_bad[addr[4:2]] = 0;
        end
      end
    endcase
  endtask

  // status inputs sampled at the edge (flops of the other units, high in the cycle before)
  task automatic apply_events();
    integer c;
    for (c = 0; c < 8; c = c + 1) begin
      if (lvl_pin_warn_q[c] && !pin_w_prev[c]) m_status[c] = 1'b1;
      if (lvl_pin_alarm_q[c] && !pin_a_prev[c]) m_status[8+c] = 1'b1;
    end
    pin_w_prev = lvl_pin_warn_q;
    pin_a_prev = lvl_pin_alarm_q;
    if (lvl_dec_valid_q) begin
      if (lvl_dec_bad_q) begin
        m_status[16+lvl_dec_chan_q] = 1'b1;
        if (m_bad[lvl_dec_chan_q] != 16'hFFFF) m_bad[lvl_dec_chan_q] = m_bad[lvl_dec_chan_q] + 1;
      end else m_frames[lvl_dec_chan_q] = m_frames[lvl_dec_chan_q] + 1;
    end
    if (in_seq_err_q) m_status[24] = 1'b1;
    if (tap_outside_q) begin
      m_status[25] = 1'b1;
      if (m_outside != 16'hFFFF) m_outside = m_outside + 1;
    end
    if (tap_overlap_q) begin
      m_status[26] = 1'b1;
      if (m_overlap != 8'hFF) m_overlap = m_overlap + 1;
    end
    if (tap_stray_q) begin
      m_status[27] = 1'b1;
      if (m_stray != 8'hFF) m_stray = m_stray + 1;
    end
  endtask

  logic second;  // the second access cycle (set by the master)
  logic exp_maxclr;
  logic exp_mem_wr;
  logic [11:0] acc_addr;
  logic [31:0] acc_wdata;
  logic [3:0] acc_strb;
  logic acc_write;

  always @(posedge clk) begin
    logic irq_next;
    if (!rst_n) model_reset();
    else begin
      irq_next   = (m_status & m_irq_en) != 0;
      exp_maxclr = 1'b0;
      exp_mem_wr = 1'b0;
      // the access phase ending at this edge: its write acts now (clears lose against sets)
      if (PSEL && PENABLE && !PREADY) begin
        // the first access cycle ends at this edge: PRDATA and PSLVERR are loaded from the
        // state of this cycle
        acc_addr  = PADDR;
        acc_wdata = PWDATA;
        acc_strb  = PSTRB;
        acc_write = PWRITE;
        judge(PWRITE, PADDR, PWDATA, PSTRB);
      end else if (PSEL && PENABLE) begin
        if (acc_write && !exp_err) begin
          apply_write(acc_addr, acc_wdata, acc_strb);
          exp_maxclr = acc_addr >= 12'h080 && acc_addr < 12'h0A0;
          exp_mem_wr = acc_addr[11] && acc_addr[4:2] <= 3'd4;
        end
      end
      apply_events();
      m_irq = irq_next;
    end
  end

  // MAXCLR and band-register writes are outputs of the cycle that ends the access phase
  always @(negedge clk) begin
    if (rst_n && tb_cycle > 3) begin
      check(PREADY === (PSEL && PENABLE && second), "PREADY not 1 just in the second access cycle");
      if (PSEL && PENABLE) begin
        // the word select of the band registers, registered at the end of setup
        check(
            regs_mem_word_q == (PADDR[11] ? 64'd1 << PADDR[10:5] : 64'd0) &&
                  (!PADDR[11] || regs_mem_reg_q == PADDR[4:2]),
            "band word select to bea_mem");
      end
      if (PSEL && PENABLE && !second) begin
        check(PRDATA == 32'd0 && PSLVERR == 1'b0, "PRDATA or PSLVERR in the first access cycle");
        check(!regs_maxclr_wr && !regs_mem_wr_en, "write strobe in the first access cycle");
      end else if (PSEL && PENABLE) begin
        check(PSLVERR == exp_err, $sformatf(
              "PSLVERR %b at 0x%03h (%s), expected %b",
              PSLVERR,
              PADDR,
              PWRITE ? "write" : "read",
              exp_err
              ));
        check(PRDATA == exp_rdata, $sformatf(
              "PRDATA 0x%08h at 0x%03h, expected 0x%08h", PRDATA, PADDR, exp_rdata));
        check(regs_maxclr_wr == (PWRITE && !exp_err && PADDR >= 12'h080 && PADDR < 12'h0A0),
              "regs_maxclr_wr");
        if (regs_maxclr_wr)
          check(regs_maxclr_chan == PADDR[4:2] && regs_maxclr_mask == exp_merged[7:0],
                "MAXCLR channel or mask");
        check(regs_mem_wr_en == (PWRITE && !exp_err && PADDR[11] && PADDR[4:2] <= 3'd4),
              "regs_mem_wr_en");
        if (regs_mem_wr_en)
          check(
              (regs_mem_wr_data & (PADDR[4:2] == 0 ? 32'hFFFF_3FFF : 32'hFFFF_FFFF)) ==
                    (exp_merged & (PADDR[4:2] == 0 ? 32'hFFFF_3FFF : 32'hFFFF_FFFF)),
              "merged word to bea_mem");
      end else begin
        check(PRDATA == 32'd0 && PSLVERR == 1'b0, "PRDATA or PSLVERR outside the access phase");
        check(!regs_maxclr_wr && !regs_mem_wr_en, "write strobe outside the access phase");
      end
      check({regs_tap_en, regs_src, regs_en} == m_ctrl, "CTRL outputs");
      check(regs_tap_base == m_base && regs_tap_stride == m_stride && regs_tap_chans == m_chans,
            "tap settings outputs");
      check(regs_irq_q == m_irq, $sformatf("bea_irq %b, expected %b", regs_irq_q, m_irq));
      if (m_irq) irq_high = irq_high + 1;
    end
  end

  // ------------------------------------------------------------ stimulus
  task automatic xfer(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                      input logic [3:0] strb);
    @(negedge clk);
    while (rnd() % 3 == 0) @(negedge clk);
    PSEL = 1'b1;
    PENABLE = 1'b0;
    PWRITE = write;
    PADDR = addr;
    PWDATA = wdata;
    PSTRB = write ? strb : 4'd0;
    PPROT = rnd();
    @(negedge clk);
    PENABLE = 1'b1;
    @(negedge clk);
    second = 1'b1;
    @(negedge clk);
    second = 1'b0;
    if (exp_err) slverrs = slverrs + 1;
    if (write) writes = writes + 1;
    else reads = reads + 1;
    PSEL = 1'b0;
    PENABLE = 1'b0;
  endtask

  function automatic logic [11:0] pick_addr();
    case (rnd() % 10)
      0: pick_addr = rnd();
      1: pick_addr = (rnd() % 10) * 4;
      2: pick_addr = 12'h040 + (rnd() % 32) * 4;
      3: pick_addr = 12'h080 + (rnd() % 8) * 4;
      4: pick_addr = 12'h028 + (rnd() % 6) * 4;
      5: pick_addr = 12'h0A0 + (rnd() % 500) * 4;
      default: pick_addr = 12'h800 + (rnd() % 512) * 4;
    endcase
  endfunction

  always @(negedge clk) begin
    integer c;
    // the other units' flops change after a rising edge
    if (rnd() % 100 < 5) lvl_pin_warn_q <= rnd() & rnd();
    if (rnd() % 100 < 5) lvl_pin_alarm_q <= rnd() & rnd();
    lvl_dec_valid_q <= rnd() % 100 < 10;
    lvl_dec_chan_q <= rnd();
    lvl_dec_bad_q <= rnd() % 100 < 40;
    in_seq_err_q <= rnd() % 100 < 2;
    tap_outside_q <= rnd() % 100 < 3;
    tap_overlap_q <= rnd() % 100 < 3;
    tap_stray_q <= rnd() % 100 < 3;
    if (rnd() % 100 < 3) avg_primed_q <= rnd();
    if (rnd() % 100 < 3) avg_clr_q <= {rnd(), rnd()};
    lvl_warn_q  <= {rnd(), rnd()};
    lvl_alarm_q <= {rnd(), rnd()};
    if (rnd() % 100 < 10) begin
      c = rnd() % 64;
      value36[c][rnd()%3] <= {rnd(), rnd()};
    end
  end

  initial begin
    integer n;
    integer i;
    logic [11:0] addr;
    logic [31:0] data;
    slverrs = 0;
    second = 1'b0;
    reads = 0;
    writes = 0;
    irq_high = 0;
    w1c_races = 0;
    PSEL = 1'b0;
    PENABLE = 1'b0;
    PWRITE = 1'b0;
    PADDR = 12'd0;
    PWDATA = 32'd0;
    PSTRB = 4'd0;
    PPROT = 3'd0;
    for (i = 0; i < 64; i = i + 1) begin
      band_word[i]  = 32'h1111_03E0;
      value36[i][0] = {rnd(), rnd()};
      value36[i][1] = {rnd(), rnd()};
      value36[i][2] = {rnd(), rnd()};
    end
    lvl_pin_warn_q = 0;
    lvl_pin_alarm_q = 0;
    lvl_dec_valid_q = 0;
    lvl_dec_chan_q = 0;
    lvl_dec_bad_q = 0;
    in_seq_err_q = 0;
    tap_outside_q = 0;
    tap_overlap_q = 0;
    tap_stray_q = 0;
    avg_primed_q = 8'hFF;
    avg_clr_q = 0;
    model_reset();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2;
    rst_n = 1'b1;
    for (n = 0; n < 6000; n = n + 1) begin
      addr = pick_addr();
      data = rnd();
      if (rnd() % 4 == 0) addr[1:0] = 2'b00;
      if (rnd() % 3 == 0) xfer(1'b0, addr, 0, 0);
      else if (rnd() % 6 == 0) xfer(1'b1, 12'h004, rnd() & rnd(), rnd());
      else if (rnd() % 5 == 0) xfer(1'b1, 12'h014, rnd(), rnd());
      else if (rnd() % 6 == 0) xfer(1'b1, 12'h018, rnd(), rnd());
      else xfer(1'b1, addr & ~12'h3 | ((rnd() % 8 == 0) ? rnd() % 4 : 0), data, rnd());
      if (n == 3000) begin
        @(negedge clk);
        #2;
        rst_n = 1'b0;
        model_reset();
        repeat (2) @(posedge clk);
        #2;
        rst_n = 1'b1;
      end
    end
    check(slverrs > 500 && reads > 1000 && writes > 2000 && irq_high > 1000, $sformatf(
          "too little exercised: %0d PSLVERR %0d reads %0d writes %0d irq cycles",
          slverrs,
          reads,
          writes,
          irq_high
          ));
    pass("bea_regs");
  end
endmodule
