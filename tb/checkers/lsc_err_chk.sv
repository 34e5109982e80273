// Error-output checker of lsc_top (lockstep comparator specification, sections 4 to 6): the
// error pair is a two-rail code while the comparator is fault-free, (0, 1) and fatal 0 in
// reset; lsc_fatal only rises with a mismatch on the pair or a comparator fault pulse and holds
// until reset; a mismatch pulse, a pair showing a mismatch and STATUS-bound fault pulses all
// come with fatal set. A bench that breaks the comparator on purpose sets faults_injected
// (by hierarchical reference), which turns these assertions off and no others.
module lsc_err_chk (
    input logic clk,
    input logic rst_n,
    input logic rsync_rst_n,
    input logic lsc_err_p,
    input logic lsc_err_n,
    input logic lsc_fatal,
    input logic err_mis_q,
    input logic err_fault_q
);
  logic faults_injected;
  initial faults_injected = 1'b0;

  a_pair_two_rail :
  assert property (@(posedge clk) disable iff (!rsync_rst_n || faults_injected) lsc_err_p != lsc_err_n)
  else $error("lsc_err_chk: error pair (%b, %b) is a code violation", lsc_err_p, lsc_err_n);

  a_reset_values :
  assert property (@(posedge clk) !rsync_rst_n && !faults_injected |-> !lsc_err_p && lsc_err_n && !lsc_fatal)
  else $error("lsc_err_chk: error outputs not (0, 1, 0) in reset");

  a_fatal_holds :
  assert property (@(posedge clk) disable iff (!rsync_rst_n || faults_injected) lsc_fatal |=> lsc_fatal)
  else $error("lsc_err_chk: lsc_fatal fell without a reset");

  a_fatal_cause :
  assert property (@(posedge clk) disable iff (!rsync_rst_n || faults_injected) $rose(
      lsc_fatal
  ) |-> (lsc_err_p && !lsc_err_n) || err_fault_q || err_mis_q)
  else $error("lsc_err_chk: lsc_fatal rose without a mismatch or a fault");

  a_mismatch_fatal :
  assert property (@(posedge clk) disable iff (!rsync_rst_n || faults_injected)
                   err_mis_q || err_fault_q || lsc_err_p || !lsc_err_n |-> lsc_fatal)
  else $error("lsc_err_chk: an error shows without lsc_fatal");
endmodule
