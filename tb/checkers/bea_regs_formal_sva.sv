// Concurrent-SVA twin of the register-bank proof (formal/bea_regs_props.sv), bound in
// bea_regs: one wait state (PREADY 1 exactly in the second access cycle), PRDATA and PSLVERR
// 0 outside that cycle, PSLVERR exactly for the
// refused accesses of section 9.1, no setting change or downstream write on PSLVERR, CTRL
// writes with strobes.
module bea_regs_formal_sva (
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
    input logic        PSLVERR,
    input logic [35:0] mem_apb_rd_data,
    input logic        regs_mem_wr_en,
    input logic        regs_maxclr_wr,
    input logic [ 7:0] regs_en,
    input logic [ 7:0] regs_src,
    input logic        regs_tap_en,
    input logic [25:0] regs_tap_base,
    input logic [25:0] regs_tap_stride,
    input logic [ 3:0] regs_tap_chans
);
  logic [31:0] mask;
  logic [31:0] merged;
  logic [31:0] cur;
  logic in_map;
  logic read_only;
  logic locked;
  logic range_bad;
  logic exp_err;
  logic access;
  logic done;
  logic [89:0] settings;
  logic [31:0] ctrl_merged;
  assign ctrl_merged = ({15'd0, regs_tap_en, regs_src, regs_en} & ~mask) | (PWDATA & mask) &
      32'h0001_FFFF;
  assign access = PSEL && PENABLE;
  assign done = access && PREADY;
  assign mask = {{8{PSTRB[3]}}, {8{PSTRB[2]}}, {8{PSTRB[1]}}, {8{PSTRB[0]}}};
  assign in_map = PADDR[1:0] == 2'b00 && (PADDR[11] || PADDR <= 12'h024 ||
                                          (PADDR >= 12'h040 && PADDR < 12'h0A0));
  assign read_only = PADDR == 12'h000 || PADDR == 12'h01C || PADDR == 12'h024 ||
      (PADDR >= 12'h060 && PADDR < 12'h080) || (PADDR[11] && PADDR[4:2] >= 3'd5);
  assign locked = (PADDR[11] && regs_en[PADDR[10:8]]) ||
      ((PADDR == 12'h008 || PADDR == 12'h00C || PADDR == 12'h010) && regs_tap_en);
  assign cur = PADDR[11] ? mem_apb_rd_data[31:0] : {28'd0, regs_tap_chans};
  assign merged = (cur & ~mask) | (PWDATA & mask);
  assign range_bad = (PADDR == 12'h010 && (merged[3:0] == 4'd0 || merged[3:0] > 4'd8)) ||
      (PADDR[11] && PADDR[4:2] == 3'd0 && (merged[19:16] == 4'd0 || merged[23:20] == 4'd0 ||
                                           merged[27:24] == 4'd0 || merged[31:28] == 4'd0));
  assign exp_err = !in_map || (PWRITE && (read_only || locked || range_bad));
  assign settings = {
    regs_en, regs_src, regs_tap_en, regs_tap_base, regs_tap_stride, regs_tap_chans
  };

  a_pready :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 PREADY == $past(access && !PREADY))
  else $error("bea_regs_formal_sva: PREADY %b, one wait state expected", PREADY);

  a_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !done |-> PRDATA == 0 && !PSLVERR)
  else $error("bea_regs_formal_sva: PRDATA or PSLVERR outside the second access cycle");

  a_err :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> PSLVERR == exp_err)
  else $error("bea_regs_formal_sva: PSLVERR %b at 0x%03h, rules say %b", PSLVERR, PADDR, exp_err);

  a_no_early_write :
  assert property (@(posedge clk) disable iff (!rst_n) !done |-> !regs_mem_wr_en && !regs_maxclr_wr)
  else $error("bea_regs_formal_sva: a downstream write outside the cycle ending the access");

  a_err_data :
  assert property (@(posedge clk) disable iff (!rst_n) done && (PSLVERR || PWRITE) |-> PRDATA == 0)
  else $error("bea_regs_formal_sva: PRDATA not 0 on an error or a write");

  a_err_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) access && PSLVERR |->
      !regs_mem_wr_en && !regs_maxclr_wr)
  else $error("bea_regs_formal_sva: a refused access wrote downstream");

  a_err_no_change :
  assert property (@(posedge clk) disable iff (!rst_n) done && PSLVERR |=> $stable(settings))
  else $error("bea_regs_formal_sva: a refused access changed a setting");

  a_ctrl_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && PWRITE && !PSLVERR && PADDR == 12'h004 |=>
      {15'd0, regs_tap_en, regs_src, regs_en} == $past(
      ctrl_merged
  ))
  else $error("bea_regs_formal_sva: CTRL write did not land");
endmodule
