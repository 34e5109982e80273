// Unit test of sdf_supervise (sigma-delta front end specification, sections 7 and 10.7) against
// the formulas in edges: LOSS at c + T + 1 (c the last capture or the EN edge), cleared at c' + 1;
// STUCK while the run of equal bits since EN is >= N, the run saturating at 255. Directed T = 1,
// 65535, N = 1, 255; random captures, data runs, settings, EN and reset in operation.
module tb_sdf_supervise;
  `include "sdf_defs.vh"

  localparam integer RANDOM_CYCLES = 200000;
  localparam integer WATCHDOG_CYCLES = 800000;
  localparam integer RUN_MAX = 255;

  logic                            clk;
  logic                            rst_n;
  logic                            regs_en;
  logic        [SDF_TIMEOUT_W-1:0] regs_timeout;
  logic        [  SDF_STUCK_W-1:0] regs_stuck_n;
  logic                            cap_valid_q;
  logic                            cap_bit_q;
  logic                            sup_loss_q;
  logic                            sup_stuck_q;

  int unsigned                     seed;
  int unsigned                     check_count;
  int unsigned                     cycle_count;
  int unsigned                     loss_rise_count;
  int unsigned                     stuck_rise_count;

  // Reference state after the last modelled edge.
  longint                          edge_no;
  bit                              model_en;  // EN as sampled at the last edge
  longint                          last_edge;  // c: last capture edge, or w of the enable
  int                              run_length;  // 0 before the first bit since EN
  bit                              last_bit;
  bit                              model_loss;
  bit                              model_stuck;
  bit                              en_prev_cycle;  // EN in the cycle before the one being driven

  // Stimulus.
  int                              cap_gap_min;
  int                              cap_gap_max;
  int                              cap_left;
  int                              run_left;  // equal bits left in the current data run
  int                              run_len_max;
  // release 1.1: decode errors of the Manchester decoder pass as one-cycle events while EN = 1
  logic                            mdec_err_q;
  logic                            sup_mderr_q;
  bit                              exp_mderr;
  int unsigned                     mderr_count;
  int unsigned                     mderr_gated;  // errors while EN = 0: no event

  sdf_supervise u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .regs_en     (regs_en),
      .regs_timeout(regs_timeout),
      .regs_stuck_n(regs_stuck_n),
      .cap_valid_q (cap_valid_q),
      .cap_bit_q   (cap_bit_q),
      .mdec_err_q  (mdec_err_q),
      .sup_loss_q  (sup_loss_q),
      .sup_stuck_q (sup_stuck_q),
      .sup_mderr_q (sup_mderr_q)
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

  // Edge n samples EN, the capture of edge n - 1 (cap_valid_q in the cycle before n) and the
  // settings.
  task automatic model_edge;
    bit prev_loss;
    bit prev_stuck;
    edge_no = edge_no + 1;
    prev_loss = model_loss;
    prev_stuck = model_stuck;
    if (!rst_n || !regs_en) begin
      model_en = 1'b0;
      model_loss = 1'b0;
      model_stuck = 1'b0;
      run_length = 0;
      return;
    end
    if (!model_en) begin
      // EN rose at the previous edge w = n - 1
      last_edge  = edge_no - 1;
      run_length = 0;
    end
    model_en = 1'b1;
    if (cap_valid_q) begin
      last_edge = edge_no - 1;
      if (run_length > 0 && cap_bit_q == last_bit) begin
        if (run_length < RUN_MAX) run_length++;
      end else begin
        run_length = 1;
      end
      last_bit = cap_bit_q;
    end
    model_loss  = regs_timeout != 0 && edge_no - last_edge >= longint'(regs_timeout) + 1;
    model_stuck = regs_stuck_n != 0 && run_length >= int'(regs_stuck_n);
    if (model_loss && !prev_loss) loss_rise_count++;
    if (model_stuck && !prev_stuck) stuck_rise_count++;
  endtask

  task automatic check_outputs;
    if (sup_mderr_q !== exp_mderr)
      $fatal(1, "edge %0d: sup_mderr_q %b, expected %b", edge_no, sup_mderr_q, exp_mderr);
    if (sup_loss_q !== model_loss)
      $fatal(
          1,
          "edge %0d: sup_loss_q %b, expected %b (T %0d, last capture or EN edge %0d)",
          edge_no,
          sup_loss_q,
          model_loss,
          regs_timeout,
          last_edge
      );
    if (sup_stuck_q !== model_stuck)
      $fatal(
          1,
          "edge %0d: sup_stuck_q %b, expected %b (N %0d, run %0d)",
          edge_no,
          sup_stuck_q,
          model_stuck,
          regs_stuck_n,
          run_length
      );
    check_count++;
  endtask

  // A capture is a one-cycle cap_valid_q; in the design it needs EN at its capture edge, so the
  // bench raises it only when EN was 1 in the cycle before.
  task automatic drive_capture;
    cap_valid_q = 1'b0;
    if (cap_left <= 0) begin
      if (en_prev_cycle) begin
        cap_valid_q = 1'b1;
        if (run_left <= 0) begin
          cap_bit_q = ~cap_bit_q;
          run_left  = rand_range(1, run_len_max);
        end
        run_left--;
      end
      cap_left = rand_range(cap_gap_min, cap_gap_max);
    end
    cap_left--;
  endtask

  task automatic step;
    drive_capture();
    mdec_err_q = rand_range(0, 49) == 0;
    model_edge();
    // the event one edge after the decoder's error, only while EN = 1
    exp_mderr = rst_n && mdec_err_q && regs_en;
    if (exp_mderr) mderr_count++;
    else if (mdec_err_q && rst_n) mderr_gated++;
    en_prev_cycle = regs_en;
    @(negedge clk);
    check_outputs();
  endtask

  task automatic steps(input int count);
    repeat (count) step();
  endtask

  // Settings change only with EN 0 (locked otherwise).
  task automatic set_settings(input int timeout, input int stuck_n);
    regs_en = 1'b0;
    step();
    regs_timeout = SDF_TIMEOUT_W'(timeout);
    regs_stuck_n = SDF_STUCK_W'(stuck_n);
    step();
  endtask

  task automatic do_reset(input int cycles);
    rst_n   = 1'b0;
    regs_en = 1'b0;
    steps(cycles);
    rst_n = 1'b1;
    steps(2);
  endtask

  // Directed: no capture at all after enable; LOSS at w + T + 1 measured directly.
  task automatic loss_after_enable(input int timeout);
    longint enable_edge;
    cap_gap_min = 1000000;
    cap_gap_max = 1000000;
    cap_left = 1000000;
    set_settings(timeout, 0);
    regs_en = 1'b1;
    step();
    enable_edge = edge_no - 1;
    while (sup_loss_q !== 1'b1) begin
      if (edge_no > enable_edge + timeout + 2) $fatal(1, "T %0d: LOSS did not set", timeout);
      step();
    end
    if (edge_no != enable_edge + timeout + 1)
      $fatal(
          1, "T %0d: LOSS at w + %0d, expected w + %0d", timeout, edge_no - enable_edge, timeout + 1
      );
    check_count++;
    // one capture (cap_valid_q in the cycle after c) clears it at c + 1
    cap_left = 0;
    step();
    if (sup_loss_q !== 1'b0) $fatal(1, "T %0d: LOSS not cleared at c + 1", timeout);
    cap_left = 1000000;
    steps(3);
    regs_en = 1'b0;
    steps(2);
  endtask

  // Directed: N equal bits; STUCK at c_k + 1 of the N-th and held through saturation.
  task automatic stuck_run(input int stuck_n, input int bits);
    int seen;
    cap_gap_min = 3;
    cap_gap_max = 3;
    run_len_max = 100000;
    run_left = 100000;
    set_settings(0, stuck_n);
    regs_en = 1'b1;
    step();
    cap_left = 0;
    seen = 0;
    while (seen < bits) begin
      step();
      if (cap_valid_q) begin
        seen++;
        if (seen < stuck_n && sup_stuck_q !== 1'b0)
          $fatal(1, "N %0d: STUCK after %0d bits", stuck_n, seen);
        if (seen >= stuck_n && sup_stuck_q !== 1'b1)
          $fatal(1, "N %0d: STUCK not set after %0d bits", stuck_n, seen);
        check_count++;
      end
    end
    // one different bit clears it (N > 1)
    run_left = 0;
    step();
    while (!cap_valid_q) step();
    if (stuck_n > 1 && sup_stuck_q !== 1'b0) $fatal(1, "N %0d: STUCK not cleared", stuck_n);
    regs_en = 1'b0;
    steps(2);
  endtask

  initial begin
    int unsigned cycle;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    check_count = 0;
    cycle_count = 0;
    loss_rise_count = 0;
    mdec_err_q = 1'b0;
    exp_mderr = 1'b0;
    mderr_count = 0;
    mderr_gated = 0;
    stuck_rise_count = 0;
    edge_no = 0;
    model_en = 1'b0;
    last_edge = 0;
    run_length = 0;
    last_bit = 1'b0;
    model_loss = 1'b0;
    model_stuck = 1'b0;
    en_prev_cycle = 1'b0;
    regs_en = 1'b0;
    regs_timeout = '0;
    regs_stuck_n = '0;
    cap_valid_q = 1'b0;
    cap_bit_q = 1'b0;
    cap_gap_min = 3;
    cap_gap_max = 8;
    cap_left = 0;
    run_left = 0;
    run_len_max = 20;
    do_reset(3);

    loss_after_enable(1);
    loss_after_enable(2);
    loss_after_enable(17);
    loss_after_enable(65535);
    stuck_run(1, 5);
    stuck_run(2, 5);
    stuck_run(40, 60);
    stuck_run(255, 600);

    // T = 1 with captures 3 cycles apart: LOSS pulses between every two captures.
    cap_gap_min = 3;
    cap_gap_max = 3;
    run_len_max = 4;
    run_left = 0;
    set_settings(1, 3);
    regs_en = 1'b1;
    steps(300);
    if (loss_rise_count < 90) $fatal(1, "T = 1: LOSS did not pulse between captures");

    // Random settings, capture spacing (2 and more), data runs, EN and reset.
    for (cycle = 0; cycle < RANDOM_CYCLES; cycle++) begin
      case (rand_range(
          0, 1999
      ))
        0, 1, 2, 3: begin
          set_settings(rand_range(0, 7) == 0 ? 0 : (rand_range(0, 3) == 0 ? rand_range(1, 400
                       ) : rand_range(1, 30)), rand_range(0, 7) == 0 ? 0 : (rand_range(0, 7
                       ) == 0 ? rand_range(1, 255) : rand_range(1, 8)));
          regs_en = 1'b1;
        end
        4, 5, 6, 7, 8, 9: regs_en = regs_en ? rand_range(0, 2) != 0 : 1'b1;
        10, 11, 12: begin
          cap_gap_min = rand_range(2, 6);
          cap_gap_max = cap_gap_min +
              (rand_range(0, 3) == 0 ? rand_range(0, 200) : rand_range(0, 10));
        end
        13, 14: begin
          run_len_max = rand_range(0, 7) == 0 ? rand_range(1, 400) : rand_range(1, 16);
          if (run_left > run_len_max) run_left = run_len_max;
        end
        15: if (rand_range(0, 4) == 0) do_reset(rand_range(1, 3));
        default: ;
      endcase
      step();
    end

    if (loss_rise_count < 1000 || stuck_rise_count < 1000)
      $fatal(1, "too few flag rises: LOSS %0d STUCK %0d", loss_rise_count, stuck_rise_count);
    if (mderr_count < 1000 || mderr_gated < 100)
      $fatal(1, "too few decode errors: %0d passed, %0d with EN 0", mderr_count, mderr_gated);
    $display("TEST PASSED: sdf_supervise checks=%0d loss_rises=%0d stuck_rises=%0d", check_count,
             loss_rise_count, stuck_rise_count);
    $finish;
  end

endmodule
