// Random-stimulus run of the sdf_comb schedule twins (sdf_comb_formal_sva, bound): eight
// request sources that hold a request until served, with its age, start the next 15 to 45
// cycles after the last start (15: back to back at the worst-case rate), now and then drop one
// unserved (a stop), random snapshots, tags and settings, reset in operation. The twins check
// every cycle; the bench shows that their events happened.
module tb_sdf_formal_sva_comb;
  `include "sdf_defs.vh"

  localparam integer RUN_CYCLES = 200000;
  localparam integer WATCHDOG_CYCLES = 400000;

  logic                              clk;
  logic                              rst_n;
  logic [               SDF_NCH-1:0] integ_req_q;
  logic [     SDF_NCH*SDF_AGE_W-1:0] integ_age_q;
  logic [  SDF_NCH*SDF_DF_ACC_W-1:0] integ_snap_q;
  logic [               SDF_NCH-1:0] integ_newest_q;
  logic [               SDF_NCH-1:0] integ_fresh_q;
  logic [               SDF_NCH-1:0] integ_emit_q;
  logic [               SDF_NCH-1:0] integ_first_q;
  logic [             SDF_NCH*3-1:0] regs_df_ord;
  logic [SDF_NCH*SDF_DF_SHIFT_W-1:0] regs_df_shift;
  logic [  SDF_NCH*SDF_DF_OFS_W-1:0] regs_df_ofs;
  logic [               SDF_NCH-1:0] comb_ack;
  logic [               SDF_NCH-1:0] comb_valid_q;
  logic [    SDF_NCH*SDF_DATA_W-1:0] comb_data_q;
  logic [               SDF_NCH-1:0] comb_sat_q;
  logic [               SDF_NCH-1:0] comb_first_q;

  sdf_comb dut (.*);

  bind sdf_comb sdf_comb_formal_sva u_formal_sva (.*);

  int unsigned seed;
  int unsigned cycle;
  int unsigned resets_done;
  int unsigned dropped;
  int unsigned gen_wait[SDF_NCH];
  int unsigned gen_since[SDF_NCH];  // cycles since the last request start
  int unsigned gen_age[SDF_NCH];
  logic [SDF_NCH-1:0] served_q;  // comb_ack in the cycle before this edge

  always @(negedge clk) served_q = comb_ack;

  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: test hung");
  end

  // One cycle of the sources, after an edge: a request served in the cycle before ends, a
  // waiting source raises a new one with fresh tags and snapshot.
  task automatic sources_step();
    for (int c = 0; c < SDF_NCH; c++) begin
      gen_since[c]++;
      gen_age[c]++;
      if (integ_req_q[c] && served_q[c]) begin
        integ_req_q[c] = 1'b0;
        gen_wait[c] = ($urandom_range(3) == 0) ? 0 : $urandom_range(30);
      end else if (integ_req_q[c] && $urandom_range(199) == 0) begin
        integ_req_q[c] = 1'b0;  // a stop drops the request
        dropped++;
        gen_wait[c] = $urandom_range(30);
      end
      if (!integ_req_q[c]) begin
        if (gen_wait[c] == 0 && gen_since[c] >= 15) begin
          integ_req_q[c] = 1'b1;
          gen_since[c] = 0;
          gen_age[c] = 0;
          integ_snap_q[c*SDF_DF_ACC_W+:SDF_DF_ACC_W] = {$urandom, $urandom};
          integ_newest_q[c] = $urandom;
          integ_fresh_q[c] = ($urandom_range(7) == 0);
          integ_emit_q[c] = ($urandom_range(5) != 0);
          integ_first_q[c] = ($urandom_range(7) == 0);
        end else if (gen_wait[c] > 0) begin
          gen_wait[c]--;
        end
      end
      integ_age_q[c*SDF_AGE_W+:SDF_AGE_W] = SDF_AGE_W'(gen_age[c]);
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
    integ_age_q = '0;
    integ_snap_q = '0;
    integ_newest_q = '0;
    integ_fresh_q = '0;
    integ_emit_q = '0;
    integ_first_q = '0;
    for (int c = 0; c < SDF_NCH; c++) begin
      regs_df_ord[3*c+:3] = 3'($urandom_range(4, 1));
      gen_wait[c] = $urandom_range(10);
      gen_since[c] = 15;
      gen_age[c] = 0;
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
        for (int c = 0; c < SDF_NCH; c++) gen_since[c] = 15;
        repeat ($urandom_range(3) + 1) @(posedge clk);
        #1;
        rst_n = 1'b1;
        resets_done++;
      end
      sources_step();
      if ($urandom_range(999) == 0) regs_df_ord[3*$urandom_range(7)+:3] = 3'($urandom_range(4, 1));
    end
    integ_req_q = '0;  // the sources stop: outputs still due come out
    repeat (20) @(posedge clk);
    if (dut.u_formal_sva.fsva_takes < 10000) $fatal(1, "too few requests served");
    if (dut.u_formal_sva.fsva_outputs < 8000) $fatal(1, "too few outputs");
    if (dut.u_formal_sva.fsva_long_waits == 0) $fatal(1, "no request waited the full bound");
    if (dut.u_formal_sva.fsva_multi == 0) $fatal(1, "no edge with outputs of two channels");
    if (resets_done == 0) $fatal(1, "no reset in the middle of operation");
    $display(
        "TEST PASSED: sdf formal_sva_comb served=%0d outputs=%0d bound_waits=%0d multi=%0d dropped=%0d resets=%0d",
        dut.u_formal_sva.fsva_takes, dut.u_formal_sva.fsva_outputs,
        dut.u_formal_sva.fsva_long_waits, dut.u_formal_sva.fsva_multi, dropped, resets_done);
    $finish;
  end

endmodule
