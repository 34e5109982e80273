// Simulation run of the tap proof's concurrent twin (bea_tap_chk, bound in bea_axitap) under
// the bea_axitap unit test's stimulus (engine bursts, bad items, overlaps in and out of a B's
// cycle, bursts cut before their B, stray Bs, settings and enables changing, resets).
`timescale 1ns / 1ps
module tb_bea_formal_sva_axitap;
  tb_bea_axitap u_tb ();
  bind bea_axitap bea_tap_chk u_formal_sva (.*);
endmodule
