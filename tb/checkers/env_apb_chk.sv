// Envelope demodulator bound checker: APB4 rules at the pins of env_top (envelope demodulator
// specification, section 11.1): PREADY always 1, PRDATA and PSLVERR zero outside the access
// phase, PSLVERR for unaligned addresses and read-only writes, the ID value, and the master's
// setup/access order with stable signals (the bench's obligation).
module env_apb_chk (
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
  // the synchronized reset is a flop: checks start one edge after time 0
  bit chk_on = 1'b0;
  always @(posedge clk) chk_on <= 1'b1;
  logic access;
  assign access = PSEL && PENABLE;

  a_pready :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_on) PREADY)
  else $error("env_apb_chk: PREADY low");
  a_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_on) !access |-> (PRDATA == 32'd0 && !PSLVERR))
  else $error("env_apb_chk: PRDATA or PSLVERR outside the access phase");
  a_unaligned :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_on)
                   access && PADDR[1:0] != 2'b00 |-> PSLVERR && PRDATA == 32'd0)
  else $error("env_apb_chk: unaligned address without PSLVERR");
  a_ro_write :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_on)
                   access && PWRITE && (PADDR == 12'h000 || PADDR == 12'h004 || PADDR == 12'h008)
                   |-> PSLVERR)
  else $error("env_apb_chk: write to a read-only register without PSLVERR");
  a_write_rdata :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_on) access && PWRITE |-> PRDATA == 32'd0)
  else $error("env_apb_chk: PRDATA not zero for a write");
  a_id :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_on)
                   access && !PWRITE && PADDR == 12'h000 |-> PRDATA == 32'h454E_5601 && !PSLVERR)
  else $error("env_apb_chk: ID read");
  // master rules
  a_enable_sel :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_on) PENABLE |-> PSEL)
  else $error("env_apb_chk: PENABLE without PSEL");
  a_setup_first :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_on) $rose(
      PENABLE
  ) |-> $past(
      PSEL && !PENABLE
  ))
  else $error("env_apb_chk: access phase without a setup phase");
  a_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_on) PSEL && !PENABLE |=> PENABLE && $stable(
      PADDR
  ) && $stable(
      PWRITE
  ) && $stable(
      PWDATA
  ) && $stable(
      PSTRB
  ))
  else $error("env_apb_chk: signals changed between setup and access");
endmodule
