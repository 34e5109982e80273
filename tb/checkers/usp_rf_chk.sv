// Bound checker for usp_rf: write-port invariants of the register file (spec 6.1).
// Two enabled write ports never name the same register in one cycle.
module usp_rf_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 2:0] xwr_wp_en_d,
    input logic [14:0] top_wdst_d
);
  `include "usp_defs.vh"

  wire [4:0] wdst0 = top_wdst_d[4:0];
  wire [4:0] wdst1 = top_wdst_d[9:5];
  wire [4:0] wdst2 = top_wdst_d[14:10];

  wport01_distinct_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(xwr_wp_en_d[0] && xwr_wp_en_d[1] && (wdst0 == wdst1)))
  else $fatal(1, "usp_rf_chk: write ports 0 and 1 both enabled to r%0d", wdst0);

  wport02_distinct_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(xwr_wp_en_d[0] && xwr_wp_en_d[2] && (wdst0 == wdst2)))
  else $fatal(1, "usp_rf_chk: write ports 0 and 2 both enabled to r%0d", wdst0);

  wport12_distinct_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(xwr_wp_en_d[1] && xwr_wp_en_d[2] && (wdst1 == wdst2)))
  else $fatal(1, "usp_rf_chk: write ports 1 and 2 both enabled to r%0d", wdst1);

endmodule
