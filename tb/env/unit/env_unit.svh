// Envelope demodulator unit benches: shared clock, reset, seed, cycle watchdog and check macro.
// Included inside each bench module (tb_env_<unit>); every bench ends through finish_test.
logic clk = 1'b0;
logic rst_n = 1'b0;
always #6.25 clk = ~clk;
integer seed = 1;
integer checks = 0;
integer errors = 0;
integer cycle_n = 0;
integer max_cycles = 200000;
always @(posedge clk) begin
  cycle_n <= cycle_n + 1;
  if (cycle_n > max_cycles) begin
    $display("WATCHDOG: %0d cycles", cycle_n);
    $fatal(1, "TEST FAILED (watchdog)");
  end
end
initial begin
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
end
function automatic integer urand(input integer n);
  urand = $unsigned($random(seed)) % n;
endfunction
task automatic check(input bit ok, input string what);
  checks = checks + 1;
  if (!ok) begin
    errors = errors + 1;
    if (errors <= 12) $display("ERROR at cycle %0d: %s", cycle_n, what);
  end
endtask
task automatic finish_test(input string name);
  if (errors == 0 && checks > 0) $display("TEST PASSED %s checks=%0d", name, checks);
  else $fatal(1, "TEST FAILED %s errors=%0d checks=%0d", name, errors, checks);
  $finish;
endtask
