// APB4 master of the lockstep comparator benches: one transfer at a time, random idle cycles
// or back-to-back transfers, random PPROT, and a time-out on PREADY (a hung slave fails the
// test). Checks what the master can decide alone: PSLVERR and PRDATA are looked at only in the
// access phase with PREADY high. On request a transfer is broken after its setup phase (bad
// input): PSEL falls while PENABLE rises, and the transfer returns with no answer.
`timescale 1ns / 1ps
module lsc_tb_apb #(
    parameter integer ADDR_W = 12,
    parameter integer PREADY_TIMEOUT = 16
) (
    input  logic              clk,
    input  logic              rst_n,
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
  integer idle_max;  // idle cycles drawn in 0..idle_max before a transfer
  logic b2b_next;  // set by the caller: the next transfer follows this one without idle cycle
  logic idle_noise;  // drive junk on PENABLE, PWRITE, PADDR, PWDATA, PSTRB between transfers
  logic drop_next;  // set by the caller: the next transfer drops PSEL after its setup phase
  integer dropped;
  logic held;  // a back-to-back transfer ended at the last rising edge
  logic claim;  // the next transfer has taken the bus
  integer transfers;
  integer slverrs;
  logic [31:0] rng_q;

  function automatic integer draw(input integer span);
    rng_q = rng_q ^ (rng_q << 13);
    rng_q = rng_q ^ (rng_q >> 17);
    rng_q = rng_q ^ (rng_q << 5);
    draw  = (span <= 0) ? 0 : int'(rng_q % span);
  endfunction

  task automatic reseed(input integer seed);
    rng_q = 32'h6A09_E667 ^ seed;
    if (rng_q == 32'd0) rng_q = 32'd1;
  endtask

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = 32'd0;
    pstrb = 4'd0;
    pprot = 3'd0;
    idle_max = 2;
    b2b_next = 1'b0;
    held = 1'b0;
    claim = 1'b0;
    idle_noise = 1'b0;
    drop_next = 1'b0;
    dropped = 0;
    transfers = 0;
    slverrs = 0;
    reseed(1);
  end

  // One transfer: setup phase, access phase until PREADY. Drives on the falling edge so that
  // the slave samples stable values on the rising one.
  task automatic transfer(input logic is_write, input logic [ADDR_W-1:0] addr,
                          input logic [31:0] wdata, input logic [3:0] strb,
                          output logic [31:0] rdata, output logic err);
    integer waited;
    integer idle;
    logic   keep;
    logic   drop;
    keep = b2b_next;
    b2b_next = 1'b0;
    drop = drop_next;
    drop_next = 1'b0;
    if (held) begin
      // right behind a back-to-back transfer: its setup phase at the next falling edge
      claim = 1'b1;
      @(negedge clk);
      claim = 1'b0;
      held  = 1'b0;
    end else begin
      idle = draw(idle_max + 1);
      repeat (idle) begin
        @(negedge clk);
        // bad input on request: PENABLE and the other signals moving while PSEL is low
        if (idle_noise) begin
          penable = 1'(draw(2));
          pwrite  = 1'(draw(2));
          // mostly the registers' own addresses, so that an access taken by mistake shows
          paddr   = (draw(4) == 0) ? ADDR_W'(draw(1 << ADDR_W)) : ADDR_W'(4 * draw(24));
          pwdata  = 32'(draw(1 << 30));
          pstrb   = 4'(draw(16));
        end
      end
      @(negedge clk);
    end
    psel = 1'b1;
    penable = 1'b0;
    pwrite = is_write;
    paddr = addr;
    pwdata = is_write ? wdata : 32'(draw(1 << 30));
    pstrb = is_write ? strb : 4'd0;
    pprot = 3'(draw(8));
    @(negedge clk);
    if (drop) begin
      // broken transfer: no access phase follows the setup phase
      psel = 1'b0;
      penable = 1'b1;
      @(negedge clk);
      penable = 1'b0;
      pwrite = 1'b0;
      pstrb = 4'd0;
      rdata = 32'd0;
      err = 1'b0;
      dropped = dropped + 1;
      held = 1'b0;
      return;
    end
    penable = 1'b1;
    waited  = 0;
    @(posedge clk);
    while (!pready) begin
      waited = waited + 1;
      if (waited > PREADY_TIMEOUT) $fatal(1, "lsc_tb_apb: PREADY low for %0d cycles", waited);
      @(posedge clk);
    end
    rdata = prdata;
    err = pslverr;
    transfers = transfers + 1;
    if (err) slverrs = slverrs + 1;
    if (keep) begin
      // the next transfer, called at once, takes the bus at the falling edge
      held = 1'b1;
    end else begin
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
      pwrite = 1'b0;
      pstrb = 4'd0;
    end
  endtask


  // A back-to-back transfer that no call follows: the bus goes idle at the falling edge.
  always @(negedge clk) begin
    if (held && !claim) begin
      held = 1'b0;
      psel = 1'b0;
      penable = 1'b0;
      pwrite = 1'b0;
      pstrb = 4'd0;
    end
  end

  task automatic write(input logic [ADDR_W-1:0] addr, input logic [31:0] wdata, output logic err);
    logic [31:0] unused_rdata;
    transfer(1'b1, addr, wdata, 4'hF, unused_rdata, err);
  endtask

  task automatic read(input logic [ADDR_W-1:0] addr, output logic [31:0] rdata, output logic err);
    transfer(1'b0, addr, 32'd0, 4'h0, rdata, err);
  endtask

endmodule
