// Interval monitor: an independent model of tick acceptance (specification section 9). A rising
// edge while the engine is ready and not within T+1 .. T+L-1 of the last accepted tick is
// accepted and needs result_valid exactly L cycles later; any other result_valid fails. Edges
// inside a frame are dropped and must set status_overrun. Intervals are measured at posedges.
module usp_interval_mon #(
    parameter integer MAX_FRAMES = 4096
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [31:0] tb_cycle,
    input  logic        frame_tick,
    input  logic        result_valid,
    input  logic        status_ready,
    input  logic        status_busy,
    input  logic        status_overrun,
    output logic        acc_tick_valid,
    output logic [31:0] acc_tick_cycle
);
  // ------------------------------------------------------------ configuration
  integer latency;  // L from case.txt

  // ------------------------------------------------------------ model state
  logic tick_prev;
  logic running;  // a frame is due
  integer run_tick;  // T of the frame in flight
  integer run_end;  // T + L
  logic model_overrun;
  integer overrun_cycle;
  integer overrun_check_from;  // status_overrun is not compared before this cycle
  integer accepted;
  integer dropped;
  integer ignored;
  integer results;
  integer int_min;
  integer int_max;
  integer intervals[0:MAX_FRAMES-1];
  integer interval_count;
  integer checks;

  task automatic restart();
    running = 1'b0;
    model_overrun = 1'b0;
    overrun_check_from = tb_cycle + 8;
    accepted = 0;
    results = 0;
  endtask

  initial begin
    latency = 0;
    int_min = 0;
    int_max = 0;
    interval_count = 0;
    dropped = 0;
    ignored = 0;
    checks = 0;
    tick_prev = 1'b1;
    running = 1'b0;
    model_overrun = 1'b0;
    overrun_check_from = 0;
    accepted = 0;
    results = 0;
  end

  task automatic write_dump(input integer fd);
    integer i;
    for (i = 0; i < interval_count; i = i + 1) $fdisplay(fd, "I %0d %0d", i, intervals[i]);
  endtask

  always @(posedge clk or negedge rst_n) begin
    logic   tick_edge;
    integer interval;
    if (!rst_n) begin
      acc_tick_valid <= 1'b0;
      acc_tick_cycle <= 32'd0;
      tick_prev = 1'b1;
      running = 1'b0;
      model_overrun = 1'b0;
      accepted = 0;
      results = 0;
    end else begin
      acc_tick_valid <= 1'b0;
      tick_edge = frame_tick && !tick_prev;
      tick_prev = frame_tick;
      // the frame in flight ends first: a tick in cycle T+L is accepted
      if (result_valid) begin
        if (!running || tb_cycle != run_end)
          $fatal(
              1,
              "usp_interval_mon: result_valid at cycle %0d, %s",
              tb_cycle,
              running ? "not at T+L" : "no frame accepted"
          );
        interval = tb_cycle - run_tick;
        if (interval_count == 0 || interval < int_min) int_min = interval;
        if (interval_count == 0 || interval > int_max) int_max = interval;
        if (interval_count < MAX_FRAMES) intervals[interval_count] = interval;
        interval_count = interval_count + 1;
        results = results + 1;
        running = 1'b0;
        checks = checks + 1;
      end else if (running && tb_cycle >= run_end) begin
        $fatal(1, "usp_interval_mon: no result_valid at T+L = %0d (T = %0d)", run_end, run_tick);
      end
      // status pins of a running frame (one cycle of slack at each end for the flop)
      if (running && tb_cycle >= run_tick + 2 && tb_cycle <= run_end - 1) begin
        if (!status_busy || !status_ready)
          $fatal(
              1,
              "usp_interval_mon: status_busy %0d status_ready %0d in a frame at %0d",
              status_busy,
              status_ready,
              tb_cycle
          );
      end
      if (tick_edge) begin
        if (running) begin
          dropped = dropped + 1;
          if (!model_overrun) overrun_cycle = tb_cycle;
          model_overrun = 1'b1;
        end else if (status_ready) begin
          running  = 1'b1;
          run_tick = tb_cycle;
          run_end  = tb_cycle + latency;
          accepted = accepted + 1;
          acc_tick_valid <= 1'b1;
          acc_tick_cycle <= tb_cycle;
        end else begin
          ignored = ignored + 1;
        end
      end
      // sticky overrun: never without a dropped tick, and set soon after one
      if (tb_cycle >= overrun_check_from) begin
        if (status_overrun && !model_overrun)
          $fatal(1, "usp_interval_mon: status_overrun at %0d without a dropped tick", tb_cycle);
        if (!status_overrun && model_overrun && tb_cycle > overrun_cycle + 3)
          $fatal(
              1,
              "usp_interval_mon: status_overrun not set after the tick dropped at %0d",
              overrun_cycle
          );
      end
    end
  end

endmodule
