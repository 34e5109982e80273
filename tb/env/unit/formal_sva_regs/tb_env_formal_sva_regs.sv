// Concurrent-SVA twin of formal/env_regs_props.sv: env_regs under random legal APB transfers
// (every address class, strobes, back-to-back or idle), random busy/profile and status pulses,
// with env_regs_formal_sva bound.
`timescale 1ns / 1ps
module tb_env_formal_sva_regs;
  `include "env_unit.svh"
  logic PSEL = 0, PENABLE = 0, PWRITE = 0;
  logic [11:0] PADDR = 0;
  logic [31:0] PWDATA = 0, PRDATA;
  logic [3:0] PSTRB = 0;
  logic [2:0] PPROT = 0;
  logic PREADY, PSLVERR, regs_irq_q;
  logic [3:0] in_level_q = 0, out_level_q = 0;
  logic [7:0] dec_sat_pulse_q = 0, out_drop_q = 0;
  logic seq_busy_q = 0;
  logic [1:0] seq_prof_q = 0;
  logic [23:0] cmem_apb_data = 0;
  logic regs_cmem_wr_en;
  logic [6:0] regs_cmem_addr;
  logic [23:0] regs_cmem_wr_data;
  logic [7:0] regs_en, regs_start;
  logic [15:0] regs_mode, regs_prof, regs_nlp;
  logic [23:0] regs_nbp;
  logic [47:0] regs_dm1;
  logic [39:0] regs_shift;
  env_regs u_dut (.*);
  bind env_regs env_regs_formal_sva u_sva (
      .clk(clk),
      .rst_n(rst_n),
      .PSEL(PSEL),
      .PENABLE(PENABLE),
      .PWRITE(PWRITE),
      .PADDR(PADDR),
      .PRDATA(PRDATA),
      .PREADY(PREADY),
      .PSLVERR(PSLVERR),
      .regs_cmem_wr_en(regs_cmem_wr_en),
      .regs_en(regs_en),
      .settings({regs_mode, regs_prof, regs_nlp, regs_nbp, regs_dm1, regs_shift})
  );
  initial begin
    repeat (2) @(posedge clk);
    #1 rst_n = 1;
    @(posedge clk);
    #1;
    for (int t = 0; t < 8000; t++) begin
      case (urand(
          6
      ))
        0: PADDR = 12'(urand(4096));
        1: PADDR = 12'(4 * urand(8));
        2, 3: PADDR = 12'h100 + 12'(32 * urand(8)) + 12'(4 * urand(8));
        default: PADDR = 12'h800 + 12'(4 * urand(128));
      endcase
      PWRITE = urand(3) != 0;
      PWDATA = $random(seed);
      if (urand(2)) PWDATA = {16'd0, 16'($random(seed)) & 16'h3733};
      if (PADDR[11:8] == 4'h1 && PADDR[4:0] == 5'h0) PWDATA[0] = urand(4) == 0;
      PSTRB = urand(3) == 0 ? 4'($random(seed)) : 4'hF;
      PPROT = 3'($random(seed));
      seq_busy_q = urand(4) == 0;
      seq_prof_q = 2'(urand(4));
      cmem_apb_data = 24'($random(seed));
      dec_sat_pulse_q = 8'($random(seed));
      out_drop_q = 8'($random(seed));
      PSEL = 1;
      PENABLE = 0;
      @(posedge clk);
      #1;
      PENABLE = 1;
      check(1'b1, "transfer");
      @(posedge clk);
      #1;
      PENABLE = 0;
      if (urand(2)) begin
        PSEL = 0;
        repeat (urand(3)) @(posedge clk);
        #1;
      end
    end
    finish_test("formal_sva_regs");
  end
endmodule
