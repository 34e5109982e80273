// Unit test of sdf_clkgen (sigma-delta front end specification, sections 4.1 and 10.2) against an
// edge-by-edge reference of the divider: sdf_mclk_out rises at e, falls at e + H, rises again at
// e + 2H with H = MCLK_DIV + 2 taken at each rising edge; MCLK_EN 0 -> 1 at w rises at w + 1;
// 1 -> 0 finishes the period; strobe of channel c high in the cycle after e + SDLY + 2, none with
// SDLY >= 2H. Directed corners, random settings changes mid-period, reset in operation.
module tb_sdf_clkgen;
  `include "sdf_defs.vh"

  localparam integer RANDOM_CYCLES = 120000;
  localparam integer WATCHDOG_CYCLES = 400000;
  localparam integer RING = 256;  // > largest strobe lookahead (SDLY 127 + 2)

  logic                                 clk;
  logic                                 rst_n;
  logic                                 regs_mclk_en;
  logic        [    SDF_MCLK_DIV_W-1:0] regs_mclk_div;
  logic        [SDF_NCH*SDF_SDLY_W-1:0] regs_sdly;
  logic                                 clkgen_mclk_q;
  logic        [           SDF_NCH-1:0] clkgen_strobe_q;

  int unsigned                          seed;
  int unsigned                          check_count;
  int unsigned                          cycle_count;
  int unsigned                          strobe_count;
  int unsigned                          rise_count;

  // Reference state after the last modelled edge.
  longint                               edge_no;
  bit                                   model_running;
  longint                               model_start;  // edge e of the period in progress
  int                                   model_half;  // H of that period
  bit                                   model_mclk;
  bit          [           SDF_NCH-1:0] strobe_ring                                      [   RING];
  bit          [           SDF_NCH-1:0] model_strobe;
  // A SDLY change while a period runs leaves that period's strobe unspecified: the channel is
  // not checked until the first period that starts after the change.
  bit          [           SDF_NCH-1:0] settle_pending;
  longint                               check_from                                       [SDF_NCH];

  sdf_clkgen u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .regs_mclk_en   (regs_mclk_en),
      .regs_mclk_div  (regs_mclk_div),
      .regs_sdly      (regs_sdly),
      .clkgen_mclk_q  (clkgen_mclk_q),
      .clkgen_strobe_q(clkgen_strobe_q)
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

  function automatic int sdly_of(input int channel);
    sdly_of = int'(regs_sdly[channel*SDF_SDLY_W+:SDF_SDLY_W]);
  endfunction

  task automatic model_reset;
    model_running = 1'b0;
    model_mclk = 1'b0;
    model_strobe = '0;
    settle_pending = '0;
    for (int i = 0; i < RING; i++) strobe_ring[i] = '0;
    for (int c = 0; c < SDF_NCH; c++) check_from[c] = 0;
  endtask

  // One rising edge of the reference, with the inputs as they are now (stable until the edge).
  task automatic model_edge;
    int slot;
    edge_no = edge_no + 1;
    if (!rst_n) begin
      model_reset();
      return;
    end
    if (model_running && edge_no - model_start == 2 * model_half) model_running = 1'b0;
    if (!model_running && regs_mclk_en) begin
      model_running = 1'b1;
      model_start = edge_no;
      model_half = int'(regs_mclk_div) + SDF_MCLK_HALF_OFS;
      for (int c = 0; c < SDF_NCH; c++) begin
        if (settle_pending[c]) begin
          settle_pending[c] = 1'b0;
          check_from[c] = edge_no + 2;
        end
        if (sdly_of(c) < 2 * model_half) begin
          slot = int'((edge_no + sdly_of(c) + 2) % RING);
          strobe_ring[slot][c] = 1'b1;
        end
      end
    end
    model_mclk = model_running && (edge_no - model_start < model_half);
    slot = int'(edge_no % RING);
    model_strobe = strobe_ring[slot];
    strobe_ring[slot] = '0;
  endtask

  task automatic check_outputs;
    if (clkgen_mclk_q !== model_mclk)
      $fatal(
          1,
          "edge %0d: clkgen_mclk_q %b, expected %b (period start %0d, H %0d)",
          edge_no,
          clkgen_mclk_q,
          model_mclk,
          model_start,
          model_half
      );
    check_count++;
    for (int c = 0; c < SDF_NCH; c++) begin
      if (!rst_n || (!settle_pending[c] && edge_no >= check_from[c])) begin
        if (clkgen_strobe_q[c] !== model_strobe[c])
          $fatal(
              1,
              "edge %0d: strobe[%0d] %b, expected %b (period start %0d, H %0d, SDLY %0d)",
              edge_no,
              c,
              clkgen_strobe_q[c],
              model_strobe[c],
              model_start,
              model_half,
              sdly_of(
                  c
              )
          );
        check_count++;
        if (model_strobe[c]) strobe_count++;
      end
    end
    if (model_mclk && !model_running) $fatal(1, "reference broken");
  endtask

  // Inputs are set before a call; the call models the coming edge, waits for it and checks.
  task automatic step;
    bit prev_mclk;
    prev_mclk = model_mclk;
    model_edge();
    @(negedge clk);
    check_outputs();
    if (model_mclk && !prev_mclk) rise_count++;
  endtask

  task automatic steps(input int count);
    repeat (count) step();
  endtask

  // CLK.SDLY of one channel; while a period runs, that channel's next strobe is not checked.
  task automatic set_sdly(input int channel, input int value);
    if (sdly_of(channel) != value && model_running) settle_pending[channel] = 1'b1;
    regs_sdly[channel*SDF_SDLY_W+:SDF_SDLY_W] = SDF_SDLY_W'(value);
  endtask

  task automatic do_reset(input int cycles);
    rst_n = 1'b0;
    regs_mclk_en = 1'b0;
    steps(cycles);
    rst_n = 1'b1;
  endtask

  // Direct measurement, independent of the reference: high time H and period 2H at a fixed
  // divider, strobe offsets from the rise.
  task automatic measure(input int div);
    longint rise_edge;
    longint fall_edge;
    longint next_rise;
    longint strobe_edge[SDF_NCH];
    regs_mclk_div = SDF_MCLK_DIV_W'(div);
    for (int c = 0; c < SDF_NCH; c++) strobe_edge[c] = -1;
    while (!(clkgen_mclk_q === 1'b0)) step();
    while (clkgen_mclk_q !== 1'b1) step();
    // the first period after the divider change may still run on the old H: take the next
    while (clkgen_mclk_q === 1'b1) step();
    while (clkgen_mclk_q !== 1'b1) step();
    rise_edge = edge_no;
    fall_edge = -1;
    next_rise = -1;
    // a strobe at rise + 1 belongs to the previous period; this one's end by rise + 2H + 1
    while (next_rise < 0 || edge_no < rise_edge + 2 * (div + 2) + 1) begin
      step();
      for (int c = 0; c < SDF_NCH; c++)
      if (clkgen_strobe_q[c] && strobe_edge[c] < 0 && edge_no >= rise_edge + 2)
        strobe_edge[c] = edge_no;
      if (clkgen_mclk_q === 1'b0 && fall_edge < 0) fall_edge = edge_no;
      if (clkgen_mclk_q === 1'b1 && fall_edge >= 0 && next_rise < 0) next_rise = edge_no;
    end
    if (fall_edge - rise_edge != div + 2 || next_rise - rise_edge != 2 * (div + 2))
      $fatal(
          1,
          "MCLK_DIV %0d: high %0d cycles, period %0d, expected %0d and %0d",
          div,
          fall_edge - rise_edge,
          next_rise - rise_edge,
          div + 2,
          2 * (div + 2)
      );
    for (int c = 0; c < SDF_NCH; c++) begin
      if (sdly_of(c) < 2 * (div + 2) && strobe_edge[c] != rise_edge + sdly_of(c) + 2)
        $fatal(
            1,
            "MCLK_DIV %0d SDLY %0d: strobe at rise + %0d",
            div,
            sdly_of(
                c
            ),
            strobe_edge[c] - rise_edge
        );
    end
    check_count++;
  endtask

  initial begin
    int unsigned cycle;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    check_count = 0;
    cycle_count = 0;
    strobe_count = 0;
    rise_count = 0;
    edge_no = 0;
    model_start = 0;
    model_half = 2;
    model_reset();
    regs_mclk_en = 1'b0;
    regs_mclk_div = '0;
    regs_sdly = '0;
    do_reset(3);
    steps(4);

    // Fastest ratio 4: SDLY 0..3 strobe, SDLY 4 = 2H never, SDLY 127 never.
    for (int c = 0; c < SDF_NCH; c++) set_sdly(c, c < 5 ? c : (c == 5 ? 4 : 127));
    regs_mclk_en = 1'b1;
    step();
    if (clkgen_mclk_q !== 1'b1) $fatal(1, "MCLK_EN 0 -> 1 at w: no rise at w + 1");
    steps(40);
    measure(0);
    // Slowest ratio 130 with SDLY up to 127 inside the period, and 2H - 1.
    for (int c = 0; c < SDF_NCH; c++) set_sdly(c, 127 - 16 * c);
    measure(63);
    set_sdly(0, 2 * 10 - 1);
    set_sdly(1, 2 * 10);
    measure(8);

    // MCLK_EN off in the high phase, off in the low phase, on again before the period ends
    // (seamless), on again after it (rises at the next edge), off for one cycle.
    for (int trial = 0; trial < 60; trial++) begin
      regs_mclk_div = SDF_MCLK_DIV_W'(rand_range(0, 6));
      for (int c = 0; c < SDF_NCH; c++) set_sdly(c, rand_range(0, 15));
      steps(rand_range(1, 30));
      regs_mclk_en = 1'b0;
      steps(rand_range(1, 20));
      regs_mclk_en = 1'b1;
      steps(rand_range(1, 20));
    end

    // Random settings: MCLK_EN, MCLK_DIV (mid-period), SDLY, and reset in operation.
    for (cycle = 0; cycle < RANDOM_CYCLES; cycle++) begin
      case (rand_range(
          0, 199
      ))
        0, 1: regs_mclk_en = ~regs_mclk_en;
        2, 3, 4:
        regs_mclk_div =
            SDF_MCLK_DIV_W'(rand_range(0, 3) == 0 ? rand_range(0, 63) : rand_range(0, 6));
        5, 6:
        set_sdly(rand_range(0, SDF_NCH - 1), rand_range(0, 1) ? rand_range(0, 20) : rand_range(
                 0, 127));
        7: if (rand_range(0, 9) == 0) do_reset(rand_range(1, 3));
        default: ;
      endcase
      if (cycle % 20000 == 0) regs_mclk_en = 1'b1;
      step();
    end

    if (strobe_count < 1000 || rise_count < 1000)
      $fatal(1, "too few strobes (%0d) or rises (%0d) checked", strobe_count, rise_count);
    $display("TEST PASSED: sdf_clkgen checks=%0d rises=%0d strobes=%0d", check_count, rise_count,
             strobe_count);
    $finish;
  end

endmodule
