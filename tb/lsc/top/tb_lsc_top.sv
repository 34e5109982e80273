// Top-level bench of lsc_top alone: random vectors on both sides (the shadow the main's vector
// DELAY samples later), mismatches injected on either side, APB traffic, self-tests and resets.
// Every pin is compared in every cycle with the reference model (lsc_ref_top); the detection
// edge of every isolated injected mismatch is measured against the lockstep comparator
// specification, section 5. +test=NAME selects the scenario, +seed=N the draws; DELAY and the
// configuration (define LSC_TB_WIDE) are set at build time.
`timescale 1ns / 1ps
module tb_lsc_top #(
    parameter integer DELAY = 2
);
  `include "lsc_defs.vh"

`ifdef LSC_TB_WIDE
  // 32 groups: a 256-bit group, then groups of 1 and 2 bits (odd and even indices), W = 302
  localparam integer W = 302;
  localparam integer G = 32;
  function automatic logic [G*16-1:0] make_end();
    integer g;
    integer last;
    make_end = '0;
    last = 255;
    make_end[15:0] = 16'(last);
    for (g = 1; g < G; g = g + 1) begin
      last = last + ((g % 2 == 1) ? 1 : 2);
      make_end[16*g+:16] = 16'(last);
    end
  endfunction
  localparam logic [G*16-1:0] GEND = make_end();
`else
  localparam integer W = LSC_PAIR_W;
  localparam integer G = LSC_PAIR_G;
  localparam logic [G*16-1:0] GEND = LSC_PAIR_GROUP_END;
`endif

  // ------------------------------------------------------------ clock, reset, counters
  logic   clk;
  logic   rst_n;
  integer edge_n;  // rising edges so far; an input driven now is sampled at edge edge_n + 1
  integer max_cycles;
  integer checks;
  integer errors;
  string  test_name;
  integer seed;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) edge_n <= edge_n + 1;

  always @(posedge clk) begin
    if (edge_n > max_cycles) $fatal(1, "tb_lsc_top: watchdog, %0d cycles", edge_n);
  end

  // ------------------------------------------------------------ pins
  logic [W-1:0] lsc_main;
  logic [W-1:0] lsc_shadow;
  logic lsc_cmp_en;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic lsc_err_p;
  logic lsc_err_n;
  logic lsc_fatal;
  logic lsc_irq;
  logic [31:0] ref_prdata;
  logic ref_pready;
  logic ref_pslverr;
  logic ref_err_p;
  logic ref_err_n;
  logic ref_fatal;
  logic ref_irq;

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

  lsc_ref_top #(
      .W        (W),
      .G        (G),
      .DELAY    (DELAY),
      .GROUP_END(GEND)
  ) u_ref (
      .clk       (clk),
      .rst_n     (rst_n),
      .lsc_main  (lsc_main),
      .lsc_shadow(lsc_shadow),
      .lsc_cmp_en(lsc_cmp_en),
      .psel      (psel),
      .penable   (penable),
      .pwrite    (pwrite),
      .paddr     (paddr),
      .pwdata    (pwdata),
      .pstrb     (pstrb),
      .prdata    (ref_prdata),
      .pready    (ref_pready),
      .pslverr   (ref_pslverr),
      .lsc_err_p (ref_err_p),
      .lsc_err_n (ref_err_n),
      .lsc_fatal (ref_fatal),
      .lsc_irq   (ref_irq)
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

  // ------------------------------------------------------------ model comparison
  // Every pin in every cycle (sampled before each rising edge). CYCLE reads: within one sample
  // of the model. The counter's edge is checked exactly through FIRST_CYC, compared here as
  // every other read, and through err_cyc_q and the CYCLE read path in the unit benches.
  logic compare_on;
  logic cycle_read;
  assign cycle_read = psel && penable && !pwrite && paddr == LSC_A_CYCLE;

  always @(negedge clk) begin
    if (compare_on) begin
      if ({pready, pslverr, lsc_err_p, lsc_err_n, lsc_fatal, lsc_irq} !==
          {ref_pready, ref_pslverr, ref_err_p, ref_err_n, ref_fatal, ref_irq})
        $fatal(
            1,
            "tb_lsc_top: edge %0d: pins ready/slverr/err_p/err_n/fatal/irq %b%b%b%b%b%b, model %b%b%b%b%b%b",
            edge_n,
            pready,
            pslverr,
            lsc_err_p,
            lsc_err_n,
            lsc_fatal,
            lsc_irq,
            ref_pready,
            ref_pslverr,
            ref_err_p,
            ref_err_n,
            ref_fatal,
            ref_irq
        );
      if (cycle_read && !ref_pslverr) begin
        if (!(prdata == ref_prdata || prdata + 32'd1 == ref_prdata || prdata == ref_prdata + 32'd1))
          $fatal(
              1, "tb_lsc_top: edge %0d: CYCLE read 0x%08h, model 0x%08h", edge_n, prdata, ref_prdata
          );
      end else if (prdata !== ref_prdata) begin
        $fatal(1, "tb_lsc_top: edge %0d: PRDATA 0x%08h (addr 0x%03h), model 0x%08h", edge_n,
               prdata, paddr, ref_prdata);
      end
      checks = checks + 1;
    end
  end

  // ------------------------------------------------------------ vector source
  // The clean main vector of every edge; the shadow takes it DELAY edges later. Injections XOR
  // a mask into one sample of either side.
  logic [W-1:0] clean_hist[0:7];
  logic [W-1:0] main_mask;  // applied to the next main sample
  logic [W-1:0] shadow_mask;  // applied to the next shadow sample
  logic vec_hold;  // hold the clean vector (no new random value)
  integer vec_pct;  // probability of a new random value per sample

  function automatic logic [W-1:0] rand_vec();
    integer k;
    for (k = 0; k < W; k = k + 32) rand_vec[k+:32] = $urandom;
  endfunction

  function automatic logic [W-1:0] grp_bits(input integer g);
    integer b;
    grp_bits = '0;
    for (b = grp_start(g); b <= grp_end(g); b = b + 1) grp_bits[b] = 1'b1;
  endfunction

  // a nonzero random mask inside group g
  function automatic logic [W-1:0] grp_mask(input integer g);
    grp_mask = grp_bits(g) & rand_vec();
    if (grp_mask == '0) grp_mask[grp_start(g)+rand_range(0, grp_size(g)-1)] = 1'b1;
  endfunction

  function automatic integer grp_end(input integer g);
    grp_end = int'(GEND[16*g+:16]);
  endfunction
  function automatic integer grp_start(input integer g);
    grp_start = (g == 0) ? 0 : grp_end(g - 1) + 1;
  endfunction
  function automatic integer grp_size(input integer g);
    grp_size = grp_end(g) - grp_start(g) + 1;
  endfunction

  // drive the sample of edge edge_n + 1 at the falling edge
  always @(negedge clk) begin
    integer k;
    logic [W-1:0] clean;
    clean = (vec_hold || ($urandom % 100) >= vec_pct) ? clean_hist[0] : rand_vec();
    for (k = 7; k > 0; k = k - 1) clean_hist[k] = clean_hist[k-1];
    clean_hist[0] = clean;
    lsc_main   <= clean ^ main_mask;
    lsc_shadow <= ((DELAY == 0) ? clean : clean_hist[DELAY]) ^ shadow_mask;
    main_mask   = '0;
    shadow_mask = '0;
  end

  // ------------------------------------------------------------ helpers
  function automatic integer rand_range(input integer lo, input integer hi);
    rand_range = (hi <= lo) ? lo : lo + int'($urandom % (hi - lo + 1));
  endfunction

  task automatic cycles(input integer count);
    repeat (count) @(posedge clk);
  endtask

  task automatic check(input logic ok, input string what);
    if (!ok) $fatal(1, "tb_lsc_top: edge %0d: %s", edge_n, what);
    checks = checks + 1;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data);
    logic err;
    u_apb.write(addr, data, err);
  endtask

  task automatic wr_ok(input logic [11:0] addr, input logic [31:0] data);
    logic err;
    u_apb.write(addr, data, err);
    check(!err, $sformatf("write 0x%03h refused", addr));
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data);
    logic err;
    u_apb.read(addr, data, err);
    check(!err, $sformatf("read 0x%03h refused", addr));
  endtask

  // Reset asserted between edges, held, released between edges; outputs checked in reset.
  task automatic do_reset(input integer hold);
    #2;
    rst_n = 1'b0;
    #1;
    check({prdata, pslverr, lsc_err_p, lsc_fatal, lsc_irq} == 0 && pready && lsc_err_n,
          "outputs not at their reset values in reset");
    repeat (hold) begin
      @(posedge clk);
      #1;
      check({prdata, pslverr, lsc_err_p, lsc_fatal, lsc_irq} == 0 && pready && lsc_err_n,
            "outputs not at their reset values in reset");
    end
    @(negedge clk);
    rst_n = 1'b1;
    cycles(3);
  endtask

  // Waits until the error pair shows a mismatch or `limit` edges pass; returns the edge.
  task automatic wait_err(input integer limit, output integer at_edge);
    integer waited;
    at_edge = -1;
    waited  = 0;
    while (waited < limit && at_edge < 0) begin
      @(negedge clk);
      if (lsc_err_p && !lsc_err_n) at_edge = edge_n;
      waited = waited + 1;
    end
  endtask

  // ------------------------------------------------------------ latency measurement
  integer lat_checks;
  // One isolated mismatch: side 0 main, 1 shadow, in the groups of gmask_bits, on bits
  // drawn in each; expects the pair at the shadow sample edge + LSC_DET_LAT (main side:
  // main sample edge + DELAY + LSC_DET_LAT) and fatal rising with it when it was low.
  task automatic inject_and_measure(input integer side, input logic [G-1:0] groups,
                                    input logic expect_err);
    logic [W-1:0] mask;
    integer g;
    integer inj_edge;
    integer cmp_edge;
    integer seen;
    logic fatal_before;
    mask = '0;
    for (g = 0; g < G; g = g + 1)
      if (groups[g]) mask[grp_start(g)+rand_range(0, grp_size(g)-1)] = 1'b1;
    // quiet before: the pair shows no error
    cycles(DELAY + 4);
    @(negedge clk);
    #1;
    check(!lsc_err_p && lsc_err_n, "error pair not (0,1) before an injection");
    fatal_before = lsc_fatal;
    if (side == 0) main_mask = mask;
    else shadow_mask = mask;
    // the source takes the mask at the next falling edge: sampled two rising edges on
    inj_edge = edge_n + 2;
    cmp_edge = inj_edge + ((side == 0) ? DELAY : 0);  // shadow sample edge it is compared at
    wait_err(DELAY + 6, seen);
    if (expect_err) begin
      check(seen == cmp_edge + LSC_DET_LAT, $sformatf(
            "%s-side mismatch sampled at edge %0d: pair at edge %0d, expected %0d",
            side == 0 ? "main" : "shadow",
            inj_edge,
            seen,
            cmp_edge + LSC_DET_LAT
            ));
      check(seen - inj_edge == ((side == 0) ? DELAY : 0) + LSC_DET_LAT, "detection latency");
      if (!fatal_before) check(lsc_fatal, "lsc_fatal not set with the error pair");
      lat_checks = lat_checks + 1;
      // one sample only: the pair is back to (0,1) at the next edge
      @(negedge clk);
      check(!lsc_err_p && lsc_err_n, "error pair not back to (0,1) after one sample");
    end else begin
      check(seen < 0, "a mismatch in a masked group or an inactive sample shows on the pair");
      check(lsc_fatal == fatal_before, "lsc_fatal changed on an ignored mismatch");
    end
  endtask

  // ------------------------------------------------------------ scenarios
  task automatic enable_compare();
    wr_ok(LSC_A_CTRL, 32'd1);
    cycles(2);
  endtask

  function automatic logic [G-1:0] rand_groups(input integer max_n);
    integer n;
    integer k;
    rand_groups = '0;
    n = rand_range(1, max_n);
    for (k = 0; k < n; k = k + 1) rand_groups[rand_range(0, G-1)] = 1'b1;
  endfunction

  // Reads every register of the map.
  task automatic read_all();
    logic [31:0] data;
    integer a;
    for (a = 0; a <= LSC_A_STATE; a = a + 4) rd(12'(a), data);
    for (a = 0; a < 8; a = a + 1) rd(12'(LSC_A_ST_BIT0 + 4 * a), data);
  endtask

  // Random vectors, no mismatch, comparison on and off; CYCLE runs; nothing is reported.
  task automatic scen_random();
    logic [31:0] data;
    logic [31:0] prev;
    integer k;
    rd(LSC_A_ID, data);
    check(data == LSC_ID_VALUE, "ID");
    rd(LSC_A_PARAM, data);
    check(data == {5'd0, 3'(DELAY), 2'd0, 6'(G), 16'(W)}, "PARAM");
    read_all();
    enable_compare();
    prev = 0;
    for (k = 0; k < 40; k = k + 1) begin
      vec_pct = rand_range(0, 100);
      cycles(rand_range(20, 300));
      rd(LSC_A_CYCLE, data);
      check(data > prev, "CYCLE does not count active samples");
      prev = data;
      if (k % 10 == 9) begin
        lsc_cmp_en <= 1'b0;
        cycles(rand_range(1, 5));
        lsc_cmp_en <= 1'b1;
        prev = 0;
      end
      if (k % 8 == 4) read_all();
    end
    rd(LSC_A_STATUS, data);
    check(data == 0, "STATUS set without a mismatch");
    // the counter saturates: design and model deposited near the top, both keep counting
    @(negedge clk);
    u_dut.u_err.err_cnt_q = 32'hFFFF_FFF0;
    u_ref.u_err.err_cnt_q = 32'hFFFF_FFF0;
    cycles(40);
    rd(LSC_A_CYCLE, data);
    check(data == 32'hFFFF_FFFF, $sformatf("CYCLE 0x%08h does not saturate", data));
    check(!lsc_fatal && !lsc_err_p && lsc_err_n, "error without a mismatch");
  endtask

  // Isolated single-group mismatches on both sides, every group, with measured latency; then
  // with comparison inactive and in masked groups.
  task automatic scen_single();
    integer k;
    integer g;
    logic [31:0] data;
    enable_compare();
    for (g = 0; g < G; g = g + 1) begin
      inject_and_measure(g % 2, G'(1) << g, 1'b1);
      rd(LSC_A_GSTICKY, data);
      check(data[g], "GSTICKY bit of the group not set");
      if (g == 0) begin
        rd(LSC_A_FIRST_GRP, data);
        check(data == 32'(G'(1)), "FIRST_GRP of the first mismatch");
      end
    end
    for (k = 0; k < 60; k = k + 1) inject_and_measure(rand_range(0, 1), rand_groups(1), 1'b1);
    // inactive: CTRL.EN 0, then lsc_cmp_en 0
    wr_ok(LSC_A_CTRL, 32'd0);
    for (k = 0; k < 6; k = k + 1) inject_and_measure(rand_range(0, 1), rand_groups(1), 1'b0);
    wr_ok(LSC_A_CTRL, 32'd1);
    lsc_cmp_en <= 1'b0;
    for (k = 0; k < 6; k = k + 1) inject_and_measure(rand_range(0, 1), rand_groups(1), 1'b0);
    lsc_cmp_en <= 1'b1;
    // masked groups
    for (k = 0; k < 10; k = k + 1) begin
      g = rand_range(0, G - 1);
      wr_ok(LSC_A_GMASK, ~(32'd1 << g));
      inject_and_measure(rand_range(0, 1), G'(1) << g, 1'b0);
      inject_and_measure(rand_range(0, 1), G'(1) << ((g + 1) % G), (G == 1) ? 1'b0 : 1'b1);
    end
    wr_ok(LSC_A_GMASK, 32'hFFFF_FFFF);
    // after a reset, fatal is clear and the first mismatch sets it with the pair
    do_reset(3);
    enable_compare();
    check(!lsc_fatal, "lsc_fatal survived reset");
    inject_and_measure(1, rand_groups(1), 1'b1);
  endtask

  // Several groups in one sample, mismatches in successive samples, FIRST_* across W1C clears.
  task automatic scen_multi();
    integer k;
    integer n;
    logic [G-1:0] groups;
    logic [31:0] data;
    enable_compare();
    for (k = 0; k < 40; k = k + 1) inject_and_measure(rand_range(0, 1), rand_groups(G), 1'b1);
    // bursts of back-to-back mismatching samples
    for (k = 0; k < 20; k = k + 1) begin
      n = rand_range(2, 6);
      repeat (n) begin
        groups = rand_groups(3);
        if ($urandom % 2) main_mask = grp_mask(rand_range(0, G - 1));
        else shadow_mask = grp_mask(rand_range(0, G - 1));
        @(negedge clk);
      end
      cycles(DELAY + 4);
      rd(LSC_A_FIRST_GRP, data);
      rd(LSC_A_FIRST_CYC, data);
      wr(LSC_A_STATUS, 32'(1 << LSC_F_MISMATCH));
      wr(LSC_A_GSTICKY, 32'hFFFF_FFFF);
    end
    // a mismatch arriving with the W1C write that clears MISMATCH is the new first
    for (k = 0; k < 12; k = k + 1) begin
      fork
        wr(LSC_A_STATUS, 32'(1 << LSC_F_MISMATCH));
        begin
          cycles(rand_range(0, 3));
          @(negedge clk);
          shadow_mask = grp_mask(rand_range(0, G - 1));
        end
      join
      cycles(DELAY + 4);
      rd(LSC_A_FIRST_GRP, data);
    end
  endtask

  // Self-test: random ST_BIT values, every group passes, no error raised; START while busy is
  // ignored, ST_BIT writes while busy and out of range are refused.
  task automatic scen_selftest(input logic with_mismatch);
    integer k;
    integer j;
    integer g;
    logic [31:0] data;
    logic [31:0] word;
    logic err;
    enable_compare();
    if (!with_mismatch) wr_ok(LSC_A_IRQ_EN, 32'hF);
    for (k = 0; k < 30; k = k + 1) begin
      for (j = 0; j < 8; j = j + 1) begin
        word = 32'd0;
        for (g = 4 * j; g < 4 * j + 4 && g < G; g = g + 1)
        word[8*(g-4*j)+:8] = 8'(rand_range(0, grp_size(g) - 1));
        if (4 * j < G || ($urandom % 4) == 0) wr_ok(12'(LSC_A_ST_BIT0 + 4 * j), word);
      end
      if (with_mismatch) begin
        fork
          wr_ok(LSC_A_ST_CTRL, 32'(1 << LSC_F_ST_START));
          begin
            // a real mismatch somewhere in the sequence's samples
            cycles(rand_range(0, 4));
            @(negedge clk);
            if ($urandom % 2) main_mask = grp_mask(rand_range(0, G - 1));
            else shadow_mask = grp_mask(rand_range(0, G - 1));
          end
        join
      end else begin
        // back to back: ST_BIT refused while busy, a second START ignored, BUSY reads 1
        u_apb.b2b_next = 1'b1;
        wr_ok(LSC_A_ST_CTRL, 32'(1 << LSC_F_ST_START));
        u_apb.b2b_next = 1'b1;
        u_apb.write(LSC_A_ST_BIT0, 32'd0, err);
        check(err, "ST_BIT write accepted while busy");
        u_apb.b2b_next = 1'b1;
        u_apb.write(LSC_A_ST_CTRL, 32'(1 << LSC_F_ST_START), err);
        rd(LSC_A_ST_CTRL, data);
      end
      cycles(8);
      rd(LSC_A_STATUS, data);
      if (!with_mismatch) begin
        check(data == 32'(1 << LSC_F_ST_DONE), $sformatf("STATUS 0x%0h after a self-test", data));
        rd(LSC_A_ST_RESULT, data);
        check(data == 0, "self-test FAIL on a fault-free comparator");
        check(!lsc_fatal && !lsc_err_p && lsc_err_n, "self-test raised an error");
        check(lsc_irq, "lsc_irq not set by ST_DONE");
      end else begin
        check(data[LSC_F_ST_DONE], "no ST_DONE");
        check(data[LSC_F_MISMATCH], "real mismatch during the self-test not reported");
        check(lsc_fatal, "real mismatch during the self-test did not set fatal");
        check(!data[LSC_F_FAULT], "real mismatch during the self-test reported as a fault");
      end
      wr_ok(LSC_A_STATUS, 32'hF);
    end
    // out-of-range ST_BIT fields are refused
    for (k = 0; k < 8; k = k + 1) begin
      g = rand_range(0, G - 1);
      if (grp_size(g) < 256) begin
        u_apb.write(12'(LSC_A_ST_BIT0 + 4 * (g / 4)), 32'(rand_range(grp_size(g), 255
                    )) << (8 * (g % 4)), err);
        check(err, "out-of-range ST_BIT field accepted");
      end
    end
  endtask

  // ST_BIT writes at every distance from a START: refused with no state change while the
  // self-test runs (the decision of the setup phase), written after (lockstep comparator
  // specification, section 8.1); read back through the model comparison. The value is in range
  // for the groups of ST_BIT0 in the pair's configuration (offset 1 in AW and AR, 0 elsewhere).
  task automatic scen_st_busy_edge();
    integer gap;
    integer k;
    integer refused;
    integer taken;
    logic [31:0] data;
    logic err;
    refused = 0;
    taken   = 0;
    enable_compare();
    for (k = 0; k < 4; k = k + 1) begin
      for (gap = 0; gap <= 6; gap = gap + 1) begin
        wr_ok(LSC_A_ST_BIT0, 32'd0);
        u_apb.idle_max = 0;
        wr_ok(LSC_A_ST_CTRL, 32'(1 << LSC_F_ST_START));
        cycles(gap);
        u_apb.write(LSC_A_ST_BIT0, 32'h0100_0001, err);
        rd(LSC_A_ST_BIT0, data);
        check(err ? (data == 0) : (data == 32'h0100_0001), $sformatf(
              "ST_BIT0 write %0d cycles after START: PSLVERR %b, reads 0x%08h", gap, err, data));
        if (err) refused = refused + 1;
        else taken = taken + 1;
        u_apb.idle_max = 2;
        cycles(8);
      end
    end
    check(refused > 0 && taken > 0, $sformatf("%0d writes refused, %0d taken", refused, taken));
  endtask

  // Reset in operation: during transfers, during the self-test, after fatal.
  task automatic scen_reset();
    integer k;
    for (k = 0; k < 12; k = k + 1) begin
      enable_compare();
      case (k % 4)
        0: inject_and_measure(rand_range(0, 1), rand_groups(2), 1'b1);
        1: begin
          fork
            wr(LSC_A_ST_CTRL, 32'(1 << LSC_F_ST_START));
            begin
              cycles(rand_range(0, 5));
              do_reset(rand_range(1, 4));
            end
          join
        end
        2: begin
          // reset in the middle of a transfer
          fork
            wr(LSC_A_GMASK, 32'h5);
            begin
              cycles(rand_range(0, 2));
              do_reset(rand_range(1, 3));
            end
          join
        end
        default: cycles(rand_range(1, 30));
      endcase
      do_reset(rand_range(1, 6));
      check(!lsc_fatal, "fatal after reset");
      read_all();
    end
    enable_compare();
    inject_and_measure(1, rand_groups(1), 1'b1);
  endtask

  // Random legal and illegal APB accesses, with random vectors and rare mismatches.
  task automatic scen_apb();
    integer k;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
    logic [31:0] rdata;
    logic err;
    u_apb.idle_max   = 1;
    // bad input too: PENABLE and the other signals moving while PSEL is low, and transfers
    // broken off after their setup phase (the checker's protocol rule for the master is off)
    u_apb.idle_noise = 1'b1;
`ifdef LSC_TB_SVA
    $assertoff(0, tb_lsc_top.u_dut.u_apb_chk.a_access_after_setup);
`endif
    for (k = 0; k < 1500; k = k + 1) begin
      case ($urandom % 8)
        0: addr = 12'(rand_range(0, 4095));
        1: addr = 12'(rand_range(0, 12)) * 4 + 12'(rand_range(1, 3));
        2: addr = 12'h034 + 12'(4 * rand_range(0, 2));
        3: addr = LSC_A_ST_BIT0 + 12'(4 * rand_range(0, 7));
        default: addr = 12'(4 * rand_range(0, 12));
      endcase
      data = $urandom;
      if (addr == LSC_A_CTRL && ($urandom % 4) != 0) data[0] = 1'b1;
      if (addr == LSC_A_ST_CTRL && ($urandom % 2) != 0) data = 32'(1 << LSC_F_ST_START);
      strb = 4'($urandom);
      if (($urandom % 3) == 0) strb = 4'hF;
      if (($urandom % 20) == 0) begin
        if ($urandom % 2) main_mask = grp_mask(rand_range(0, G - 1));
        else shadow_mask = grp_mask(rand_range(0, G - 1));
      end
      if (($urandom % 3) == 0) u_apb.b2b_next = 1'b1;
      else if (($urandom % 12) == 0) u_apb.drop_next = 1'b1;
      if ($urandom % 2) u_apb.transfer(1'b1, addr, data, strb, rdata, err);
      else u_apb.transfer(1'b0, addr, 32'd0, 4'd0, rdata, err);
      if (($urandom % 97) == 0) lsc_cmp_en <= ~lsc_cmp_en;
    end
    lsc_cmp_en <= 1'b1;
    u_apb.idle_noise = 1'b0;
    check(u_apb.dropped > 40, $sformatf("%0d broken transfers", u_apb.dropped));
`ifdef LSC_TB_SVA
    $asserton(0, tb_lsc_top.u_dut.u_apb_chk.a_access_after_setup);
`endif
    cycles(4);
  endtask

  // the fault injection: in the builds that run it only (it makes the build several times larger)
`ifdef LSC_TB_FAULTS
  `include "tb_lsc_faults.svh"
`else
  task automatic scen_faults();
    $fatal(1, "tb_lsc_top: this build has no fault injection (define LSC_TB_FAULTS)");
  endtask
`endif

  // ------------------------------------------------------------ main
  initial begin
    edge_n = 0;
    checks = 0;
    lat_checks = 0;
    compare_on = 1'b0;
    vec_hold = 1'b0;
    vec_pct = 50;
    main_mask = '0;
    shadow_mask = '0;
    lsc_cmp_en = 1'b1;
    rst_n = 1'b1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    void'($urandom(seed));
    u_apb.reseed(seed);
    // Random power-up state: flops behind a synchronizer that powers up low reset at the first
    // edge, not at the reset edge; the checkers start after it.
`ifdef LSC_TB_SVA
    $assertoff(0, tb_lsc_top.u_dut);
`endif
    #1 rst_n = 1'b0;
    cycles(2);
    #1;
`ifdef LSC_TB_SVA
    $asserton(0, tb_lsc_top.u_dut);
`endif
    compare_on = 1'b1;
    check({prdata, pslverr, lsc_err_p, lsc_fatal, lsc_irq} == 0 && pready && lsc_err_n,
          "outputs not at their reset values in reset");
    @(negedge clk);
    rst_n = 1'b1;
    cycles(3);
    $display("tb_lsc_top: test %s, seed %0d, W %0d, G %0d, DELAY %0d", test_name, seed, W, G,
             DELAY);
    case (test_name)
      "random": scen_random();
      "single": scen_single();
      "multi": scen_multi();
      "selftest": scen_selftest(1'b0);
      "selftest_mis": scen_selftest(1'b1);
      "reset": scen_reset();
      "apb": scen_apb();
      "faults": scen_faults();
      "st_busy_edge": scen_st_busy_edge();
      default: $fatal(1, "tb_lsc_top: unknown test %s", test_name);
    endcase
    cycles(10);
    if (checks <= 0) $fatal(1, "tb_lsc_top: no checks ran");
    $display("tb_lsc_top: %0d latency measurements, %0d APB transfers (%0d PSLVERR)", lat_checks,
             u_apb.transfers, u_apb.slverrs);
    $display("TEST PASSED: %s checks=%0d", test_name, checks);
    $finish;
  end

endmodule
