// Concurrent-SVA twin of formal/env_regs_props.sv, bound into env_regs: PREADY always 1,
// PRDATA and PSLVERR zero outside the access phase, PSLVERR for unaligned and unmapped
// addresses, read-only writes and CFG/DEC writes of a running channel, PRDATA zero for writes,
// a refused write changes no setting and writes no coefficient (section 11.1).
module env_regs_formal_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         PSEL,
    input logic         PENABLE,
    input logic         PWRITE,
    input logic [ 11:0] PADDR,
    input logic [ 31:0] PRDATA,
    input logic         PREADY,
    input logic         PSLVERR,
    input logic         regs_cmem_wr_en,
    input logic [  7:0] regs_en,
    input logic [151:0] settings
);
  bit chk_on = 1'b0;
  always @(posedge clk) chk_on <= 1'b1;
  logic access, unmapped, ch_cfgdec;
  logic [4:0] ch_ofs;
  assign access = PSEL && PENABLE;
  assign ch_ofs = PADDR[4:0];
  assign unmapped = (PADDR == 12'h00C) || (PADDR >= 12'h018 && PADDR < 12'h100) ||
      (PADDR >= 12'h100 && PADDR < 12'h200 && ch_ofs >= 5'h0C) ||
      (PADDR >= 12'h200 && PADDR < 12'h800) || (PADDR >= 12'hA00) ||
      (PADDR >= 12'h800 && PADDR < 12'hA00 && PADDR[6:0] >= 7'h78);
  assign ch_cfgdec = PADDR >= 12'h100 && PADDR < 12'h200 && (ch_ofs == 5'h04 || ch_ofs == 5'h08);

  a_pready :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_on) PREADY);
  a_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_on)
                   !access |-> PRDATA == 32'd0 && !PSLVERR);
  a_unaligned :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_on)
                   access && PADDR[1:0] != 2'b00 |-> PSLVERR && PRDATA == 32'd0);
  a_unmapped :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_on)
                   access && unmapped |-> PSLVERR && PRDATA == 32'd0);
  a_ro_write :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_on)
                   access && PWRITE && (PADDR == 12'h000 || PADDR == 12'h004 || PADDR == 12'h008)
                   |-> PSLVERR);
  a_locked :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_on)
                   access && PWRITE && ch_cfgdec && regs_en[PADDR[7:5]] |-> PSLVERR);
  a_write_rdata :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_on)
                   access && PWRITE |-> PRDATA == 32'd0);
  a_refused :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_on)
                   access && PWRITE && PSLVERR |=> $stable(
      settings
  ) && $stable(
      regs_en
  ));
  a_refused_coef :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_on)
                   regs_cmem_wr_en |-> access && PWRITE && !PSLVERR && PADDR >= 12'h800 &&
                   PADDR < 12'hA00);
endmodule
