// Shared pieces of the lockstep comparator unit benches (included inside the bench module):
// clock, cycle count, watchdog, seed, checks and the pass line.
logic   clk;
logic   rst_n;
integer cycle_n;
integer checks;
integer max_cycles;
integer seed;

initial begin
  clk = 1'b0;
  forever #5 clk = ~clk;
end

logic chk_on;  // the checks start once the design has seen a reset
initial chk_on = 1'b0;
always @(posedge clk) if (!rst_n) chk_on <= 1'b1;

initial cycle_n = 0;
always @(posedge clk) begin
  cycle_n <= cycle_n + 1;
  if (cycle_n > max_cycles) $fatal(1, "%m: watchdog, %0d cycles", cycle_n);
end

function automatic integer rand_range(input integer lo, input integer hi);
  rand_range = (hi <= lo) ? lo : lo + int'($urandom % (hi - lo + 1));
endfunction

task automatic check(input logic ok, input string what);
  if (!chk_on) return;
  if (!ok) $fatal(1, "%m: cycle %0d: %s", cycle_n, what);
  checks = checks + 1;
endtask

task automatic cycles(input integer count);
  repeat (count) @(posedge clk);
endtask

task automatic unit_start(input string name);
  checks = 0;
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
  void'($urandom(seed));
  $display("%s: seed %0d", name, seed);
endtask

task automatic unit_pass(input string name);
  if (checks <= 0) $fatal(1, "%s: no checks ran", name);
  $display("TEST PASSED: %s checks=%0d", name, checks);
  $finish;
endtask
