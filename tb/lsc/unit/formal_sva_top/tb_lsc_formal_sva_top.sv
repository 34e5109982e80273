// Concurrent-SVA twin, run in Verilator, of formal/lsc_top_props.sv: lsc_top at W 6, G 3, DELAY 2
// with random vectors (sparse differences, or none for a whole reset period), compare enables
// and random legal APB4 transfers (settings, masks, self-tests, W1C); the twin's latency,
// two-rail and self-test assertions (tb/checkers/lsc_formal_sva.sv) on the block's own wires.
`timescale 1ns / 1ps
module tb_lsc_formal_sva_top;
  `include "lsc_unit_common.svh"
  `include "lsc_defs.vh"

  localparam integer W = 6;
  localparam integer G = 3;
  localparam integer DELAY = 2;
  localparam logic [G*16-1:0] GEND = {16'd5, 16'd3, 16'd1};

  logic [W-1:0] lsc_main;
  logic [W-1:0] lsc_shadow;
  logic lsc_cmp_en;
  logic psel, penable, pwrite, pready, pslverr;
  logic [11:0] paddr;
  logic [31:0] pwdata, prdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic lsc_err_p, lsc_err_n, lsc_fatal, lsc_irq;
  logic no_diff;  // this reset period has no real mismatch

  lsc_top #(
      .W        (W),
      .G        (G),
      .DELAY    (DELAY),
      .GROUP_END(GEND)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .lsc_main  (lsc_main),
      .lsc_shadow(lsc_shadow),
      .lsc_cmp_en(lsc_cmp_en),
      .PSEL      (psel),
      .PENABLE   (penable),
      .PWRITE    (pwrite),
      .PADDR     (paddr),
      .PWDATA    (pwdata),
      .PSTRB     (pstrb),
      .PPROT     (pprot),
      .PRDATA    (prdata),
      .PREADY    (pready),
      .PSLVERR   (pslverr),
      .lsc_err_p (lsc_err_p),
      .lsc_err_n (lsc_err_n),
      .lsc_fatal (lsc_fatal),
      .lsc_irq   (lsc_irq)
  );

  lsc_tb_apb u_apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  // the bench's delay line of the main vector, reset with the block
  logic [W-1:0] own_dly_q[0:DELAY-1];
  always @(posedge clk or negedge u_dut.rsync_rst_n) begin
    if (!u_dut.rsync_rst_n) begin
      own_dly_q[0] <= '0;
      own_dly_q[1] <= '0;
    end else begin
      own_dly_q[0] <= lsc_main;
      own_dly_q[1] <= own_dly_q[0];
    end
  end

  logic [G-1:0] sample_diff;
  assign sample_diff = {
    own_dly_q[DELAY-1][5:4] != lsc_shadow[5:4],
    own_dly_q[DELAY-1][3:2] != lsc_shadow[3:2],
    own_dly_q[DELAY-1][1:0] != lsc_shadow[1:0]
  };

  lsc_formal_sva #(
      .PROPS(0),
      .G    (G)
  ) u_sva_latency (
      .clk        (clk),
      .rsync_rst_n(u_dut.rsync_rst_n),
      .sample_act (lsc_cmp_en && u_dut.regs_en),
      .sample_diff(sample_diff),
      .regs_gmask (u_dut.regs_gmask),
      .err_p_q    (lsc_err_p),
      .err_n_q    (lsc_err_n),
      .err_fatal_q(lsc_fatal),
      .err_mis_q  (u_dut.u_err.err_mis_q),
      .err_fault_q(u_dut.err_fault_q),
      .st_done_q  (u_dut.st_done_q),
      .st_fail_q  (u_dut.st_fail_q)
  );
  lsc_formal_sva #(
      .PROPS(1),
      .G    (G)
  ) u_sva_tworail (
      .clk        (clk),
      .rsync_rst_n(u_dut.rsync_rst_n),
      .sample_act (lsc_cmp_en && u_dut.regs_en),
      .sample_diff(sample_diff),
      .regs_gmask (u_dut.regs_gmask),
      .err_p_q    (lsc_err_p),
      .err_n_q    (lsc_err_n),
      .err_fatal_q(lsc_fatal),
      .err_mis_q  (u_dut.u_err.err_mis_q),
      .err_fault_q(u_dut.err_fault_q),
      .st_done_q  (u_dut.st_done_q),
      .st_fail_q  (u_dut.st_fail_q)
  );
  lsc_formal_sva #(
      .PROPS(2),
      .G    (G)
  ) u_sva_selftest (
      .clk        (clk),
      .rsync_rst_n(u_dut.rsync_rst_n && no_diff),
      .sample_act (lsc_cmp_en && u_dut.regs_en),
      .sample_diff(sample_diff),
      .regs_gmask (u_dut.regs_gmask),
      .err_p_q    (lsc_err_p),
      .err_n_q    (lsc_err_n),
      .err_fatal_q(lsc_fatal),
      .err_mis_q  (u_dut.u_err.err_mis_q),
      .err_fault_q(u_dut.err_fault_q),
      .st_done_q  (u_dut.st_done_q),
      .st_fail_q  (u_dut.st_fail_q)
  );

  integer mismatches;
  integer selftests;
  always @(negedge clk) begin
    lsc_main   <= 6'($urandom);
    lsc_shadow <= own_dly_q[DELAY-1] ^ ((!no_diff && ($urandom % 8) == 0) ? 6'($urandom) : 6'd0);
    if (($urandom % 32) == 0) lsc_cmp_en <= ($urandom % 4) != 0;
    if (lsc_err_p) mismatches = mismatches + 1;
    if (u_dut.st_done_q) selftests = selftests + 1;
    if (u_dut.rsync_rst_n && chk_on) checks = checks + 1;
  end

  // random legal transfers: settings, masks, offsets, self-tests, W1C, reads
  task automatic traffic(input integer count);
    integer k;
    logic [11:0] addr;
    logic [31:0] data;
    logic [31:0] rdata;
    logic err;
    for (k = 0; k < count; k = k + 1) begin
      case ($urandom % 8)
        0: addr = LSC_A_CTRL;
        1: addr = LSC_A_GMASK;
        2, 3: addr = LSC_A_ST_CTRL;
        4: addr = LSC_A_ST_BIT0;
        5: addr = LSC_A_STATUS;
        6: addr = LSC_A_GSTICKY;
        default: addr = 12'(4 * rand_range(0, 12));
      endcase
      data = $urandom;
      if (addr == LSC_A_CTRL) data[0] = ($urandom % 4) != 0;
      if (addr == LSC_A_ST_BIT0) data = data & 32'h0001_0101;
      if (($urandom % 3) == 0) u_apb.b2b_next = 1'b1;
      u_apb.transfer(($urandom % 4) != 0, addr, data, 4'hF, rdata, err);
    end
  endtask

  initial begin
    integer k;
    unit_start("tb_lsc_formal_sva_top");
    mismatches = 0;
    selftests = 0;
    lsc_main = '0;
    lsc_shadow = '0;
    lsc_cmp_en = 1'b1;
    no_diff = 1'b0;
    u_apb.reseed(seed);
    $assertoff(0, tb_lsc_formal_sva_top);
    for (k = 0; k < 40; k = k + 1) begin
      // reset and the next period's mode between edges
      @(negedge clk);
      #1 rst_n = 1'b0;
      no_diff = (k % 3) == 0;
      cycles(rand_range(2, 4));
      if (k == 0) $asserton(0, tb_lsc_formal_sva_top);
      @(negedge clk);
      rst_n = 1'b1;
      cycles(3);
      traffic(rand_range(50, 150));
    end
    check(selftests > 100 && mismatches > 100, "too few self-tests or mismatches");
    unit_pass("tb_lsc_formal_sva_top");
  end
endmodule
