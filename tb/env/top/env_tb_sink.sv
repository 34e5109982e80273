// Envelope demodulator bench: output stream sink with random back-pressure (ready high with the
// set probability in percent, drawn every cycle from a fixed seed).
`timescale 1ns / 1ps
module env_tb_sink (
    input  wire clk,
    output reg  env_out_ready
);
  integer snk_pct;
  integer snk_seed;
  initial begin
    env_out_ready = 1'b1;
    snk_pct = 100;
    snk_seed = 7;
  end
  // a non-negative draw from the module's seed (plain integer arithmetic in both simulators)
  function integer draw;
    input integer dummy;
    integer v;
    begin
      v = $random(snk_seed);
      draw = (v < 0) ? -(v + 1) : v;
    end
  endfunction

  task set_ready(input integer pct, input integer seed);
    begin
      snk_pct  = pct;
      snk_seed = seed;
    end
  endtask
  always @(posedge clk) env_out_ready <= (draw(0) % 100) < snk_pct;
endmodule
