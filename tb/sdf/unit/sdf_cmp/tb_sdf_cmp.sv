// Unit test of sdf_cmp (sigma-delta front end specification, sections 6 and 10.6): outputs of a
// direct boxcar convolution drive a reference of the HI and LO hysteresis state machines, flags
// at c_k + 7, compares from m = Nc - 1, flags 0 without run. Directed: +-32768 and the fix-up,
// HYST 65535, Rc = 1, the first compare; random settings and bitstreams, stops, resets.
module tb_sdf_cmp;
  `include "sdf_defs.vh"
  `include "sdf_unit_ref.svh"

  localparam integer RANDOM_RUNS = 400;
  localparam integer WATCHDOG_CYCLES = 3000000;
  localparam integer QUEUE = 16;

  logic                           clk;
  logic                           rst_n;
  logic                           regs_run;
  logic          [           1:0] regs_ord;
  logic          [           4:0] regs_ratio_m1;
  logic          [ SDF_THR_W-1:0] regs_thr_hi;
  logic          [ SDF_THR_W-1:0] regs_thr_lo;
  logic          [SDF_HYST_W-1:0] regs_hyst;
  logic                           cap_valid_q;
  logic                           cap_bit_q;
  logic                           cmp_hi_q;
  logic                           cmp_lo_q;
  logic                           cmp_bound_q;
  logic                           cmp_dec_q;
  logic                           cmp_hi_over_q;
  logic                           cmp_hi_under_q;
  logic                           cmp_lo_over_q;
  logic                           cmp_lo_under_q;
  // release 1.1: decisions after the compare edge, the boundary in the cycle before it
  bit                             exp_dec;
  bit            [           3:0] exp_decisions;  // hi over, hi under, lo over, lo under
  longint                         bound_edge                                             [QUEUE];
  int                             bound_count;
  int unsigned                    bound_seen;
  int unsigned                    dec_seen;

  int unsigned                    seed;
  int unsigned                    check_count;
  int unsigned                    cycle_count;
  int unsigned                    compare_count;
  int unsigned                    hi_rise_count;
  int unsigned                    lo_rise_count;

  // Reference state after the last modelled edge.
  sdf_ref_filter                  ref_filter;
  longint                         edge_no;
  bit                             model_running;
  bit                             model_hi;
  bit                             model_lo;
  // compares in flight: edge at which the flag moves, and v
  longint                         pend_edge                                              [QUEUE];
  longint                         pend_value                                             [QUEUE];
  int                             pend_count;
  longint                         last_set_edge_hi;  // edge of the latest HI rise

  // First-order modulator of the bench: input level in [-1, 1].
  real                            mod_level;
  real                            mod_target;
  real                            mod_acc;
  int                             bit_gap_min;
  int                             bit_gap_max;
  int                             bit_left;
  int                             force_bits;  // 0: modulator, 1: all +1, -1: all -1

  sdf_cmp u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .regs_run      (regs_run),
      .regs_ord      (regs_ord),
      .regs_ratio_m1 (regs_ratio_m1),
      .regs_thr_hi   (regs_thr_hi),
      .regs_thr_lo   (regs_thr_lo),
      .regs_hyst     (regs_hyst),
      .cap_valid_q   (cap_valid_q),
      .cap_bit_q     (cap_bit_q),
      .cmp_hi_q      (cmp_hi_q),
      .cmp_lo_q      (cmp_lo_q),
      .cmp_bound_q   (cmp_bound_q),
      .cmp_dec_q     (cmp_dec_q),
      .cmp_hi_over_q (cmp_hi_over_q),
      .cmp_hi_under_q(cmp_hi_under_q),
      .cmp_lo_over_q (cmp_lo_over_q),
      .cmp_lo_under_q(cmp_lo_under_q)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > WATCHDOG_CYCLES) $fatal(1, "watchdog: test hung");
  end

  function automatic int unsigned rand_range(input int unsigned lo, input int unsigned hi);
    rand_range = lo + ($urandom % (hi - lo + 1));
  endfunction

  function automatic int rand_signed(input int lo, input int hi);
    rand_signed = lo + int'($urandom % (hi - lo + 1));
  endfunction

  // One compared output: the hysteresis state machines of 6.2, exact integers.
  task automatic compare(input longint value);
    longint thr_hi;
    longint thr_lo;
    longint hyst;
    bit     prev_hi;
    bit     prev_lo;
    thr_hi = longint'($signed(regs_thr_hi));
    thr_lo = longint'($signed(regs_thr_lo));
    hyst = longint'(regs_hyst);
    prev_hi = model_hi;
    prev_lo = model_lo;
    exp_dec = 1'b1;
    exp_decisions = {
      value >= thr_hi, value < thr_hi - hyst, value <= thr_lo, value > thr_lo + hyst
    };
    if (!model_hi && value >= thr_hi) model_hi = 1'b1;
    else if (model_hi && value < thr_hi - hyst) model_hi = 1'b0;
    if (!model_lo && value <= thr_lo) model_lo = 1'b1;
    else if (model_lo && value > thr_lo + hyst) model_lo = 1'b0;
    if (model_hi && !prev_hi) begin
      hi_rise_count++;
      last_set_edge_hi = edge_no;
    end
    if (model_lo && !prev_lo) lo_rise_count++;
    compare_count++;
  endtask

  // Edge n samples run, settings and the capture of edge c = n - 1; a compared output of that
  // bit moves the flags at c + SDF_CMP_LAT.
  task automatic model_edge;
    int keep;
    edge_no = edge_no + 1;
    exp_dec = 1'b0;
    if (!rst_n || !regs_run) begin
      model_running = 1'b0;
      model_hi = 1'b0;
      model_lo = 1'b0;
      pend_count = 0;
      bound_count = 0;
      return;
    end
    if (!model_running) begin
      model_running = 1'b1;
      ref_filter.start(int'(regs_ord), int'(regs_ratio_m1) + 1);
    end
    if (cap_valid_q) begin
      ref_filter.push(cap_bit_q);
      if (ref_filter.output_done()) begin
        if (bound_count == QUEUE) $fatal(1, "bench: boundary queue full");
        bound_edge[bound_count++] = edge_no - 1 + SDF_CMP_BOUND_LAT;
      end
      if (ref_filter.output_done() && ref_filter.output_index() >= ref_filter.order - 1) begin
        if (pend_count == QUEUE) $fatal(1, "bench: compare queue full");
        pend_edge[pend_count]  = edge_no - 1 + SDF_CMP_LAT;
        pend_value[pend_count] = ref_filter.raw();
        pend_count++;
      end
    end
    keep = 0;
    for (int i = 0; i < pend_count; i++) begin
      if (pend_edge[i] == edge_no) begin
        compare(pend_value[i]);
      end else begin
        pend_edge[keep]  = pend_edge[i];
        pend_value[keep] = pend_value[i];
        keep++;
      end
    end
    pend_count = keep;
    keep = 0;
    for (int i = 0; i < bound_count; i++) begin
      if (bound_edge[i] > edge_no) bound_edge[keep++] = bound_edge[i];
    end
    bound_count = keep;
  endtask

  // the compare boundary is high in the cycle before a compare edge
  function automatic bit exp_bound();
    exp_bound = 1'b0;
    for (int i = 0; i < bound_count; i++) if (bound_edge[i] == edge_no + 1) exp_bound = 1'b1;
  endfunction

  task automatic check_outputs;
    if (cmp_bound_q !== exp_bound())
      $fatal(1, "edge %0d: cmp_bound_q %b, expected %b", edge_no, cmp_bound_q, exp_bound());
    if (cmp_dec_q !== exp_dec)
      $fatal(1, "edge %0d: cmp_dec_q %b, expected %b", edge_no, cmp_dec_q, exp_dec);
    if (exp_dec && {cmp_hi_over_q, cmp_hi_under_q, cmp_lo_over_q, cmp_lo_under_q} !== exp_decisions)
      $fatal(
          1,
          "edge %0d: decisions %b, expected %b",
          edge_no,
          {
            cmp_hi_over_q, cmp_hi_under_q, cmp_lo_over_q, cmp_lo_under_q
          },
          exp_decisions
      );
    bound_seen += cmp_bound_q;
    dec_seen += exp_dec;
    if (cmp_hi_q !== model_hi || cmp_lo_q !== model_lo)
      $fatal(
          1,
          "edge %0d: HI %b LO %b, expected %b %b (Nc %0d Rc %0d THR_HI %0d THR_LO %0d HYST %0d)",
          edge_no,
          cmp_hi_q,
          cmp_lo_q,
          model_hi,
          model_lo,
          regs_ord,
          regs_ratio_m1 + 1,
          $signed(
              regs_thr_hi
          ),
          $signed(
              regs_thr_lo
          ),
          regs_hyst
      );
    check_count++;
  endtask

  task automatic drive_bit;
    cap_valid_q = 1'b0;
    if (bit_left <= 0) begin
      cap_valid_q = 1'b1;
      if (force_bits > 0) begin
        cap_bit_q = 1'b1;
      end else if (force_bits < 0) begin
        cap_bit_q = 1'b0;
      end else begin
        mod_level = mod_level + (mod_target - mod_level) * 0.01;
        if (rand_range(0, 199) == 0) mod_target = real'(rand_signed(-1000, 1000)) / 1000.0;
        cap_bit_q = mod_acc >= 0.0;
        mod_acc   = mod_acc + mod_level - (cap_bit_q ? 1.0 : -1.0);
      end
      bit_left = rand_range(bit_gap_min, bit_gap_max);
    end
    bit_left--;
  endtask

  task automatic step;
    drive_bit();
    model_edge();
    @(negedge clk);
    check_outputs();
  endtask

  task automatic steps(input int count);
    repeat (count) step();
  endtask

  // Settings change only while the comparator is stopped (EN 0: registers locked otherwise).
  task automatic configure(input int order, input int ratio, input int thr_hi, input int thr_lo,
                           input int hyst);
    regs_run = 1'b0;
    steps(2);
    regs_ord = 2'(order);
    regs_ratio_m1 = 5'(ratio - 1);
    regs_thr_hi = SDF_THR_W'(thr_hi);
    regs_thr_lo = SDF_THR_W'(thr_lo);
    regs_hyst = SDF_HYST_W'(hyst);
    steps(2);
    regs_run = 1'b1;
  endtask

  task automatic do_reset(input int cycles);
    rst_n    = 1'b0;
    regs_run = 1'b0;
    steps(cycles);
    rst_n = 1'b1;
    steps(2);
  endtask

  // Bits counted until the first flag rise of HI; the edge is checked against c_k + 7 exactly.
  task automatic first_compare(input int order, input int ratio);
    longint bit_edges[64];
    int     bits;
    configure(order, ratio, -32768, -32768, 0);
    bit_gap_min = 3;
    bit_gap_max = 3;
    force_bits = 1;
    bits = 0;
    last_set_edge_hi = -1;
    while (cmp_hi_q !== 1'b1 && bits < 60) begin
      step();
      if (cap_valid_q) begin
        bit_edges[bits] = edge_no - 1;
        bits++;
      end
    end
    // compares start at output Nc - 1, whose last bit is Nc * Rc - 1
    if (cmp_hi_q !== 1'b1 || edge_no != bit_edges[order*ratio-1] + SDF_CMP_LAT)
      $fatal(
          1,
          "Nc %0d Rc %0d: first HI at edge %0d, expected c_k + 7 = %0d",
          order,
          ratio,
          edge_no,
          bit_edges[order*ratio-1] + SDF_CMP_LAT
      );
    check_count++;
    force_bits = 0;
  endtask

  // Full scale: all +1 gives v = +32768 (16-bit wrap fixed up), all -1 gives -32768.
  task automatic full_scale;
    configure(3, 32, 32767, -32768, 0);
    bit_gap_min = 3;
    bit_gap_max = 3;
    force_bits  = 1;
    steps(3 * 32 * 3 * 3);
    if (cmp_hi_q !== 1'b1 || cmp_lo_q !== 1'b0)
      $fatal(1, "all +1, sinc3 Rc 32: HI %b LO %b, expected 1 0", cmp_hi_q, cmp_lo_q);
    force_bits = -1;
    steps(3 * 32 * 3 * 3);
    if (cmp_hi_q !== 1'b0 || cmp_lo_q !== 1'b1)
      $fatal(1, "all -1, sinc3 Rc 32: HI %b LO %b, expected 0 1", cmp_hi_q, cmp_lo_q);
    // HYST 65535: THR_HI - HYST = -32768 (HI never clears), THR_LO + HYST = 32767 (LO clears
    // only at +32768): 18-bit arithmetic.
    configure(3, 32, 32767, -32768, 65535);
    force_bits = 1;
    steps(3 * 32 * 3 * 3);
    force_bits = -1;
    steps(3 * 32 * 3 * 3);
    if (cmp_hi_q !== 1'b1 || cmp_lo_q !== 1'b1)
      $fatal(1, "HYST 65535: HI %b LO %b, expected 1 1", cmp_hi_q, cmp_lo_q);
    force_bits = 1;
    steps(3 * 32 * 3 * 3);
    if (cmp_hi_q !== 1'b1 || cmp_lo_q !== 1'b0)
      $fatal(1, "HYST 65535 at +32768: HI %b LO %b, expected 1 0", cmp_hi_q, cmp_lo_q);
    force_bits = 0;
    check_count += 4;
  endtask

  initial begin
    int run_cycles;
    int full;
    int order;
    int ratio;
    int thr_hi;
    int thr_lo;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    ref_filter = new();
    check_count = 0;
    cycle_count = 0;
    compare_count = 0;
    bound_count = 0;
    bound_seen = 0;
    dec_seen = 0;
    exp_dec = 1'b0;
    hi_rise_count = 0;
    lo_rise_count = 0;
    edge_no = 0;
    model_running = 1'b0;
    model_hi = 1'b0;
    model_lo = 1'b0;
    pend_count = 0;
    mod_level = 0.0;
    mod_target = 0.5;
    mod_acc = 0.0;
    bit_gap_min = 3;
    bit_gap_max = 6;
    bit_left = 0;
    force_bits = 0;
    regs_run = 1'b0;
    regs_ord = 2'd3;
    regs_ratio_m1 = 5'd15;
    regs_thr_hi = 16'h7FFF;
    regs_thr_lo = 16'h8000;
    regs_hyst = '0;
    cap_valid_q = 1'b0;
    cap_bit_q = 1'b0;
    do_reset(3);

    // Reset settings never trip (|v| <= 4096 with sinc3, Rc = 16).
    regs_run   = 1'b1;
    force_bits = 1;
    steps(600);
    if (cmp_hi_q !== 1'b0 || cmp_lo_q !== 1'b0) $fatal(1, "reset settings tripped");
    force_bits = 0;

    first_compare(1, 1);
    first_compare(3, 1);
    first_compare(2, 5);
    first_compare(3, 4);
    full_scale();

    // Rc = 1, Nc = 1: v is the bit; THR_HI 1, THR_LO -1, no hysteresis: flags follow the bits.
    configure(1, 1, 1, -1, 0);
    steps(300);

    // Random settings with thresholds inside the output range, modulator bitstreams, stops in
    // the middle of compares, reset in operation.
    for (int run = 0; run < RANDOM_RUNS; run++) begin
      order = rand_range(1, 3);
      ratio = rand_range(0, 3) == 0 ? rand_range(1, 32) : rand_range(1, 8);
      full  = 1;
      for (int s = 0; s < order; s++) full *= ratio;
      if (full > 32768) full = 32768;
      thr_hi = rand_signed(-full, full);
      thr_lo = rand_range(0, 5) == 0 ? rand_signed(-full, full) : rand_signed(-full, thr_hi);
      if (thr_hi > 32767) thr_hi = 32767;
      if (thr_lo > 32767) thr_lo = 32767;
      configure(order, ratio, thr_hi, thr_lo, rand_range(0, 5) == 0 ? rand_range(0, 65535
                ) : rand_range(0, full / 2));
      bit_gap_min = rand_range(3, 4);
      bit_gap_max = bit_gap_min + rand_range(0, 4);
      run_cycles  = rand_range(200, 3000);
      for (int cycle = 0; cycle < run_cycles; cycle++) begin
        if (rand_range(0, 2999) == 0) do_reset(rand_range(1, 3));
        if (rand_range(0, 1999) == 0) begin
          regs_run = 1'b0;
          steps(rand_range(1, 3));
          regs_run = 1'b1;
        end
        step();
      end
    end

    if (hi_rise_count < 300 || lo_rise_count < 300 || compare_count < 20000)
      $fatal(
          1,
          "too little activity: %0d compares, %0d HI rises, %0d LO rises",
          compare_count,
          hi_rise_count,
          lo_rise_count
      );
    if (bound_seen <= dec_seen) $fatal(1, "no boundary of an output that is not compared");
    $display(
        "TEST PASSED: sdf_cmp checks=%0d compares=%0d hi_rises=%0d lo_rises=%0d bounds=%0d decisions=%0d",
        check_count, compare_count, hi_rise_count, lo_rise_count, bound_seen, dec_seen);
    $finish;
  end

endmodule
