// Random-stimulus run of the usp_ctrl formal-property twins (usp_ctrl_formal_sva, bound):
// loader, sequencer and AXI master models with random delays and failures, random ticks
// (overruns included), enable drops, bad configurations, reset in the middle of frames, ticks
// in the first ARMED cycle (the frame-0 fetch start cycle).
module tb_formal_sva_ctrl;
  `include "usp_defs.vh"

  localparam integer RUN_CYCLES = 40000;
  localparam integer WATCHDOG_CYCLES = 300000;

  logic        clk;
  logic        rst_n;
  logic        enable;
  logic        frame_tick;
  logic [31:0] cfg_prog_base;
  logic [31:0] cfg_in_base;
  logic [31:0] cfg_out_base;
  logic [31:0] cfg_frame_stride;
  logic [ 3:0] cfg_channels;
  logic        result_valid;
  logic        result_frame_bad;
  logic [ 2:0] result_channel;
  logic        result_sat;
  logic        status_ready;
  logic        status_busy;
  logic [ 3:0] status_err_code;
  logic [ 8:0] status_err_index;
  logic        status_overrun;
  logic        status_sat;
  logic        status_wr_err;
  logic        status_rd_fault;
  logic        ctrl_load_start;
  logic        ctrl_load_abort;
  logic [31:0] ctrl_prog_base;
  logic        ldr_done;
  logic        ldr_fail;
  logic [ 3:0] ldr_err_code;
  logic [ 8:0] ldr_err_index;
  logic        ldr_busy;
  logic        ctrl_fetch_start;
  logic [31:0] ctrl_fetch_addr;
  logic        ctrl_fetch_bank;
  logic        ctrl_fetch_close;
  logic        axrd_fetch_done;
  logic        axrd_fetch_err;
  logic        axrd_idle;
  wire         axrd_stray = 1'b0;
  logic        ctrl_drain_start;
  logic        ctrl_drain_bank;
  logic [31:0] ctrl_drain_addr;
  logic [ 1:0] axwr_bank_busy;
  logic        axwr_err;
  logic        axwr_idle;
  logic        ctrl_ibank_sel;
  logic        ctrl_ibank_zero;
  logic        ctrl_obank_sel;
  logic        ctrl_seq_start;
  logic        seq_end_d;
  logic        seq_busy;
  logic        mac0_sat_q;
  logic        mac1_sat_q;
  logic        alu_sat_q;
  logic [ 2:0] ctrl_state;

  usp_ctrl dut (.*);

  bind usp_ctrl usp_ctrl_formal_sva u_formal_sva (.*);

  int unsigned seed;
  int unsigned cycle;
  int unsigned frames_done;
  int unsigned resets_done;
  int unsigned tick_pm;
  int unsigned first_armed_pct;  // chance of a tick edge in the first ARMED cycle
  int unsigned enable_drop_pm;  // chance of an enable drop per cycle, in ten-thousandths

  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: test hung");
  end

  // ------------------------------------------------------------ environment models
  int unsigned ldr_left;  // cycles until the loader finishes, 0 when idle
  int unsigned seq_left;  // cycles until END in D, 0 when idle
  bit          seq_starting;
  int unsigned fetch_left;  // cycles until the fetch completes, 0 when none
  int unsigned tick_left;  // cycles the tick stays high

  task automatic env_reset();
    ldr_left = 0;
    seq_left = 0;
    seq_starting = 0;
    fetch_left = 0;
    tick_left = 0;
    frame_tick = 1'b0;
    ldr_done = 1'b0;
    ldr_fail = 1'b0;
    ldr_err_code = USP_ERR_NONE;
    ldr_err_index = 9'd0;
    ldr_busy = 1'b0;
    axrd_fetch_done = 1'b0;
    axrd_fetch_err = 1'b0;
    axrd_idle = 1'b1;
    axwr_bank_busy = 2'd0;
    axwr_err = 1'b0;
    axwr_idle = 1'b1;
    seq_end_d = 1'b0;
    seq_busy = 1'b0;
    mac0_sat_q = 1'b0;
    mac1_sat_q = 1'b0;
    alu_sat_q = 1'b0;
  endtask

  task automatic pick_config();
    cfg_prog_base = {20'($urandom), 10'($urandom), 2'd0};
    cfg_in_base = {20'($urandom), 6'($urandom), 6'd0};
    cfg_out_base = {20'($urandom), 6'($urandom), 6'd0};
    cfg_frame_stride = {20'd0, 6'($urandom), 6'd0};
    cfg_channels = 4'($urandom_range(8, 1));
    // bad input now and then: a channel count or an alignment the controller rejects
    if ($urandom_range(99) < 8) cfg_channels = ($urandom_range(1) == 1) ? 4'd0 : 4'd12;
    if ($urandom_range(99) < 4) cfg_in_base[3] = 1'b1;
  endtask

  // One step, right after a clock edge: outputs are this cycle's flops.
  task automatic env_step();
    bit first_armed;
    ldr_done = 1'b0;
    ldr_fail = 1'b0;
    if (ctrl_load_start) begin
      ldr_busy = 1'b1;
      ldr_left = $urandom_range(40, 3);
    end else if (ctrl_load_abort) begin
      ldr_left = 2;
    end else if (ldr_left > 1) begin
      ldr_left--;
    end else if (ldr_left == 1) begin
      ldr_left = 0;
      ldr_busy = 1'b0;
      if (ctrl_state == USP_ST_LOAD) begin
        if ($urandom_range(99) < 90) ldr_done = 1'b1;
        else begin
          ldr_fail = 1'b1;
          ldr_err_code = 4'($urandom_range(10, 2));
          ldr_err_index = 9'($urandom);
        end
      end
    end
    // sequencer: busy from the cycle after the start through END in D
    seq_end_d = 1'b0;
    if (seq_starting) begin
      seq_busy = 1'b1;
      seq_left = $urandom_range(60, 1);
      seq_starting = 0;
    end else if (seq_busy && (seq_left == 0)) begin
      seq_busy = 1'b0;
    end
    if (seq_busy && (seq_left != 0)) begin
      seq_left--;
      if (seq_left == 0) seq_end_d = 1'b1;
    end
    if (ctrl_seq_start) seq_starting = 1;
    // frame fetch: done after a random time, sometimes past the budget or with an error
    if (ctrl_fetch_start) begin
      axrd_fetch_done = 1'b0;
      axrd_fetch_err = 1'b0;
      fetch_left = ($urandom_range(99) < 10) ? $urandom_range(400, 250) : $urandom_range(200, 17);
    end else if (fetch_left > 1) begin
      fetch_left--;
    end else if (fetch_left == 1) begin
      fetch_left = 0;
      axrd_fetch_done = 1'b1;
      axrd_fetch_err = ($urandom_range(99) < 5);
    end
    axrd_idle = (fetch_left == 0) || ($urandom_range(99) < 10);
    axwr_bank_busy = ($urandom_range(99) < 10) ? 2'($urandom) : 2'd0;
    axwr_idle = (axwr_bank_busy == 2'd0);
    axwr_err = ($urandom_range(999) < 5);
    mac0_sat_q = ($urandom_range(999) < 5);
    mac1_sat_q = ($urandom_range(999) < 5);
    alu_sat_q = ($urandom_range(999) < 5);
    // ticks: pulses of random width, often while a frame runs (overrun); now and then a tick
    // edge in the first ARMED cycle, where the frame-0 fetch starts
    first_armed = (first_armed_pct != 0) && (tick_left == 0) && !frame_tick &&
        ctrl_fetch_start && (ctrl_state == USP_ST_ARMED);
    if (first_armed && ($urandom_range(99) < first_armed_pct)) begin
      frame_tick = 1'b1;
      tick_left  = $urandom_range(6, 1);
    end else if (tick_left > 0) begin
      tick_left--;
      if (tick_left == 0) frame_tick = 1'b0;
    end else if ($urandom_range(999) < tick_pm) begin
      frame_tick = 1'b1;
      tick_left  = $urandom_range(6, 1);
    end
    // enable: drops now and then, then comes back with a fresh configuration
    if (enable && ($urandom_range(9999) < enable_drop_pm)) enable = 1'b0;
    else if (!enable && ($urandom_range(99) < 3)) begin
      pick_config();
      enable = 1'b1;
    end
    if (result_valid) frames_done++;
  endtask

  task automatic run_cycles(input int unsigned count, input int unsigned reset_pm);
    repeat (count) begin
      @(posedge clk);
      #1;
      if ($urandom_range(9999) < reset_pm) begin
        rst_n = 1'b0;
        env_reset();
        repeat ($urandom_range(3) + 1) @(posedge clk);
        #1;
        rst_n = 1'b1;
        resets_done++;
      end else begin
        env_step();
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    frames_done = 0;
    resets_done = 0;
    rst_n = 1'b0;
    enable = 1'b0;
    env_reset();
    pick_config();
    cfg_channels = 4'd3;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    enable = 1'b1;
    // directed: sparse ticks, every frame runs to its result
    tick_pm = 5;
    first_armed_pct = 0;
    enable_drop_pm = 8;
    run_cycles(5000, 0);
    // directed: dense ticks, overruns and ticks in the T+L cycle
    tick_pm = 300;
    run_cycles(5000, 0);
    // seeded random with resets in the middle of operation
    tick_pm = 40;
    run_cycles(RUN_CYCLES, 3);
    // directed: short enable periods, a tick edge in the first ARMED cycle of most of them
    first_armed_pct = 70;
    enable_drop_pm = 150;
    tick_pm = 20;
    run_cycles(8000, 0);
    if (frames_done == 0) $fatal(1, "no frame completed");
    if (resets_done == 0) $fatal(1, "no reset in the middle of operation");
    if (dut.u_formal_sva.fsva_hits == 0) $fatal(1, "no property evaluated");
    if (dut.u_formal_sva.fsva_start_close_hits == 0)
      $fatal(1, "no tick in the first ARMED cycle (C6 in a fetch start cycle not evaluated)");
    $display("TEST PASSED: formal_sva_ctrl checks=%0d frames=%0d resets=%0d closes=%0d/%0d",
             dut.u_formal_sva.fsva_hits, frames_done, resets_done,
             dut.u_formal_sva.fsva_close_hits, dut.u_formal_sva.fsva_start_close_hits);
    $finish;
  end

endmodule
