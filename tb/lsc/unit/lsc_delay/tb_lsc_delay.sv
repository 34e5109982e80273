// Unit bench of lsc_delay: instances of DELAY 0 to 4 on one random vector, each output compared
// in every cycle with the model and with the bench's own history; outputs 0 from reset.
`timescale 1ns / 1ps
module tb_lsc_delay;
  `include "lsc_unit_common.svh"

  localparam integer W = 37;

  logic [W-1:0] dly_in;
  logic [W-1:0] dut_out[0:4];
  logic [W-1:0] ref_out[0:4];
  logic [W-1:0] hist[0:4];  // inputs of the last edges, hist[0] the latest sampled
  integer since_reset;

  genvar gd;
  generate
    for (gd = 0; gd <= 4; gd = gd + 1) begin : g_dly
      lsc_delay #(
          .W    (W),
          .DELAY(gd)
      ) u_dut (
          .clk    (clk),
          .rst_n  (rst_n),
          .dly_in (dly_in),
          .dly_out(dut_out[gd])
      );
      lsc_ref_delay #(
          .W    (W),
          .DELAY(gd)
      ) u_ref (
          .clk    (clk),
          .rst_n  (rst_n),
          .dly_in (dly_in),
          .dly_out(ref_out[gd])
      );
    end
  endgenerate

  always @(posedge clk) begin
    integer k;
    for (k = 4; k > 0; k = k - 1) hist[k] <= hist[k-1];
    hist[0] <= dly_in;
    since_reset <= rst_n ? since_reset + 1 : 0;
  end

  always @(negedge clk) begin
    integer d;
    for (d = 0; d <= 4; d = d + 1) begin
      check(dut_out[d] === ref_out[d], $sformatf("DELAY %0d differs from the model", d));
      if (d == 0) check(dut_out[0] === dly_in, "DELAY 0 is not a wire");
      else if (!rst_n || since_reset < d)
        check(dut_out[d] === '0, $sformatf("DELAY %0d not 0 after reset", d));
      else
        check(dut_out[d] === hist[d-1], $sformatf("DELAY %0d: not the input %0d edges back", d, d));
    end
    dly_in <= {$urandom, $urandom};
  end

  initial begin
    integer k;
    unit_start("tb_lsc_delay");
    since_reset = 0;
    dly_in = '0;
    rst_n = 1'b0;
    cycles(3);
    for (k = 0; k < 40; k = k + 1) begin
      @(negedge clk);
      rst_n = 1'b1;
      cycles(rand_range(1, 200));
      #2 rst_n = 1'b0;
      cycles(rand_range(1, 3));
    end
    @(negedge clk);
    rst_n = 1'b1;
    cycles(50);
    unit_pass("tb_lsc_delay");
  end
endmodule
