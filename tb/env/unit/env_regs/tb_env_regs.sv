// Unit bench of env_regs (envelope demodulator specification, section 11 and 12.11): random
// APB transfers (every register, the coefficient window, unmapped and unaligned addresses,
// strobes, back-to-back or idle) with random busy/profile, level inputs and status pulses,
// against a register model written from section 11: PRDATA, PSLVERR, locks, range checks,
// W1C with set-wins, IRQ_SUM, env_irq one edge behind, start pulses, the coefficient port, and
// broken transfers (PENABLE without PSEL after a setup phase, an access phase without one, a
// setup phase held for two cycles).
`timescale 1ns / 1ps
module tb_env_regs;
  `include "env_unit.svh"
  logic PSEL = 0, PENABLE = 0, PWRITE = 0;
  logic [11:0] PADDR = 0;
  logic [31:0] PWDATA = 0, PRDATA;
  logic [3:0] PSTRB = 0;
  logic [2:0] PPROT = 0;
  logic PREADY, PSLVERR, regs_irq_q;
  logic [3:0] in_level_q = 0, out_level_q = 0;
  logic [7:0] dec_sat_pulse_q = 0, out_drop_q = 0;
  logic seq_busy_q = 0;
  logic [1:0] seq_prof_q = 0;
  logic [23:0] cmem_apb_data;
  logic regs_cmem_wr_en;
  logic [6:0] regs_cmem_addr;
  logic [23:0] regs_cmem_wr_data;
  logic [7:0] regs_en, regs_start;
  logic [15:0] regs_mode, regs_prof, regs_nlp;
  logic [23:0] regs_nbp;
  logic [47:0] regs_dm1;
  logic [39:0] regs_shift;
  env_regs u_dut (.*);
  // coefficient store of the bench (combinational APB read port)
  logic [23:0] cmem[128];
  assign cmem_apb_data = regs_cmem_addr < 120 ? cmem[regs_cmem_addr] : 24'd0;

  // register model
  logic [7:0] m_en;
  logic [31:0] m_cfg[8], m_dec[8];
  logic [15:0] m_status, m_irq_en;
  logic m_irq;
  logic [7:0] m_start;

  function automatic logic [31:0] smask(input logic [3:0] s);
    return {{8{s[3]}}, {8{s[2]}}, {8{s[1]}}, {8{s[0]}}};
  endfunction

  // kind: 0 none, 1 ID, 2 FIFO_STAT, 3 IRQ_SUM, 4 STATUS, 5 IRQ_EN, 6 CTRL, 7 CFG, 8 DEC, 9 COEF
  function automatic int kind_of(input logic [11:0] a, output int idx);
    idx = 0;
    if (a[1:0] != 0) return 0;
    case (a)
      12'h000: return 1;
      12'h004: return 2;
      12'h008: return 3;
      12'h010: return 4;
      12'h014: return 5;
      default: ;
    endcase
    if (a >= 12'h100 && a < 12'h200) begin
      idx = (a - 12'h100) / 32;
      case ((a - 12'h100) % 32)
        0: return 6;
        4: return 7;
        8: return 8;
        default: return 0;
      endcase
    end
    if (a >= 12'h800 && a < 12'hA00) begin
      if (((a - 12'h800) % 128) / 4 >= 30) return 0;
      idx = 30 * ((a - 12'h800) / 128) + ((a - 12'h800) % 128) / 4;
      return 9;
    end
    return 0;
  endfunction

  function automatic logic [7:0] irq_sum();
    logic [7:0] s;
    for (int c = 0; c < 8; c++)
    s[c] = (m_status[c] & m_irq_en[c]) | (m_status[8+c] & m_irq_en[8+c]);
    return s;
  endfunction

  // expected PSLVERR and PRDATA of the transfer in its setup cycle
  task automatic expect_xfer(output logic err, output logic [31:0] rd, output logic [31:0] merged);
    int k, idx;
    logic [31:0] old, msk;
    k = kind_of(PADDR, idx);
    msk = smask(PSTRB);
    err = 0;
    rd = 0;
    merged = 0;
    case (k)
      1: old = 32'h454E_5601;
      2: old = {20'd0, out_level_q, 4'd0, in_level_q};
      3: old = {24'd0, irq_sum()};
      4: old = {16'd0, m_status};
      5: old = {16'd0, m_irq_en};
      6: old = {31'd0, m_en[idx]};
      7: old = m_cfg[idx];
      8: old = m_dec[idx];
      9: old = {8'd0, cmem[idx]};
      default: old = 0;
    endcase
    if (k == 0) err = 1;
    else if (!PWRITE) rd = old;
    else begin
      merged = (old & ~msk) | (PWDATA & msk);
      case (k)
        1, 2, 3: err = 1;
        7: err = m_en[idx] || merged[1:0] == 3 || merged[10:8] > 4 || merged[13:12] == 3;
        8: err = m_en[idx] || merged[12:8] > 25;
        9: begin
          for (int c = 0; c < 8; c++) if (m_en[c] && m_cfg[c][5:4] == idx / 30) err = 1;
          if (seq_busy_q && seq_prof_q == idx / 30) err = 1;
        end
        default: ;
      endcase
    end
  endtask

  // every channel's setting outputs against the model
  task automatic check_settings(input string when);
    for (int c = 0; c < 8; c++) begin
      check(
          regs_mode[2*c+:2] == m_cfg[c][1:0] && regs_prof[2*c+:2] == m_cfg[c][5:4] &&
            regs_nbp[3*c+:3] == m_cfg[c][10:8] && regs_nlp[2*c+:2] == m_cfg[c][13:12] &&
            regs_dm1[6*c+:6] == m_dec[c][5:0] && regs_shift[5*c+:5] == m_dec[c][12:8],
          $sformatf("settings of channel %0d%s", c, when));
    end
  endtask

  int n_err, n_rd, n_wr, n_broken;
  initial begin
    int   broken;
    logic e_err;
    logic [31:0] e_rd, e_merged;
    int k, idx;
    m_en = 0;
    m_status = 0;
    m_irq_en = 0;
    m_irq = 0;
    m_start = 0;
    n_err = 0;
    n_rd = 0;
    n_wr = 0;
    n_broken = 0;
    for (int c = 0; c < 8; c++) begin
      m_cfg[c] = 0;
      m_dec[c] = 32'h400;
    end
    for (int a = 0; a < 128; a++) cmem[a] = 24'($random(seed));
    repeat (2) @(posedge clk);
    #1 rst_n = 1;
    @(posedge clk);
    #1;
    for (int t = 0; t < 6000; t++) begin
      // a transfer: random address class and data
      case (urand(
          10
      ))
        0: PADDR = 12'(urand(4096));
        1: PADDR = 12'h000 + 12'(4 * urand(6));
        2, 3: PADDR = 12'h100 + 12'(32 * urand(8)) + 12'(4 * urand(8));
        4, 5: PADDR = 12'h800 + 12'(4 * urand(128));
        6: PADDR = 12'h010;
        7: PADDR = 12'h014;
        default: PADDR = 12'h100 + 12'(32 * urand(8)) + 12'(4 * urand(3));
      endcase
      PWRITE = urand(3) != 0;
      PWDATA = $random(seed);
      if (urand(2)) PWDATA[15:0] = 16'(urand(4) == 0 ? 1 : urand(65536)) & 16'h3733;
      PSTRB = urand(3) == 0 ? 4'($random(seed)) : 4'hF;
      PPROT = 3'($random(seed));
      if (urand(40) == 0) seq_busy_q = !seq_busy_q;
      if (urand(20) == 0) seq_prof_q = 2'(urand(4));
      // bad input: 1 a setup phase followed by PENABLE without PSEL, 2 an access phase that
      // follows no setup phase, neither writes anything; 3 a setup phase held for a second
      // cycle, the write acts only at the end of the access phase (section 11.1)
      broken = urand(16) == 0 ? 1 + urand(3) : 0;
      if (broken == 2) begin
        PSEL = 1;
        PENABLE = 1;
        #1;
        check(PRDATA == 0 && PSLVERR == 0 && !regs_cmem_wr_en, "access phase without setup");
        @(posedge clk);
        #1;
        PSEL = 0;
        PENABLE = 0;
        n_broken++;
        continue;
      end
      PSEL = 1;
      PENABLE = 0;
      // setup cycle: the model's answer from the state of this cycle
      #0;
      expect_xfer(e_err, e_rd, e_merged);
      check(PRDATA == 0 && PSLVERR == 0, "PRDATA/PSLVERR in the setup phase");
      @(posedge clk);
      #1;
      if (broken == 1) begin
        PSEL = 0;
        PENABLE = 1;
        #1;
        check(!regs_cmem_wr_en, "coefficient write enable without PSEL");
        @(posedge clk);
        #1;
        PENABLE = 0;
        n_broken++;
        continue;
      end
      if (broken == 3) begin
        #0;
        expect_xfer(e_err, e_rd, e_merged);
        check(!regs_cmem_wr_en, "coefficient write enable in a second setup cycle");
        @(posedge clk);
        #1;
        n_broken++;
      end
      PENABLE = 1;
      check(PREADY == 1, "PREADY");
      // nothing has acted yet: the write acts at the edge that ends the access phase
      check(regs_en == m_en && regs_start == 0, "regs_en before the access edge");
      check_settings(" before the access edge");
      check(PSLVERR == e_err && PRDATA == (PWRITE ? 32'd0 : e_rd), $sformatf(
            "%s %03x data %08x strb %x: PRDATA %08x PSLVERR %b, model %08x %b",
            PWRITE ? "write" : "read",
            PADDR,
            PWDATA,
            PSTRB,
            PRDATA,
            PSLVERR,
            PWRITE ? 0 : e_rd,
            e_err
            ));
      #1;
      k = kind_of(PADDR, idx);
      if (PWRITE && k == 9)
        check(
            regs_cmem_wr_en == !e_err && regs_cmem_addr == 7'(idx) &&
              (e_err || regs_cmem_wr_data == e_merged[23:0]),
            $sformatf(
            "coefficient write port: en %b addr %0d data %h, model %b %0d %h",
            regs_cmem_wr_en,
            regs_cmem_addr,
            regs_cmem_wr_data,
            !e_err,
            idx,
            e_merged[23:0]
            ));
      else check(!regs_cmem_wr_en, "coefficient write enable outside a coefficient write");
      n_err += e_err;
      n_rd += !PWRITE;
      n_wr += PWRITE;
      @(posedge clk);
      // the write acts at this edge; status pulses of the cycle before set (set wins)
      m_start = 0;
      if (PWRITE && !e_err) begin
        case (k)
          4: m_status = m_status & ~(PWDATA[15:0] & smask(PSTRB) [15:0]);
          5: m_irq_en = e_merged[15:0];
          6: begin
            if (e_merged[0] && !m_en[idx]) m_start[idx] = 1;
            m_en[idx] = e_merged[0];
          end
          7: m_cfg[idx] = e_merged & 32'h3733;
          8: m_dec[idx] = e_merged & 32'h1F3F;
          9: cmem[idx] = e_merged[23:0];
          default: ;
        endcase
      end
      m_status = m_status | {out_drop_q, dec_sat_pulse_q};
      #1;
      PSEL = 0;
      PENABLE = 0;
      check(PRDATA == 0 && PSLVERR == 0, "PRDATA/PSLVERR after the access");
      check(regs_start == m_start, $sformatf("start %b, model %b", regs_start, m_start));
      check(regs_en == m_en, "regs_en");
      check_settings("");
      // idle cycles with random status pulses and levels
      repeat (urand(
          3
      )) begin
        dec_sat_pulse_q = urand(8) == 0 ? 8'd1 << urand(8) : 8'd0;
        out_drop_q = urand(10) == 0 ? 8'd1 << urand(8) : 8'd0;
        in_level_q = 4'(urand(9));
        out_level_q = 4'(urand(9));
        m_irq = |({m_status} & m_irq_en);
        @(posedge clk);
        m_status = m_status | {out_drop_q, dec_sat_pulse_q};
        #1;
        check(regs_irq_q == m_irq, $sformatf("env_irq %b, model %b", regs_irq_q, m_irq));
        dec_sat_pulse_q = 0;
        out_drop_q = 0;
      end
      if (t == 4000) begin
        // reset in operation
        #2 rst_n = 0;
        #1;
        check(regs_en == 0 && regs_irq_q == 0 && PRDATA == 0 && PSLVERR == 0, "reset values");
        m_en = 0;
        m_status = 0;
        m_irq_en = 0;
        for (int c = 0; c < 8; c++) begin
          m_cfg[c] = 0;
          m_dec[c] = 32'h400;
        end
        @(posedge clk);
        #3 rst_n = 1;
        @(posedge clk);
        #1;
      end
    end
    check(n_err > 500 && n_rd > 1000 && n_wr > 2000 && n_broken > 250, "transfer mix");
    finish_test("env_regs");
  end
endmodule
