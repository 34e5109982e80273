// Bench body of the lockstep comparator's formal twins (included inside the bench module after
// PROPS): the proof's inputs drawn at random within the proof's assumptions, its wiring, the twin.
logic [5:0] lsc_main;
logic [5:0] lsc_shadow;
logic lsc_cmp_en;
logic regs_en;
logic [2:0] regs_gmask;
logic regs_st_start;
logic [23:0] regs_st_bit;
`include "lsc_core.svh"

logic [2:0] sample_diff;
assign sample_diff = {
  own_dly_q[DELAY-1][5:4] != lsc_shadow[5:4],
  own_dly_q[DELAY-1][3:2] != lsc_shadow[3:2],
  own_dly_q[DELAY-1][1:0] != lsc_shadow[1:0]
};

lsc_formal_sva #(
    .PROPS(PROPS),
    .G    (3)
) u_sva (
    .clk        (clk),
    .rsync_rst_n(rsync_rst_n),
    .sample_act (lsc_cmp_en && regs_en),
    .sample_diff(sample_diff),
    .regs_gmask (regs_gmask),
    .err_p_q    (err_p_q),
    .err_n_q    (err_n_q),
    .err_fatal_q(err_fatal_q),
    .err_mis_q  (u_err.err_mis_q),
    .err_fault_q(err_fault_q),
    .st_done_q  (st_done_q),
    .st_fail_q  (st_fail_q)
);

integer starts;
integer mismatches;
always @(negedge clk) begin
  logic [5:0] m;
  m = 6'($urandom);
  lsc_main <= m;
  // the shadow takes the main sample of DELAY edges back (the delay line holds it now)
  if (PROPS == 2) lsc_shadow <= own_dly_q[DELAY-1];
  else lsc_shadow <= own_dly_q[DELAY-1] ^ ((($urandom % 8) == 0) ? 6'($urandom) : 6'd0);
  if (($urandom % 16) == 0) lsc_cmp_en <= ($urandom % 4) != 0;
  if (($urandom % 16) == 0) regs_en <= ($urandom % 4) != 0;
  if (($urandom % 8) == 0) regs_gmask <= 3'($urandom);
  regs_st_start <= 1'b0;
  if (!st_busy_q && !regs_st_start && !start_prev_q && ($urandom % 6) == 0 && rst_n) begin
    regs_st_start <= 1'b1;
    starts = starts + 1;
  end
  if (!st_busy_q && !regs_st_start)
    regs_st_bit <= {7'd0, 1'($urandom), 7'd0, 1'($urandom), 7'd0, 1'($urandom)};
  if (err_p_q) mismatches = mismatches + 1;
  // each cycle out of reset is one evaluation of every twin assertion
  if (rsync_rst_n && chk_on) checks = checks + 1;
end

initial begin
  integer k;
  unit_start("tb_lsc_formal_sva");
  starts = 0;
  mismatches = 0;
  lsc_main = '0;
  lsc_shadow = '0;
  lsc_cmp_en = 1'b1;
  regs_en = 1'b1;
  regs_gmask = '1;
  regs_st_start = 1'b0;
  regs_st_bit = '0;
  // random power-up state: the twin starts once the wiring has seen its reset
  $assertoff(0, u_sva);
  for (k = 0; k < 30; k = k + 1) begin
    rst_n = 1'b0;
    cycles(rand_range(2, 4));
    if (k == 0) $asserton(0, u_sva);
    @(negedge clk);
    rst_n = 1'b1;
    cycles(rand_range(100, 600));
  end
  check(starts > 100, "too few self-tests");
  check(PROPS == 2 || mismatches > 100, "too few mismatches");
  unit_pass("tb_lsc_formal_sva");
end
