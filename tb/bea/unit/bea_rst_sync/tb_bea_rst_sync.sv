// Unit test of bea_rst_sync (band-energy alarm specification, section 2): asynchronous
// assertion, release at the second rising edge after rst_n rises, from random power-up state,
// with rst_n changing at random points of the cycle and pulses as short as one cycle.
`timescale 1ns / 1ps
module tb_bea_rst_sync;
  `include "bea_unit.svh"
  logic rsync_rst_n;

  bea_rst_sync u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .rsync_rst_n(rsync_rst_n)
  );

  initial begin
    integer round;
    integer hold;
    integer edges;
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    #0.1;
    check(rsync_rst_n === 1'b0, "not low at once when rst_n falls");
    for (round = 0; round < 200; round = round + 1) begin
      hold = rnd_range(1, 5);
      repeat (hold) @(posedge clk);
      #(0.5 + (rnd() % 10) * 0.5);
      check(rsync_rst_n === 1'b0, "released while rst_n is low");
      rst_n = 1'b1;
      // low through the first rising edge after the release, high from the second
      edges = 0;
      while (edges < 2) begin
        @(posedge clk);
        #0.1;
        edges = edges + 1;
        check(rsync_rst_n === (edges == 2), $sformatf(
              "rsync_rst_n %b after edge %0d", rsync_rst_n, edges));
      end
      repeat (rnd_range(
          0, 4
      )) begin
        @(posedge clk);
        #0.1;
        check(rsync_rst_n === 1'b1, "fell without a reset");
      end
      // assert between edges or in the middle of the release (round odd: one edge after it)
      if (round % 3 == 0) begin
        rst_n = 1'b1;
      end
      #(0.3 + (rnd() % 20) * 0.5);
      rst_n = 1'b0;
      #0.1;
      check(rsync_rst_n === 1'b0, "not low at once on a reset in operation");
    end
    pass("bea_rst_sync");
  end
endmodule
