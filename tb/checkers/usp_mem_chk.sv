// Bound checker for the memory wrappers (spec 5, 6.6): the loader write port and the engine
// read port are never active in the same cycle, and an active address is inside the memory.
module usp_mem_chk #(
    parameter integer DEPTH = 512,
    parameter integer AW    = 9
) (
    input logic          clk,
    input logic          rst_n,
    input logic          wr_en,
    input logic [AW-1:0] wr_addr,
    input logic          rd_en,
    input logic [AW-1:0] rd_addr
);
  `include "usp_defs.vh"

no_write_read_conflict_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(wr_en && rd_en))
  else $fatal(1, "usp_mem_chk: write and read in the same cycle");

  write_addr_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> (int'(wr_addr) < DEPTH))
  else $fatal(1, "usp_mem_chk: write address %0d beyond depth %0d", wr_addr, DEPTH);

  read_addr_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> (int'(rd_addr) < DEPTH))
  else $fatal(1, "usp_mem_chk: read address %0d beyond depth %0d", rd_addr, DEPTH);

endmodule
