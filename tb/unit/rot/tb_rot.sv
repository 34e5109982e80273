// Unit test of usp_rot (spec 4.4, 4.10, 6.1a) against a mapping model written here: every code
// through every slot at every base for region sizes 0, 1, small, 17, 20, 31 and 32, base wrap,
// steps only with a valid instruction and seen by the next one, frame start over a step, seeded
// random traffic with size changes and reset in operation.
module tb_rot;
  `include "usp_defs.vh"

  localparam integer WATCHDOG_CYCLES = 400000;
  localparam integer RANDOM_CYCLES = 60000;
  localparam integer NCODES = USP_NRPORT + USP_NWPORT;
  localparam integer NCLASSES = 7;  // 0, 1, 2..16, 17, 18..30 (20), 31, 32

  logic               clk;
  logic               rst_n;
  logic        [ 5:0] ldr_rsz;
  logic               ctrl_seq_start;
  logic               seq_valid_d;
  logic        [ 4:0] top_rstep_d;
  logic        [19:0] top_ra_d;
  logic        [14:0] top_wdst_d;
  logic        [19:0] rot_ra_d;
  logic        [14:0] rot_wdst_d;
  logic        [ 4:0] rot_rrb_q;

  // Model: base, and whether the base and region size belong to one frame (after a start pulse,
  // with no size change or reset since); the mapping is defined only then.
  int                 m_rrb;
  bit                 m_in_frame;
  int unsigned        seed;
  int unsigned        check_count;
  int unsigned        cycle_count;
  int unsigned        class_checks    [NCLASSES];
  int unsigned        wraps;
  int unsigned        start_over_step;
  int unsigned        idle_steps;
  int unsigned        resets;

  usp_rot u_rot (
      .clk           (clk),
      .rst_n         (rst_n),
      .ldr_rsz       (ldr_rsz),
      .ctrl_seq_start(ctrl_seq_start),
      .seq_valid_d   (seq_valid_d),
      .top_rstep_d   (top_rstep_d),
      .top_ra_d      (top_ra_d),
      .top_wdst_d    (top_wdst_d),
      .rot_ra_d      (rot_ra_d),
      .rot_wdst_d    (rot_wdst_d),
      .rot_rrb_q     (rot_rrb_q)
  );

  bind usp_rot usp_rot_chk u_rot_chk (
      .clk           (clk),
      .rst_n         (rst_n),
      .ldr_rsz       (ldr_rsz),
      .ctrl_seq_start(ctrl_seq_start),
      .seq_valid_d   (seq_valid_d),
      .top_ra_d      (top_ra_d),
      .top_wdst_d    (top_wdst_d),
      .rot_ra_d      (rot_ra_d),
      .rot_wdst_d    (rot_wdst_d),
      .rot_rrb_q     (rot_rrb_q)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > WATCHDOG_CYCLES) $fatal(1, "tb_rot: watchdog expired");
  end

  // Independent reference of section 4.10: q < RSZ names (q + RRB) mod RSZ, else q itself.
  function automatic int map_code(input int code, input int rsz, input int rrb);
    if (code < rsz) return (code + rrb) % rsz;
    return code;
  endfunction

  function automatic int size_class(input int rsz);
    if (rsz == 0) return 0;
    if (rsz == 1) return 1;
    if (rsz <= 16) return 2;
    if (rsz == 17) return 3;
    if (rsz <= 30) return 4;
    if (rsz == 31) return 5;
    return 6;
  endfunction

  function automatic logic [4:0] slot_code(input int slot);
    if (slot < USP_NRPORT) return top_ra_d[5*slot+:5];
    return top_wdst_d[5*(slot-USP_NRPORT)+:5];
  endfunction

  function automatic logic [4:0] slot_phys(input int slot);
    if (slot < USP_NRPORT) return rot_ra_d[5*slot+:5];
    return rot_wdst_d[5*(slot-USP_NRPORT)+:5];
  endfunction

  // Outputs before the edge: the base always, the mapping whenever an instruction is in D.
  task automatic check_outputs();
    int expected;
    if (rot_rrb_q !== 5'(m_rrb))
      $fatal(
          1,
          "tb_rot: cycle %0d: RRB %0d expected %0d (RSZ %0d)",
          cycle_count,
          rot_rrb_q,
          m_rrb,
          ldr_rsz
      );
    check_count++;
    if (seq_valid_d && m_in_frame) begin
      for (int slot = 0; slot < NCODES; slot++) begin
        expected = map_code(int'(slot_code(slot)), int'(ldr_rsz), m_rrb);
        if (slot_phys(slot) !== 5'(expected))
          $fatal(
              1,
              "tb_rot: cycle %0d: slot %0d code %0d -> %0d, expected %0d (RSZ %0d RRB %0d)",
              cycle_count,
              slot,
              slot_code(
                  slot
              ),
              slot_phys(
                  slot
              ),
              expected,
              ldr_rsz,
              m_rrb
          );
        check_count++;
      end
      class_checks[size_class(int'(ldr_rsz))]++;
    end
  endtask

  // One cycle: inputs were set after the falling edge; check, take the edge, update the model.
  task automatic run_cycle();
    int rsz;
    #1;
    check_outputs();
    rsz = int'(ldr_rsz);
    @(posedge clk);
    if (ctrl_seq_start) begin
      if (seq_valid_d && top_rstep_d != 5'd0) start_over_step++;
      m_rrb = 0;
      m_in_frame = 1'b1;
    end else if (seq_valid_d) begin
      if (rsz > 0 && m_rrb + int'(top_rstep_d) >= rsz) wraps++;
      if (rsz > 0) m_rrb = (m_rrb + int'(top_rstep_d)) % rsz;
    end else if (top_rstep_d != 5'd0) begin
      idle_steps++;
    end
    @(negedge clk);
  endtask

  task automatic drive_idle();
    ctrl_seq_start = 1'b0;
    seq_valid_d    = 1'b0;
    top_rstep_d    = 5'd0;
    top_ra_d       = 20'd0;
    top_wdst_d     = 15'd0;
  endtask

  task automatic random_codes();
    top_ra_d   = 20'($urandom);
    top_wdst_d = 15'($urandom);
  endtask

  // A legal step for the current size: below RSZ, 0 when rotation is off.
  function automatic logic [4:0] legal_step();
    if (ldr_rsz == 6'd0) return 5'd0;
    return 5'($urandom % int'(ldr_rsz));
  endfunction

  // A new image: the size changes while the engine is idle; the mapping is defined again
  // after the next frame start.
  task automatic load_size(input int rsz);
    drive_idle();
    ldr_rsz = 6'(rsz);
    m_in_frame = 1'b0;
    run_cycle();
  endtask

  task automatic frame_start();
    drive_idle();
    ctrl_seq_start = 1'b1;
    run_cycle();
    ctrl_seq_start = 1'b0;
  endtask

  // One instruction in D with a step and the given codes.
  task automatic instr(input logic [4:0] step);
    seq_valid_d = 1'b1;
    top_rstep_d = step;
    run_cycle();
  endtask

  // Every code through every slot at the current base: five instructions without a step.
  task automatic sweep_codes();
    for (int base = 0; base < USP_NREG; base += NCODES) begin
      for (int slot = 0; slot < NCODES; slot++) begin
        if (slot < USP_NRPORT) top_ra_d[5*slot+:5] = 5'((base + slot) % USP_NREG);
        else top_wdst_d[5*(slot-USP_NRPORT)+:5] = 5'((base + slot) % USP_NREG);
      end
      instr(5'd0);
    end
  endtask

  // Reset asserted between edges in the middle of operation; the base clears at once.
  task automatic reset_now(input int hold);
    #2;
    rst_n = 1'b0;
    #1;
    if (rot_rrb_q !== 5'd0) $fatal(1, "tb_rot: RRB %0d in reset", rot_rrb_q);
    check_count++;
    m_rrb = 0;
    m_in_frame = 1'b0;
    resets++;
    repeat (hold) @(posedge clk);
    @(negedge clk);
    if (rot_rrb_q !== 5'd0) $fatal(1, "tb_rot: RRB %0d in reset", rot_rrb_q);
    rst_n = 1'b1;
  endtask

  // Directed run of one region size: every base reached by single steps with a full code sweep,
  // wrap by large steps, steps without a valid instruction, and a frame start over a step.
  task automatic directed_size(input int rsz);
    load_size(rsz);
    frame_start();
    if (rot_rrb_q !== 5'd0)
      $fatal(1, "tb_rot: RSZ %0d: RRB %0d after a frame start", rsz, rot_rrb_q);
    for (int base = 0; base < ((rsz == 0) ? 1 : rsz) + 1; base++) begin
      sweep_codes();
      random_codes();
      instr((rsz > 1) ? 5'd1 : 5'd0);
    end
    // Back at base 1 (or 0): the step is seen by the next instruction, not by its own.
    if (rsz > 1) begin
      // Large steps wrap the base past the region end.
      for (int count = 0; count < 3 * rsz; count++) begin
        random_codes();
        instr(5'(rsz - 1 - $urandom % ((rsz > 3) ? 3 : 1)));
      end
      // Steps while no instruction is in D are ignored.
      for (int count = 0; count < 8; count++) begin
        random_codes();
        seq_valid_d = 1'b0;
        top_rstep_d = 5'(1 + $urandom % (rsz - 1));
        run_cycle();
        random_codes();
        instr(5'd0);
      end
      // A frame start in the cycle of a step clears the base.
      random_codes();
      instr(5'(1 + $urandom % (rsz - 1)));
      random_codes();
      ctrl_seq_start = 1'b1;
      instr(5'(1 + $urandom % (rsz - 1)));
      ctrl_seq_start = 1'b0;
      if (rot_rrb_q !== 5'd0)
        $fatal(1, "tb_rot: RSZ %0d: a step beat the frame start (RRB %0d)", rsz, rot_rrb_q);
      random_codes();
      instr(5'd0);
    end else begin
      // Rotation off or a one-register region: steps are 0; a start with a valid instruction.
      for (int count = 0; count < 8; count++) begin
        random_codes();
        seq_valid_d = 1'b0;
        top_rstep_d = 5'($urandom);
        run_cycle();
      end
      random_codes();
      ctrl_seq_start = 1'b1;
      instr(5'd0);
      ctrl_seq_start = 1'b0;
      random_codes();
      instr(5'd0);
    end
    drive_idle();
    run_cycle();
  endtask

  initial begin
    int rsz;
    int pick;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    check_count = 0;
    cycle_count = 0;
    wraps = 0;
    start_over_step = 0;
    idle_steps = 0;
    resets = 0;
    for (int index = 0; index < NCLASSES; index++) class_checks[index] = 0;
    m_rrb = 0;
    m_in_frame = 1'b0;
    drive_idle();
    ldr_rsz = 6'd0;
    // Power-up: random state until the asynchronous reset.
    rst_n   = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    if (rot_rrb_q !== 5'd0) $fatal(1, "tb_rot: RRB %0d after reset", rot_rrb_q);

    // ---------------- every size class, directed
    directed_size(0);
    directed_size(1);
    directed_size(2);
    directed_size(3);
    directed_size(5);
    directed_size(8);
    directed_size(16);
    directed_size(17);
    directed_size(20);
    directed_size(24);
    directed_size(31);
    directed_size(32);
    directed_size(2 + $urandom % 15);

    // ---------------- the same image over several frames: every frame starts at base 0
    load_size(20);
    for (int frame = 0; frame < 4; frame++) begin
      frame_start();
      for (int count = 0; count < 50; count++) begin
        random_codes();
        instr(legal_step());
      end
    end

    // ---------------- reset in operation, then frames again
    for (int iteration = 0; iteration < 3; iteration++) begin
      load_size(17 + iteration * 7);
      frame_start();
      for (int count = 0; count < 10 + $urandom % 20; count++) begin
        random_codes();
        instr(legal_step());
      end
      reset_now(1 + $urandom % 3);
      drive_idle();
      run_cycle();
      frame_start();
      for (int count = 0; count < 30; count++) begin
        random_codes();
        instr(legal_step());
      end
    end

    // ---------------- seeded random traffic
    for (int cyc = 0; cyc < RANDOM_CYCLES; cyc++) begin
      pick = $urandom % 1000;
      if (pick < 3) begin
        pick = $urandom % 8;
        rsz = (pick == 0) ? 0 : (pick == 1) ? 1 : (pick == 2) ? 17 : (pick == 3) ? 20 :
            (pick == 4) ? 31 : (pick == 5) ? 32 : $urandom % 33;
        load_size(rsz);
        frame_start();
      end else if (pick < 6) begin
        reset_now(1 + $urandom % 2);
        drive_idle();
        run_cycle();
        frame_start();
      end else begin
        random_codes();
        ctrl_seq_start = ($urandom % 100) == 0;
        seq_valid_d = ($urandom % 8) != 0;
        top_rstep_d = seq_valid_d ? legal_step() : 5'($urandom);
        if (!m_in_frame) begin
          // Before the first start of a frame nothing executes.
          seq_valid_d = 1'b0;
          ctrl_seq_start = 1'b1;
        end
        run_cycle();
      end
    end

    drive_idle();
    run_cycle();
    for (int index = 0; index < NCLASSES; index++)
    if (class_checks[index] == 0) $fatal(1, "tb_rot: size class %0d never mapped", index);
    if (wraps == 0 || start_over_step == 0 || idle_steps == 0 || resets == 0)
      $fatal(
          1,
          "tb_rot: a directed case did not happen (wraps %0d starts %0d idle %0d resets %0d)",
          wraps,
          start_over_step,
          idle_steps,
          resets
      );
    $display("TEST PASSED: rot checks=%0d wraps=%0d resets=%0d", check_count, wraps, resets);
    $finish;
  end
endmodule
