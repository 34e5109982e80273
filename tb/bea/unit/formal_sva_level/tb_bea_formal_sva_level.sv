// Simulation run of the level proof's concurrent twin (bea_level_formal_sva, bound in
// bea_level) under the bea_level unit test's stimulus (thresholds at, under and over, long
// runs, bad spectra, EN toggles, reset).
`timescale 1ns / 1ps
module tb_bea_formal_sva_level;
  tb_bea_level u_tb ();
  bind bea_level bea_level_formal_sva u_formal_sva (.*);
endmodule
