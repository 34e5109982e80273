// Unit bench of env_rst_sync (envelope demodulator specification, section 2): the output falls
// with rst_n at once (asynchronous assert) and rises at the second clock edge with rst_n high.
`timescale 1ns / 1ps
module tb_env_rst_sync;
  `include "env_unit.svh"
  logic rsync_rst_n;
  env_rst_sync u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .rsync_rst_n(rsync_rst_n)
  );
  integer high_edges;
  initial begin
    high_edges = 0;
    repeat (3) @(posedge clk);
    for (int k = 0; k < 300; k++) begin
      // release on a falling edge, count rising edges until the output rises
      @(negedge clk);
      rst_n = 1'b1;
      high_edges = 0;
      for (int e = 0; e < 4; e++) begin
        @(posedge clk);
        #1;
        high_edges++;
        check(rsync_rst_n == (high_edges >= 2), $sformatf(
              "release: edge %0d out %b", high_edges, rsync_rst_n));
      end
      repeat (urand(5)) @(posedge clk);
      // assert away from an edge: the output follows at once
      #(1 + urand(5));
      rst_n = 1'b0;
      #0.5;
      check(rsync_rst_n == 1'b0, "asynchronous assert");
      // a glitch-short release between two edges leaves the output low
      if (urand(2) == 1) begin
        @(negedge clk);
        rst_n = 1'b1;
        @(posedge clk);
        #1;
        check(rsync_rst_n == 1'b0, "one edge after release");
        rst_n = 1'b0;
        #0.5;
        check(rsync_rst_n == 1'b0, "short release");
      end
      repeat (1 + urand(3)) @(posedge clk);
    end
    finish_test("env_rst_sync");
  end
endmodule
