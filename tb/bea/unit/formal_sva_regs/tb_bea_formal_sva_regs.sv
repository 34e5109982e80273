// Simulation run of the register-bank proof's concurrent twin (bea_regs_formal_sva, bound in
// bea_regs) under the bea_regs unit test's stimulus (legal and refused accesses, strobes,
// status inputs, reset).
`timescale 1ns / 1ps
module tb_bea_formal_sva_regs;
  tb_bea_regs u_tb ();
  bind bea_regs bea_regs_formal_sva u_formal_sva (.*);
endmodule
