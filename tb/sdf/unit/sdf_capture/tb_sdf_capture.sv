// Unit test of sdf_capture (sigma-delta front end specification, sections 4 and 10.4) against
// an edge-by-edge reference: internal strobe, external active edge (both polarities) or the
// Manchester decoder's bit, the bit of one edge earlier (the decoder's own bit in Manchester
// mode), EN gating, the first edge after enable, the bit held between captures. Random data,
// clocks (also faster than allowed), strobes, decoded bits, EN, mode changes, reset in operation.
module tb_sdf_capture;
  `include "sdf_defs.vh"

  localparam integer RANDOM_CYCLES = 150000;
  localparam integer WATCHDOG_CYCLES = 400000;

  logic              clk;
  logic              rst_n;
  logic              regs_en;
  logic        [1:0] regs_mode;
  logic              regs_ckpol;
  logic              clkgen_strobe_q;
  logic              sync_mdat_q;
  logic              sync_mclk_q;
  logic              mdec_take_q;
  logic              mdec_bit_q;
  logic              cap_valid_q;
  logic              cap_bit_q;

  int unsigned       seed;
  int unsigned       check_count;
  int unsigned       cycle_count;
  int unsigned       capture_count;
  int unsigned       ext_capture_count;
  int unsigned       man_capture_count;

  // Reference state after the last modelled edge.
  longint            edge_no;
  bit                prev_known;  // the data and clock of the previous edge are defined
  bit                prev_mdat;
  bit                prev_mclk;
  bit                model_valid;
  bit                model_bit;
  bit                model_any;  // a capture happened since reset: cap_bit_q is defined
  // Edges left before a capture may start after a reset or a mode or polarity change.
  int                settle;

  // Stimulus state of the synchronized modulator clock.
  int                mclk_left;
  int                mclk_min;
  int                mclk_max;
  int                strobe_gap_min;
  int                strobe_gap_max;
  int                strobe_left;

  sdf_capture u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .regs_en        (regs_en),
      .regs_mode      (regs_mode),
      .regs_ckpol     (regs_ckpol),
      .clkgen_strobe_q(clkgen_strobe_q),
      .sync_mdat_q    (sync_mdat_q),
      .sync_mclk_q    (sync_mclk_q),
      .mdec_take_q    (mdec_take_q),
      .mdec_bit_q     (mdec_bit_q),
      .cap_valid_q    (cap_valid_q),
      .cap_bit_q      (cap_bit_q)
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

  function automatic bit active_level(input bit level);
    active_level = regs_ckpol == SDF_CKPOL_FALL ? !level : level;
  endfunction

  task automatic model_edge;
    bit capture;
    edge_no = edge_no + 1;
    if (!rst_n) begin
      prev_known  = 1'b0;
      model_valid = 1'b0;
      model_any   = 1'b0;
      return;
    end
    capture = 1'b0;
    if (regs_en) begin
      if (!prev_known || settle > 0) $fatal(1, "bench: EN high before the capture settled");
      if (regs_mode == SDF_MODE_INT) capture = clkgen_strobe_q;
      else if (regs_mode == SDF_MODE_MAN) capture = mdec_take_q;
      else capture = active_level(sync_mclk_q) && !active_level(prev_mclk);
    end
    model_valid = capture;
    if (capture) begin
      model_bit = regs_mode == SDF_MODE_MAN ? mdec_bit_q : prev_mdat;
      model_any = 1'b1;
    end
    prev_mdat  = sync_mdat_q;
    prev_mclk  = sync_mclk_q;
    prev_known = 1'b1;
    if (settle > 0) settle--;
  endtask

  task automatic check_outputs;
    if (cap_valid_q !== model_valid)
      $fatal(
          1,
          "edge %0d: cap_valid_q %b, expected %b (mode %b ckpol %b en %b)",
          edge_no,
          cap_valid_q,
          model_valid,
          regs_mode,
          regs_ckpol,
          regs_en
      );
    check_count++;
    if (model_valid || model_any) begin
      if (cap_bit_q !== model_bit)
        $fatal(
            1,
            "edge %0d: cap_bit_q %b, expected %b (%s)",
            edge_no,
            cap_bit_q,
            model_bit,
            model_valid ? "captured" : "held"
        );
      check_count++;
    end
    if (model_valid) begin
      capture_count++;
      if (regs_mode == SDF_MODE_EXT) ext_capture_count++;
      if (regs_mode == SDF_MODE_MAN) man_capture_count++;
    end
  endtask

  // Drive the data, clock and strobe for the coming edge.
  task automatic drive_inputs;
    if (rand_range(0, 3) != 0) sync_mdat_q = 1'($urandom);
    if (mclk_left <= 0) begin
      sync_mclk_q = ~sync_mclk_q;
      mclk_left   = rand_range(mclk_min, mclk_max);
    end
    mclk_left--;
    if (strobe_left <= 0) begin
      clkgen_strobe_q = 1'b1;
      strobe_left = rand_range(strobe_gap_min, strobe_gap_max);
    end else begin
      clkgen_strobe_q = 1'b0;
    end
    strobe_left--;
    // decoded bits at least 6 edges apart (4.3), or any time when the decoder is not used
    mdec_take_q = rand_range(0, 6) == 0;
    mdec_bit_q  = 1'($urandom);
  endtask

  task automatic step;
    drive_inputs();
    model_edge();
    @(negedge clk);
    check_outputs();
  endtask

  task automatic steps(input int count);
    repeat (count) step();
  endtask

  // Mode and polarity change only with EN 0 (the register is locked otherwise).
  task automatic set_mode(input logic [1:0] mode, input bit ckpol);
    regs_en = 1'b0;
    step();
    regs_mode = mode;
    regs_ckpol = ckpol;
    settle = 2;
    steps(2);
  endtask

  task automatic do_reset(input int cycles);
    rst_n   = 1'b0;
    regs_en = 1'b0;
    steps(cycles);
    rst_n  = 1'b1;
    settle = 2;
    steps(2);
  endtask

  // The first active edge after enable: clock inactive while EN 0, active at the first edge
  // with EN 1; that edge captures.
  task automatic first_edge_after_enable(input bit ckpol);
    set_mode(SDF_MODE_EXT, ckpol);
    mclk_min = 1000;
    mclk_max = 1000;
    sync_mclk_q = ckpol;  // inactive level
    mclk_left = 1000;
    steps(3);
    regs_en = 1'b1;
    sync_mclk_q = ~ckpol;
    mclk_left = 1000;
    step();
    if (!model_valid || cap_valid_q !== 1'b1)
      $fatal(1, "CKPOL %b: active edge at the first enabled edge not captured", ckpol);
    steps(3);
    if (capture_count == 0) $fatal(1, "no capture");
    regs_en = 1'b0;
    steps(2);
  endtask

  initial begin
    int unsigned cycle;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    check_count = 0;
    cycle_count = 0;
    capture_count = 0;
    ext_capture_count = 0;
    man_capture_count = 0;
    mdec_take_q = 1'b0;
    mdec_bit_q = 1'b0;
    edge_no = 0;
    prev_known = 1'b0;
    prev_mdat = 1'b0;
    prev_mclk = 1'b0;
    model_valid = 1'b0;
    model_bit = 1'b0;
    model_any = 1'b0;
    settle = 0;
    regs_en = 1'b0;
    regs_mode = SDF_MODE_INT;
    regs_ckpol = SDF_CKPOL_RISE;
    clkgen_strobe_q = 1'b0;
    sync_mdat_q = 1'b0;
    sync_mclk_q = 1'b0;
    mclk_left = 0;
    mclk_min = 2;
    mclk_max = 4;
    strobe_gap_min = 4;
    strobe_gap_max = 12;
    strobe_left = 3;
    do_reset(3);

    // Internal mode at the fastest strobe rate (every 4 cycles), then external on both
    // polarities with a clock at clk/4.
    set_mode(SDF_MODE_INT, SDF_CKPOL_RISE);
    strobe_gap_min = 4;
    strobe_gap_max = 4;
    regs_en = 1'b1;
    steps(200);
    first_edge_after_enable(SDF_CKPOL_RISE);
    first_edge_after_enable(SDF_CKPOL_FALL);
    mclk_min = 2;
    mclk_max = 2;
    set_mode(SDF_MODE_EXT, SDF_CKPOL_RISE);
    regs_en = 1'b1;
    steps(200);
    set_mode(SDF_MODE_EXT, SDF_CKPOL_FALL);
    regs_en = 1'b1;
    steps(200);
    set_mode(SDF_MODE_MAN, SDF_CKPOL_FALL);
    regs_en = 1'b1;
    steps(200);

    // Random: mode, polarity, EN, clock and strobe rates; a clock phase of one cycle per level
    // is faster than the specification allows, and each of its active edges still captures.
    for (cycle = 0; cycle < RANDOM_CYCLES; cycle++) begin
      case (rand_range(
          0, 999
      ))
        0, 1, 2: set_mode(2'($urandom_range(2)), 1'($urandom));
        3, 4, 5, 6, 7, 8: regs_en = regs_en ? rand_range(0, 2) != 0 : 1'b1;
        9: begin
          mclk_min = rand_range(1, 3);
          mclk_max = mclk_min + rand_range(0, 5);
        end
        10: begin
          strobe_gap_min = rand_range(1, 6);
          strobe_gap_max = strobe_gap_min + rand_range(0, 20);
        end
        11: if (rand_range(0, 4) == 0) do_reset(rand_range(1, 3));
        default: ;
      endcase
      if (settle > 0) regs_en = 1'b0;
      step();
    end

    if (capture_count < 10000 || ext_capture_count < 3000 || man_capture_count < 1000)
      $fatal(
          1,
          "too few captures: %0d (%0d external, %0d Manchester)",
          capture_count,
          ext_capture_count,
          man_capture_count
      );
    $display("TEST PASSED: sdf_capture checks=%0d captures=%0d external=%0d manchester=%0d",
             check_count, capture_count, ext_capture_count, man_capture_count);
    $finish;
  end

endmodule
