// Decision-path checker of bea_top (band-energy alarm specification, sections 7 and 10.1):
// the two frame results, merged by OR, are never valid together and their fields are 0 unless
// valid; the decision strobe and pins are never unknown out of reset.
module bea_core_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       en_in_res_valid_q,
    input logic [2:0] en_in_res_chan_q,
    input logic       en_in_res_bad_q,
    input logic       en_tap_res_valid_q,
    input logic [2:0] en_tap_res_chan_q,
    input logic       en_tap_res_bad_q,
    input logic       bea_dec_valid,
    input logic [7:0] bea_warn,
    input logic [7:0] bea_alarm,
    input logic       bea_irq
);
  a_one_result :
  assert property (@(posedge clk) disable iff (!rst_n) !(en_in_res_valid_q && en_tap_res_valid_q))
  else $error("bea_core_chk: stream and tap frame results in one cycle");

  a_zero_unless_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      (en_in_res_valid_q || {en_in_res_chan_q, en_in_res_bad_q} == 0) &&
      (en_tap_res_valid_q || {en_tap_res_chan_q, en_tap_res_bad_q} == 0))
  else $error("bea_core_chk: a frame result field not 0 without its valid (OR merge)");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {bea_dec_valid, bea_warn, bea_alarm, bea_irq}
  ))
  else $error("bea_core_chk: a decision output is unknown");

  c_both_sources :
  cover property (@(posedge clk) disable iff (!rst_n) en_in_res_valid_q ##1 en_tap_res_valid_q);
endmodule
