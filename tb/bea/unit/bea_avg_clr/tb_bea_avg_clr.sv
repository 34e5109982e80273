// Unit test bea_avg_clr: the bea_avg bench built with BEA_AVG_RECLEAR (see files.f), which also
// writes MAXCLR to bands whose earlier clear is still pending, so that a clear written at U - 1
// or U of a spectrum that takes the earlier one must stay pending (section 5.4).
`timescale 1ns / 1ps
module tb_bea_avg_clr;
  tb_bea_avg u_tb ();
endmodule
