// Frame tick generator: a schedule of rising edges on a grid of periods drawn from
// [period_min, period_max], with per-tick early shifts, missing ticks and extra edges, so that
// ticks can be accepted, dropped (overrun) or absent (specification section 9).
module usp_tick_gen #(
    parameter integer MAX_TICKS = 1024
) (
    input  logic        clk,
    input  logic [31:0] tb_cycle,
    output logic        frame_tick
);
  // ------------------------------------------------------------ configuration per schedule
  integer period_min;
  integer period_max;
  integer width_min;
  integer width_max;
  integer early_by[0:MAX_TICKS-1];  // grid tick j comes this many cycles early
  logic missing[0:MAX_TICKS-1];  // grid tick j is not sent
  integer extra_ofs[0:MAX_TICKS-1];  // an extra edge this many cycles after grid tick j

  // ------------------------------------------------------------ schedule
  integer edge_at[0:2*MAX_TICKS-1];  // cycle in which the rising edge is sampled
  integer width[0:2*MAX_TICKS-1];
  integer edge_count;
  integer edge_next;
  integer high_until;
  integer grid_last;
  integer sent;

  function automatic integer rand_range(input integer lo, input integer hi);
    if (hi <= lo) rand_range = lo;
    else rand_range = lo + ($urandom % (hi - lo + 1));
  endfunction

  task automatic clear_mods();
    integer j;
    for (j = 0; j < MAX_TICKS; j = j + 1) begin
      early_by[j]  = 0;
      missing[j]   = 1'b0;
      extra_ofs[j] = 0;
    end
  endtask

  // Builds the schedule: grid tick 0 sampled at first_cycle, count grid ticks.
  task automatic start(input integer first_cycle, input integer count);
    integer j;
    integer grid;
    edge_count = 0;
    grid = first_cycle;
    for (j = 0; j < count; j = j + 1) begin
      if (j > 0) grid = grid + rand_range(period_min, period_max);
      if (!missing[j]) begin
        edge_at[edge_count] = grid - early_by[j];
        width[edge_count] = rand_range(width_min, width_max);
        edge_count = edge_count + 1;
      end
      if (extra_ofs[j] != 0) begin
        edge_at[edge_count] = grid + extra_ofs[j];
        width[edge_count] = rand_range(width_min, width_max);
        edge_count = edge_count + 1;
      end
    end
    grid_last = grid;
    // a tick must fall before the next edge so that every edge is a fresh rising edge
    for (j = 0; j + 1 < edge_count; j = j + 1) begin
      if (edge_at[j+1] <= edge_at[j] + 1)
        $fatal(1, "usp_tick_gen: edges %0d and %0d too close", edge_at[j], edge_at[j+1]);
      if (width[j] > edge_at[j+1] - edge_at[j] - 1) width[j] = edge_at[j+1] - edge_at[j] - 1;
    end
    if (edge_count > 0 && edge_at[0] <= tb_cycle + 1)
      $fatal(1, "usp_tick_gen: schedule starts in the past");
    edge_next = 0;
  endtask

  // One extra tick, sampled two cycles from now.
  task automatic pulse(input integer pulse_width);
    edge_at[0] = tb_cycle + 2;
    width[0]   = pulse_width;
    edge_count = 1;
    edge_next  = 0;
  endtask

  task automatic stop();
    edge_count = 0;
    edge_next  = 0;
  endtask

  function automatic logic done();
    done = (edge_next >= edge_count) && !frame_tick;
  endfunction

  initial begin
    integer seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    seed = seed + 303;
    void'($urandom(seed));
    frame_tick = 1'b0;
    period_min = 1000;
    period_max = 1000;
    width_min = 1;
    width_max = 1;
    edge_count = 0;
    edge_next = 0;
    high_until = 0;
    sent = 0;
    clear_mods();
  end

  // Driven like a flop: a value set at cycle p is sampled by the engine at p + 1.
  always @(posedge clk) begin
    if (edge_next < edge_count && tb_cycle + 1 == edge_at[edge_next]) begin
      frame_tick <= 1'b1;
      high_until = edge_at[edge_next] + width[edge_next];
      edge_next  = edge_next + 1;
      sent       = sent + 1;
    end else if (tb_cycle + 1 >= high_until) begin
      frame_tick <= 1'b0;
    end
  end

endmodule
