// Unit test of usp_ctrl (spec sections 3, 6.11, 8 and 9) in a scripted environment: models of
// the loader, the read master (fetch done and error flops at programmed cycles, stray-beat
// pulses), the write master (bank busy) and the sequencer (END in D at T+2+n_exec), against a
// cycle model of the frame timeline: tick accept and drop, bank roles, read budget, results,
// states and status, the sticky read fault included.
module tb_ctrl;
  `include "usp_defs.vh"

  localparam integer WATCHDOG_CYCLES = 3000000;
  localparam integer STOP_SLACK = 4;  // cycles allowed from all-idle to IDLE

  logic clk;
  logic rst_n;
  logic enable;
  logic frame_tick;
  logic [31:0] cfg_prog_base;
  logic [31:0] cfg_in_base;
  logic [31:0] cfg_out_base;
  logic [31:0] cfg_frame_stride;
  logic [3:0] cfg_channels;
  logic result_valid;
  logic result_frame_bad;
  logic [2:0] result_channel;
  logic result_sat;
  logic status_ready;
  logic status_busy;
  logic [3:0] status_err_code;
  logic [8:0] status_err_index;
  logic status_overrun;
  logic status_sat;
  logic status_wr_err;
  logic status_rd_fault;
  logic ctrl_load_start;
  logic ctrl_load_abort;
  logic [31:0] ctrl_prog_base;
  logic ldr_done;
  logic ldr_fail;
  logic [3:0] ldr_err_code;
  logic [8:0] ldr_err_index;
  logic ldr_busy;
  logic ctrl_fetch_start;
  logic [31:0] ctrl_fetch_addr;
  logic ctrl_fetch_bank;
  logic ctrl_fetch_close;
  logic axrd_fetch_done;
  logic axrd_fetch_err;
  logic axrd_idle;
  logic axrd_stray;
  logic ctrl_drain_start;
  logic ctrl_drain_bank;
  logic [31:0] ctrl_drain_addr;
  logic [1:0] axwr_bank_busy;
  logic axwr_err;
  logic axwr_idle;
  logic ctrl_ibank_sel;
  logic ctrl_ibank_zero;
  logic ctrl_obank_sel;
  logic ctrl_seq_start;
  logic seq_end_d;
  logic seq_busy;
  logic mac0_sat_q;
  logic mac1_sat_q;
  logic alu_sat_q;
  logic [2:0] ctrl_state;

  int unsigned seed;
  int unsigned check_count;
  longint cycle;  // index of the current cycle; the monitor advances it at each edge
  bit verbose;

  // ------------------------------------------------------------ environment knobs
  int n_exec;  // executed instructions of the loaded program
  int load_cycles;  // load start to done or fail
  bit load_fails;
  logic [3:0] load_fail_code;
  logic [8:0] load_fail_index;
  int abort_cycles;  // abort to loader idle
  int fetch_delay_q[$];  // per fetch: start to the first cycle done is high
  int fetch_err_q[$];  // per fetch: start to the error flop, or -1
  int drain_cycles;  // drain start to bank free
  int drain_resp_cycles;  // bank free to axwr_idle
  int sat_pct;  // chance of a saturation pulse per RUN cycle
  int stray_pct;  // chance of a stray-beat pulse per cycle, in thousandths
  bit m_cfg_bad;  // the sampled pins break a rule of section 8

  // ------------------------------------------------------------ environment state
  longint ld_end_at;
  bit ld_active;
  longint ab_end_at;
  bit ab_active;
  longint fe_done_at;
  longint fe_err_at;
  bit fe_frozen;
  longint rd_idle_at;
  longint wr_busy_until[2];
  longint wr_idle_at;
  longint sq_end_at;
  bit sq_active;

  // ------------------------------------------------------------ reference model state
  logic [2:0] m_state;
  logic [31:0] s_prog;
  logic [31:0] s_in;
  logic [31:0] s_out;
  logic [31:0] s_stride;
  int s_ch;
  logic [3:0] m_err_code;
  logic [8:0] m_err_index;
  longint m_overrun_at;  // cycle from which the sticky flag must be visible, or -1
  longint m_sat_at;
  longint m_wr_err_at;
  longint m_rd_fault_at;
  longint m_T;  // accepted tick of the frame in RUN, or -1
  int m_L;
  int m_frame;  // number of the next accepted frame
  int m_run_ch;
  bit m_run_bad;
  bit m_run_sat;
  logic m_ibank_sel;
  logic m_obank_sel;
  bit m_obank_known;
  bit m_fetch_open;  // a fetch started and not yet judged
  longint m_fetch_tref;  // its T
  logic m_fetch_bank;
  bit m_pref_valid;  // a judged prefetch waits for the next tick
  logic m_pref_bank;
  bit m_pref_bad;
  longint m_arm_fetch_at;  // expected frame-0 fetch start
  longint m_load_start_lo;
  longint m_load_start_hi;
  bit m_load_started;
  bit m_abort_expected;
  bit m_abort_seen;
  longint m_all_idle_since;
  logic tick_prev;
  // Coverage of the directed edges.
  int judged_good;
  int judged_bad;
  int results;
  int dropped_ticks;
  int wr_err_events;
  int stray_events;
  int stray_in_state[8];
  int start_closes;  // fetches judged in their start cycle

  usp_ctrl u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (enable),
      .frame_tick      (frame_tick),
      .cfg_prog_base   (cfg_prog_base),
      .cfg_in_base     (cfg_in_base),
      .cfg_out_base    (cfg_out_base),
      .cfg_frame_stride(cfg_frame_stride),
      .cfg_channels    (cfg_channels),
      .result_valid    (result_valid),
      .result_frame_bad(result_frame_bad),
      .result_channel  (result_channel),
      .result_sat      (result_sat),
      .status_ready    (status_ready),
      .status_busy     (status_busy),
      .status_err_code (status_err_code),
      .status_err_index(status_err_index),
      .status_overrun  (status_overrun),
      .status_sat      (status_sat),
      .status_wr_err   (status_wr_err),
      .status_rd_fault (status_rd_fault),
      .ctrl_load_start (ctrl_load_start),
      .ctrl_load_abort (ctrl_load_abort),
      .ctrl_prog_base  (ctrl_prog_base),
      .ldr_done        (ldr_done),
      .ldr_fail        (ldr_fail),
      .ldr_err_code    (ldr_err_code),
      .ldr_err_index   (ldr_err_index),
      .ldr_busy        (ldr_busy),
      .ctrl_fetch_start(ctrl_fetch_start),
      .ctrl_fetch_addr (ctrl_fetch_addr),
      .ctrl_fetch_bank (ctrl_fetch_bank),
      .ctrl_fetch_close(ctrl_fetch_close),
      .axrd_fetch_done (axrd_fetch_done),
      .axrd_fetch_err  (axrd_fetch_err),
      .axrd_idle       (axrd_idle),
      .axrd_stray      (axrd_stray),
      .ctrl_drain_start(ctrl_drain_start),
      .ctrl_drain_bank (ctrl_drain_bank),
      .ctrl_drain_addr (ctrl_drain_addr),
      .axwr_bank_busy  (axwr_bank_busy),
      .axwr_err        (axwr_err),
      .axwr_idle       (axwr_idle),
      .ctrl_ibank_sel  (ctrl_ibank_sel),
      .ctrl_ibank_zero (ctrl_ibank_zero),
      .ctrl_obank_sel  (ctrl_obank_sel),
      .ctrl_seq_start  (ctrl_seq_start),
      .seq_end_d       (seq_end_d),
      .seq_busy        (seq_busy),
      .mac0_sat_q      (mac0_sat_q),
      .mac1_sat_q      (mac1_sat_q),
      .alu_sat_q       (alu_sat_q),
      .ctrl_state      (ctrl_state)
  );

  bind usp_ctrl usp_ctrl_chk u_ctrl_chk (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (enable),
      .frame_tick      (frame_tick),
      .ctrl_state      (ctrl_state),
      .result_valid    (result_valid),
      .ctrl_seq_start  (ctrl_seq_start),
      .seq_busy        (seq_busy),
      .seq_end_d       (seq_end_d),
      .ctrl_fetch_start(ctrl_fetch_start),
      .ctrl_fetch_bank (ctrl_fetch_bank),
      .ctrl_fetch_close(ctrl_fetch_close),
      .axrd_fetch_done (axrd_fetch_done),
      .ctrl_ibank_sel  (ctrl_ibank_sel),
      .ctrl_drain_start(ctrl_drain_start),
      .ctrl_load_start (ctrl_load_start)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: test hung");
  end

  function automatic string state_name(input logic [2:0] state);
    case (state)
      USP_ST_IDLE:     return "IDLE";
      USP_ST_CONFIG:   return "CONFIG";
      USP_ST_LOAD:     return "LOAD";
      USP_ST_ARMED:    return "ARMED";
      USP_ST_RUN:      return "RUN";
      USP_ST_ERROR:    return "ERROR";
      USP_ST_STOPPING: return "STOPPING";
      default:         return "?";
    endcase
  endfunction

  function automatic bit cfg_good();
    return cfg_channels >= 4'd1 && cfg_channels <= 4'(USP_CH_MAX) && cfg_in_base[5:0] == 6'd0 &&
        cfg_out_base[5:0] == 6'd0 && cfg_frame_stride[5:0] == 6'd0 && cfg_prog_base[1:0] == 2'd0;
  endfunction

  // A sticky flag must show from its event cycle + 1, with up to one more cycle of latency.
  task automatic check_sticky(input string name, input logic flag, input longint set_at,
                              input longint c);
    bit may;
    bit must;
    may  = set_at >= 0 && c >= set_at;
    must = set_at >= 0 && c >= set_at + 1;
    if (flag === 1'b1 && !may) $fatal(1, "cycle %0d: %s set without a cause", c, name);
    if (flag !== 1'b1 && must)
      $fatal(1, "cycle %0d: %s not set (event at %0d)", c, name, set_at - 1);
    check_count++;
  endtask

  task automatic reset_model;
    m_state          = USP_ST_IDLE;
    m_err_code       = 4'd0;
    m_err_index      = 9'd0;
    m_overrun_at     = -1;
    m_sat_at         = -1;
    m_wr_err_at      = -1;
    m_rd_fault_at    = -1;
    m_T              = -1;
    m_L              = 0;
    m_frame          = 0;
    m_obank_known    = 1'b0;
    m_fetch_open     = 1'b0;
    m_pref_valid     = 1'b0;
    m_arm_fetch_at   = -1;
    m_load_started   = 1'b0;
    m_abort_expected = 1'b0;
    m_abort_seen     = 1'b0;
    m_all_idle_since = -1;
    ld_active        = 1'b0;
    ab_active        = 1'b0;
    sq_active        = 1'b0;
    fe_frozen        = 1'b1;
    fe_done_at       = -1;
    fe_err_at        = -1;
    rd_idle_at       = 0;
    wr_busy_until[0] = 0;
    wr_busy_until[1] = 0;
    wr_idle_at       = 0;
  endtask

  // ------------------------------------------------------------ model, checks, environment
  always @(posedge clk) begin
    longint       c;
    bit           tick_edge;
    bit           accept;
    bit           in_run;
    bit           exp_fetch;
    bit           exp_close;
    bit           good;
    int           next_ch;
    logic   [2:0] next_state;
    logic         sat_any;
    c = cycle;
    tick_edge = frame_tick && !tick_prev;
    sat_any = mac0_sat_q || mac1_sat_q || alu_sat_q;
    if (verbose)
      $display(
          "%0d st %s/%s en %b tick %b seq %b fe %b/%0d/%h cl %b done %b err %b res %b bad %b ch %0d ib %b/%b ob %b dr %b/%b busy %b ovr %b wre %b",
          c,
          state_name(
              ctrl_state
          ),
          state_name(
              m_state
          ),
          enable,
          frame_tick,
          ctrl_seq_start,
          ctrl_fetch_start,
          ctrl_fetch_bank,
          ctrl_fetch_addr,
          ctrl_fetch_close,
          axrd_fetch_done,
          axrd_fetch_err,
          result_valid,
          result_frame_bad,
          result_channel,
          ctrl_ibank_sel,
          ctrl_ibank_zero,
          ctrl_obank_sel,
          ctrl_drain_start,
          ctrl_drain_bank,
          axwr_bank_busy,
          status_overrun,
          status_wr_err
      );
    if (!rst_n) begin
      reset_model();
      ldr_busy        <= 1'b0;
      ldr_done        <= 1'b0;
      ldr_fail        <= 1'b0;
      axrd_fetch_done <= 1'b0;
      axrd_fetch_err  <= 1'b0;
      axrd_idle       <= 1'b1;
      axwr_bank_busy  <= 2'b00;
      axwr_idle       <= 1'b1;
      seq_busy        <= 1'b0;
      seq_end_d       <= 1'b0;
      mac0_sat_q      <= 1'b0;
      mac1_sat_q      <= 1'b0;
      alu_sat_q       <= 1'b0;
      if (result_valid !== 1'b0 || ctrl_state !== USP_ST_IDLE || status_ready !== 1'b0 ||
          status_busy !== 1'b0 || ctrl_fetch_start !== 1'b0 || ctrl_load_start !== 1'b0)
        $fatal(1, "cycle %0d: outputs not cleared in reset", c);
    end else begin
      in_run = (m_T >= 0) && (c >= m_T + 1) && (c <= m_T + m_L - 1);

      // ---- STOPPING ends when the controller leaves it, once everything was idle
      if (m_state == USP_ST_STOPPING && ctrl_state === USP_ST_IDLE) begin
        if (m_all_idle_since < 0 || m_all_idle_since >= c)
          $fatal(1, "cycle %0d: STOPPING left before the loader and both masters were idle", c);
        m_state = USP_ST_IDLE;
        m_all_idle_since = -1;
      end

      // ---- state and its status pins
      if (ctrl_state !== m_state)
        $fatal(
            1, "cycle %0d: state %s expected %s", c, state_name(ctrl_state), state_name(m_state)
        );
      if (status_ready !== (m_state == USP_ST_ARMED || m_state == USP_ST_RUN))
        $fatal(1, "cycle %0d: status_ready %b in %s", c, status_ready, state_name(m_state));
      if (status_busy !== (m_state == USP_ST_CONFIG || m_state == USP_ST_LOAD ||
                           m_state == USP_ST_RUN || m_state == USP_ST_STOPPING))
        $fatal(1, "cycle %0d: status_busy %b in %s", c, status_busy, state_name(m_state));
      if (status_err_code !== m_err_code || status_err_index !== m_err_index)
        $fatal(
            1,
            "cycle %0d: error code %0d index %0d expected %0d index %0d",
            c,
            status_err_code,
            status_err_index,
            m_err_code,
            m_err_index
        );
      check_sticky("status_overrun", status_overrun, m_overrun_at, c);
      check_sticky("status_sat", status_sat, m_sat_at, c);
      check_sticky("status_wr_err", status_wr_err, m_wr_err_at, c);
      check_sticky("status_rd_fault", status_rd_fault, m_rd_fault_at, c);
      check_count += 5;

      // ---- loader handshake
      if (ctrl_load_start) begin
        if (m_load_started || c < m_load_start_lo || c > m_load_start_hi)
          $fatal(1, "cycle %0d: unexpected loader start", c);
        if (ctrl_prog_base !== s_prog)
          $fatal(1, "cycle %0d: prog base %h expected %h", c, ctrl_prog_base, s_prog);
        m_load_started = 1'b1;
        ld_active = 1'b1;
        ld_end_at = c + load_cycles;
        ldr_busy <= 1'b1;
        check_count++;
      end
      if (ctrl_load_abort) begin
        if (!m_abort_expected) $fatal(1, "cycle %0d: unexpected loader abort", c);
        m_abort_seen = 1'b1;
        if (ld_active) begin
          ld_active = 1'b0;
          ab_active = 1'b1;
          ab_end_at = c + abort_cycles;
        end
      end

      // ---- sequencer start: exactly T+1
      if (ctrl_seq_start !== (m_T >= 0 && c == m_T + 1))
        $fatal(1, "cycle %0d: ctrl_seq_start %b (T %0d)", c, ctrl_seq_start, m_T);
      if (ctrl_seq_start) begin
        sq_active = 1'b1;
        sq_end_at = c + 1 + n_exec;
      end

      // ---- fetch start: T+1 for frame n+1, or at arming for frame 0
      exp_fetch = (m_T >= 0 && c == m_T + 1) || (c == m_arm_fetch_at);
      if (ctrl_fetch_start !== exp_fetch)
        $fatal(1, "cycle %0d: ctrl_fetch_start %b expected %b", c, ctrl_fetch_start, exp_fetch);
      if (exp_fetch) begin
        next_ch = m_frame % s_ch;
        if (ctrl_fetch_addr !== s_in + 32'(next_ch) * s_stride)
          $fatal(
              1,
              "cycle %0d: fetch addr %h expected %h (channel %0d)",
              c,
              ctrl_fetch_addr,
              s_in + 32'(next_ch) * s_stride,
              next_ch
          );
        if (c == m_arm_fetch_at) begin
          m_fetch_tref = c;
        end else begin
          m_fetch_tref = c - 1;
          if (ctrl_fetch_bank !== ~m_ibank_sel)
            $fatal(1, "cycle %0d: fetch into bank %0d, the compute bank", c, ctrl_fetch_bank);
        end
        m_fetch_open = 1'b1;
        m_fetch_bank = ctrl_fetch_bank;
        check_count++;
        // Read master model: flops clear, then rise at the programmed cycles.
        fe_done_at = c + ((fetch_delay_q.size() > 0) ? fetch_delay_q.pop_front() : 20 + $urandom % 150);
        fe_err_at = (fetch_err_q.size() > 0) ? c + fetch_err_q.pop_front() : -1;
        if (fe_err_at == c) fe_err_at = -1;
        fe_frozen = 1'b0;
        if (fe_done_at > rd_idle_at) rd_idle_at = fe_done_at;
        axrd_fetch_done <= 1'b0;
        axrd_fetch_err  <= 1'b0;
        axrd_idle       <= 1'b0;
      end

      // ---- tick acceptance
      accept = (m_state == USP_ST_ARMED) && tick_edge && enable;
      if (tick_edge && in_run) begin
        dropped_ticks++;
        if (m_overrun_at < 0) m_overrun_at = c + 1;
      end

      // ---- judgment: T+257, or the next accepted tick, whichever comes first; a tick in the
      // frame-0 start cycle judges that fetch there, bad, with the start pulse (section 9).
      // No close while no fetch is open.
      exp_close = m_fetch_open && (c == m_fetch_tref + USP_READ_BUDGET + 1 || accept) &&
          (m_state == USP_ST_ARMED || m_state == USP_ST_RUN);
      if ((m_state == USP_ST_ARMED || m_state == USP_ST_RUN) && ctrl_fetch_close !== exp_close)
        $fatal(
            1,
            "cycle %0d: ctrl_fetch_close %b expected %b (fetch open %b T %0d, start %b)",
            c,
            ctrl_fetch_close,
            exp_close,
            m_fetch_open,
            m_fetch_tref,
            exp_fetch
        );
      if (exp_close) begin
        // in its start cycle the fetch has no beat yet: the flags still belong to the last one
        good = !exp_fetch && axrd_fetch_done && !axrd_fetch_err;
        if (exp_fetch) start_closes++;
        if (good) judged_good++;
        else judged_bad++;
        m_fetch_open = 1'b0;
        m_pref_valid = 1'b1;
        m_pref_bank  = m_fetch_bank;
        m_pref_bad   = !good;
        check_count++;
      end
      if (ctrl_fetch_close) fe_frozen = 1'b1;

      // ---- RUN: bank roles and saturation
      if (in_run) begin
        if (ctrl_ibank_sel !== m_ibank_sel || ctrl_ibank_zero !== m_run_bad)
          $fatal(
              1,
              "cycle %0d: input bank %0d zero %b expected %0d zero %b",
              c,
              ctrl_ibank_sel,
              ctrl_ibank_zero,
              m_ibank_sel,
              m_run_bad
          );
        if (!m_obank_known) begin
          m_obank_sel   = ctrl_obank_sel;
          m_obank_known = 1'b1;
        end
        if (ctrl_obank_sel !== m_obank_sel)
          $fatal(1, "cycle %0d: output bank %0d expected %0d", c, ctrl_obank_sel, m_obank_sel);
        if (sat_any) m_run_sat = 1'b1;
        check_count++;
      end
      if (sat_any && m_sat_at < 0) m_sat_at = c + 1;

      // ---- result and drain: exactly T+L
      if (m_T >= 0 && c == m_T + m_L) begin
        if (result_valid !== 1'b1 || result_frame_bad !== m_run_bad ||
            result_channel !== 3'(m_run_ch) || result_sat !== m_run_sat)
          $fatal(
              1,
              "cycle %0d: result valid %b bad %b channel %0d sat %b expected 1 %b %0d %b",
              c,
              result_valid,
              result_frame_bad,
              result_channel,
              result_sat,
              m_run_bad,
              m_run_ch,
              m_run_sat
          );
        if (ctrl_drain_start !== 1'b1 || ctrl_drain_bank !== m_obank_sel ||
            ctrl_drain_addr !== s_out + 32'(m_run_ch) * s_stride)
          $fatal(
              1,
              "cycle %0d: drain %b bank %0d addr %h expected bank %0d addr %h",
              c,
              ctrl_drain_start,
              ctrl_drain_bank,
              ctrl_drain_addr,
              m_obank_sel,
              s_out + 32'(m_run_ch) * s_stride
          );
        results++;
        check_count += 2;
        // Write master model: the bank is busy for a while, then the response.
        wr_busy_until[m_obank_sel] = c + 1 + drain_cycles;
        wr_idle_at = c + 1 + drain_cycles + drain_resp_cycles;
        m_T = -1;
      end else begin
        if (result_valid !== 1'b0) $fatal(1, "cycle %0d: result_valid outside T+L", c);
        if (ctrl_drain_start !== 1'b0) $fatal(1, "cycle %0d: drain start outside T+L", c);
      end

      // ---- accepted tick: roles swap at the end of T
      if (accept) begin
        if (!m_pref_valid) $fatal(1, "cycle %0d: tick accepted without a judged prefetch", c);
        m_ibank_sel  = m_pref_bank;
        m_run_bad    = m_pref_bad;
        m_pref_valid = 1'b0;
        if (m_obank_known) m_obank_sel = ~m_obank_sel;
        m_run_ch  = m_frame % s_ch;
        m_run_sat = 1'b0;
        m_frame++;
        m_T = c;
        m_L = n_exec + USP_L_OVERHEAD;
        // The ALU gets a bank whose drain is still running: a late drain.
        if (m_obank_known && axwr_bank_busy[m_obank_sel] && m_wr_err_at < 0) begin
          m_wr_err_at = c + 1;
          wr_err_events++;
        end
      end
      if (axwr_err && m_wr_err_at < 0) begin
        m_wr_err_at = c + 1;
        wr_err_events++;
      end
      // A stray R beat: sticky read fault, whatever the state.
      if (axrd_stray) begin
        if (m_rd_fault_at < 0) m_rd_fault_at = c + 1;
        stray_events++;
        stray_in_state[m_state]++;
      end

      // ---- next state
      next_state = m_state;
      case (m_state)
        USP_ST_IDLE:
        if (enable) begin
          next_state       = USP_ST_CONFIG;
          s_prog           = cfg_prog_base;
          s_in             = cfg_in_base;
          s_out            = cfg_out_base;
          s_stride         = cfg_frame_stride;
          s_ch             = int'(cfg_channels);
          m_cfg_bad        = !cfg_good();
          m_err_code       = 4'd0;
          m_err_index      = 9'd0;
          m_overrun_at     = -1;
          m_sat_at         = -1;
          m_wr_err_at      = -1;
          m_rd_fault_at    = -1;
          m_frame          = 0;
          m_load_started   = 1'b0;
          m_load_start_lo  = c + 1;
          m_load_start_hi  = c + 2;
          m_abort_seen     = 1'b0;
          m_abort_expected = 1'b0;
        end
        USP_ST_CONFIG:
        if (m_cfg_bad) begin
          next_state  = USP_ST_ERROR;
          m_err_code  = USP_ERR_CFG;
          m_err_index = 9'd0;
        end else begin
          next_state = USP_ST_LOAD;
        end
        USP_ST_LOAD:
        if (ldr_fail) begin
          next_state  = USP_ST_ERROR;
          m_err_code  = ldr_err_code;
          m_err_index = ldr_err_index;
        end else if (ldr_done) begin
          next_state     = USP_ST_ARMED;
          m_arm_fetch_at = c + 1;
        end else if (!enable) begin
          next_state       = USP_ST_STOPPING;
          m_abort_expected = 1'b1;
        end
        USP_ST_ARMED:
        if (accept) next_state = USP_ST_RUN;
        else if (!enable) next_state = USP_ST_STOPPING;
        USP_ST_RUN:
        if (c == m_T + m_L - 1 || (m_T < 0)) next_state = enable ? USP_ST_ARMED : USP_ST_STOPPING;
        USP_ST_STOPPING: begin
          if (!ldr_busy && axrd_idle && axwr_idle) begin
            if (m_all_idle_since < 0) m_all_idle_since = c;
          end else begin
            m_all_idle_since = -1;
          end
          // The controller may take a few cycles to trust the idle inputs.
          if (ctrl_state == USP_ST_STOPPING && m_all_idle_since >= 0 &&
              c >= m_all_idle_since + STOP_SLACK)
            $fatal(1, "cycle %0d: STOPPING with everything idle since %0d", c, m_all_idle_since);
        end
        USP_ST_ERROR: if (!enable) next_state = USP_ST_IDLE;
        default: ;
      endcase
      if (m_state == USP_ST_RUN && accept) $fatal(1, "model: tick accepted in RUN");
      if (m_state == USP_ST_ARMED && !enable && m_fetch_open) m_fetch_open = 1'b0;
      if (next_state == USP_ST_STOPPING || next_state == USP_ST_ERROR || next_state == USP_ST_IDLE)
        m_fetch_open = 1'b0;
      if (next_state != USP_ST_STOPPING) m_all_idle_since = -1;
      m_state = next_state;
      if (m_abort_expected && m_state != USP_ST_STOPPING && !m_abort_seen)
        $fatal(1, "cycle %0d: left LOAD for STOPPING without a loader abort", c);

      // ---- environment outputs for the next cycle
      ldr_done <= 1'b0;
      ldr_fail <= 1'b0;
      if (ld_active && c + 1 == ld_end_at) begin
        ld_active <= 1'b0;
        ld_active = 1'b0;
        ldr_busy <= 1'b0;
        if (load_fails) begin
          ldr_fail      <= 1'b1;
          ldr_err_code  <= load_fail_code;
          ldr_err_index <= load_fail_index;
        end else begin
          ldr_done <= 1'b1;
        end
      end
      if (ab_active && c + 1 >= ab_end_at) begin
        ab_active = 1'b0;
        ldr_busy <= 1'b0;
      end
      if (!fe_frozen && !ctrl_fetch_start && c + 1 == fe_done_at) axrd_fetch_done <= 1'b1;
      if (!fe_frozen && !ctrl_fetch_start && c + 1 == fe_err_at) axrd_fetch_err <= 1'b1;
      if (c + 1 >= rd_idle_at && !ctrl_fetch_start) axrd_idle <= 1'b1;
      axwr_bank_busy <= {c + 1 < wr_busy_until[1], c + 1 < wr_busy_until[0]};
      axwr_idle <= c + 1 >= wr_idle_at && !ctrl_drain_start;
      seq_end_d <= sq_active && (c + 1 == sq_end_at);
      seq_busy <= sq_active && (c + 1 <= sq_end_at);
      if (sq_active && c + 1 > sq_end_at) sq_active = 1'b0;
      mac0_sat_q <= in_run && (c + 1 <= m_T + m_L - 1) && ($urandom % 1000 < sat_pct);
      mac1_sat_q <= in_run && (c + 1 <= m_T + m_L - 1) && ($urandom % 1000 < sat_pct);
      alu_sat_q  <= in_run && (c + 1 <= m_T + m_L - 1) && ($urandom % 1000 < sat_pct);
    end
    tick_prev = frame_tick;
    cycle = cycle + 1;
  end

  // ------------------------------------------------------------ stray-beat pulses
  // Driven after the stimulus of the cycle has settled; never in the cycle that leaves IDLE for
  // CONFIG, where clearing and setting the flag meet.
  bit stray_force;
  always @(posedge clk) begin
    #2;
    if (!rst_n || (m_state == USP_ST_IDLE && enable)) axrd_stray = 1'b0;
    else axrd_stray = stray_force || ($urandom % 1000 < stray_pct);
    stray_force = 1'b0;
  end

  // ------------------------------------------------------------ stimulus tasks
  task automatic step;
    @(posedge clk);
    #1;
  endtask

  task automatic wait_cycle(input longint target);
    while (cycle < target) step();
  endtask

  // frame_tick high in cycle at for width cycles (low before).
  task automatic tick_at(input longint at, input int width);
    wait_cycle(at);
    frame_tick = 1'b1;
    repeat (width) step();
    frame_tick = 1'b0;
  endtask

  task automatic wait_state(input logic [2:0] state, input int timeout, input string what);
    int waited;
    waited = 0;
    while (m_state != state) begin
      step();
      waited++;
      if (waited > timeout) $fatal(1, "%s: never reached %s", what, state_name(state));
    end
  endtask

  task automatic set_cfg(input int channels);
    cfg_prog_base    = {$urandom} & 32'hFFFF_FFFC;
    cfg_in_base      = {$urandom} & 32'hFFFF_FFC0;
    cfg_out_base     = {$urandom} & 32'hFFFF_FFC0;
    cfg_frame_stride = ($urandom % 4 == 0) ? 32'd0 : ({$urandom} & 32'h000F_FFC0);
    cfg_channels     = 4'(channels);
  endtask

  task automatic scramble_cfg;
    cfg_prog_base    = $urandom;
    cfg_in_base      = $urandom;
    cfg_out_base     = $urandom;
    cfg_frame_stride = $urandom;
    cfg_channels     = 4'($urandom);
  endtask

  // Enable with the current pins; return once ARMED (the pins are then scrambled, the
  // controller must run on the sampled values).
  task automatic arm(input int exec_count, input int first_fetch);
    n_exec = exec_count;
    load_fails = 1'b0;
    load_cycles = 5 + $urandom % 40;
    fetch_delay_q.delete();
    fetch_err_q.delete();
    if (first_fetch > 0) begin
      fetch_delay_q.push_back(first_fetch);
      fetch_err_q.push_back(-1);
    end
    enable = 1'b1;
    wait_state(USP_ST_CONFIG, 10, "arm");
    step();
    scramble_cfg();
    wait_state(USP_ST_ARMED, 1000, "arm");
  endtask

  // Disable and wait for IDLE.
  task automatic disarm(input string what);
    enable = 1'b0;
    wait_state(USP_ST_IDLE, 20000, what);
    step();
  endtask

  // Next tick edge: after the prefetch is judged or at least `gap` cycles after the last
  // frame's T, and not before the controller is back in ARMED.
  task automatic frame_after(input int gap);
    longint at;
    wait_state(USP_ST_ARMED, 200000, "frame_after");
    at = cycle + gap;
    tick_at(at, 1 + $urandom % 3);
  endtask

  // One stray-beat pulse in the next cycle that allows it.
  task automatic stray_pulse(input string what);
    int events_before;
    int waited;
    events_before = stray_events;
    stray_force = 1'b1;
    waited = 0;
    while (stray_events == events_before) begin
      stray_force = 1'b1;
      step();
      waited++;
      if (waited > 10) $fatal(1, "%s: stray pulse not delivered", what);
    end
    stray_force = 1'b0;
  endtask

  task automatic do_reset(input int cycles);
    rst_n = 1'b0;
    enable = 1'b0;
    frame_tick = 1'b0;
    repeat (cycles) step();
    rst_n = 1'b1;
    step();
  endtask

  // ------------------------------------------------------------ test sequence
  initial begin
    longint t0;
    int good_before;
    int bad_before;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    verbose = $test$plusargs("verbose");
    check_count = 0;
    cycle = 0;
    tick_prev = 1'b0;
    judged_good = 0;
    judged_bad = 0;
    start_closes = 0;
    results = 0;
    dropped_ticks = 0;
    wr_err_events = 0;
    n_exec = 20;
    load_cycles = 20;
    load_fails = 1'b0;
    load_fail_code = 4'd0;
    load_fail_index = 9'd0;
    abort_cycles = 10;
    drain_cycles = 30;
    drain_resp_cycles = 4;
    sat_pct = 0;
    axwr_err = 1'b0;
    stray_pct = 0;
    stray_force = 1'b0;
    stray_events = 0;
    for (int state = 0; state < 8; state++) stray_in_state[state] = 0;
    enable = 1'b0;
    frame_tick = 1'b0;
    set_cfg(3);
    reset_model();
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) step();
    rst_n = 1'b1;
    step();

    // ---------------- ticks before arming are ignored; a basic run of frames
    set_cfg(3);
    n_exec = 30;
    tick_at(cycle + 2, 1);
    enable = 1'b1;
    // Ticks during CONFIG and LOAD.
    load_cycles = 60;
    wait_state(USP_ST_LOAD, 10, "basic");
    tick_at(cycle + 3, 2);
    tick_at(cycle + 10, 1);
    scramble_cfg();
    wait_state(USP_ST_ARMED, 1000, "basic");
    for (int frame = 0; frame < 8; frame++) frame_after(frame == 0 ? 300 : 5 + $urandom % 60);
    frame_after(300);
    disarm("basic");

    // ---------------- channel round robin, 1..8 channels, with saturations
    for (int channels = 1; channels <= USP_CH_MAX; channels++) begin
      set_cfg(channels);
      sat_pct = (channels % 2 == 0) ? 20 : 0;
      arm(10 + $urandom % 40, 0);
      for (int frame = 0; frame < channels + 3; frame++) frame_after($urandom % 30);
      frame_after(10);
      disarm("round robin");
    end
    sat_pct = 0;

    // ---------------- tick at T+L-1 dropped with overrun, tick at T+L accepted
    set_cfg(2);
    arm(25, 0);
    frame_after(280);
    t0 = m_T;
    tick_at(t0 + m_L - 1, 1);
    if (status_overrun !== 1'b1) $fatal(1, "tick at T+L-1 did not set status_overrun");
    frame_after(30);
    t0 = m_T;
    tick_at(t0 + m_L, 1);
    if (m_T != t0 + m_L) $fatal(1, "tick at T+L not accepted");
    tick_at(m_T + 1, 1);  // and one at T+1, dropped
    frame_after(20);
    disarm("overrun");

    // ---------------- read budget: last beat at T+256 good, T+257 bad; frame 0 likewise
    set_cfg(4);
    good_before = judged_good;
    bad_before  = judged_bad;
    arm(40, USP_READ_BUDGET + 1);  // frame 0: done at S+257, judged at S+257: good
    fetch_delay_q.push_back(USP_READ_BUDGET);  // done at T+257: good
    fetch_delay_q.push_back(USP_READ_BUDGET + 1);  // done at T+258: bad
    fetch_err_q.push_back(-1);
    fetch_err_q.push_back(-1);
    frame_after(300);
    if (judged_good != good_before + 1) $fatal(1, "frame-0 fetch at the budget not judged good");
    frame_after(300);
    frame_after(300);
    if (judged_good != good_before + 2 || judged_bad != bad_before + 1)
      $fatal(
          1,
          "budget edge: %0d good %0d bad judgments",
          judged_good - good_before,
          judged_bad - bad_before
      );
    disarm("budget");
    set_cfg(1);
    bad_before = judged_bad;
    arm(40, USP_READ_BUDGET + 2);  // frame 0: done at S+258: bad
    // An error beat spoils an early fetch.
    fetch_delay_q.push_back(40);
    fetch_err_q.push_back(12);
    frame_after(300);
    frame_after(300);
    frame_after(300);
    if (judged_bad != bad_before + 2) $fatal(1, "late frame-0 fetch or error beat not judged bad");
    disarm("budget frame 0");

    // ---------------- short program: the next tick comes before the budget
    set_cfg(2);
    good_before = judged_good;
    bad_before  = judged_bad;
    arm(5, 30);
    // Each fetch starts at T+1; the tick at T+40 judges it.
    fetch_delay_q.push_back(39);  // done at T+40: good
    fetch_delay_q.push_back(40);  // done at T+41: bad
    fetch_delay_q.push_back(10);
    fetch_err_q.push_back(-1);
    fetch_err_q.push_back(-1);
    fetch_err_q.push_back(-1);
    frame_after(40);
    t0 = m_T;
    tick_at(t0 + 40, 1);
    t0 = m_T;
    tick_at(t0 + 40, 1);
    t0 = m_T;
    tick_at(t0 + 40, 1);
    if (judged_good != good_before + 3 || judged_bad != bad_before + 1)
      $fatal(
          1,
          "short program: %0d good %0d bad judgments",
          judged_good - good_before,
          judged_bad - bad_before
      );
    disarm("short program");

    // ---------------- configuration errors: each pin rule gives CFG, index 0
    for (int rule = 0; rule < 8; rule++) begin
      set_cfg(1 + $urandom % 8);
      case (rule)
        0: cfg_channels = 4'd0;
        1: cfg_channels = 4'(9 + $urandom % 7);
        2: cfg_in_base[5:0] = 6'(1 + $urandom % 63);
        3: cfg_out_base[5:0] = 6'(1 + $urandom % 63);
        4: cfg_frame_stride[5:0] = 6'(1 + $urandom % 63);
        5: cfg_prog_base[1:0] = 2'(1 + $urandom % 3);
        6: cfg_frame_stride[5] = 1'b1;
        default: cfg_in_base[0] = 1'b1;
      endcase
      enable = 1'b1;
      wait_state(USP_ST_ERROR, 10, "config error");
      tick_at(cycle + 2, 1);
      repeat (5) step();
      if (status_err_code !== USP_ERR_CFG)
        $fatal(1, "config rule %0d: code %0d", rule, status_err_code);
      disarm("config error");
    end

    // ---------------- loader failure: ERROR with the loader's code and index
    for (int fault = 0; fault < 3; fault++) begin
      set_cfg(2);
      load_fails = 1'b1;
      load_fail_code = (fault == 0) ? USP_ERR_HEADER : (fault == 1) ? USP_ERR_LOOP : USP_ERR_LOAD_BUS;
      load_fail_index = (fault == 1) ? 9'(1 + $urandom % 511) : 9'd0;
      load_cycles = 10 + $urandom % 50;
      enable = 1'b1;
      wait_state(USP_ST_ERROR, 1000, "loader failure");
      if (fault == 0) stray_pulse("stray in ERROR");
      tick_at(cycle + 3, 1);
      repeat (10) step();
      disarm("loader failure");
      load_fails = 1'b0;
    end

    // ---------------- sticky flags and error code clear at the next enable rise
    set_cfg(2);
    arm(20, 0);
    sat_pct = 1000;  // every RUN cycle: the sticky check must not rest on chance
    frame_after(280);
    tick_at(m_T + 5, 1);  // overrun (after the accepted tick of up to 3 cycles has fallen)
    frame_after(10);
    sat_pct  = 0;
    axwr_err = 1'b1;
    step();
    axwr_err = 1'b0;
    repeat (3) step();
    if (status_overrun !== 1'b1 || status_sat !== 1'b1 || status_wr_err !== 1'b1)
      $fatal(
          1,
          "sticky flags not all set: overrun %b sat %b wr_err %b",
          status_overrun,
          status_sat,
          status_wr_err
      );
    frame_after(5);
    disarm("sticky");
    if (status_overrun !== 1'b1 || status_wr_err !== 1'b1) $fatal(1, "sticky flags lost in IDLE");
    set_cfg(2);
    arm(20, 0);  // the model checks them clear from CONFIG on
    disarm("sticky clear");

    // ---------------- stray R beats: status_rd_fault set in any state, held, cleared on CONFIG
    stray_pulse("stray in IDLE");
    repeat (20) step();
    if (status_rd_fault !== 1'b1) $fatal(1, "stray beat in IDLE did not set status_rd_fault");
    set_cfg(2);
    arm(20, 0);  // cleared on leaving IDLE (the model checks it from CONFIG on)
    if (status_rd_fault !== 1'b0) $fatal(1, "status_rd_fault not cleared by enable");
    stray_pulse("stray in ARMED");
    frame_after(280);
    frame_after(10);
    tick_at(cycle + 2, 1);  // a new frame runs with the flag set; then a stray in RUN
    repeat (4) step();
    stray_pulse("stray in RUN");
    frame_after(10);
    disarm("stray");
    if (status_rd_fault !== 1'b1) $fatal(1, "status_rd_fault lost in IDLE");
    set_cfg(2);
    load_cycles = 80;
    enable = 1'b1;
    wait_state(USP_ST_LOAD, 10, "stray in LOAD");
    stray_pulse("stray in LOAD");
    wait_state(USP_ST_ARMED, 1000, "stray in LOAD");
    disarm("stray in LOAD");

    // ---------------- late drain: the next output bank is still busy at a tick
    set_cfg(2);
    drain_cycles = 400;
    arm(15, 0);
    frame_after(280);
    frame_after(30);
    frame_after(30);
    if (wr_err_events == 0) $fatal(1, "late drain not exercised");
    drain_cycles = 30;
    disarm("late drain");

    // ---------------- enable falls in ARMED, in RUN and in LOAD; STOPPING waits for idle
    set_cfg(3);
    arm(20, 0);
    drain_cycles = 200;
    frame_after(280);
    wait_state(USP_ST_ARMED, 1000, "stop in ARMED");
    enable = 1'b0;
    wait_state(USP_ST_STOPPING, 5, "stop in ARMED");
    stray_pulse("stray in STOPPING");
    wait_state(USP_ST_IDLE, 2000, "stop in ARMED");
    set_cfg(3);
    arm(60, 0);
    frame_after(280);
    tick_at(cycle + 5, 1);
    repeat (10) step();
    enable = 1'b0;  // in RUN: the frame finishes, then STOPPING
    wait_state(USP_ST_IDLE, 5000, "stop in RUN");
    drain_cycles = 30;
    set_cfg(3);
    load_cycles = 200;
    abort_cycles = 25;
    enable = 1'b1;
    wait_state(USP_ST_LOAD, 10, "stop in LOAD");
    repeat (20) step();
    enable = 1'b0;
    wait_state(USP_ST_IDLE, 1000, "stop in LOAD");
    step();

    // ---------------- reset in the middle of a frame, then a clean run
    set_cfg(4);
    arm(100, 0);
    frame_after(280);
    repeat (30) step();
    do_reset(2);
    if (ctrl_state !== USP_ST_IDLE || result_valid !== 1'b0) $fatal(1, "reset mid-frame");
    set_cfg(4);
    arm(30, 0);
    frame_after(280);
    frame_after(20);
    disarm("after reset");

    // ---------------- seeded random enable periods, with random stray pulses
    stray_pct = 3;
    for (int period = 0; period < 12; period++) begin
      set_cfg(1 + $urandom % 8);
      sat_pct = $urandom % 10;
      drain_cycles = 10 + $urandom % 120;
      arm(3 + $urandom % 200, ($urandom % 2 == 0) ? 0 : 200 + $urandom % 80);
      for (int frame = 0; frame < 10; frame++) begin
        fetch_delay_q.push_back(($urandom % 4 == 0) ? 240 + $urandom % 30 : 10 + $urandom % 200);
        fetch_err_q.push_back(($urandom % 8 == 0) ? 1 + $urandom % 20 : -1);
        if ($urandom % 3 == 0) tick_at(cycle + 1 + $urandom % 40, 1);  // maybe an overrun
        frame_after($urandom % 300);
      end
      disarm("random");
    end

    // ---------------- a tick in the first ARMED cycle (section 9): accepted, it judges the
    // frame-0 fetch bad and closes it in that cycle, with its start pulse, although the flags
    // of the last fetch still read good; the frame-1 fetch starts in the next cycle, at
    // channel 1's slot, and frame 1 is judged on its own fetch
    stray_pct = 0;
    sat_pct   = 0;
    set_cfg(3);
    arm(30, 40);
    fetch_delay_q.push_back(30);  // frame 1: done long before the disarm
    fetch_err_q.push_back(-1);
    frame_after(300);
    disarm("first ARMED tick setup");
    if (axrd_fetch_done !== 1'b1 || axrd_fetch_err !== 1'b0)
      $fatal(
          1,
          "first ARMED tick: setup left fetch flags %b/%b, not good",
          axrd_fetch_done,
          axrd_fetch_err
      );
    set_cfg(3);
    arm(30, 5);  // frame 0: its fetch would be done 5 cycles after the start
    fetch_delay_q.push_back(40);  // frame 1: good
    fetch_err_q.push_back(-1);
    if (cycle != m_arm_fetch_at || m_state != USP_ST_ARMED)
      $fatal(
          1, "first ARMED tick: cycle %0d is not the frame-0 start cycle %0d", cycle, m_arm_fetch_at
      );
    t0 = cycle;
    bad_before = judged_bad;
    frame_tick = 1'b1;
    #1;
    if (ctrl_fetch_start !== 1'b1 || ctrl_fetch_close !== 1'b1 || ctrl_state !== USP_ST_ARMED ||
        axrd_fetch_done !== 1'b1)
      $fatal(
          1,
          "first ARMED tick: start %b close %b state %s done %b, expected 1 1 ARMED 1",
          ctrl_fetch_start,
          ctrl_fetch_close,
          state_name(
              ctrl_state
          ),
          axrd_fetch_done
      );
    step();
    frame_tick = 1'b0;
    if (ctrl_fetch_start !== 1'b1 || ctrl_fetch_close !== 1'b0 || ctrl_seq_start !== 1'b1 ||
        ctrl_ibank_zero !== 1'b1 || ctrl_state !== USP_ST_RUN ||
        ctrl_fetch_addr !== s_in + s_stride)
      $fatal(
          1,
          "first ARMED tick, T+1: start %b close %b seq %b zero %b state %s addr %h, expected 1 0 1 1 RUN %h",
          ctrl_fetch_start,
          ctrl_fetch_close,
          ctrl_seq_start,
          ctrl_ibank_zero,
          state_name(
              ctrl_state
          ),
          ctrl_fetch_addr,
          s_in + s_stride
      );
    while (result_valid !== 1'b1) begin
      if (cycle > t0 + 30 + USP_L_OVERHEAD) $fatal(1, "first ARMED tick: no frame-0 result");
      step();
    end
    if (cycle != t0 + 30 + USP_L_OVERHEAD || result_frame_bad !== 1'b1 || result_channel !== 3'd0)
      $fatal(
          1,
          "first ARMED tick: frame-0 result at T+%0d bad %b channel %0d, expected T+%0d 1 0",
          cycle - t0,
          result_frame_bad,
          result_channel,
          30 + USP_L_OVERHEAD
      );
    frame_after(60);
    while (result_valid !== 1'b1) step();
    if (result_frame_bad !== 1'b0 || result_channel !== 3'd1)
      $fatal(
          1,
          "first ARMED tick: frame-1 result bad %b channel %0d, expected 0 1",
          result_frame_bad,
          result_channel
      );
    if (judged_bad != bad_before + 1 || start_closes == 0)
      $fatal(
          1,
          "first ARMED tick: %0d bad judgments, %0d in a start cycle",
          judged_bad - bad_before,
          start_closes
      );
    disarm("first ARMED tick");

    if (results == 0 || check_count == 0) $fatal(1, "no checks ran");
    foreach (stray_in_state[state])
    if (state != USP_ST_CONFIG && state <= USP_ST_STOPPING && stray_in_state[state] == 0)
      $fatal(1, "no stray pulse in state %s", state_name(3'(state)));
    $display(
        "TEST PASSED: ctrl checks=%0d results=%0d good=%0d bad=%0d dropped=%0d start_closes=%0d",
        check_count, results, judged_good, judged_bad, dropped_ticks, start_closes);
    $finish;
  end

endmodule
