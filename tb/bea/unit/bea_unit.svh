// Shared pieces of the bea unit benches (included inside each bench module): 80 MHz clock,
// cycle count, xorshift random numbers from +seed, a check counter, a cycle watchdog and the
// pass line. Expected values come from each bench's own reference, written from the
// band-energy alarm specification.
logic clk;
logic rst_n;
integer tb_cycle;
integer checks;
integer max_cycles;
logic [31:0] rng_q;

initial begin
  integer seed;
  clk = 1'b0;
  tb_cycle = 0;
  checks = 0;
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  rng_q = 32'h9E37_79B9 ^ seed;
  if (rng_q == 0) rng_q = 32'h1;
  if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
  forever #6.25 clk = ~clk;
end

always @(posedge clk) begin
  tb_cycle <= tb_cycle + 1;
  if (tb_cycle > max_cycles) $fatal(1, "unit watchdog: no end after %0d cycles", max_cycles);
end

function automatic logic [31:0] rnd();
  rng_q = rng_q ^ (rng_q << 13);
  rng_q = rng_q ^ (rng_q >> 17);
  rng_q = rng_q ^ (rng_q << 5);
  rnd   = rng_q;
endfunction

function automatic integer rnd_range(input integer lo, input integer hi);
  rnd_range = (hi <= lo) ? lo : lo + int'(rnd() % (hi - lo + 1));
endfunction

task automatic check(input logic ok, input string what);
  if (ok !== 1'b1) $fatal(1, "check failed at cycle %0d: %s", tb_cycle, what);
  checks = checks + 1;
endtask

task automatic pass(input string name);
  if (checks < 50) $fatal(1, "%s: only %0d checks ran", name, checks);
  $display("TEST PASSED: %s checks=%0d", name, checks);
  $finish;
endtask
