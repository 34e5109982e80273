// Random-stimulus run of the staged-set twins (sdf_shadow_formal_sva, bound to sdf_regs): an
// APB4 master writing offsets, shifts, thresholds and hysteresis of random channels with random
// strobes (merged writes), CTRL writes that start and stop the filters, reads of the next sets
// and PEND, boundaries of both filters at random, reset in operation. The twins check every
// cycle; the bench shows that staged writes, commits at boundaries and at stops happened.
module tb_sdf_formal_sva_shadow;
  `include "sdf_defs.vh"

  localparam integer RUN_XFERS = 40000;
  localparam integer WATCHDOG_CYCLES = 400000;

  logic         clk;
  logic         rst_n;
  logic         PSEL;
  logic         PENABLE;
  logic         PWRITE;
  logic [ 11:0] PADDR;
  logic [ 31:0] PWDATA;
  logic [  3:0] PSTRB;
  logic [  2:0] PPROT;
  logic [ 31:0] PRDATA;
  logic         PREADY;
  logic         PSLVERR;
  logic         sync_pin_q;
  logic [  7:0] evf_hi;
  logic [  7:0] evf_lo;
  logic [  7:0] sup_loss_q;
  logic [  7:0] sup_stuck_q;
  logic [  7:0] sup_mderr_q;
  logic [  7:0] fifo_drop_q;
  logic [  4:0] fifo_level_q;
  logic [  7:0] comb_valid_q;
  logic [127:0] comb_data_q;
  logic [  7:0] comb_sat_q;
  logic [  7:0] integ_bound_q;
  logic [  7:0] cmp_bound_q;
  logic         regs_irq_q;
  logic         regs_mclk_en;
  logic [  5:0] regs_mclk_div;
  logic [  7:0] regs_ch_en;
  logic [  7:0] regs_df_run;
  logic [  7:0] regs_cmp_run;
  logic [  7:0] regs_sync_en;
  logic         regs_sync_pulse;
  logic [ 15:0] regs_mode;
  logic [  7:0] regs_ckpol;
  logic [ 55:0] regs_sdly;
  logic [ 63:0] regs_mper;
  logic [ 23:0] regs_df_ord;
  logic [ 63:0] regs_df_ratio_m1;
  logic [ 39:0] regs_df_shift;
  logic [255:0] regs_df_ofs;
  logic [ 15:0] regs_cmp_ord;
  logic [ 39:0] regs_cmp_ratio_m1;
  logic [127:0] regs_cmp_hyst;
  logic [127:0] regs_thr_hi;
  logic [127:0] regs_thr_lo;
  logic [  7:0] regs_evf_hi_en;
  logic [ 39:0] regs_evf_hi_w_m1;
  logic [ 39:0] regs_evf_hi_t_m1;
  logic [  7:0] regs_evf_lo_en;
  logic [ 39:0] regs_evf_lo_w_m1;
  logic [ 39:0] regs_evf_lo_t_m1;
  logic [127:0] regs_timeout;
  logic [ 63:0] regs_stuck_n;

  sdf_regs dut (.*);

  bind sdf_regs sdf_shadow_formal_sva u_formal_sva (
      .clk(clk),
      .rst_n(rst_n),
      .PSEL(PSEL),
      .PENABLE(PENABLE),
      .PWRITE(PWRITE),
      .PADDR(PADDR),
      .PWDATA(PWDATA),
      .PSTRB(PSTRB),
      .PPROT(PPROT),
      .regs_err(regs_err),
      .integ_bound_q(integ_bound_q),
      .cmp_bound_q(cmp_bound_q),
      .regs_df_run(regs_df_run),
      .regs_cmp_run(regs_cmp_run),
      .regs_df_shift(regs_df_shift),
      .regs_df_ofs(regs_df_ofs),
      .regs_cmp_hyst(regs_cmp_hyst),
      .regs_thr_hi(regs_thr_hi),
      .regs_thr_lo(regs_thr_lo),
      .dut_df_pend({
        g_ch[7].regs_df_pend_q,
        g_ch[6].regs_df_pend_q,
        g_ch[5].regs_df_pend_q,
        g_ch[4].regs_df_pend_q,
        g_ch[3].regs_df_pend_q,
        g_ch[2].regs_df_pend_q,
        g_ch[1].regs_df_pend_q,
        g_ch[0].regs_df_pend_q
      }),
      .dut_cmp_pend({
        g_ch[7].regs_cmp_pend_q,
        g_ch[6].regs_cmp_pend_q,
        g_ch[5].regs_cmp_pend_q,
        g_ch[4].regs_cmp_pend_q,
        g_ch[3].regs_cmp_pend_q,
        g_ch[2].regs_cmp_pend_q,
        g_ch[1].regs_cmp_pend_q,
        g_ch[0].regs_cmp_pend_q
      })
  );

  int unsigned seed;
  int unsigned cycle;
  int unsigned resets_done;
  int unsigned bound_pct;

  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: test hung");
  end

  // boundaries of both filters at random, one cycle each, new at every edge
  always @(posedge clk) begin
    #1;
    for (int c = 0; c < 8; c++) begin
      integ_bound_q[c] = ($urandom_range(99) < bound_pct);
      cmp_bound_q[c]   = ($urandom_range(99) < bound_pct);
    end
  end

  function automatic logic [11:0] ch_addr(input int ch, input logic [4:0] offset);
    ch_addr = SDF_A_CH_BASE + SDF_A_CH_STRIDE * ch + offset;
  endfunction

  // One APB4 transfer: setup after a falling edge, access ending at the next rising edge but
  // one; a reset now and then in the middle of it.
  task automatic xfer(input logic write, input logic [11:0] addr, input logic [31:0] data,
                      input logic [3:0] strb);
    @(negedge clk);
    PSEL = 1'b1;
    PENABLE = 1'b0;
    PWRITE = write;
    PADDR = addr;
    PWDATA = data;
    PSTRB = write ? strb : 4'd0;
    PPROT = 3'($urandom);
    @(negedge clk);
    PENABLE = 1'b1;
    @(negedge clk);
    PSEL = 1'b0;
    PENABLE = 1'b0;
    if ($urandom_range(1999) == 0) begin
      rst_n = 1'b0;
      repeat ($urandom_range(3) + 1) @(negedge clk);
      rst_n = 1'b1;
      resets_done++;
    end
  endtask

  task automatic random_xfer();
    int ch;
    int pick;
    logic [31:0] data;
    ch   = $urandom_range(7);
    pick = $urandom_range(99);
    if (pick < 15) begin  // start or stop a filter; EN mostly on
      data = {
        28'd0,
        1'b0,
        1'($urandom_range(3) != 0),
        1'($urandom_range(3) != 0),
        1'($urandom_range(7) != 0)
      };
      xfer(1'b1, ch_addr(ch, SDF_O_CTRL), data, 4'hF);
    end else if (pick < 30) begin
      xfer(1'b1, ch_addr(ch, SDF_O_DF_OFS), $urandom, 4'($urandom));
    end else if (pick < 45) begin
      xfer(1'b1, ch_addr(ch, SDF_O_CMP_THR), $urandom, 4'($urandom));
    end else if (pick < 55) begin  // shift only: ORD and RATIO as in force
      data = {11'd0, 5'($urandom), regs_df_ratio_m1[8*ch+:8], 5'd0, regs_df_ord[3*ch+:3]};
      xfer(1'b1, ch_addr(ch, SDF_O_DF), data, $urandom_range(1) ? 4'hF : 4'b0100);
    end else if (pick < 65) begin  // hysteresis only
      data = {16'($urandom), 3'd0, regs_cmp_ratio_m1[5*ch+:5], 6'd0, regs_cmp_ord[2*ch+:2]};
      xfer(1'b1, ch_addr(ch, SDF_O_CMP), data, $urandom_range(1) ? 4'hF : 4'b1100);
    end else if (pick < 72) begin  // a structural change: refused while running
      xfer(1'b1, ch_addr(ch, $urandom_range(1) ? SDF_O_DF : SDF_O_CMP), $urandom, 4'hF);
    end else begin  // read-back of the sets, the next sets and PEND
      xfer(1'b0, $urandom_range(1) ? ch_addr(ch, 5'(8 + 4 * $urandom_range(3))
           ) : SDF_A_CH2_BASE + SDF_A_CH_STRIDE * ch + 5'(4 * $urandom_range(5)), 32'd0, 4'd0);
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    resets_done = 0;
    bound_pct = 5;
    PSEL = 1'b0;
    PENABLE = 1'b0;
    PWRITE = 1'b0;
    PADDR = '0;
    PWDATA = '0;
    PSTRB = '0;
    PPROT = '0;
    sync_pin_q = 1'b0;
    evf_hi = '0;
    evf_lo = '0;
    sup_loss_q = '0;
    sup_stuck_q = '0;
    sup_mderr_q = '0;
    fifo_drop_q = '0;
    fifo_level_q = '0;
    comb_valid_q = '0;
    comb_data_q = '0;
    comb_sat_q = '0;
    integ_bound_q = '0;
    cmp_bound_q = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    for (int i = 0; i < RUN_XFERS; i++) begin
      if (i % 5000 == 0) bound_pct = $urandom_range(1) ? 2 : 20;
      random_xfer();
    end
    repeat (5) @(posedge clk);
    if (dut.u_formal_sva.fsva_staged < 1000) $fatal(1, "too few staged writes");
    if (dut.u_formal_sva.fsva_commits < 500) $fatal(1, "too few commits at a boundary");
    if (dut.u_formal_sva.fsva_stop_commits < 50) $fatal(1, "too few commits at a stop");
    if (resets_done == 0) $fatal(1, "no reset in the middle of operation");
    $display(
        "TEST PASSED: sdf formal_sva_shadow staged=%0d commits=%0d stop_commits=%0d resets=%0d",
        dut.u_formal_sva.fsva_staged, dut.u_formal_sva.fsva_commits,
        dut.u_formal_sva.fsva_stop_commits, resets_done);
    $finish;
  end

endmodule
