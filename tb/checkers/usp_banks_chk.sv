// Frame bank checker (spec sections 5, 6.7 and 9): bank write and read controls are known,
// and an AXI fill never writes the bank the ALU computes from.
module usp_banks_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       axrd_ibank_wr_en,
    input logic       axrd_ibank_wr_bank,
    input logic [3:0] axrd_ibank_wr_beat,
    input logic       ctrl_ibank_sel,
    input logic       ctrl_ibank_zero,
    input logic [4:0] alu_ld_addr_e1,
    input logic       alu_st_en_e1,
    input logic [4:0] alu_st_addr_e1,
    input logic       ctrl_obank_sel,
    input logic       axwr_obank_rd_bank,
    input logic [3:0] axwr_obank_rd_beat
);
  `include "usp_defs.vh"

a_ctrl_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {axrd_ibank_wr_en, alu_st_en_e1, ctrl_ibank_sel, ctrl_ibank_zero, ctrl_obank_sel}
  ))
  else $error("BANKS: a bank write enable or role select is X");

  a_ibank_wr_known :
  assert property (@(posedge clk) disable iff (!rst_n) axrd_ibank_wr_en |-> !$isunknown(
      {axrd_ibank_wr_bank, axrd_ibank_wr_beat}
  ))
  else $error("BANKS: input bank write address X");

  a_obank_wr_known :
  assert property (@(posedge clk) disable iff (!rst_n) alu_st_en_e1 |-> !$isunknown(alu_st_addr_e1))
  else $error("BANKS: output bank store address X");

  a_fill_not_compute :
  assert property (@(posedge clk) disable iff (!rst_n)
      axrd_ibank_wr_en |-> axrd_ibank_wr_bank != ctrl_ibank_sel)
  else $error("BANKS: an AXI fill writes the input compute bank");

endmodule
