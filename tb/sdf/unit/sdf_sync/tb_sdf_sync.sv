// Unit test of sdf_sync (sigma-delta front end specification, sections 4 and 10.1): each output
// bit is its input as sampled two rising edges earlier, 0 in reset and for the first two edges
// after release; outputs change only at a rising edge or on the assertion of reset. Widths 17
// (the top's instance) and 1; inputs and reset change at random points inside the period.
module tb_sdf_sync;
  `include "sdf_defs.vh"

  localparam integer HALF_PERIOD = 5;
  localparam integer PERIOD = 2 * HALF_PERIOD;
  localparam integer WIDE_W = SDF_SYNC_W;
  localparam integer RUN_CYCLES = 60000;
  localparam integer WATCHDOG_CYCLES = 200000;
  localparam integer HIST = 8;

  logic                     clk;
  logic                     rst_n;
  logic        [WIDE_W-1:0] wide_in;
  logic        [WIDE_W-1:0] wide_q;
  logic                     narrow_in;
  logic                     narrow_q;

  int unsigned              seed;
  int unsigned              check_count;
  int unsigned              cycle_count;
  // Edges since rst_n was last released, and the inputs as sampled at the last HIST edges.
  int unsigned              edges_since_release;
  logic        [WIDE_W-1:0] wide_hist           [HIST];
  logic                     narrow_hist         [HIST];
  int unsigned              edge_index;
  time                      last_posedge_time;

  sdf_sync #(
      .WIDTH(WIDE_W)
  ) u_wide (
      .clk          (clk),
      .rst_n        (rst_n),
      .sync_async_in(wide_in),
      .sync_q       (wide_q)
  );

  sdf_sync #(
      .WIDTH(1)
  ) u_narrow (
      .clk          (clk),
      .rst_n        (rst_n),
      .sync_async_in(narrow_in),
      .sync_q       (narrow_q)
  );

  initial clk = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > WATCHDOG_CYCLES) $fatal(1, "watchdog: test hung");
  end

  function automatic int unsigned rand_range(input int unsigned lo, input int unsigned hi);
    rand_range = lo + ($urandom % (hi - lo + 1));
  endfunction

  // Reference: the value sampled two edges ago once two edges have passed since release.
  task automatic check_outputs(input string what);
    logic [WIDE_W-1:0] exp_wide;
    logic              exp_narrow;
    if (!rst_n || edges_since_release < 2) begin
      exp_wide   = '0;
      exp_narrow = 1'b0;
    end else begin
      exp_wide   = wide_hist[(edge_index+HIST-1)%HIST];
      exp_narrow = narrow_hist[(edge_index+HIST-1)%HIST];
    end
    if (wide_q !== exp_wide)
      $fatal(
          1, "%s: WIDTH %0d sync_q %h, expected %h at %0t", what, WIDE_W, wide_q, exp_wide, $time
      );
    if (narrow_q !== exp_narrow)
      $fatal(1, "%s: WIDTH 1 sync_q %b, expected %b at %0t", what, narrow_q, exp_narrow, $time);
    check_count = check_count + 1;
  endtask

  // Sample the inputs as the flops do, then check the outputs just after the edge.
  always @(posedge clk) begin
    last_posedge_time = $time;
    edge_index = (edge_index + 1) % HIST;
    wide_hist[edge_index] = wide_in;
    narrow_hist[edge_index] = narrow_in;
    if (rst_n) edges_since_release = edges_since_release + 1;
    #1;
    check_outputs("after edge");
  end

  always @(negedge rst_n) begin
    edges_since_release = 0;
    #1;
    check_outputs("reset asserted");
  end

  // Outputs move only at an edge or on reset assertion; they hold between edges.
  always @(wide_q or narrow_q) begin
    if ($time != 0 && $time != last_posedge_time && rst_n === 1'b1)
      $fatal(1, "sync_q changed away from a clock edge at %0t", $time);
  end

  // Input changes at random offsets 1..PERIOD-1 after an edge, sometimes several per cycle.
  initial begin : inputs
    int unsigned at;
    int unsigned next_at;
    int unsigned bit_pos;
    wide_in   = '0;
    narrow_in = 1'b0;
    forever begin
      @(posedge clk);
      at = 0;
      repeat (rand_range(
          0, 3
      )) begin
        if (at < PERIOD - 1) begin
          next_at = rand_range(at + 1, PERIOD - 1);
          #(next_at - at);
          at = next_at;
          case (rand_range(
              0, 3
          ))
            0: wide_in = WIDE_W'($urandom);
            1: begin
              bit_pos = rand_range(0, WIDE_W - 1);
              wide_in[bit_pos] = ~wide_in[bit_pos];
            end
            2: narrow_in = ~narrow_in;
            default: begin
              wide_in   = ~wide_in;
              narrow_in = 1'($urandom);
            end
          endcase
        end
      end
    end
  end

  initial begin
    int unsigned cycle;
    int unsigned offset;
    int unsigned hold_edges;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    check_count = 0;
    cycle_count = 0;
    edges_since_release = 0;
    edge_index = 0;
    last_posedge_time = 0;

    // Power-up from random flop contents: reset before the first edge, released mid-period.
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #(rand_range(2, PERIOD - 1));
    rst_n = 1'b1;

    for (cycle = 0; cycle < RUN_CYCLES; cycle++) begin
      @(posedge clk);
      if (rand_range(0, 499) == 0) begin
        // Reset in operation: asserted and released at random offsets, within one period or
        // after one to four more edges.
        // Reset moves 2 or more time units after an edge, clear of the output check at 1.
        offset = rand_range(2, PERIOD - 2);
        #(offset);
        rst_n = 1'b0;
        hold_edges = rand_range(0, 4);
        if (hold_edges == 0) begin
          #(rand_range(1, PERIOD - 1 - offset));
        end else begin
          repeat (hold_edges) @(posedge clk);
          #(rand_range(2, PERIOD - 1));
        end
        rst_n = 1'b1;
      end
    end

    if (check_count < RUN_CYCLES) $fatal(1, "too few checks: %0d", check_count);
    $display("TEST PASSED: sdf_sync checks=%0d", check_count);
    $finish;
  end

endmodule
