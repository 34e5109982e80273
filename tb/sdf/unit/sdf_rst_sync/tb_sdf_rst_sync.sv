// Unit test of sdf_rst_sync (sigma-delta front end specification, sections 2 and 10.1):
// asynchronous assert without a clock edge, release after exactly two rising clock edges, no
// glitch on the output. Reset edges land at random offsets inside the clock period, including
// pulses shorter than a period.
module tb_sdf_rst_sync;
  `include "sdf_defs.vh"

  localparam integer HALF_PERIOD = 5;
  localparam integer PERIOD = 2 * HALF_PERIOD;
  localparam integer ITERATIONS = 3000;
  localparam integer WATCHDOG_CYCLES = 400000;

  logic        clk;
  logic        rst_n;
  logic        rsync_rst_n;

  int unsigned seed;
  int unsigned check_count;
  int unsigned cycle_count;
  // Rising clock edges seen since rst_n was last released; only the monitor writes it.
  int unsigned edges_since_release;
  time         last_posedge_time;
  time         last_change_time;
  int unsigned changes_this_time;

  sdf_rst_sync u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .rsync_rst_n(rsync_rst_n)
  );

  initial clk = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > WATCHDOG_CYCLES) $fatal(1, "watchdog: test hung");
  end

  always @(posedge clk) begin
    last_posedge_time = $time;
    if (rst_n) edges_since_release = edges_since_release + 1;
  end

  always @(negedge rst_n) edges_since_release = 0;

  // Output monitor: every change is explained by the input; a rise only on a clock edge with
  // rst_n high for two edges; no two changes in one time step (a glitch).
  always @(rsync_rst_n) begin
    if ($time != 0) begin
      if ($time == last_change_time) changes_this_time = changes_this_time + 1;
      else changes_this_time = 1;
      last_change_time = $time;
      if (changes_this_time > 1) $fatal(1, "glitch: rsync_rst_n changed twice at %0t", $time);
      if (rsync_rst_n === 1'b1) begin
        #0;
        if (rst_n !== 1'b1) $fatal(1, "rsync_rst_n rose while rst_n low at %0t", $time);
        if (last_posedge_time != $time)
          $fatal(1, "rsync_rst_n rose away from a clock edge at %0t", $time);
        if (edges_since_release != 2)
          $fatal(
              1,
              "rsync_rst_n rose after %0d edges since release (expected 2) at %0t",
              edges_since_release,
              $time
          );
        check_count = check_count + 1;
      end else if (rsync_rst_n === 1'b0) begin
        if (rst_n !== 1'b0) $fatal(1, "rsync_rst_n fell while rst_n high at %0t", $time);
        check_count = check_count + 1;
      end
    end
  end

  function automatic int unsigned rand_range(input int unsigned lo, input int unsigned hi);
    rand_range = lo + ($urandom % (hi - lo + 1));
  endfunction

  // Wait to a random point strictly between clock edges, offset 1..PERIOD-1 after a rise.
  task automatic wait_offset(output int unsigned offset);
    @(posedge clk);
    offset = rand_range(1, PERIOD - 1);
    #(offset);
  endtask

  task automatic check_low(input string what);
    if (rsync_rst_n !== 1'b0)
      $fatal(1, "%s: rsync_rst_n is %b, expected 0 at %0t", what, rsync_rst_n, $time);
    check_count = check_count + 1;
  endtask

  task automatic check_high(input string what);
    if (rsync_rst_n !== 1'b1)
      $fatal(1, "%s: rsync_rst_n is %b, expected 1 at %0t", what, rsync_rst_n, $time);
    check_count = check_count + 1;
  endtask

  // Assert asynchronously and check the output falls before any clock edge.
  task automatic assert_async;
    int unsigned offset;
    wait_offset(offset);
    rst_n = 1'b0;
    #1;
    if (offset < PERIOD - 1) check_low("async assert, no clock edge yet");
  endtask

  // Release mid-period; the output stays low after the first edge and rises on the second.
  task automatic release_and_check;
    int unsigned offset;
    wait_offset(offset);
    rst_n = 1'b1;
    #0;
    check_low("just released");
    @(posedge clk);
    #1;
    check_low("one edge after release");
    @(posedge clk);
    #1;
    check_high("two edges after release");
  endtask

  initial begin
    int unsigned iteration;
    int unsigned kind;
    int unsigned hold_cycles;
    int unsigned offset;
    int unsigned pulse_len;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    check_count = 0;
    cycle_count = 0;
    edges_since_release = 0;
    last_posedge_time = 0;
    last_change_time = 0;
    changes_this_time = 0;

    // Power-up: the flops start from a random state; reset falls before the first edge.
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    #1;
    check_low("power-up reset");
    repeat (3) @(posedge clk);
    #1;
    check_low("held reset");
    release_and_check();

    for (iteration = 0; iteration < ITERATIONS; iteration++) begin
      kind = rand_range(0, 3);
      case (kind)
        0: begin
          // Plain reset of 0..4 full cycles.
          assert_async();
          hold_cycles = rand_range(0, 4);
          repeat (hold_cycles) @(posedge clk);
          #1;
          check_low("reset held");
          release_and_check();
        end
        1: begin
          // Pulse shorter than a period, between two edges.
          @(posedge clk);
          offset = rand_range(1, PERIOD - 3);
          #(offset);
          pulse_len = rand_range(1, PERIOD - 1 - offset);
          rst_n = 1'b0;
          #(pulse_len);
          check_low("short pulse");
          rst_n = 1'b1;
          #0;
          check_low("short pulse released");
          @(posedge clk);
          #1;
          check_low("short pulse, one edge");
          @(posedge clk);
          #1;
          check_high("short pulse, two edges");
        end
        2: begin
          // Re-assert after the first release edge: the count restarts.
          assert_async();
          wait_offset(offset);
          rst_n = 1'b1;
          @(posedge clk);
          #1;
          check_low("released one edge");
          wait_offset(offset);
          rst_n = 1'b0;
          #1;
          check_low("re-asserted");
          release_and_check();
        end
        default: begin
          // Stay out of reset a while: the output holds high.
          hold_cycles = rand_range(1, 20);
          repeat (hold_cycles) begin
            @(posedge clk);
            #1;
            check_high("running");
          end
        end
      endcase
    end

    if (check_count == 0) $fatal(1, "no checks ran");
    $display("TEST PASSED: sdf_rst_sync checks=%0d", check_count);
    $finish;
  end

endmodule
