// Concurrent-SVA twin of the level proof (formal/bea_level_props.sv), bound in bea_level:
// every ACT bit, both pins and the decision strobe against the level-table reference
// (bea_level_ref), checked in Verilator runs.
module bea_level_formal_sva (
    input logic          clk,
    input logic          rst_n,
    input logic          avg_out_valid_q,
    input logic [   2:0] avg_out_chan_q,
    input logic          avg_out_bad_q,
    input logic [ 287:0] avg_out_avg_q,
    input logic [   7:0] regs_en,
    input logic [2047:0] mem_band_cfg,
    input logic [ 511:0] mem_warn_row,
    input logic [ 511:0] mem_alarm_row,
    input logic [  63:0] lvl_warn_q,
    input logic [  63:0] lvl_alarm_q,
    input logic [   7:0] lvl_pin_warn_q,
    input logic [   7:0] lvl_pin_alarm_q,
    input logic          lvl_dec_valid_q,
    input logic [   2:0] lvl_dec_chan_q,
    input logic          lvl_dec_bad_q
);
  logic         r_valid_l1;
  logic [  2:0] r_chan_l1;
  logic         r_bad_l1;
  logic [  7:0] r_wset_l1;
  logic [  7:0] r_wclr_l1;
  logic [  7:0] r_aset_l1;
  logic [  7:0] r_aclr_l1;
  logic [ 63:0] r_wact;
  logic [ 63:0] r_aact;
  logic [255:0] r_wrun;
  logic [255:0] r_arun;
  logic         r_dec_valid;
  logic [  2:0] r_dec_chan;
  logic         r_dec_bad;
  logic [  7:0] r_pin_warn;
  logic [  7:0] r_pin_alarm;

  bea_level_ref u_ref (.*);

  a_warn :
  assert property (@(posedge clk) disable iff (!rst_n) lvl_warn_q == r_wact)
  else $error("bea_level_formal_sva: warning ACT %h, table says %h", lvl_warn_q, r_wact);

  a_alarm :
  assert property (@(posedge clk) disable iff (!rst_n) lvl_alarm_q == r_aact)
  else $error("bea_level_formal_sva: alarm ACT %h, table says %h", lvl_alarm_q, r_aact);

  a_pins :
  assert property (@(posedge clk) disable iff (!rst_n)
      lvl_pin_warn_q == r_pin_warn && lvl_pin_alarm_q == r_pin_alarm)
  else
    $error(
        "bea_level_formal_sva: pins %h %h, bands say %h %h",
        lvl_pin_warn_q,
        lvl_pin_alarm_q,
        r_pin_warn,
        r_pin_alarm
    );

  a_dec :
  assert property (@(posedge clk) disable iff (!rst_n) lvl_dec_valid_q == r_dec_valid &&
      (r_dec_valid -> {lvl_dec_chan_q, lvl_dec_bad_q} == {r_dec_chan, r_dec_bad}))
  else $error("bea_level_formal_sva: decision strobe");

endmodule
