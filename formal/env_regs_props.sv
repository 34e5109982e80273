// Formal property wrapper of env_regs (envelope demodulator specification, section 11.1): APB
// rules under a legal master: PREADY always 1; PRDATA and PSLVERR zero outside the access
// phase; PSLVERR for unaligned addresses, unmapped addresses and writes to read-only registers;
// a refused write changes no setting and writes no coefficient; CFG and DEC of a running
// channel are refused. The concurrent-SVA twin is tb/checkers/env_regs_formal_sva.sv.
module env_regs_props (
    input logic        clk,
    input logic        rst_n,
    input logic        PSEL,
    input logic        PENABLE,
    input logic        PWRITE,
    input logic [11:0] PADDR,
    input logic [31:0] PWDATA,
    input logic [ 3:0] PSTRB,
    input logic [ 2:0] PPROT,
    input logic [ 3:0] in_level_q,
    input logic [ 3:0] out_level_q,
    input logic [ 7:0] dec_sat_pulse_q,
    input logic [ 7:0] out_drop_q,
    input logic        seq_busy_q,
    input logic [ 1:0] seq_prof_q,
    input logic [23:0] cmem_apb_data
);
  `include "env_defs.vh"
  logic [31:0] PRDATA;
  logic PREADY, PSLVERR, regs_irq_q, regs_cmem_wr_en;
  logic [ 6:0] regs_cmem_addr;
  logic [23:0] regs_cmem_wr_data;
  logic [7:0] regs_en, regs_start;
  logic [15:0] regs_mode, regs_prof, regs_nlp;
  logic [23:0] regs_nbp;
  logic [47:0] regs_dm1;
  logic [39:0] regs_shift;
  env_regs u_dut (.*);

  logic access, setup, unaligned, ro_write, unmapped, ch_cfgdec, ch_locked;
  logic [2:0] ch;
  logic [4:0] ch_ofs;
  logic [6:0] prof_ofs;
  assign access = PSEL && PENABLE;
  assign setup = PSEL && !PENABLE;
  assign unaligned = PADDR[1:0] != 2'b00;
  assign ro_write = PWRITE && (PADDR == 12'h000 || PADDR == 12'h004 || PADDR == 12'h008);
  assign ch = PADDR[7:5];
  assign ch_ofs = PADDR[4:0];
  assign prof_ofs = PADDR[6:0];
  assign unmapped = (PADDR == 12'h00C) || (PADDR >= 12'h018 && PADDR < 12'h100) ||
      (PADDR >= 12'h100 && PADDR < 12'h200 && ch_ofs >= 5'h0C) ||
      (PADDR >= 12'h200 && PADDR < 12'h800) || (PADDR >= 12'hA00) ||
      (PADDR >= 12'h800 && PADDR < 12'hA00 && prof_ofs >= 7'h78);
  assign ch_cfgdec = PADDR >= 12'h100 && PADDR < 12'h200 && (ch_ofs == 5'h04 || ch_ofs == 5'h08);
  assign ch_locked = ch_cfgdec && PWRITE && regs_en[ch];

  logic past_valid, prev_rst_n, prev_refused;
  logic [7:0] prev_en;
  logic [151:0] settings, prev_settings;
  assign settings = {regs_mode, regs_prof, regs_nlp, regs_nbp, regs_dm1, regs_shift};
  initial past_valid = 1'b0;
  always_ff @(posedge clk) begin
    past_valid    <= 1'b1;
    prev_rst_n    <= rst_n;
    prev_refused  <= access && PWRITE && PSLVERR;
    prev_settings <= settings;
    prev_en       <= regs_en;
  end

  // ------------------------------------------------------------ assumptions: a legal master
  logic prev_setup, prev_access, prev_write;
  logic [11:0] prev_addr;
  logic [31:0] prev_wdata;
  logic [ 3:0] prev_strb;
  always_ff @(posedge clk) begin
    prev_setup  <= setup;
    prev_access <= access;
    prev_write  <= PWRITE;
    prev_addr   <= PADDR;
    prev_wdata  <= PWDATA;
    prev_strb   <= PSTRB;
  end
  always_comb begin
    if (!past_valid) assume (!rst_n);
    if (!past_valid || !prev_rst_n) assume (!PSEL);
    // a setup phase is followed by its access phase, signals stable; access only after setup
    if (past_valid && prev_setup)
      assume (PSEL && PENABLE && PWRITE == prev_write && PADDR == prev_addr &&
              PWDATA == prev_wdata && PSTRB == prev_strb);
    if (past_valid && !prev_setup) assume (!PENABLE);
  end

  // ------------------------------------------------------------ properties
  p_pready :
  assert property (@(posedge clk) !rst_n || PREADY);
  p_idle_zero :
  assert property (@(posedge clk) !rst_n || access || (PRDATA == 32'd0 && !PSLVERR));
  p_unaligned :
  assert property (@(posedge clk) !(rst_n && access && unaligned) || (PSLVERR && PRDATA == 32'd0));
  p_unmapped :
  assert property (@(posedge clk) !(rst_n && access && unmapped) || (PSLVERR && PRDATA == 32'd0));
  p_ro_write :
  assert property (@(posedge clk) !(rst_n && access && ro_write) || PSLVERR);
  p_locked :
  assert property (@(posedge clk) !(rst_n && access && ch_locked) || PSLVERR);
  p_write_rdata :
  assert property (@(posedge clk) !(rst_n && access && PWRITE) || PRDATA == 32'd0);
  // a refused write changes no setting and no enable, and writes no coefficient
  p_refused_settings :
  assert property (@(posedge clk)
      !(past_valid && rst_n && prev_rst_n && prev_refused) ||
      (settings == prev_settings && regs_en == prev_en));
  p_refused_coef :
  assert property (@(posedge clk) !(rst_n && regs_cmem_wr_en) ||
      (access && PWRITE && !PSLVERR && PADDR >= 12'h800 && PADDR < 12'hA00));
endmodule
