// Unit bench of lsc_rst_sync: reset pulses of random length and phase; the synchronized reset
// follows the model (asynchronous assert, release at the second rising edge after rst_n rises).
`timescale 1ns / 1ps
module tb_lsc_rst_sync;
  `include "lsc_unit_common.svh"

  logic rsync_rst_n;
  logic ref_rsync_rst_n;

  lsc_rst_sync u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .rsync_rst_n(rsync_rst_n)
  );

  lsc_ref_rst_sync u_ref (
      .clk        (clk),
      .rst_n      (rst_n),
      .rsync_rst_n(ref_rsync_rst_n)
  );

  initial begin
    integer k;
    integer released_at;
    integer hold;
    unit_start("tb_lsc_rst_sync");
    rst_n = 1'b1;
    #2 rst_n = 1'b0;
    #1 check(rsync_rst_n === 1'b0, "not in reset while rst_n is low");
    for (k = 0; k < 300; k = k + 1) begin
      hold = rand_range(1, 6);
      repeat (hold) @(posedge clk);
      #(rand_range(1, 8));
      rst_n = 1'b1;
      released_at = cycle_n;
      // low for the first edge after the release, high from the second
      @(posedge clk);
      #1 check(rsync_rst_n === 1'b0, "released at the first edge");
      @(posedge clk);
      #1 check(rsync_rst_n === 1'b1, "not released at the second edge");
      check(cycle_n - released_at == 2, "release edge count");
      repeat (rand_range(0, 5)) @(posedge clk);
      #(rand_range(1, 8));
      rst_n = 1'b0;
      #0.5 check(rsync_rst_n === 1'b0, "reset not asserted at once");
    end
    unit_pass("tb_lsc_rst_sync");
  end

  always @(negedge clk)
    if (rst_n !== 1'bx)
      check(rsync_rst_n === ref_rsync_rst_n, "differs from the model");
endmodule
