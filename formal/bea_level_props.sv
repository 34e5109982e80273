// Formal property wrapper of bea_level (band-energy alarm specification, sections 5.3, 5.4
// and 7): a reference of the level table (hysteresis: set at or over 16 x SET, clear under
// 16 x CLR; debounce: N_SET or N_CLR consecutive good spectra, a bad spectrum neither counts
// nor breaks a run; BEN 0 and EN 0 hold ACT and RUN at 0) over the specification's pipeline
// (compares at l1, levels at D); every ACT bit, pin and decision strobe equal. Averages,
// thresholds and settings are free; settings of an enabled channel hold (they are locked).
// The lemmas tie the reference's run counts and l1 stage to the unit's. Twin:
// tb/checkers/bea_level_formal_sva.sv.
module bea_level_props (
    input logic          clk,
    input logic          rst_n,
    input logic          avg_out_valid_q,
    input logic [   2:0] avg_out_chan_q,
    input logic          avg_out_bad_q,
    input logic [ 287:0] avg_out_avg_q,
    input logic [   7:0] regs_en,
    input logic [2047:0] mem_band_cfg,
    input logic [ 511:0] mem_warn_row,
    input logic [ 511:0] mem_alarm_row
);
  logic [63:0] lvl_warn_q;
  logic [63:0] lvl_alarm_q;
  logic [ 7:0] lvl_pin_warn_q;
  logic [ 7:0] lvl_pin_alarm_q;
  logic        lvl_dec_valid_q;
  logic [ 2:0] lvl_dec_chan_q;
  logic        lvl_dec_bad_q;

  bea_level u_dut (.*);

  logic past_valid;
  initial past_valid = 1'b0;
  always @(posedge clk) past_valid <= 1'b1;

  // ------------------------------------------------------------ environment
  logic [2047:0] prev_cfg;
  logic [   7:0] prev_en;
  always @(posedge clk) begin
    prev_cfg <= mem_band_cfg;
    prev_en  <= regs_en;
  end
  always_comb if (!past_valid) assume (!rst_n);
  genvar gc;
  genvar gb;
  generate
    for (gc = 0; gc < 8; gc = gc + 1) begin : g_env
      // settings are locked while EN is 1 (section 9.1)
      always_comb
        assume (!(past_valid && regs_en[gc] && prev_en[gc]) ||
                mem_band_cfg[256*gc+:256] == prev_cfg[256*gc+:256]);
      for (gb = 0; gb < 8; gb = gb + 1) begin : g_deb
        // debounce counts 1..15 (a BAND write with a count 0 is refused)
        always_comb
          assume (mem_band_cfg[32*(8*gc+gb)+16+:4] != 0 && mem_band_cfg[32*(8*gc+gb)+20+:4] != 0 &&
                  mem_band_cfg[32*(8*gc+gb)+24+:4] != 0 && mem_band_cfg[32*(8*gc+gb)+28+:4] != 0);
      end
    end
  endgenerate

  // ------------------------------------------------------------ reference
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

  // ------------------------------------------------------------ properties
  a_warn :
  assert property (@(posedge clk) !rst_n || lvl_warn_q == r_wact);
  a_alarm :
  assert property (@(posedge clk) !rst_n || lvl_alarm_q == r_aact);
  a_pins :
  assert property (@(posedge clk) !rst_n ||
      (lvl_pin_warn_q == r_pin_warn && lvl_pin_alarm_q == r_pin_alarm));
  a_dec :
  assert property (@(posedge clk) !rst_n || (lvl_dec_valid_q == r_dec_valid &&
      (!r_dec_valid || {lvl_dec_chan_q, lvl_dec_bad_q} == {r_dec_chan, r_dec_bad})));

  // ------------------------------------------------------------ lemmas
  l_runs :
  assert property (@(posedge clk) !rst_n ||
      (u_dut.lvl_wrun_q == r_wrun && u_dut.lvl_arun_q == r_arun));
  l_l1 :
  assert property (@(posedge clk) !rst_n ||
      ({u_dut.lvl_valid_l1_q, u_dut.lvl_chan_l1_q, u_dut.lvl_bad_l1_q} ==
       {r_valid_l1, r_chan_l1, r_bad_l1} &&
       {u_dut.lvl_wset_l1_q, u_dut.lvl_wclr_l1_q, u_dut.lvl_aset_l1_q, u_dut.lvl_aclr_l1_q} ==
       {r_wset_l1, r_wclr_l1, r_aset_l1, r_aclr_l1}));
  generate
    for (gc = 0; gc < 64; gc = gc + 1) begin : g_run_range
      // a run stays under its count (RUN 0..14)
      l_wrun :
      assert property (@(posedge clk) !rst_n || r_wrun[4*gc+:4] <
          (r_wact[gc] ? mem_band_cfg[32*gc+20+:4] : mem_band_cfg[32*gc+16+:4]) ||
          !regs_en[gc/8]);
      l_arun :
      assert property (@(posedge clk) !rst_n || r_arun[4*gc+:4] <
          (r_aact[gc] ? mem_band_cfg[32*gc+28+:4] : mem_band_cfg[32*gc+24+:4]) ||
          !regs_en[gc/8]);
    end
  endgenerate
endmodule
