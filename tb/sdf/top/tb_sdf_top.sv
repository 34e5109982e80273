// Top-level bench of sdf_top: eight replaying modulators in internal or external clock mode,
// an APB4 master with its register model, a stream sink with back-pressure, sync, clock-loss,
// stuck-data and reset injection; a line record (+record=FILE) for model/sdf/sdf_check.py.
// +test=NAME names the run, +scen=NAME (default: the test's name) selects the scenario;
// +sdf_meta switches on the synchronizer's metastability model (4.4), and the recorders then
// read the first synchronizer flop instead of the bench's copy of the pins.
`timescale 1ns / 1ps
module tb_sdf_top;
  `include "sdf_defs.vh"

  localparam real CLK_HALF_NS = 6.25;  // 80 MHz
  localparam integer CLK_PS = 12500;
  localparam integer RDY_ALWAYS = 0;
  localparam integer RDY_RANDOM = 1;
  localparam integer RDY_3IN4 = 2;
  localparam integer RDY_STALL = 3;

  // ------------------------------------------------------------ clock, edge count
  logic clk;
  logic rst_n;
  logic armed;  // the power-on reset has been asserted
  logic [31:0] tb_edge;  // rising clk edges so far

  initial begin
    clk = 1'b0;
    tb_edge = 32'd0;
    forever #(CLK_HALF_NS) clk = ~clk;
  end

  always @(posedge clk) tb_edge <= tb_edge + 32'd1;

  // ------------------------------------------------------------ pins
  logic [7:0] sdf_mdat;
  logic [7:0] sdf_mclk_in;
  logic sdf_mclk_out;
  logic sdf_sync_in;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic sdf_out_valid;
  logic sdf_out_ready;
  logic [15:0] sdf_out_data;
  logic [2:0] sdf_out_chan;
  logic [2:0] sdf_out_flags;
  logic sdf_irq;

  sdf_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .sdf_mdat     (sdf_mdat),
      .sdf_mclk_in  (sdf_mclk_in),
      .sdf_mclk_out (sdf_mclk_out),
      .sdf_sync_in  (sdf_sync_in),
      .PSEL         (psel),
      .PENABLE      (penable),
      .PWRITE       (pwrite),
      .PADDR        (paddr),
      .PWDATA       (pwdata),
      .PSTRB        (pstrb),
      .PPROT        (pprot),
      .PRDATA       (prdata),
      .PREADY       (pready),
      .PSLVERR      (pslverr),
      .sdf_out_valid(sdf_out_valid),
      .sdf_out_ready(sdf_out_ready),
      .sdf_out_data (sdf_out_data),
      .sdf_out_chan (sdf_out_chan),
      .sdf_out_flags(sdf_out_flags),
      .sdf_irq      (sdf_irq)
  );

  // ------------------------------------------------------------ environment
  logic [31:0] rec_fd;
  logic [7:0] cfg_mode;
  logic [7:0] cfg_man;
  logic [7:0] cfg_ckpol;
  logic [55:0] cfg_sdly;
  logic [5:0] cfg_mclk_div;
  logic [7:0] cfg_en;
  integer sink_pops;
  integer sink_presents;
  integer sink_idle;

  // per-channel modulator settings
  logic src_ext[0:7];
  logic src_fall[0:7];
  logic [31:0] src_hi_ps[0:7];
  logic [31:0] src_lo_ps[0:7];
  logic [31:0] src_hold_ps[0:7];
  logic [31:0] src_iso_ps[0:7];
  logic src_clk_hold[0:7];
  logic src_stuck_en[0:7];
  logic src_stuck_val[0:7];
  logic src_manch[0:7];
  logic [31:0] src_manch_bit_ps[0:7];
  logic src_manch_rise[0:7];
  logic src_manch_skip[0:7];
  logic src_manch_skipped[0:7];

  sdf_tb_apb u_apb (
      .clk         (clk),
      .rst_n       (rst_n),
      .tb_edge     (tb_edge),
      .rec_fd      (rec_fd),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .paddr       (paddr),
      .pwdata      (pwdata),
      .pstrb       (pstrb),
      .pprot       (pprot),
      .prdata      (prdata),
      .pready      (pready),
      .pslverr     (pslverr),
      .cfg_mode    (cfg_mode),
      .cfg_man     (cfg_man),
      .cfg_ckpol   (cfg_ckpol),
      .cfg_sdly    (cfg_sdly),
      .cfg_mclk_div(cfg_mclk_div),
      .cfg_en      (cfg_en)
  );

  // ------------------------------------------------------------ first synchronizer flop
  // The bench's copy of the pins as the first flop takes them at each edge, and the design's
  // first flop; the recorders read one of them at the next edge (the value taken at the
  // previous one). With the model off the two must agree; with it on the design's first flop
  // may lag the pins by one edge, never more (4.4).
  logic meta_on;
  logic [16:0] pins_ff_q;
  logic [16:0] pins_ff_prev_q;
  logic [16:0] ff_pins;
  integer meta_holds;
  integer meta_checks;
  integer ff_settle;
  initial begin
    meta_on = $test$plusargs("sdf_meta");
    pins_ff_q = 17'd0;
    pins_ff_prev_q = 17'd0;
    meta_holds = 0;
    meta_checks = 0;
    ff_settle = 0;
  end
  always @(posedge clk) begin
    pins_ff_q <= {sdf_sync_in, sdf_mclk_in, sdf_mdat};
    pins_ff_prev_q <= pins_ff_q;
  end
  assign ff_pins = meta_on ? u_dut.u_sync.sync_meta_q : pins_ff_q;

  always @(posedge clk) begin : meta_check
    integer bit_i;
    logic [16:0] ff_design;
    ff_design = u_dut.u_sync.sync_meta_q;
    if (!(armed && rst_n)) ff_settle = 0;
    else if (ff_settle < 4) ff_settle = ff_settle + 1;
    else begin
      for (bit_i = 0; bit_i < 17; bit_i = bit_i + 1) begin
        if (ff_design[bit_i] !== pins_ff_q[bit_i]) begin
          if (!meta_on || ff_design[bit_i] !== pins_ff_prev_q[bit_i])
            $fatal(
                1,
                "tb_sdf_top: first synchronizer flop bit %0d is %b, the pin was %b, %b",
                bit_i,
                ff_design[bit_i],
                pins_ff_q[bit_i],
                pins_ff_prev_q[bit_i]
            );
          meta_holds = meta_holds + 1;
        end
      end
      meta_checks = meta_checks + 1;
    end
  end

  genvar gc;
  generate
    for (gc = 0; gc < 8; gc = gc + 1) begin : g_ch
      sdf_tb_src #(
          .CHANNEL (gc),
          .PHASE_PS(1001 + 1554 * gc)
      ) u_src (
          .mclk_out      (sdf_mclk_out),
          .ext_mode      (src_ext[gc]),
          .fall_active   (src_fall[gc]),
          .hi_ps         (src_hi_ps[gc]),
          .lo_ps         (src_lo_ps[gc]),
          .hold_ps       (src_hold_ps[gc]),
          .iso_ps        (src_iso_ps[gc]),
          .clk_hold      (src_clk_hold[gc]),
          .stuck_en      (src_stuck_en[gc]),
          .stuck_val     (src_stuck_val[gc]),
          .manch_mode    (src_manch[gc]),
          .manch_bit_ps  (src_manch_bit_ps[gc]),
          .manch_one_rise(src_manch_rise[gc]),
          .manch_skip    (src_manch_skip[gc]),
          .manch_skipped (src_manch_skipped[gc]),
          .mdat          (sdf_mdat[gc]),
          .mclk_in       (sdf_mclk_in[gc])
      );
      sdf_tb_cap #(
          .CHANNEL(gc)
      ) u_cap (
          .clk     (clk),
          .armed   (armed && rst_n),
          .tb_edge (tb_edge),
          .rec_fd  (rec_fd),
          .ff_mdat (ff_pins[gc]),
          .ff_mclk (ff_pins[8+gc]),
          .mclk_out(sdf_mclk_out),
          .ext_mode(cfg_mode[gc]),
          .man_mode(cfg_man[gc]),
          .ckpol   (cfg_ckpol[gc]),
          .sdly    (cfg_sdly[7*gc+:7]),
          .mclk_div(cfg_mclk_div)
      );
    end
  endgenerate

  sdf_tb_sink u_sink (
      .clk        (clk),
      .rst_n      (rst_n),
      .armed      (armed),
      .tb_edge    (tb_edge),
      .rec_fd     (rec_fd),
      .valid      (sdf_out_valid),
      .ready      (sdf_out_ready),
      .data       (sdf_out_data),
      .chan       (sdf_out_chan),
      .flags      (sdf_out_flags),
      .pops       (sink_pops),
      .presents   (sink_presents),
      .idle_cycles(sink_idle)
  );

  // ------------------------------------------------------------ test parameters
  string test_name;
  string scen_name;
  string rec_path;
  integer seed;
  integer max_cycles;
  integer checks;
  integer ready_mode;
  integer ready_pct;
  integer traffic_pct;
  logic irq_writes;
  logic [31:0] rng_q;
  logic [31:0] rdy_rng_q;
  integer resets;

  function automatic logic [31:0] xorshift(input logic [31:0] state);
    logic [31:0] value;
    value = state ^ (state << 13);
    value = value ^ (value >> 17);
    xorshift = value ^ (value << 5);
  endfunction

  function automatic logic [31:0] rnd();
    rng_q = xorshift(rng_q);
    rnd   = rng_q;
  endfunction

  function automatic integer rand_range(input integer lo, input integer hi);
    if (hi <= lo) rand_range = lo;
    else rand_range = lo + (rnd() % (hi - lo + 1));
  endfunction

  function automatic integer arg_int(input string name, input integer def);
    integer value;
    if (!$value$plusargs({name, "=%d"}, value)) value = def;
    arg_int = value;
  endfunction

  task automatic check(input logic ok, input string what);
    if (!ok) $fatal(1, "tb_sdf_top: %s (edge %0d)", what, tb_edge);
    checks = checks + 1;
  endtask

  // watchdog: a hung test fails
  always @(posedge clk) begin
    if (tb_edge > max_cycles) $fatal(1, "tb_sdf_top: watchdog, %0d cycles", tb_edge);
  end

  // ------------------------------------------------------------ sink back-pressure
  always @(negedge clk) begin
    if (armed) rdy_rng_q = xorshift(rdy_rng_q);
    case (ready_mode)
      RDY_RANDOM: sdf_out_ready <= (rdy_rng_q % 100) < ready_pct;
      RDY_3IN4:   sdf_out_ready <= (tb_edge % 4) != 3;
      RDY_STALL:  sdf_out_ready <= 1'b0;
      default:    sdf_out_ready <= 1'b1;
    endcase
  end

  // ------------------------------------------------------------ monitors
  // Values after edge tb_edge; recorded only out of reset (reset clears them silently).
  logic irq_q;
  logic mclk_q;
  logic [7:0] live_q[0:3];
  logic sync_pin_q;

  always @(negedge clk) begin : monitors
    integer ch;
    logic [7:0] probe[0:3];
    probe[0] = u_dut.evf_hi;  // live flags after the event filters (6.3)
    probe[1] = u_dut.evf_lo;
    probe[2] = u_dut.sup_loss_q;
    probe[3] = u_dut.sup_stuck_q;
    if (armed && rst_n) begin
      if (sdf_mclk_out !== mclk_q) begin
        if (sdf_mclk_out !== 1'b0 && sdf_mclk_out !== 1'b1)
          $fatal(1, "tb_sdf_top: sdf_mclk_out unknown");
        $fdisplay(rec_fd, "M %0d %0d", tb_edge, sdf_mclk_out);
        mclk_q = sdf_mclk_out;
      end
      if (sdf_irq !== irq_q) begin
        if (sdf_irq !== 1'b0 && sdf_irq !== 1'b1) $fatal(1, "tb_sdf_top: sdf_irq unknown");
        $fdisplay(rec_fd, "I %0d %0d", tb_edge, sdf_irq);
        irq_q = sdf_irq;
      end
      for (ch = 0; ch < 8; ch = ch + 1) begin
        if (probe[0][ch] !== live_q[0][ch])
          $fdisplay(rec_fd, "F %0d %0d hi %0d", tb_edge, ch, probe[0][ch]);
        if (probe[1][ch] !== live_q[1][ch])
          $fdisplay(rec_fd, "F %0d %0d lo %0d", tb_edge, ch, probe[1][ch]);
        if (probe[2][ch] !== live_q[2][ch])
          $fdisplay(rec_fd, "F %0d %0d loss %0d", tb_edge, ch, probe[2][ch]);
        if (probe[3][ch] !== live_q[3][ch])
          $fdisplay(rec_fd, "F %0d %0d stuck %0d", tb_edge, ch, probe[3][ch]);
        if (u_dut.fifo_drop_q[ch] === 1'b1) $fdisplay(rec_fd, "D %0d %0d", tb_edge, ch);
        // the FIFO takes a comb sample at the next edge; decode-error events
        if (u_dut.comb_valid_q[ch] === 1'b1) $fdisplay(rec_fd, "Q %0d %0d", tb_edge + 1, ch);
        if (u_dut.sup_mderr_q[ch] === 1'b1) $fdisplay(rec_fd, "U %0d %0d", tb_edge, ch);
      end
      for (ch = 0; ch < 4; ch = ch + 1) live_q[ch] = probe[ch];
    end else begin
      mclk_q = 1'b0;
      irq_q  = 1'b0;
      for (ch = 0; ch < 4; ch = ch + 1) live_q[ch] = 8'd0;
    end
  end

  // sync pin as the first synchronizer flop took it at the previous edge
  always @(posedge clk) begin
    if (armed && rst_n && ff_pins[16] && !sync_pin_q) $fdisplay(rec_fd, "G %0d", tb_edge);
    sync_pin_q = armed && rst_n ? ff_pins[16] : 1'b0;
  end

  // ------------------------------------------------------------ reset
  task automatic check_outputs_reset();
    if ({sdf_mclk_out, prdata, pslverr, sdf_out_valid, sdf_out_data, sdf_out_chan, sdf_out_flags,
         sdf_irq} !== 0 || pready !== 1'b1)
      $fatal(
          1,
          "tb_sdf_top: in reset: mclk_out %b PRDATA %h PREADY %b PSLVERR %b valid %b %h %h %h irq %b",
          sdf_mclk_out,
          prdata,
          pready,
          pslverr,
          sdf_out_valid,
          sdf_out_data,
          sdf_out_chan,
          sdf_out_flags,
          sdf_irq
      );
    checks = checks + 1;
  endtask

  // Reset asserted after a falling edge (everything up to the last rising edge recorded),
  // released between edges; the register model follows.
  task automatic do_reset(input integer hold);
    @(negedge clk);
    #1;
    rst_n = 1'b0;
    $fdisplay(rec_fd, "X %0d 0", tb_edge);
    u_apb.reset_model();
    resets = resets + 1;
    #1;
    check_outputs_reset();
    repeat (hold) begin
      @(posedge clk);
      #1;
      check_outputs_reset();
    end
    #3;
    rst_n = 1'b1;
    $fdisplay(rec_fd, "X %0d 1", tb_edge + 1);
    repeat (3) @(negedge clk);
  endtask

  // ------------------------------------------------------------ register helpers
  function automatic logic [11:0] ch_addr(input integer ch, input logic [4:0] offset);
    ch_addr = SDF_A_CH_BASE + SDF_A_CH_STRIDE * ch + offset;
  endfunction

  // One transfer through the master's server; b2b: no idle cycle before it.
  task automatic apb_xfer(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    u_apb.req_random = 1'b0;
    u_apb.req_write = write;
    u_apb.req_addr = addr;
    u_apb.req_wdata = wdata;
    u_apb.req_strb = strb;
    u_apb.req_q = 1'b1;
    wait (!u_apb.req_q);
    rdata = u_apb.rsp_rdata;
    err   = u_apb.rsp_err;
  endtask

  task automatic apb_random();
    u_apb.req_random = 1'b1;
    u_apb.req_irq_writes = irq_writes;
    u_apb.req_q = 1'b1;
    wait (!u_apb.req_q);
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    logic err;
    apb_xfer(1'b1, addr, data, 4'hF, rdata, err);
    if (err) $fatal(1, "tb_sdf_top: set-up write 0x%03h %h refused", addr, data);
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data);
    logic err;
    apb_xfer(1'b0, addr, 32'd0, 4'h0, data, err);
    if (err) $fatal(1, "tb_sdf_top: read 0x%03h refused", addr);
  endtask

  function automatic logic [31:0] df_word(input integer order, input integer ratio,
                                          input integer shift);
    df_word = (shift << SDF_F_DF_SHIFT_LSB) | ((ratio - 1) << SDF_F_DF_RATIO_LSB) | order;
  endfunction

  function automatic logic [31:0] cmp_word(input integer order, input integer ratio,
                                           input integer hyst);
    cmp_word = (hyst << SDF_F_HYST_LSB) | ((ratio - 1) << SDF_F_CMP_RATIO_LSB) | order;
  endfunction

  function automatic logic [31:0] thr_word(input integer thr_hi, input integer thr_lo);
    thr_word = {thr_hi[15:0], thr_lo[15:0]};
  endfunction

  function automatic logic [31:0] sup_word(input integer timeout, input integer stuck_n);
    sup_word = (stuck_n << SDF_F_STUCK_N_LSB) | timeout;
  endfunction

  function automatic integer half_period();
    half_period = cfg_mclk_div + SDF_MCLK_HALF_OFS;
  endfunction

  // Modulator of channel ch on the block's clock: isolator and modulator delays in ps.
  task automatic src_internal(input integer ch, input integer iso_ps, input integer hold_ps);
    src_ext[ch] = 1'b0;
    src_manch[ch] = 1'b0;
    src_fall[ch] = 1'b0;
    src_iso_ps[ch] = iso_ps;
    src_hold_ps[ch] = hold_ps;
  endtask

  // Modulator of channel ch on its own clock: period and high time in ps (at least 4 and 1.5
  // clk cycles), data change hold_ps after the active edge.
  task automatic src_external(input integer ch, input logic fall, input integer period_ps,
                              input integer high_ps, input integer hold_ps);
    if (period_ps < 4 * CLK_PS || high_ps < 3 * CLK_PS / 2 || period_ps - high_ps < 3 * CLK_PS / 2)
      $fatal(1, "tb_sdf_top: channel %0d clock outside the specification's limits", ch);
    src_ext[ch] = 1'b1;
    src_manch[ch] = 1'b0;
    src_fall[ch] = fall;
    src_hi_ps[ch] = high_ps;
    src_lo_ps[ch] = period_ps - high_ps;
    src_hold_ps[ch] = hold_ps;
  endtask

  // Modulator of channel ch sending Manchester code on sdf_mdat alone: bit period in ps (at
  // least 7 clk cycles, the fastest modulator 4.3 allows at P = 8), a 1 sent low then high when
  // one_rise.
  task automatic src_manchester(input integer ch, input integer bit_ps, input logic one_rise);
    if (bit_ps < 7 * CLK_PS)
      $fatal(1, "tb_sdf_top: channel %0d Manchester bit period under 7 clk cycles", ch);
    src_ext[ch] = 1'b0;
    src_manch[ch] = 1'b1;
    src_manch_bit_ps[ch] = bit_ps;
    src_manch_rise[ch] = one_rise;
  endtask

  // One Manchester bit of channel ch sent without its mid-bit transition.
  task automatic manch_error(input integer ch);
    logic skipped_before;
    skipped_before = src_manch_skipped[ch];
    src_manch_skip[ch] = 1'b1;
    wait (src_manch_skipped[ch] != skipped_before);
    src_manch_skip[ch] = 1'b0;
  endtask

  // All settings of a stopped channel.
  task automatic ch_setup(input integer ch, input logic [31:0] clk_w, input logic [31:0] df_w,
                          input logic [31:0] ofs_w, input logic [31:0] cmp_w,
                          input logic [31:0] thr_w, input logic [31:0] sup_w);
    wr(ch_addr(ch, SDF_O_CLK), clk_w);
    wr(ch_addr(ch, SDF_O_DF), df_w);
    wr(ch_addr(ch, SDF_O_DF_OFS), ofs_w);
    wr(ch_addr(ch, SDF_O_CMP), cmp_w);
    wr(ch_addr(ch, SDF_O_CMP_THR), thr_w);
    wr(ch_addr(ch, SDF_O_SUP), sup_w);
  endtask

  function automatic logic [31:0] clk_word(input logic ext, input logic ckpol, input integer sdly);
    clk_word = (sdly << SDF_F_SDLY_LSB) | (ckpol << SDF_F_CKPOL) | ext;
  endfunction

  // Manchester mode (4.3): coding convention and nominal bit period P.
  function automatic logic [31:0] man_word(input logic ckpol, input integer period);
    man_word = (period << SDF_F_MPER_LSB) | (1 << SDF_F_MAN) | (ckpol << SDF_F_CKPOL);
  endfunction

  function automatic logic [11:0] ch2_addr(input integer ch, input logic [4:0] offset);
    ch2_addr = SDF_A_CH2_BASE + SDF_A_CH_STRIDE * ch + offset;
  endfunction

  // EVF (6.3): per flag vote enable, window W and threshold T (1..32, T <= W).
  function automatic logic [31:0] evf_word(input logic hi_en, input integer hi_w,
                                           input integer hi_t, input logic lo_en,
                                           input integer lo_w, input integer lo_t);
    evf_word = (lo_en << SDF_F_EVF_LO_EN) | ((lo_t - 1) << SDF_F_EVF_LO_T_LSB) |
        ((lo_w - 1) << SDF_F_EVF_LO_W_LSB) | (hi_en << SDF_F_EVF_HI_EN) |
        ((hi_t - 1) << SDF_F_EVF_HI_T_LSB) | ((hi_w - 1) << SDF_F_EVF_HI_W_LSB);
  endfunction

  task automatic ctrl(input integer ch, input logic [3:0] value);
    wr(ch_addr(ch, SDF_O_CTRL), value);
  endtask

  localparam logic [3:0] C_DF = 4'b0011;  // EN, DF_EN
  localparam logic [3:0] C_ALL = 4'b0111;  // EN, DF_EN, CMP_EN
  localparam logic [3:0] C_SYNC = 4'b1011;  // EN, DF_EN, SYNC_EN

  // Runs for the given cycles with random bus traffic (traffic_pct of the idle slots).
  task automatic run_for(input integer count);
    integer end_edge;
    end_edge = tb_edge + count;
    while (tb_edge < end_edge) begin
      if (traffic_pct > 0 && (rnd() % 100) < traffic_pct) apb_random();
      else @(negedge clk);
    end
  endtask

  // Stops every channel, lets the sink take everything, checks the FIFO is empty.
  task automatic drain();
    integer ch;
    integer waited;
    logic [31:0] level;
    for (ch = 0; ch < 8; ch = ch + 1) if (u_apb.ctrl_q[ch] != 0) ctrl(ch, 4'd0);
    ready_mode = RDY_ALWAYS;
    waited = 0;
    // the sink counts idle cycles at the falling edge: read after it (same in both simulators)
    @(negedge clk);
    #1;
    while (sink_idle < 40) begin
      waited = waited + 1;
      if (waited > 5000) $fatal(1, "tb_sdf_top: stream not drained");
      @(negedge clk);
      #1;
    end
    rd(SDF_A_FIFO_STAT, level);
    check(level == 0, "FIFO not empty after the drain");
  endtask

  task automatic sync_pulse(input integer width);
    @(negedge clk);
    #(1.001 + (rnd() % 4));
    sdf_sync_in = 1'b1;
    repeat (width) @(negedge clk);
    #(2.001 + (rnd() % 3));
    sdf_sync_in = 1'b0;
  endtask

  task automatic finish_run();
    integer total;
    @(negedge clk);
    #1;  // the monitors have recorded everything up to this edge
    $fdisplay(rec_fd, "H meta_holds %0d", meta_holds);
    $fdisplay(rec_fd, "E %0d", tb_edge);
    $fclose(rec_fd);
    total = checks + meta_checks + u_apb.checks + u_sink.checks;
    $display("tb_sdf_top: %0d edges, %0d samples taken, %0d APB writes, %0d reads, %0d PSLVERR",
             tb_edge, sink_pops, u_apb.writes, u_apb.reads, u_apb.slverrs);
    $display("tb_sdf_top: PSLVERR by cause: map %0d, read-only %0d, locked %0d, range %0d",
             u_apb.err_kinds[1], u_apb.err_kinds[2], u_apb.err_kinds[3], u_apb.err_kinds[4]);
    if (total <= 0) $fatal(1, "tb_sdf_top: no checks ran");
    $display("SIM DONE: %s checks=%0d", test_name, total);
    $finish;
  endtask

  `include "tb_sdf_scenarios.svh"

  // ------------------------------------------------------------ main
  initial begin : main
    integer ch;
    // Random power-up state: flops behind the reset synchronizer see no reset edge when the
    // synchronizer powers up low, so they reset at the first clock edge; the bound checkers
    // start after it.
`ifdef SDF_TB_SVA
    $assertoff(0, tb_sdf_top.u_dut);
`endif
    rst_n = 1'b1;
    armed = 1'b0;
    sdf_sync_in = 1'b0;
    sdf_out_ready = 1'b0;
    irq_q = 1'b0;
    mclk_q = 1'b0;
    sync_pin_q = 1'b0;
    for (ch = 0; ch < 4; ch = ch + 1) live_q[ch] = 8'd0;
    for (ch = 0; ch < 8; ch = ch + 1) begin
      src_ext[ch] = 1'b0;
      src_fall[ch] = 1'b0;
      src_hi_ps[ch] = 4 * CLK_PS;
      src_lo_ps[ch] = 4 * CLK_PS;
      src_hold_ps[ch] = 3000;
      src_iso_ps[ch] = 5000;
      src_clk_hold[ch] = 1'b0;
      src_stuck_en[ch] = 1'b0;
      src_stuck_val[ch] = 1'b0;
      src_manch[ch] = 1'b0;
      src_manch_bit_ps[ch] = 8 * CLK_PS;
      src_manch_rise[ch] = 1'b1;
      src_manch_skip[ch] = 1'b0;
    end
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "tb_sdf_top: +test=NAME missing");
    if (!$value$plusargs("scen=%s", scen_name)) scen_name = test_name;
    if (!$value$plusargs("record=%s", rec_path)) $fatal(1, "tb_sdf_top: +record=FILE missing");
    seed = arg_int("seed", 1);
    max_cycles = arg_int("max_cycles", 2000000);
    ready_mode = RDY_ALWAYS;
    ready_pct = arg_int("ready_pct", 100);
    traffic_pct = arg_int("traffic_pct", 0);
    irq_writes = 1'b1;
    checks = 0;
    resets = 0;
    rng_q = 32'h9E37_79B9 ^ seed;
    rdy_rng_q = 32'h6A09_E667 ^ (seed * 7919);
    rec_fd = $fopen(rec_path, "w");
    if (rec_fd == 0) $fatal(1, "tb_sdf_top: cannot write %s", rec_path);
    $fdisplay(rec_fd, "H test %s", test_name);
    $fdisplay(rec_fd, "H seed %0d", seed);
    #1;
    rst_n = 1'b0;
    armed = 1'b1;
    $fdisplay(rec_fd, "X %0d 0", tb_edge);
    @(posedge clk);
    #1;
`ifdef SDF_TB_SVA
    $asserton(0, tb_sdf_top.u_dut);
`endif
    check_outputs_reset();
    repeat (3) @(posedge clk);
    #3;
    rst_n = 1'b1;
    $fdisplay(rec_fd, "X %0d 1", tb_edge + 1);
    repeat (3) @(negedge clk);
    run_scenario();
    finish_run();
  end
endmodule
