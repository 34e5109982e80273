// APB4 slave checker of bea_top (band-energy alarm specification, section 9.1): one wait
// state (PREADY 0 in the first access cycle, 1 in the second, 0 otherwise); PRDATA and
// PSLVERR 0 in reset, outside the access phase and in its first cycle, PRDATA 0 in a write's;
// and the master's side (access follows setup with the same address, control and data, held
// until PREADY, reads strobe 0).
module bea_apb_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        PSEL,
    input logic        PENABLE,
    input logic        PWRITE,
    input logic [11:0] PADDR,
    input logic [31:0] PWDATA,
    input logic [ 3:0] PSTRB,
    input logic [31:0] PRDATA,
    input logic        PREADY,
    input logic        PSLVERR
);
  logic access;
  logic setup;
  // From random power-up state the flops behind the reset synchronizer may only reset at the
  // first clock edge: the reset check starts after it.
  logic after_first;
  initial after_first = 1'b0;
  always @(posedge clk) after_first <= 1'b1;
  assign access = PSEL && PENABLE;
  assign setup  = PSEL && !PENABLE;

  logic second;  // the second cycle of an access phase
  always @(posedge clk or negedge rst_n)
    if (!rst_n) second <= 1'b0;
    else second <= access && !second && !PREADY;

  a_pready :
  assert property (@(posedge clk) disable iff (!rst_n) PREADY == second)
  else $error("bea_apb_chk: PREADY %b, one wait state expected", PREADY);

  a_first_cycle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) access && !second |->
      PRDATA == 0 && !PSLVERR)
  else $error("bea_apb_chk: PRDATA or PSLVERR in the first access cycle");

  a_zero_outside_access :
  assert property (@(posedge clk) disable iff (!rst_n) !access |-> PRDATA == 0 && !PSLVERR)
  else $error("bea_apb_chk: PRDATA %h PSLVERR %b outside the access phase", PRDATA, PSLVERR);

  a_access_held :
  assert property (@(posedge clk) disable iff (!rst_n) access && !PREADY |=> access && $stable(
      {PADDR, PWRITE, PWDATA, PSTRB}
  ))
  else $error("bea_apb_chk: the master left the access phase before PREADY");

  a_write_prdata_zero :
  assert property (@(posedge clk) disable iff (!rst_n) access && PWRITE |-> PRDATA == 0)
  else $error("bea_apb_chk: PRDATA %h in a write's access phase", PRDATA);

  a_reset_zero :
  assert property (@(posedge clk) after_first && !rst_n |-> PRDATA == 0 && !PSLVERR && !PREADY)
  else $error("bea_apb_chk: PRDATA, PSLVERR or PREADY not 0 in reset");

  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> access)
  else $error("bea_apb_chk: setup phase not followed by the access phase");

  a_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> $stable(
      {PADDR, PWRITE, PWDATA, PSTRB}
  ))
  else $error("bea_apb_chk: address, control or data changed into the access phase");

  a_end_of_access :
  assert property (@(posedge clk) disable iff (!rst_n) access && PREADY |=> !PENABLE)
  else $error("bea_apb_chk: PENABLE held after the access phase");

  a_read_strobe_zero :
  assert property (@(posedge clk) disable iff (!rst_n) PSEL && !PWRITE |-> PSTRB == 4'd0)
  else $error("bea_apb_chk: read with PSTRB not 0");
endmodule
