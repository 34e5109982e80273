// Unit test of sdf_mdec (sigma-delta front end specification, 4.3 and 10.3): Manchester lines of
// random bit periods P = 8..255, modulators off the nominal rate within the tolerance of 4.3,
// both conventions, sampling jitter, skipped mid-bit transitions, glitches, the line held, EN
// toggled and other clock modes; each EN interval's decoded bits (s_k, value) and decode errors
// t_e are compared, edge by edge, with a reference decoder written from the rules of 4.3.
module tb_sdf_mdec;
  `include "sdf_defs.vh"

  localparam integer RUN_INTERVALS = 120;
  localparam integer WATCHDOG_CYCLES = 3000000;
  localparam integer MAX_EV = 20000;

  logic       clk;
  logic       rst_n;
  logic       regs_en;
  logic [1:0] regs_mode;
  logic       regs_ckpol;
  logic [7:0] regs_mper;
  logic       sync_mdat_q;
  logic       mdec_take_q;
  logic       mdec_bit_q;
  logic       mdec_err_q;

  sdf_mdec dut (.*);

  int unsigned seed;
  int unsigned checks;
  int unsigned bits_total;
  int unsigned errors_total;
  int edge_no;

  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) if (edge_no > WATCHDOG_CYCLES) $fatal(1, "watchdog: test hung");

  // ------------------------------------------------------------ line (first-flop values)
  // The first flop's value at each edge comes from a continuous Manchester waveform: bit period
  // bit_ps, phase, a convention, skips and glitches; the unit sees it one edge later.
  real         line_bit_ps;
  real         line_phase_ps;
  logic        line_one_rises;
  logic        line_hold;  // line constant
  int          skip_pct;
  int          glitch_pct;
  logic        ff_prev;
  logic        ff_now;
  logic [31:0] line_seed_q;

  function automatic logic line_bit(input longint index);
    logic [31:0] h;
    h = 32'(index) * 32'h9E37_79B1 ^ line_seed_q;
    h = h ^ (h >> 15);
    h = h * 32'h85EB_CA6B;
    line_bit = h[13];
  endfunction

  function automatic logic line_skip(input longint index);
    logic [31:0] h;
    h = 32'(index) * 32'hC2B2_AE35 ^ line_seed_q;
    h = h ^ (h >> 13);
    line_skip = (h % 1000) < skip_pct * 10;
  endfunction

  logic line_held_level;
  function automatic logic line_level(input real t_ps);
    real    pos;
    longint index;
    logic   first;
    pos = (t_ps - line_phase_ps) / line_bit_ps;
    if (pos < 0.0) return 1'b0;
    index = longint'($floor(pos));
    first = line_one_rises ? !line_bit(index) : line_bit(index);
    if (pos - real'(index) < 0.5 || line_skip(index)) return first;
    return !first;
  endfunction

  // ------------------------------------------------------------ reference decoder (4.3)
  int tr_t[MAX_EV];  // transitions of the interval: first-flop edge, level
  logic tr_v[MAX_EV];
  int n_tr;
  int dut_take_e[MAX_EV];  // DUT events: edge after which the output is high
  logic dut_take_b[MAX_EV];
  int n_take;
  int dut_err_e[MAX_EV];
  int n_err;
  int ref_bit_t[MAX_EV];
  logic ref_bit_v[MAX_EV];
  int n_rbit;
  int ref_err_t[MAX_EV];
  int n_rerr;

  task automatic reference(input int w, input int stop, input int period, input logic ckpol);
    int lo;
    int hi;
    int err_ofs;
    bit locked;
    bit have_q;
    int r;
    int q;
    int t;
    n_rbit = 0;
    n_rerr = 0;
    lo = 3 * period;
    hi = 5 * period;
    err_ofs = (5 * period) / 4 + 1;
    locked = 0;
    have_q = 0;
    r = 0;
    q = 0;
    for (int i = 0; i < n_tr; i++) begin
      t = tr_t[i];
      if (t < w - 1 || t > stop - 2) continue;
      if (locked && t >= r + err_ofs) begin
        ref_err_t[n_rerr++] = r + err_ofs;
        locked = 0;
        if (t == r + err_ofs) begin
          q = t;
          have_q = 1;
          continue;
        end
      end
      if (locked) begin
        if (lo <= 4 * (t - r) && 4 * (t - r) <= hi) begin
          ref_bit_t[n_rbit] = t;
          ref_bit_v[n_rbit++] = tr_v[i] ^ ckpol;
          r = t;
        end
        q = t;
        have_q = 1;
        continue;
      end
      if (have_q && lo <= 4 * (t - q) && 4 * (t - q) <= hi) begin
        ref_bit_t[n_rbit] = t;
        ref_bit_v[n_rbit++] = tr_v[i] ^ ckpol;
        locked = 1;
        r = t;
      end
      q = t;
      have_q = 1;
    end
    if (locked && r + err_ofs <= stop) ref_err_t[n_rerr++] = r + err_ofs;
  endtask

  // Compares an interval's DUT events with the reference: bits at s_k + 2, errors at t_e + 2.
  task automatic compare(input int w, input int stop, input int period, input logic ckpol);
    reference(w, stop, period, ckpol);
    if (n_take != n_rbit || n_err != n_rerr) begin
      for (int i = 0; i < n_take || i < n_rbit; i++)
      $display(
          "  bit %0d: design edge %0d, reference s_k + 2 = %0d",
          i,
          i < n_take ? dut_take_e[i] : -1,
          i < n_rbit ? ref_bit_t[i] + 2 : -1
      );
      for (int i = 0; i < n_err || i < n_rerr; i++)
      $display(
          "  error %0d: design edge %0d, reference t_e + 2 = %0d",
          i,
          i < n_err ? dut_err_e[i] : -1,
          i < n_rerr ? ref_err_t[i] + 2 : -1
      );
      for (int i = 0; i < n_tr && i < 12; i++) $display("  transition %0d at %0d", i, tr_t[i]);
    end
    if (n_take != n_rbit)
      $fatal(
          1,
          "interval %0d..%0d (P %0d): %0d bits decoded, reference %0d",
          w,
          stop,
          period,
          n_take,
          n_rbit
      );
    for (int i = 0; i < n_rbit; i++) begin
      if (dut_take_e[i] != ref_bit_t[i] + 2 || dut_take_b[i] != ref_bit_v[i])
        $fatal(
            1,
            "interval %0d..%0d (P %0d): bit %0d at edge %0d value %b, reference %0d %b",
            w,
            stop,
            period,
            i,
            dut_take_e[i],
            dut_take_b[i],
            ref_bit_t[i] + 2,
            ref_bit_v[i]
        );
      checks++;
    end
    if (n_err != n_rerr)
      $fatal(
          1,
          "interval %0d..%0d (P %0d): %0d decode errors, reference %0d",
          w,
          stop,
          period,
          n_err,
          n_rerr
      );
    for (int i = 0; i < n_rerr; i++) begin
      if (dut_err_e[i] != ref_err_t[i] + 2)
        $fatal(
            1,
            "interval %0d..%0d (P %0d): error %0d at edge %0d, reference %0d",
            w,
            stop,
            period,
            i,
            dut_err_e[i],
            ref_err_t[i] + 2
        );
      checks++;
    end
    bits_total += n_rbit;
    errors_total += n_rerr;
  endtask

  // ------------------------------------------------------------ cycle
  // After edge edge_no: the unit shows the first-flop value of edge_no - 1; outputs sampled.
  logic collecting;
  int hist_t[2];  // the last two transitions, for the ones at w - 1 and w
  logic hist_v[2];
  task automatic step();
    real t_ps;
    @(posedge clk);
    edge_no++;
    #1;
    t_ps = real'(edge_no) * 12500.0 + real'($urandom_range(4000)) - 2000.0;
    ff_prev = ff_now;
    ff_now = line_hold ? line_held_level : line_level(t_ps);
    if (glitch_pct > 0 && $urandom_range(999) < glitch_pct) ff_now = !ff_now;
    if (ff_now != ff_prev) begin
      hist_t[1] = hist_t[0];
      hist_v[1] = hist_v[0];
      hist_t[0] = edge_no;
      hist_v[0] = ff_now;
      if (collecting && n_tr < MAX_EV) begin
        tr_t[n_tr]   = edge_no;
        tr_v[n_tr++] = ff_now;
      end
    end
    sync_mdat_q = ff_prev;  // first flop of edge_no - 1, after the second flop
    // outputs after this edge (flops)
    if (mdec_take_q === 1'b1) begin
      if (!collecting)
        $fatal(1, "edge %0d: a bit decoded outside Manchester mode with EN", edge_no);
      dut_take_e[n_take]   = edge_no;
      dut_take_b[n_take++] = mdec_bit_q;
    end
    if (mdec_err_q === 1'b1) begin
      if (!collecting)
        $fatal(1, "edge %0d: a decode error outside Manchester mode with EN", edge_no);
      dut_err_e[n_err++] = edge_no;
    end
    if ($isunknown({mdec_take_q, mdec_err_q})) $fatal(1, "edge %0d: outputs unknown", edge_no);
    checks++;
  endtask

  task automatic new_line(input int period);
    real nominal;
    real rel;
    nominal = real'(period) * 12500.0;
    // within the tolerance of 4.3: P' in 7..9 at P = 8, +-15 % for P >= 32, between
    if (period < 16) rel = (real'($urandom_range(100)) - 50.0) / 50.0 * 0.5 / real'(period);
    else rel = (real'($urandom_range(100)) - 50.0) / 50.0 * (period >= 32 ? 0.15 : 0.08);
    line_bit_ps = nominal * (1.0 + rel);
    line_phase_ps = real'(edge_no) * 12500.0 + real'($urandom_range(200000));
    line_one_rises = $urandom_range(1);
    line_seed_q = $urandom;
    skip_pct = ($urandom_range(3) == 0) ? $urandom_range(5) : 0;
    glitch_pct = ($urandom_range(5) == 0) ? 1 : 0;
    line_hold = 1'b0;
  endtask

  initial begin
    int   period;
    int   w;
    int   stop;
    int   len;
    logic ckpol;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    checks = 0;
    bits_total = 0;
    errors_total = 0;
    edge_no = 0;
    collecting = 1'b0;
    rst_n = 1'b0;
    regs_en = 1'b0;
    regs_mode = SDF_MODE_MAN;
    regs_ckpol = 1'b0;
    regs_mper = 8'd8;
    sync_mdat_q = 1'b0;
    ff_now = 1'b0;
    ff_prev = 1'b0;
    line_held_level = 1'b0;
    hist_t[0] = -10;
    hist_t[1] = -10;
    new_line(8);
    repeat (3) step();
    rst_n = 1'b1;
    for (int k = 0; k < RUN_INTERVALS; k++) begin
      case ($urandom_range(
          5
      ))
        0: period = 8;
        1: period = 8 + $urandom_range(8);
        2: period = 255;
        default: period = 8 + $urandom_range(247);
      endcase
      ckpol = $urandom_range(1);
      new_line(period);
      line_one_rises = !ckpol;  // the modulator sends the convention the channel expects
      if ($urandom_range(7) == 0) line_one_rises = ckpol;  // the wrong one: decoded inverted
      regs_mper  = 8'(period);
      regs_ckpol = ckpol;
      // stopped, maybe in another clock mode: nothing decoded
      regs_mode  = ($urandom_range(3) == 0) ? 2'($urandom_range(1)) : SDF_MODE_MAN;
      repeat ($urandom_range(3 * period, 20)) step();
      regs_mode = SDF_MODE_MAN;
      step();
      // EN written at edge w: the unit sees it from the cycle after w
      n_tr = 0;
      n_take = 0;
      n_err = 0;
      collecting = 1'b1;
      w = edge_no;
      for (int h = 1; h >= 0; h--) begin
        if (hist_t[h] >= w - 1) begin
          tr_t[n_tr]   = hist_t[h];
          tr_v[n_tr++] = hist_v[h];
        end
      end
      regs_en = 1'b1;
      len = period * ($urandom_range(60) + 20);
      for (int i = 0; i < len; i++) begin
        if (i == len / 2 && $urandom_range(4) == 0) begin
          line_held_level = ff_now;
          line_hold = 1'b1;  // the line goes quiet for a while
        end
        if (i == len / 2 + 4 * period) line_hold = 1'b0;
        step();
      end
      // EN written 0 at edge stop; outputs of the last edges drain
      stop = edge_no;
      regs_en = 1'b0;
      repeat (4) step();
      collecting = 1'b0;
      compare(w, stop, period, ckpol);
      if (k % 40 == 39) begin
        rst_n = 1'b0;
        repeat (2) step();
        rst_n = 1'b1;
      end
    end
    if (bits_total < 4000 || errors_total < 30)
      $fatal(1, "too little activity: %0d bits, %0d decode errors", bits_total, errors_total);
    $display("TEST PASSED: sdf_mdec checks=%0d bits=%0d errors=%0d", checks, bits_total,
             errors_total);
    $finish;
  end

endmodule
