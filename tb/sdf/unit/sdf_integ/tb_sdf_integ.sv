// Unit test of sdf_integ (sigma-delta front end specification, sections 5 and 10.5): snapshots
// must be I_N at the output's last bit modulo 2^33, from a direct boxcar convolution (N-fold
// running sum of raw); request at c_k + 5 with its tags and age (cycles waited), held until the
// ack (delays 0..7); the output boundary in the cycle after c_k + 1 of every window's last bit. Start,
// waiting for sync, sync restart and stop swept around a window's last bit, random settings,
// bitstreams, sync pulses, stops and reset in operation.
module tb_sdf_integ;
  `include "sdf_defs.vh"
  `include "sdf_unit_ref.svh"

  localparam integer RANDOM_RUNS = 300;
  localparam integer WATCHDOG_CYCLES = 6000000;
  localparam integer QUEUE = 8;
  localparam integer ACK_WAIT_MAX = SDF_NSLOT - 1;

  typedef enum int {
    STOPPED,
    WAITING,
    RUNNING
  } run_state_t;

  typedef struct {
    longint rise_edge;
    logic [SDF_DF_ACC_W-1:0] snap;
    bit newest;
    bit fresh;
    bit emit;
    bit first;
  } request_t;

  logic clk;
  logic rst_n;
  logic regs_run;
  logic regs_sync_en;
  logic regs_sync_pulse;
  logic [2:0] regs_ord;
  logic [7:0] regs_ratio_m1;
  logic cap_valid_q;
  logic cap_bit_q;
  logic comb_ack;
  logic integ_req_q;
  logic [SDF_AGE_W-1:0] integ_age_q;
  logic integ_bound_q;
  bit exp_bound;
  int unsigned bound_count;
  int unsigned age_max_seen;
  logic [SDF_DF_ACC_W-1:0] integ_snap_q;
  logic integ_newest_q;
  logic integ_fresh_q;
  logic integ_emit_q;
  logic integ_first_q;

  int unsigned seed;
  int unsigned check_count;
  int unsigned cycle_count;
  int unsigned request_count;
  int unsigned taken_count;
  int unsigned dropped_count;
  int unsigned restart_count;

  // Reference state after the last modelled edge.
  sdf_ref_filter ref_filter;
  longint edge_no;
  run_state_t model_state;
  request_t sched[QUEUE];  // outputs on their way to a request
  int sched_count;
  request_t pending;
  bit pending_valid;
  int pending_wait;  // cycles the pending request has been presented
  int ack_delay;  // cycle of the ack chosen for it
  longint last_output_edge;  // edge c_k + 1 of the newest completed output

  // Stimulus.
  real mod_level;
  real mod_target;
  real mod_acc;
  int bit_gap_min;
  int bit_gap_max;
  int bit_left;
  int force_bits;
  int forced_ack;  // -1: random delay, else this delay

  sdf_integ u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .regs_run       (regs_run),
      .regs_sync_en   (regs_sync_en),
      .regs_sync_pulse(regs_sync_pulse),
      .regs_ord       (regs_ord),
      .regs_ratio_m1  (regs_ratio_m1),
      .cap_valid_q    (cap_valid_q),
      .cap_bit_q      (cap_bit_q),
      .comb_ack       (comb_ack),
      .integ_req_q    (integ_req_q),
      .integ_age_q    (integ_age_q),
      .integ_bound_q  (integ_bound_q),
      .integ_snap_q   (integ_snap_q),
      .integ_newest_q (integ_newest_q),
      .integ_fresh_q  (integ_fresh_q),
      .integ_emit_q   (integ_emit_q),
      .integ_first_q  (integ_first_q)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > WATCHDOG_CYCLES) $fatal(1, "watchdog: test hung");
  end

  function automatic int unsigned rand_range(input int unsigned lo, input int unsigned hi);
    rand_range = lo + ($urandom % (hi - lo + 1));
  endfunction

  task automatic start_phase;
    model_state = RUNNING;
    ref_filter.start(int'(regs_ord), int'(regs_ratio_m1) + 1);
    restart_count++;
  endtask

  // Edge n samples run, SYNC_EN, the sync pulse, the ack and the capture of edge c = n - 1.
  task automatic model_edge;
    int     keep;
    longint raw_value;
    longint index;
    edge_no   = edge_no + 1;
    exp_bound = 1'b0;
    if (!rst_n) begin
      model_state   = STOPPED;
      sched_count   = 0;
      pending_valid = 1'b0;
      return;
    end
    if (pending_valid && comb_ack) begin
      pending_valid = 1'b0;
      taken_count++;
    end
    if (!regs_run) begin
      // Stop: nothing rises from this edge on; a pending request not taken ends here.
      if (pending_valid || sched_count > 0) dropped_count++;
      model_state   = STOPPED;
      sched_count   = 0;
      pending_valid = 1'b0;
      return;
    end
    case (model_state)
      // first edge of a run: a pulse in that first cycle already starts it
      STOPPED: if (regs_sync_en && !regs_sync_pulse) model_state = WAITING;
 else start_phase();
      WAITING: if (!regs_sync_en || regs_sync_pulse) start_phase();
      default: if (regs_sync_en && regs_sync_pulse) start_phase();
    endcase
    if (model_state == RUNNING && cap_valid_q) begin
      ref_filter.push(cap_bit_q);
      if (ref_filter.output_done()) begin
        if (sched_count == QUEUE) $fatal(1, "bench: request queue full");
        index = ref_filter.output_index();
        raw_value = ref_filter.raw();
        sched[sched_count].rise_edge = edge_no - 1 + SDF_INTEG_LAT;
        sched[sched_count].snap = SDF_DF_ACC_W'(ref_filter.integrator(raw_value, SDF_DF_ACC_W));
        sched[sched_count].newest = ref_filter.newest();
        sched[sched_count].fresh = index == 0;
        sched[sched_count].emit = index >= ref_filter.order - 1;
        sched[sched_count].first = index == ref_filter.order - 1;
        sched_count++;
        last_output_edge = edge_no;
        exp_bound = 1'b1;  // the window's last bit taken at c_k + 1 = this edge
      end
    end
    keep = 0;
    for (int i = 0; i < sched_count; i++) begin
      if (sched[i].rise_edge == edge_no) begin
        if (pending_valid) $fatal(1, "bench: a request rises while one is pending");
        pending = sched[i];
        pending_valid = 1'b1;
        pending_wait = 0;
        ack_delay = forced_ack >= 0 ? forced_ack : rand_range(0, ACK_WAIT_MAX);
        request_count++;
      end else begin
        sched[keep] = sched[i];
        keep++;
      end
    end
    sched_count = keep;
  endtask

  task automatic check_outputs;
    if (integ_req_q !== pending_valid)
      $fatal(1, "edge %0d: integ_req_q %b, expected %b", edge_no, integ_req_q, pending_valid);
    if (integ_bound_q !== exp_bound)
      $fatal(1, "edge %0d: integ_bound_q %b, expected %b", edge_no, integ_bound_q, exp_bound);
    if (exp_bound) bound_count++;
    if (pending_valid && integ_age_q !== SDF_AGE_W'(pending_wait))
      $fatal(
          1,
          "edge %0d: integ_age_q %0d, the request waited %0d cycles",
          edge_no,
          integ_age_q,
          pending_wait
      );
    if (pending_valid && pending_wait > age_max_seen) age_max_seen = pending_wait;
    check_count++;
    if (pending_valid) begin
      if (integ_snap_q !== pending.snap || integ_newest_q !== pending.newest ||
          integ_fresh_q !== pending.fresh || integ_emit_q !== pending.emit ||
          integ_first_q !== pending.first)
        $fatal(
            1,
            "edge %0d (request of %0d, N %0d R %0d): snap %h tags %b%b%b%b, expected %h %b%b%b%b",
            edge_no,
            pending.rise_edge,
            regs_ord,
            regs_ratio_m1 + 1,
            integ_snap_q,
            integ_newest_q,
            integ_fresh_q,
            integ_emit_q,
            integ_first_q,
            pending.snap,
            pending.newest,
            pending.fresh,
            pending.emit,
            pending.first
        );
      check_count++;
    end
  endtask

  task automatic drive_inputs;
    cap_valid_q = 1'b0;
    if (bit_left <= 0) begin
      cap_valid_q = 1'b1;
      if (force_bits > 0) begin
        cap_bit_q = 1'b1;
      end else if (force_bits < 0) begin
        cap_bit_q = 1'b0;
      end else begin
        mod_level = mod_level + (mod_target - mod_level) * 0.02;
        if (rand_range(0, 299) == 0) mod_target = real'(int'(rand_range(0, 2000)) - 1000) / 1000.0;
        cap_bit_q = mod_acc >= 0.0;
        mod_acc   = mod_acc + mod_level - (cap_bit_q ? 1.0 : -1.0);
      end
      bit_left = rand_range(bit_gap_min, bit_gap_max);
    end
    bit_left--;
    // The comb's ack: in the chosen cycle of the pending request's wait (at most 7 cycles).
    comb_ack = pending_valid && pending_wait == ack_delay;
    if (pending_valid) pending_wait++;
  endtask

  // regs_sync_pulse is set by the caller for one step; it is cleared after it.
  task automatic step;
    drive_inputs();
    model_edge();
    @(negedge clk);
    check_outputs();
    regs_sync_pulse = 1'b0;
  endtask

  task automatic steps(input int count);
    repeat (count) step();
  endtask

  // Settings change only while the filter is stopped (locked with EN 1).
  task automatic configure(input int order, input int ratio, input bit sync_en);
    regs_run = 1'b0;
    steps(2);
    regs_ord = 3'(order);
    regs_ratio_m1 = 8'(ratio - 1);
    regs_sync_en = sync_en;
    steps(2);
    regs_run = 1'b1;
  endtask

  task automatic do_reset(input int cycles);
    rst_n = 1'b0;
    regs_run = 1'b0;
    regs_sync_en = 1'b0;
    steps(cycles);
    rst_n = 1'b1;
    steps(2);
  endtask

  task automatic wait_output;
    longint seen;
    seen = last_output_edge;
    while (last_output_edge == seen) step();
  endtask

  // Stop at w = c_k + distance after an output's last bit (c_k = its edge - 1): distance <= 4
  // never requests, distance >= 12 always delivers, in between the ack decides.
  task automatic stop_sweep(input int order, input int ratio);
    bit_gap_min = 3;
    bit_gap_max = 3;
    for (int distance = 0; distance <= 14; distance++) begin
      for (
          int delay = 0; delay <= ACK_WAIT_MAX; delay += (distance >= 5 && distance <= 12) ? 1 : 7
      ) begin
        int     taken_before;
        longint last_bit_edge;
        configure(order, ratio, 1'b0);
        forced_ack = delay;
        repeat (order + 1) wait_output();
        taken_before  = taken_count;
        // the last output's c_k is last_output_edge - 1; run falls at w = c_k + distance
        last_bit_edge = last_output_edge - 1;
        while (edge_no < last_bit_edge + distance) step();
        regs_run = 1'b0;
        steps(12);
        if (distance >= 12 && taken_count != taken_before + 1)
          $fatal(1, "stop at c_k + %0d: request not delivered", distance);
        if (distance <= 4 && taken_count != taken_before)
          $fatal(1, "stop at c_k + %0d: request delivered", distance);
        check_count++;
      end
    end
    forced_ack = -1;
  endtask

  // Sync pulse at c_k + distance of an output's last bit, distance -3 .. 6.
  task automatic sync_sweep(input int order, input int ratio);
    longint last_bit_edge;
    bit_gap_min = 3;
    bit_gap_max = 3;
    for (int distance = -3; distance <= 6; distance++) begin
      configure(order, ratio, 1'b1);
      regs_sync_pulse = 1'b1;
      step();
      repeat (order + 1) wait_output();
      // next output's last bit: capture edge last_output_edge - 1 + ratio * gap (gap fixed);
      // the pulse is in the cycle after edge c_k + distance
      last_bit_edge = last_output_edge - 1 + ratio * bit_gap_min;
      while (edge_no < last_bit_edge + distance) step();
      regs_sync_pulse = 1'b1;
      step();
      repeat (order + 1) wait_output();
    end
  endtask

  initial begin
    int order;
    int ratio;
    int run_cycles;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    ref_filter = new();
    check_count = 0;
    cycle_count = 0;
    request_count = 0;
    bound_count = 0;
    age_max_seen = 0;
    exp_bound = 1'b0;
    taken_count = 0;
    dropped_count = 0;
    restart_count = 0;
    edge_no = 0;
    model_state = STOPPED;
    sched_count = 0;
    pending_valid = 1'b0;
    pending_wait = 0;
    ack_delay = 0;
    last_output_edge = 0;
    mod_level = 0.0;
    mod_target = -0.3;
    mod_acc = 0.0;
    bit_gap_min = 3;
    bit_gap_max = 3;
    bit_left = 0;
    force_bits = 0;
    forced_ack = -1;
    regs_run = 1'b0;
    regs_sync_en = 1'b0;
    regs_sync_pulse = 1'b0;
    regs_ord = 3'd3;
    regs_ratio_m1 = 8'd63;
    cap_valid_q = 1'b0;
    cap_bit_q = 1'b0;
    comb_ack = 1'b0;
    do_reset(3);

    // Reset settings, fastest bits (3 cycles), R = 4 with the slowest acks.
    regs_run = 1'b1;
    repeat (6) wait_output();
    configure(1, 4, 1'b0);
    forced_ack = ACK_WAIT_MAX;
    repeat (40) wait_output();
    forced_ack = -1;
    configure(4, 4, 1'b0);
    repeat (40) wait_output();
    // Full scale sinc4, R = 256: raw = +2^32 and -2^32, integrators wrapping modulo 2^33.
    force_bits = 1;
    configure(4, 256, 1'b0);
    repeat (8) wait_output();
    force_bits = -1;
    repeat (6) wait_output();
    force_bits = 0;
    repeat (6) wait_output();

    stop_sweep(1, 4);
    stop_sweep(3, 5);
    sync_sweep(2, 4);
    sync_sweep(4, 7);

    // Waiting for sync: no request until the pulse; SYNC_EN cleared while waiting starts it.
    configure(2, 8, 1'b1);
    steps(400);
    regs_sync_en = 1'b0;
    repeat (4) wait_output();

    // Random settings, bit spacing, sync pulses with SYNC_EN on and off, stops, reset.
    for (int run = 0; run < RANDOM_RUNS; run++) begin
      order = rand_range(1, 4);
      ratio = rand_range(0, 3) == 0 ? rand_range(4, 256) : rand_range(4, 16);
      configure(order, ratio, rand_range(0, 3) == 0);
      bit_gap_min = rand_range(3, 4);
      bit_gap_max = bit_gap_min + rand_range(0, 5);
      run_cycles  = rand_range(300, 6000);
      for (int cycle = 0; cycle < run_cycles; cycle++) begin
        case (rand_range(
            0, 999
        ))
          0, 1, 2: regs_sync_pulse = 1'b1;
          3: regs_sync_en = ~regs_sync_en;
          4: begin
            regs_run = 1'b0;
            steps(rand_range(1, 3));
            regs_run = 1'b1;
          end
          5: if (rand_range(0, 3) == 0) do_reset(rand_range(1, 3));
          6:
          if (rand_range(0, 3) == 0) begin
            // sync pulses while stopped do nothing
            regs_run = 1'b0;
            regs_sync_pulse = 1'b1;
            steps(3);
            regs_run = 1'b1;
          end
          default: ;
        endcase
        step();
      end
    end

    if (request_count < 5000 || restart_count < 500)
      $fatal(1, "too little activity: %0d requests, %0d starts", request_count, restart_count);
    if (bound_count < request_count || age_max_seen != ACK_WAIT_MAX)
      $fatal(
          1,
          "boundaries %0d for %0d requests, largest age %0d",
          bound_count,
          request_count,
          age_max_seen
      );
    $display(
        "TEST PASSED: sdf_integ checks=%0d requests=%0d taken=%0d dropped=%0d starts=%0d bounds=%0d",
        check_count, request_count, taken_count, dropped_count, restart_count, bound_count);
    $finish;
  end

endmodule
