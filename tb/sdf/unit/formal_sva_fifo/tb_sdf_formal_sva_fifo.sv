// Random-stimulus run of the sdf_fifo formal-property twins (sdf_fifo_formal_sva, bound):
// samples of random channels, up to eight at one edge (a chance per channel and cycle), a sink
// with random back-pressure and long stalls (the FIFO fills and drops), reset in the middle of
// traffic.
module tb_sdf_formal_sva_fifo;
  localparam integer RUN_CYCLES = 60000;
  localparam integer WATCHDOG_CYCLES = 200000;

  logic         clk;
  logic         rst_n;
  logic [  7:0] comb_valid_q;
  logic [127:0] comb_data_q;
  logic [  7:0] comb_sat_q;
  logic [  7:0] comb_first_q;
  logic         sdf_out_ready;
  logic         sdf_out_valid;
  logic [ 15:0] sdf_out_data;
  logic [  2:0] sdf_out_chan;
  logic [  2:0] sdf_out_flags;
  logic [  7:0] fifo_drop_q;
  logic [  4:0] fifo_level_q;
  logic [  7:0] fifo_mem_wr_en;
  logic [ 31:0] fifo_mem_wr_addr;
  logic [175:0] fifo_mem_wr_data;
  logic [  3:0] fifo_mem_rd_addr;
  logic [ 21:0] fmem_rd_data;

  sdf_fifo dut (.*);
  sdf_fifo_mem u_mem (.*);

  bind sdf_fifo sdf_fifo_formal_sva u_formal_sva (.*);

  int unsigned seed;
  int unsigned cycle;
  int unsigned resets_done;
  int unsigned pops;
  int unsigned full_seen;
  int unsigned offer_pct;  // chance of a sample per channel and cycle, percent
  int unsigned ready_pct;  // chance of ready per cycle, percent

  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: test hung");
  end

  task automatic drive_idle();
    comb_valid_q  = '0;
    comb_data_q   = '0;
    comb_sat_q    = '0;
    comb_first_q  = '0;
    sdf_out_ready = 1'b0;
  endtask

  // One step, right after a clock edge: inputs for the next edge.
  task automatic step();
    for (int c = 0; c < 8; c++) begin
      comb_valid_q[c] = ($urandom_range(99) < offer_pct);
      comb_data_q[16*c+:16] = 16'($urandom);
      comb_sat_q[c] = ($urandom_range(9) == 0);
      comb_first_q[c] = ($urandom_range(9) == 0);
    end
    sdf_out_ready = ($urandom_range(99) < ready_pct);
    if (sdf_out_valid && sdf_out_ready) pops++;
    if (fifo_level_q == 5'd16) full_seen++;
  endtask

  task automatic run_cycles(input int unsigned count, input int unsigned reset_pm);
    repeat (count) begin
      @(posedge clk);
      #1;
      if ($urandom_range(9999) < reset_pm) begin
        rst_n = 1'b0;
        drive_idle();
        repeat ($urandom_range(3) + 1) @(posedge clk);
        #1;
        rst_n = 1'b1;
        resets_done++;
      end else begin
        step();
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    resets_done = 0;
    pops = 0;
    full_seen = 0;
    rst_n = 1'b0;
    drive_idle();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    // directed: sparse samples, sink always ready (no backlog)
    offer_pct = 1;
    ready_pct = 100;
    run_cycles(3000, 0);
    // directed: sink stalled, the FIFO fills and every further sample is dropped
    offer_pct = 10;
    ready_pct = 0;
    run_cycles(200, 0);
    // directed: 0.8 samples a cycle against a sink ready 3 cycles in 4, then 1 in 2
    offer_pct = 10;
    ready_pct = 75;
    run_cycles(3000, 0);
    ready_pct = 50;
    run_cycles(3000, 0);
    // seeded random phases with resets in the middle of traffic
    repeat (RUN_CYCLES / 1000) begin
      offer_pct = $urandom_range(20);
      ready_pct = $urandom_range(100);
      run_cycles(1000, 5);
    end
    if (dut.u_formal_sva.fsva_drops == 0) $fatal(1, "no sample offered at full");
    if (dut.u_formal_sva.fsva_watched == 0) $fatal(1, "no watched sample left the FIFO");
    if (dut.u_formal_sva.fsva_multi == 0) $fatal(1, "no edge with several samples kept");
    if (resets_done == 0) $fatal(1, "no reset in the middle of operation");
    $display(
        "TEST PASSED: sdf formal_sva_fifo checks=%0d watched=%0d drops=%0d pops=%0d full=%0d resets=%0d",
        dut.u_formal_sva.fsva_hits, dut.u_formal_sva.fsva_watched, dut.u_formal_sva.fsva_drops,
        pops, full_seen, resets_done);
    $finish;
  end

endmodule
