// APB4 master of the bea benches: one transfer at a time through a request server, idle or
// back-to-back, random PPROT and unused PWDATA; waits for PREADY with a limit. Every transfer is
// recorded ("W cycle addr wdata strb err", "R cycle addr rdata err", cycle = the access phase's
// last cycle) and judged by the model's scoreboard; the bench checks the handshake rules alone.
`timescale 1ns / 1ps
module bea_tb_apb #(
    parameter integer ADDR_W = 12
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic [      31:0] tb_cycle,
    input  logic [      31:0] rec_fd,
    output logic              psel,
    output logic              penable,
    output logic              pwrite,
    output logic [ADDR_W-1:0] paddr,
    output logic [      31:0] pwdata,
    output logic [       3:0] pstrb,
    output logic [       2:0] pprot,
    input  logic [      31:0] prdata,
    input  logic              pready,
    input  logic              pslverr
);
  localparam integer READY_LIMIT = 16;

  integer        checks;
  integer        writes;
  integer        reads;
  integer        slverrs;
  integer        idle_max;  // idle cycles between transfers (0: back to back)
  logic          aborted;  // the last transfer was cut by reset
  logic   [31:0] rng_q;

  function automatic logic [31:0] rnd();
    rng_q = rng_q ^ (rng_q << 13);
    rng_q = rng_q ^ (rng_q >> 17);
    rng_q = rng_q ^ (rng_q << 5);
    rnd   = rng_q;
  endfunction

  initial begin : init
    integer seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_q = 32'h2545_F491 ^ seed;
    if (rng_q == 0) rng_q = 32'h1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = 32'd0;
    pstrb = 4'd0;
    pprot = 3'd0;
    checks = 0;
    writes = 0;
    reads = 0;
    slverrs = 0;
    idle_max = 3;
    aborted = 1'b0;
  end

  // One transfer: setup phase from a falling edge, access phase until PREADY at a rising edge.
  // A reset during the transfer ends it (aborted, not recorded).
  task automatic xfer(input logic write, input logic [ADDR_W-1:0] addr, input logic [31:0] wdata,
                      input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    integer idle;
    integer waited;
    logic [31:0] prot_bits;
    idle = (idle_max > 0) ? rnd() % (idle_max + 1) : 0;
    rdata = 32'd0;
    err = 1'b0;
    aborted = 1'b0;
    @(negedge clk);
    while (idle > 0) begin
      psel = 1'b0;
      penable = 1'b0;
      @(negedge clk);
      idle = idle - 1;
    end
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? wdata : rnd();
    pstrb = write ? strb : 4'd0;
    prot_bits = rnd();
    pprot = prot_bits[2:0];
    @(negedge clk);
    penable = 1'b1;
    waited  = 0;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        aborted = 1'b1;
        break;
      end
      if (pready === 1'b1) break;
      if (pready !== 1'b0) $fatal(1, "bea_tb_apb: PREADY is %b", pready);
      waited = waited + 1;
      if (waited > READY_LIMIT) $fatal(1, "bea_tb_apb: no PREADY in %0d cycles", READY_LIMIT);
    end
    if (!aborted) begin
      rdata = prdata;
      err   = pslverr;
      if (^{rdata, err} === 1'bx) $fatal(1, "bea_tb_apb: PRDATA or PSLVERR unknown");
      if (err) slverrs = slverrs + 1;
      if (rec_fd != 0) begin
        if (write) $fdisplay(rec_fd, "W %0d %0h %08h %0d %0d", tb_cycle, addr, wdata, strb, err);
        else $fdisplay(rec_fd, "R %0d %0h %08h %0d", tb_cycle, addr, rdata, err);
      end
      if (write) writes = writes + 1;
      else reads = reads + 1;
      checks = checks + 1;
    end
    #1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // Transfer server: callers post a request and wait for done, so the transfer code exists once.
  logic              req_q;
  logic              req_write;
  logic [ADDR_W-1:0] req_addr;
  logic [      31:0] req_wdata;
  logic [       3:0] req_strb;
  logic [      31:0] rsp_rdata;
  logic              rsp_err;

  initial begin : server
    req_q = 1'b0;
    forever begin
      wait (req_q);
      xfer(req_write, req_addr, req_wdata, req_strb, rsp_rdata, rsp_err);
      req_q = 1'b0;
    end
  end

  task automatic write(input logic [ADDR_W-1:0] addr, input logic [31:0] data,
                       input logic [3:0] strb);
    req_write = 1'b1;
    req_addr = addr;
    req_wdata = data;
    req_strb = strb;
    req_q = 1'b1;
    wait (!req_q);
  endtask

  task automatic read(input logic [ADDR_W-1:0] addr, output logic [31:0] data, output logic err);
    req_write = 1'b0;
    req_addr = addr;
    req_wdata = 32'd0;
    req_strb = 4'd0;
    req_q = 1'b1;
    wait (!req_q);
    data = rsp_rdata;
    err  = rsp_err;
  endtask
endmodule
