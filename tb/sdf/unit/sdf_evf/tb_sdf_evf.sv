// Unit test of sdf_evf (sigma-delta front end specification, 6.3 and 10.8): decisions of one
// flag, over, under or neither, at random compare instants and in glitch patterns (bursts of
// over decisions shorter and longer than T), against a reference vote written from 6.3 (the
// last W decisions, none before the start; set at n_over >= T, else clear at n_under >= T, one
// edge after the decision), W 1..32 and T 1..W including W = T = 32 and W = T = 1; bypass passes
// the hysteresis flag in the same cycle; history and flag cleared while not running; reset.
module tb_sdf_evf;
  `include "sdf_defs.vh"

  localparam integer RUN_PHASES = 600;
  localparam integer WATCHDOG_CYCLES = 2000000;

  logic       clk;
  logic       rst_n;
  logic       regs_run;
  logic       regs_vote;
  logic [4:0] regs_w_m1;
  logic [4:0] regs_t_m1;
  logic       cmp_dec_q;
  logic       cmp_over_q;
  logic       cmp_under_q;
  logic       cmp_flag_q;
  logic       evf_flag;

  sdf_evf dut (.*);

  int unsigned seed;
  int unsigned checks;
  int unsigned cycle;
  int unsigned sets;
  int unsigned clears;
  int unsigned rejected;  // over bursts shorter than T that did not set the flag
  int unsigned both_reach;  // decisions where over and under both reached T (set wins)
  int unsigned bypass_checks;

  initial clk = 1'b0;
  always #5 clk = !clk;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: test hung");
  end

  // reference: newest decision at index 0
  bit ref_over[SDF_EVF_W_MAX];
  bit ref_under[SDF_EVF_W_MAX];
  bit ref_flag;
  int burst_len;  // over decisions in a row of the current burst

  task automatic ref_clear();
    for (int i = 0; i < SDF_EVF_W_MAX; i++) begin
      ref_over[i]  = 1'b0;
      ref_under[i] = 1'b0;
    end
    ref_flag = 1'b0;
  endtask

  // the edge: a decision in the cycle before it is taken
  task automatic ref_edge();
    int n_over;
    int n_under;
    int window;
    int thr;
    if (!rst_n || !regs_run) begin
      ref_clear();
      return;
    end
    if (!cmp_dec_q) return;
    for (int i = SDF_EVF_W_MAX - 1; i > 0; i--) begin
      ref_over[i]  = ref_over[i-1];
      ref_under[i] = ref_under[i-1];
    end
    ref_over[0] = cmp_over_q;
    ref_under[0] = cmp_under_q;
    window = int'(regs_w_m1) + 1;
    thr = int'(regs_t_m1) + 1;
    n_over = 0;
    n_under = 0;
    for (int i = 0; i < window; i++) begin
      n_over += ref_over[i];
      n_under += ref_under[i];
    end
    if (n_over >= thr && n_under >= thr) both_reach++;
    if (n_over >= thr) begin
      if (!ref_flag) sets++;
      ref_flag = 1'b1;
    end else if (n_under >= thr) begin
      if (ref_flag) clears++;
      ref_flag = 1'b0;
    end
  endtask

  // Decisions of the next cycle: mode 0 random, 1 glitches (short over bursts among unders),
  // 2 long runs.
  int pattern;
  int gap;
  task automatic drive();
    cmp_dec_q   = 1'b0;
    cmp_over_q  = 1'($urandom);  // held without meaning between decisions
    cmp_under_q = 1'($urandom);
    if (gap > 0) begin
      gap--;
      return;
    end
    gap = $urandom_range(4) == 0 ? $urandom_range(12) : $urandom_range(1);
    cmp_dec_q = 1'b1;
    case (pattern)
      0: begin
        case ($urandom_range(
            2
        ))
          0: {cmp_over_q, cmp_under_q} = 2'b10;
          1: {cmp_over_q, cmp_under_q} = 2'b01;
          default: {cmp_over_q, cmp_under_q} = 2'b00;
        endcase
      end
      1: begin
        if (burst_len > 0) begin
          {cmp_over_q, cmp_under_q} = 2'b10;
          burst_len--;
        end else if ($urandom_range(9) == 0) begin
          burst_len = $urandom_range(int'(regs_t_m1) + 1);  // up to T
          {cmp_over_q, cmp_under_q} = 2'b10;
          burst_len--;
        end else begin
          {cmp_over_q, cmp_under_q} = $urandom_range(3) == 0 ? 2'b00 : 2'b01;
        end
      end
      default: begin
        if (burst_len == 0) burst_len = -int'($urandom_range(80, 1));
        if (burst_len < 0) begin
          {cmp_over_q, cmp_under_q} = 2'b10;
          burst_len++;
          if (burst_len == 0) burst_len = $urandom_range(80, 1);
        end else begin
          {cmp_over_q, cmp_under_q} = 2'b01;
          burst_len--;
          if (burst_len == 0) burst_len = -int'($urandom_range(80, 1));
        end
      end
    endcase
  endtask

  task automatic step();
    @(posedge clk);
    ref_edge();  // the inputs of the cycle before this edge
    #1;
    // the flop after the edge
    if (regs_vote && evf_flag !== ref_flag)
      $fatal(
          1,
          "cycle %0d: vote flag %b, reference %b (W %0d T %0d)",
          cycle,
          evf_flag,
          ref_flag,
          regs_w_m1 + 1,
          regs_t_m1 + 1
      );
    checks++;
    drive();
    cmp_flag_q = ($urandom_range(1) == 1);
    #1;
    if (!regs_vote) begin
      if (evf_flag !== cmp_flag_q)
        $fatal(1, "cycle %0d: bypass flag %b, hysteresis flag %b", cycle, evf_flag, cmp_flag_q);
      bypass_checks++;
    end
    @(negedge clk);
  endtask

  initial begin
    int window;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    checks = 0;
    sets = 0;
    clears = 0;
    rejected = 0;
    both_reach = 0;
    bypass_checks = 0;
    cycle = 0;
    gap = 0;
    burst_len = 0;
    pattern = 0;
    rst_n = 1'b0;
    regs_run = 1'b0;
    regs_vote = 1'b1;
    regs_w_m1 = 5'd0;
    regs_t_m1 = 5'd0;
    cmp_dec_q = 1'b0;
    cmp_over_q = 1'b0;
    cmp_under_q = 1'b0;
    cmp_flag_q = 1'b0;
    ref_clear();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    for (int phase = 0; phase < RUN_PHASES; phase++) begin
      // stopped: new settings (EVF is locked while the channel runs)
      regs_run = 1'b0;
      repeat ($urandom_range(3, 1)) step();
      case (phase % 6)
        0: window = 32;
        1: window = 1;
        default: window = $urandom_range(32, 1);
      endcase
      regs_w_m1 = 5'(window - 1);
      case ($urandom_range(
          4
      ))
        0: regs_t_m1 = 5'(window - 1);
        1: regs_t_m1 = 5'd0;
        default: regs_t_m1 = 5'($urandom_range(window - 1));
      endcase
      regs_vote = $urandom_range(5) != 0;
      pattern   = $urandom_range(2);
      burst_len = 0;
      regs_run  = 1'b1;
      repeat ($urandom_range(600, 50)) step();
      if ($urandom_range(49) == 0) begin
        rst_n = 1'b0;
        repeat (2) step();
        rst_n = 1'b1;
      end
    end
    if (sets < 500 || clears < 500 || both_reach == 0 || bypass_checks < 1000)
      $fatal(
          1,
          "too little activity: %0d sets, %0d clears, %0d set-wins, %0d bypass",
          sets,
          clears,
          both_reach,
          bypass_checks
      );
    $display("TEST PASSED: sdf_evf checks=%0d sets=%0d clears=%0d set_wins=%0d bypass=%0d", checks,
             sets, clears, both_reach, bypass_checks);
    $finish;
  end

endmodule
