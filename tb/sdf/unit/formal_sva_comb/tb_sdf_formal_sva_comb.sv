// Random-stimulus run of the sdf_comb schedule twins (sdf_comb_formal_sva, bound): eight
// request sources that hold a request until served, come back after 0..30 cycles (back to back
// too), now and then drop one unserved (a stop), random snapshots, tags and settings, reset in
// operation. The twins check every cycle; the bench shows that their events happened.
module tb_sdf_formal_sva_comb;
  `include "sdf_defs.vh"

  localparam integer RUN_CYCLES = 200000;
  localparam integer WATCHDOG_CYCLES = 400000;

  logic                              clk;
  logic                              rst_n;
  logic [               SDF_NCH-1:0] integ_req_q;
  logic [  SDF_NCH*SDF_DF_ACC_W-1:0] integ_snap_q;
  logic [               SDF_NCH-1:0] integ_newest_q;
  logic [               SDF_NCH-1:0] integ_fresh_q;
  logic [               SDF_NCH-1:0] integ_emit_q;
  logic [               SDF_NCH-1:0] integ_first_q;
  logic [             SDF_NCH*3-1:0] regs_df_ord;
  logic [SDF_NCH*SDF_DF_SHIFT_W-1:0] regs_df_shift;
  logic [  SDF_NCH*SDF_DF_OFS_W-1:0] regs_df_ofs;
  logic [               SDF_NCH-1:0] comb_ack;
  logic                              comb_valid_q;
  logic [              SDF_CH_W-1:0] comb_chan_q;
  logic [            SDF_DATA_W-1:0] comb_data_q;
  logic                              comb_sat_q;
  logic                              comb_first_q;

  sdf_comb dut (.*);

  bind sdf_comb sdf_comb_formal_sva u_formal_sva (.*);

  int unsigned seed;
  int unsigned cycle;
  int unsigned resets_done;
  int unsigned dropped;
  int unsigned gen_wait[SDF_NCH];

  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: test hung");
  end

  // One cycle of the sources, after an edge: a served request ends, a waiting source raises a
  // new one with fresh tags and snapshot.
  task automatic sources_step();
    for (int c = 0; c < SDF_NCH; c++) begin
      if (integ_req_q[c] && comb_ack[c]) begin
        integ_req_q[c] = 1'b0;
        gen_wait[c] = ($urandom_range(3) == 0) ? 0 : $urandom_range(30);
      end else if (integ_req_q[c] && $urandom_range(199) == 0) begin
        integ_req_q[c] = 1'b0;  // a stop drops the request
        dropped++;
        gen_wait[c] = $urandom_range(30);
      end
      if (!integ_req_q[c]) begin
        if (gen_wait[c] == 0) begin
          integ_req_q[c] = 1'b1;
          integ_snap_q[c*SDF_DF_ACC_W+:SDF_DF_ACC_W] = {$urandom, $urandom};
          integ_newest_q[c] = $urandom;
          integ_fresh_q[c] = ($urandom_range(7) == 0);
          integ_emit_q[c] = ($urandom_range(5) != 0);
          integ_first_q[c] = ($urandom_range(7) == 0);
        end else begin
          gen_wait[c]--;
        end
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    resets_done = 0;
    dropped = 0;
    rst_n = 1'b0;
    integ_req_q = '0;
    integ_snap_q = '0;
    integ_newest_q = '0;
    integ_fresh_q = '0;
    integ_emit_q = '0;
    integ_first_q = '0;
    for (int c = 0; c < SDF_NCH; c++) begin
      regs_df_ord[3*c+:3] = 3'($urandom_range(4, 1));
      gen_wait[c] = $urandom_range(10);
    end
    regs_df_shift = {2{$urandom}};
    regs_df_ofs   = {8{$urandom}};
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    for (int t = 0; t < RUN_CYCLES; t++) begin
      @(posedge clk);
      #1;
      if ($urandom_range(19999) == 0) begin
        rst_n = 1'b0;
        integ_req_q = '0;
        repeat ($urandom_range(3) + 1) @(posedge clk);
        #1;
        rst_n = 1'b1;
        resets_done++;
      end
      sources_step();
      if ($urandom_range(999) == 0) regs_df_ord[3*$urandom_range(7)+:3] = 3'($urandom_range(4, 1));
    end
    repeat (10) @(posedge clk);
    if (dut.u_formal_sva.fsva_takes < 10000) $fatal(1, "too few requests served");
    if (dut.u_formal_sva.fsva_outputs < 8000) $fatal(1, "too few outputs");
    if (dut.u_formal_sva.fsva_long_waits == 0) $fatal(1, "no request waited the full bound");
    if (resets_done == 0) $fatal(1, "no reset in the middle of operation");
    $display(
        "TEST PASSED: sdf formal_sva_comb served=%0d outputs=%0d bound_waits=%0d dropped=%0d resets=%0d",
        dut.u_formal_sva.fsva_takes, dut.u_formal_sva.fsva_outputs,
        dut.u_formal_sva.fsva_long_waits, dropped, resets_done);
    $finish;
  end

endmodule
