// Random-stimulus run of the sdf_cmp formal-property twins (sdf_cmp_formal_sva, bound): a
// first-order sigma-delta bitstream of a slow triangle with noise, captures 3..8 cycles apart,
// every order and ratio, thresholds and hysteresis around the filter's range (and extreme
// ones), stops of one cycle and longer between settings, reset in the middle of windows.
module tb_sdf_formal_sva_cmp;
  `include "sdf_defs.vh"

  localparam integer RUN_PHASES = 400;
  localparam integer WATCHDOG_CYCLES = 2000000;

  logic        clk;
  logic        rst_n;
  logic        regs_run;
  logic [ 1:0] regs_ord;
  logic [ 4:0] regs_ratio_m1;
  logic [15:0] regs_thr_hi;
  logic [15:0] regs_thr_lo;
  logic [15:0] regs_hyst;
  logic        cap_valid_q;
  logic        cap_bit_q;
  logic        cmp_hi_q;
  logic        cmp_lo_q;
  // release 1.1 outputs, checked by the unit test of sdf_cmp and the top-level tests
  logic        cmp_bound_q;
  logic        cmp_dec_q;
  logic        cmp_hi_over_q;
  logic        cmp_hi_under_q;
  logic        cmp_lo_over_q;
  logic        cmp_lo_under_q;

  sdf_cmp dut (.*);

  bind sdf_cmp sdf_cmp_formal_sva u_formal_sva (.*);

  int unsigned seed;
  int unsigned cycle;
  int unsigned resets_done;
  int unsigned stops;

  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: test hung");
  end

  // ------------------------------------------------------------ bitstream
  // First-order modulator of x in [-1, 1] (a triangle of random slope plus noise): the bit is
  // +1 when the integrator is not negative; captures every `spacing` cycles, with jitter.
  real         mod_x;
  real         mod_slope;
  real         mod_acc;
  int unsigned spacing;
  int unsigned until_capture;

  task automatic bits_step();
    cap_valid_q = 1'b0;
    if (until_capture > 0) begin
      until_capture--;
      return;
    end
    until_capture = spacing - 1 + (($urandom_range(9) == 0) ? $urandom_range(3) : 0);
    mod_x = mod_x + mod_slope;
    if (mod_x > 1.0) begin
      mod_x = 1.0;
      mod_slope = -mod_slope;
    end else if (mod_x < -1.0) begin
      mod_x = -1.0;
      mod_slope = -mod_slope;
    end
    cap_bit_q = (mod_acc >= 0.0);
    mod_acc = mod_acc + mod_x + (real'($urandom_range(200)) - 100.0) / 1000.0 -
        (cap_bit_q ? 1.0 : -1.0);
    cap_valid_q = 1'b1;
  endtask

  // ------------------------------------------------------------ settings
  // Thresholds inside the range of v (+-Rc^Nc), or now and then at the extremes.
  task automatic pick_settings();
    int range;
    int hi;
    int lo;
    regs_ord = 2'($urandom_range(3, 1));
    regs_ratio_m1 = 5'($urandom);
    range = 1;
    repeat (int'(regs_ord)) range = range * (int'(regs_ratio_m1) + 1);
    if (range > 32767) range = 32767;
    hi = $urandom_range(2 * range) - range;
    lo = $urandom_range(2 * range) - range;
    regs_thr_hi = 16'(hi);
    regs_thr_lo = 16'(lo);
    regs_hyst = 16'($urandom_range(range));
    case ($urandom_range(
        9
    ))
      0: regs_thr_hi = 16'h7FFF;
      1: regs_thr_lo = 16'h8000;
      2: regs_hyst = 16'hFFFF;
      3: regs_hyst = 16'd0;
      default: ;
    endcase
    spacing   = $urandom_range(8, 3);
    mod_slope = real'($urandom_range(40, 1)) / 4000.0;
  endtask

  task automatic step_cycles(input int unsigned count, input int unsigned reset_pm);
    repeat (count) begin
      @(posedge clk);
      #1;
      if ($urandom_range(99999) < reset_pm) begin
        rst_n = 1'b0;
        regs_run = 1'b0;
        cap_valid_q = 1'b0;
        repeat ($urandom_range(3) + 1) @(posedge clk);
        #1;
        rst_n = 1'b1;
        resets_done++;
        return;
      end
      bits_step();
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    resets_done = 0;
    stops = 0;
    mod_x = 0.0;
    mod_acc = 0.0;
    until_capture = 0;
    rst_n = 1'b0;
    regs_run = 1'b0;
    cap_valid_q = 1'b0;
    cap_bit_q = 1'b0;
    pick_settings();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    for (int phase = 0; phase < RUN_PHASES; phase++) begin
      // stopped: new settings, then start
      regs_run = 1'b0;
      step_cycles($urandom_range(4, 1), 0);
      pick_settings();
      step_cycles(1, 0);
      regs_run = 1'b1;
      step_cycles($urandom_range(6000, 500), (phase > 20) ? 20 : 0);
      // a stop of one or two cycles drops the outputs in flight; same settings
      if ($urandom_range(3) == 0) begin
        regs_run = 1'b0;
        stops++;
        step_cycles($urandom_range(2, 1), 0);
        regs_run = 1'b1;
        step_cycles($urandom_range(2000, 100), 0);
      end
    end
    if (dut.u_formal_sva.fsva_hi_sets == 0 || dut.u_formal_sva.fsva_hi_clears == 0)
      $fatal(1, "HI never set and cleared");
    if (dut.u_formal_sva.fsva_lo_sets == 0 || dut.u_formal_sva.fsva_lo_clears == 0)
      $fatal(1, "LO never set and cleared");
    if (dut.u_formal_sva.fsva_band_holds == 0) $fatal(1, "no flag held inside its band");
    if (resets_done == 0) $fatal(1, "no reset in the middle of operation");
    $display(
        "TEST PASSED: sdf formal_sva_cmp compares=%0d hi_sets=%0d hi_clears=%0d lo_sets=%0d lo_clears=%0d band_holds=%0d stops=%0d resets=%0d",
        dut.u_formal_sva.fsva_compares, dut.u_formal_sva.fsva_hi_sets,
        dut.u_formal_sva.fsva_hi_clears, dut.u_formal_sva.fsva_lo_sets,
        dut.u_formal_sva.fsva_lo_clears, dut.u_formal_sva.fsva_band_holds, stops, resets_done);
    $finish;
  end

endmodule
