// Unit test of usp_rf (spec 4.2, 6.1): four combinational read ports, three write ports
// written at the end of the cycle, against a register-array model. A read in the cycle of a
// write returns the old value. The register file has no reset, so no reset case applies.
module tb_rf;
  `include "usp_defs.vh"

  localparam integer WATCHDOG_CYCLES = 200000;
  localparam integer RANDOM_CYCLES = 20000;

  logic               clk;
  logic               chk_rst_n;
  logic        [19:0] top_ra_d;
  logic        [63:0] rf_rd_data_d;
  logic        [ 2:0] xwr_wp_en_d;
  logic        [14:0] top_wdst_d;
  logic        [47:0] xwr_wp_data_d;

  logic        [15:0] model_reg     [USP_NREG];
  bit                 model_known   [USP_NREG];
  int unsigned        seed;
  int unsigned        check_count;
  int unsigned        cycle_count;

  usp_rf u_rf (
      .clk          (clk),
      .top_ra_d     (top_ra_d),
      .rf_rd_data_d (rf_rd_data_d),
      .xwr_wp_en_d  (xwr_wp_en_d),
      .top_wdst_d   (top_wdst_d),
      .xwr_wp_data_d(xwr_wp_data_d)
  );

  bind usp_rf usp_rf_chk u_rf_chk (
      .clk        (clk),
      .rst_n      (tb_rf.chk_rst_n),
      .xwr_wp_en_d(xwr_wp_en_d),
      .top_wdst_d (top_wdst_d)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > WATCHDOG_CYCLES) $fatal(1, "tb_rf: watchdog expired");
  end

  // Compare the four read ports with the model (values before this cycle's writes).
  task automatic check_reads();
    for (int port = 0; port < USP_NRPORT; port++) begin
      logic [4:0] addr;
      addr = top_ra_d[5*port+:5];
      if (model_known[addr]) begin
        check_count++;
        if (rf_rd_data_d[16*port+:16] !== model_reg[addr])
          $fatal(
              1,
              "tb_rf: read port %0d r%0d = %h, expected %h",
              port,
              addr,
              rf_rd_data_d[16*port+:16],
              model_reg[addr]
          );
      end
    end
  endtask

  // One cycle: inputs were set after the falling edge; check reads, take the edge, update.
  task automatic run_cycle();
    #1;
    check_reads();
    @(posedge clk);
    for (int wport = 0; wport < USP_NWPORT; wport++) begin
      if (xwr_wp_en_d[wport]) begin
        model_reg[top_wdst_d[5*wport+:5]]   = xwr_wp_data_d[16*wport+:16];
        model_known[top_wdst_d[5*wport+:5]] = 1'b1;
      end
    end
    @(negedge clk);
  endtask

  task automatic drive_idle();
    top_ra_d      = 20'd0;
    xwr_wp_en_d   = 3'b000;
    top_wdst_d    = 15'd0;
    xwr_wp_data_d = 48'd0;
  endtask

  // Random write-port setup: enabled ports get distinct destinations; a disabled port
  // carries a random destination (possibly equal to an enabled one) and random data.
  task automatic drive_random();
    logic [4:0] dst[USP_NWPORT];
    for (int wport = 0; wport < USP_NWPORT; wport++) begin
      xwr_wp_en_d[wport] = 1'($urandom_range(0, 1));
      dst[wport] = 5'($urandom);
      xwr_wp_data_d[16*wport+:16] = 16'($urandom);
    end
    if (xwr_wp_en_d[0] && xwr_wp_en_d[1] && dst[0] == dst[1]) dst[1] = dst[0] + 5'd1;
    if (xwr_wp_en_d[2] && xwr_wp_en_d[0] && dst[2] == dst[0]) dst[2] = dst[0] + 5'd2;
    if (xwr_wp_en_d[2] && xwr_wp_en_d[1] && dst[2] == dst[1]) dst[2] = dst[1] + 5'd1;
    if (xwr_wp_en_d[2] && xwr_wp_en_d[0] && dst[2] == dst[0]) dst[2] = dst[0] + 5'd3;
    top_wdst_d = {dst[2], dst[1], dst[0]};
    // Read ports: half of the time aim at a register written in this cycle.
    for (int port = 0; port < USP_NRPORT; port++) begin
      if ($urandom_range(0, 1) == 0) top_ra_d[5*port+:5] = dst[$urandom_range(0, 2)];
      else top_ra_d[5*port+:5] = 5'($urandom);
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    check_count = 0;
    cycle_count = 0;
    chk_rst_n   = 1'b1;
    for (int idx = 0; idx < USP_NREG; idx++) model_known[idx] = 1'b0;
    drive_idle();
    @(negedge clk);

    // Directed: fill all 32 registers, each through every write port in turn.
    for (int wport = 0; wport < USP_NWPORT; wport++) begin
      for (int base = 0; base < USP_NREG; base += 1) begin
        drive_idle();
        xwr_wp_en_d[wport] = 1'b1;
        top_wdst_d[5*wport+:5] = 5'(base);
        xwr_wp_data_d[16*wport+:16] = 16'($urandom);
        run_cycle();
      end
    end
    // Directed: read back all 32 registers through every read port.
    for (int addr = 0; addr < USP_NREG; addr++) begin
      drive_idle();
      for (int port = 0; port < USP_NRPORT; port++) top_ra_d[5*port+:5] = 5'(addr + port);
      run_cycle();
    end
    for (int idx = 0; idx < USP_NREG; idx++) begin
      if (!model_known[idx]) $fatal(1, "tb_rf: register %0d was never written", idx);
    end

    // Directed: three writes at once, all four ports read the written registers in the same
    // cycle (old value) and in the next cycle (new value).
    for (int trial = 0; trial < 64; trial++) begin
      drive_idle();
      xwr_wp_en_d = 3'b111;
      top_wdst_d = {5'(trial + 2), 5'(trial + 1), 5'(trial)};
      xwr_wp_data_d = {16'($urandom), 16'($urandom), 16'($urandom)};
      top_ra_d = {5'(trial + 2), 5'(trial + 1), 5'(trial), 5'(trial + 1)};
      run_cycle();
      xwr_wp_en_d = 3'b000;
      run_cycle();
    end

    // Directed: extreme data values and a disabled port aimed at an enabled port's register.
    for (int trial = 0; trial < 32; trial++) begin
      drive_idle();
      xwr_wp_en_d = 3'b010;
      top_wdst_d = {5'(trial), 5'(trial), 5'(trial)};
      xwr_wp_data_d = {16'hFFFF, (trial[0] ? 16'h8000 : 16'h7FFF), 16'h0000};
      top_ra_d = {4{5'(trial)}};
      run_cycle();
      xwr_wp_en_d = 3'b000;
      run_cycle();
    end

    // Seeded random cycles.
    for (int cyc = 0; cyc < RANDOM_CYCLES; cyc++) begin
      drive_random();
      run_cycle();
    end

    drive_idle();
    run_cycle();
    if (check_count == 0) $fatal(1, "tb_rf: no checks were made");
    $display("TEST PASSED: rf checks=%0d", check_count);
    $finish;
  end
endmodule
