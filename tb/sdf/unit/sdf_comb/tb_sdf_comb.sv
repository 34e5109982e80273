// Unit test of sdf_comb (sigma-delta front end specification, sections 5 and 10.6): eight request
// generators with their own bitstreams and request ages; every output must be
// sat16((raw - DF_OFS) >>> SHIFT) with raw from a direct boxcar convolution, on its channel's
// output, exactly 14 edges after its request rose (c_k + 19) whatever its slot, with SAT and
// FIRST; comb_ack exactly at slot = channel (0 after reset). Full-scale, offset and shift corners,
// random orders and ratios, requests back to back, settings moving, reset in operation.
module tb_sdf_comb;
  `include "sdf_defs.vh"
  `include "sdf_unit_ref.svh"

  localparam integer RANDOM_CYCLES = 300000;
  localparam integer WATCHDOG_CYCLES = 1000000;
  localparam integer OUT_RING = 32;
  localparam integer PIPE_LAT = 7;  // service cycle after edge a -> result at a + 7
  localparam integer HOLD_TO = SDF_AGE_MAX;  // then held 7 - age edges: c_k + 19 for every age

  logic [SDF_NCH-1:0] integ_req_q;
  logic [SDF_NCH*SDF_AGE_W-1:0] integ_age_q;
  logic [SDF_NCH*SDF_DF_ACC_W-1:0] integ_snap_q;
  logic [SDF_NCH-1:0] integ_newest_q;
  logic [SDF_NCH-1:0] integ_fresh_q;
  logic [SDF_NCH-1:0] integ_emit_q;
  logic [SDF_NCH-1:0] integ_first_q;
  logic [SDF_NCH*3-1:0] regs_df_ord;
  logic [SDF_NCH*SDF_DF_SHIFT_W-1:0] regs_df_shift;
  logic [SDF_NCH*SDF_DF_OFS_W-1:0] regs_df_ofs;
  logic [SDF_NCH-1:0] comb_ack;
  logic [SDF_NCH-1:0] comb_valid_q;
  logic [SDF_NCH*SDF_DATA_W-1:0] comb_data_q;
  logic [SDF_NCH-1:0] comb_sat_q;
  logic [SDF_NCH-1:0] comb_first_q;
  logic clk;
  logic rst_n;

  int unsigned seed;
  int unsigned check_count;
  int unsigned cycle_count;
  int unsigned output_count;
  int unsigned sat_count;
  int unsigned ack_count;
  int unsigned age_hist[SDF_AGE_MAX+1];
  int unsigned multi_count;  // edges with outputs of two or more channels

  // Request generators, one per channel.
  sdf_ref_filter gen_filter[SDF_NCH];
  longint gen_raw[SDF_NCH];  // raw of the held request
  int gen_wait[SDF_NCH];  // cycles before the next request
  bit gen_restart[SDF_NCH];  // next request starts a run
  real gen_level[SDF_NCH];
  real gen_acc[SDF_NCH];
  int gen_force[SDF_NCH];  // 0 modulator, 1 all +1, -1 all -1
  int gen_gap_max;  // 0: back to back after each ack
  int gen_ord[SDF_NCH];
  int gen_ratio[SDF_NCH];

  // Reference of the schedule and the outputs.
  longint edge_no;
  longint slot_base;  // edge before reset release: slot 0 after it
  bit [SDF_NCH-1:0] exp_valid[OUT_RING];
  bit [SDF_DATA_W-1:0] exp_data[OUT_RING][SDF_NCH];
  bit exp_sat[OUT_RING][SDF_NCH];
  bit exp_first[OUT_RING][SDF_NCH];
  longint exp_raw[OUT_RING][SDF_NCH];
  int gen_age[SDF_NCH];  // cycles the pending request has waited

  sdf_comb u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .integ_req_q   (integ_req_q),
      .integ_age_q   (integ_age_q),
      .integ_snap_q  (integ_snap_q),
      .integ_newest_q(integ_newest_q),
      .integ_fresh_q (integ_fresh_q),
      .integ_emit_q  (integ_emit_q),
      .integ_first_q (integ_first_q),
      .regs_df_ord   (regs_df_ord),
      .regs_df_shift (regs_df_shift),
      .regs_df_ofs   (regs_df_ofs),
      .comb_ack      (comb_ack),
      .comb_valid_q  (comb_valid_q),
      .comb_data_q   (comb_data_q),
      .comb_sat_q    (comb_sat_q),
      .comb_first_q  (comb_first_q)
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

  // Output formula of 5.1 on the exact raw value.
  function automatic longint scaled(input longint raw_value, input int channel);
    longint diff;
    diff   = raw_value - longint'($signed(regs_df_ofs[channel*SDF_DF_OFS_W+:SDF_DF_OFS_W]));
    scaled = diff >>> regs_df_shift[channel*SDF_DF_SHIFT_W+:SDF_DF_SHIFT_W];
  endfunction

  function automatic int ord_of(input int channel);
    ord_of = int'(regs_df_ord[channel*3+:3]);
  endfunction

  // Next request of a channel: R more bits of its stream, the exact raw of the output they
  // complete, and the integrator snapshot that the combs must turn back into it.
  task automatic next_request(input int channel);
    longint index;
    bit     value;
    if (gen_restart[channel]) begin
      gen_restart[channel] = 1'b0;
      gen_filter[channel].start(gen_ord[channel], gen_ratio[channel]);
      regs_df_ord[channel*3+:3] = 3'(gen_ord[channel]);
    end
    repeat (gen_filter[channel].ratio) begin
      if (gen_force[channel] > 0) begin
        value = 1'b1;
      end else if (gen_force[channel] < 0) begin
        value = 1'b0;
      end else begin
        value = gen_acc[channel] >= 0.0;
        gen_acc[channel] = gen_acc[channel] + gen_level[channel] - (value ? 1.0 : -1.0);
      end
      gen_filter[channel].push(value);
    end
    index = gen_filter[channel].output_index();
    gen_raw[channel] = gen_filter[channel].raw();
    integ_snap_q[channel*SDF_DF_ACC_W+:SDF_DF_ACC_W] =
        SDF_DF_ACC_W'(gen_filter[channel].integrator(gen_raw[channel], SDF_DF_ACC_W));
    integ_newest_q[channel] = gen_filter[channel].newest();
    integ_fresh_q[channel] = index == 0;
    integ_emit_q[channel] = index >= gen_filter[channel].order - 1;
    integ_first_q[channel] = index == gen_filter[channel].order - 1;
    integ_req_q[channel] = 1'b1;
    gen_age[channel] = 0;
  endtask

  // A new run of a channel: order, ratio and bit source; the next request is fresh.
  task automatic new_run(input int channel, input int order, input int ratio, input int force_bits);
    gen_restart[channel] = 1'b1;
    gen_ord[channel] = order;
    gen_ratio[channel] = ratio;
    gen_force[channel] = force_bits;
    gen_level[channel] = real'(int'(rand_range(0, 1800)) - 900) / 1000.0;
    gen_acc[channel] = 0.0;
  endtask

  task automatic set_scaling(input int channel, input int shift, input logic [31:0] offset);
    regs_df_shift[channel*SDF_DF_SHIFT_W+:SDF_DF_SHIFT_W] = SDF_DF_SHIFT_W'(shift);
    regs_df_ofs[channel*SDF_DF_OFS_W+:SDF_DF_OFS_W] = offset;
  endtask

  // One cycle: inputs for the cycle after edge edge_no are set here, comb_ack is checked
  // against the slot, the service is booked, then the edge comes and the outputs are checked.
  task automatic step;
    int                   slot;
    int                   ring;
    longint               value;
    bit     [SDF_NCH-1:0] exp_ack;
    for (int c = 0; c < SDF_NCH; c++) begin
      if (!integ_req_q[c] && rst_n) begin
        if (gen_wait[c] <= 0) next_request(c);
        else gen_wait[c]--;
      end
      integ_age_q[c*SDF_AGE_W+:SDF_AGE_W] = SDF_AGE_W'(gen_age[c]);
    end
    #1;
    slot = int'((edge_no - slot_base) % SDF_NSLOT);
    exp_ack = '0;
    if (rst_n) for (int c = 0; c < SDF_NCH; c++) exp_ack[c] = integ_req_q[c] && slot == c;
    if (comb_ack !== exp_ack)
      $fatal(
          1,
          "cycle after edge %0d (slot %0d): comb_ack %b, expected %b (requests %b)",
          edge_no,
          slot,
          comb_ack,
          exp_ack,
          integ_req_q
      );
    check_count++;
    for (int c = 0; c < SDF_NCH; c++) begin
      if (exp_ack[c]) begin
        ack_count++;
        age_hist[gen_age[c]]++;
        if (integ_emit_q[c]) begin
          // the request rose gen_age cycles ago: out 14 edges after that, whatever the slot
          ring = int'((edge_no + PIPE_LAT + HOLD_TO - gen_age[c]) % OUT_RING);
          value = scaled(gen_raw[c], c);
          exp_valid[ring][c] = 1'b1;
          exp_sat[ring][c] = value > 32767 || value < -32768;
          exp_data[ring][c] = value > 32767 ? 16'h7FFF : (value < -32768 ? 16'h8000 : 16'(value));
          exp_first[ring][c] = integ_first_q[c];
          exp_raw[ring][c] = gen_raw[c];
        end
      end
    end
    @(negedge clk);
    edge_no++;
    ring = int'(edge_no % OUT_RING);
    if (!rst_n) exp_valid[ring] = '0;
    if (comb_valid_q !== exp_valid[ring])
      $fatal(1, "edge %0d: comb_valid_q %b, expected %b", edge_no, comb_valid_q, exp_valid[ring]);
    if ($countones(exp_valid[ring]) > 1) multi_count++;
    for (int c = 0; c < SDF_NCH; c++) begin
      if (exp_valid[ring][c]) begin
        if (comb_data_q[c*SDF_DATA_W+:SDF_DATA_W] !== exp_data[ring][c] ||
            comb_sat_q[c] !== exp_sat[ring][c] || comb_first_q[c] !== exp_first[ring][c])
          $fatal(
              1,
              "edge %0d: channel %0d data %h SAT %b FIRST %b, expected %h %b %b (raw %0d)",
              edge_no,
              c,
              comb_data_q[c*SDF_DATA_W+:SDF_DATA_W],
              comb_sat_q[c],
              comb_first_q[c],
              exp_data[ring][c],
              exp_sat[ring][c],
              exp_first[ring][c],
              exp_raw[ring][c]
          );
        output_count++;
        if (exp_sat[ring][c]) sat_count++;
      end
    end
    exp_valid[ring] = '0;
    check_count++;
    // the integ drops its request after the ack; a waiting one ages
    for (int c = 0; c < SDF_NCH; c++) begin
      if (exp_ack[c]) begin
        integ_req_q[c] = 1'b0;
        gen_wait[c] = gen_gap_max == 0 ? 0 : rand_range(0, gen_gap_max);
      end else if (integ_req_q[c]) begin
        gen_age[c]++;
      end
    end
  endtask

  task automatic steps(input int count);
    repeat (count) step();
  endtask

  task automatic do_reset(input int cycles);
    rst_n = 1'b0;
    integ_req_q = '0;
    for (int i = 0; i < OUT_RING; i++) exp_valid[i] = '0;
    steps(cycles);
    rst_n = 1'b1;
    slot_base = edge_no;
    for (int c = 0; c < SDF_NCH; c++) new_run(c, gen_ord[c], gen_ratio[c], gen_force[c]);
  endtask

  // Every channel in one configuration until each has delivered some outputs.
  task automatic all_channels(input int order, input int ratio, input int force_bits,
                              input int outputs);
    for (int c = 0; c < SDF_NCH; c++) new_run(c, order, ratio, force_bits);
    steps(outputs * SDF_NSLOT + SDF_NSLOT * (order + 1) + 20);
  endtask

  initial begin
    int channel;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    check_count = 0;
    cycle_count = 0;
    output_count = 0;
    sat_count = 0;
    ack_count = 0;
    edge_no = 0;
    slot_base = 0;
    gen_gap_max = 0;
    integ_req_q = '0;
    integ_age_q = '0;
    integ_snap_q = '0;
    integ_newest_q = '0;
    integ_fresh_q = '0;
    integ_emit_q = '0;
    integ_first_q = '0;
    regs_df_ord = {SDF_NCH{3'd3}};
    regs_df_shift = {SDF_NCH{5'd3}};
    regs_df_ofs = '0;
    for (int c = 0; c < SDF_NCH; c++) begin
      gen_filter[c] = new();
      gen_wait[c] = 0;
      gen_ord[c] = 3;
      gen_ratio[c] = 64;
      gen_force[c] = 0;
      gen_age[c] = 0;
      new_run(c, 3, 64, 0);
    end
    for (int i = 0; i <= SDF_AGE_MAX; i++) age_hist[i] = 0;
    multi_count = 0;
    for (int i = 0; i < OUT_RING; i++) exp_valid[i] = '0;
    do_reset(3);

    // Back to back: one output per cycle over all eight channels.
    all_channels(3, 64, 0, 30);
    all_channels(1, 4, 0, 30);
    // Full scale sinc4, R = 256: raw +2^32 (fix-up) and -2^32, shifts 0 (SAT), 17, 31 and
    // offsets at both 32-bit ends (35-bit difference).
    for (int c = 0; c < SDF_NCH; c++) set_scaling(c, c < 4 ? 31 : 0, c % 2 ? 32'h8000_0000 : 0);
    all_channels(4, 256, 1, 8);
    all_channels(4, 256, -1, 8);
    for (int c = 0; c < SDF_NCH; c++) set_scaling(c, 17 + c, c % 2 ? 32'h7FFF_FFFF : 32'h8000_0001);
    all_channels(4, 256, 1, 8);
    all_channels(4, 256, -1, 8);
    for (int c = 0; c < SDF_NCH; c++) set_scaling(c, 3, 0);

    // Random: per channel new runs (order 1..4, ratio 4..256), bit sources, scaling changed at
    // any time (used as in the service cycle), request gaps from back to back to sparse.
    for (int cycle = 0; cycle < RANDOM_CYCLES; cycle++) begin
      case (rand_range(
          0, 499
      ))
        0, 1, 2, 3: begin
          channel = rand_range(0, SDF_NCH - 1);
          new_run(channel, rand_range(1, 4), rand_range(0, 3) == 0 ? rand_range(4, 256
                  ) : rand_range(4, 12), rand_range(0, 9) == 0 ? (rand_range(0, 1) ? 1 : -1) : 0);
        end
        4, 5, 6:
        set_scaling(rand_range(0, SDF_NCH - 1), rand_range(0, 31), rand_range(0, 1
                    ) ? 32'($urandom) : 32'(int'(rand_range(0, 2000)) - 1000));
        7: gen_gap_max = rand_range(0, 1) ? 0 : rand_range(1, 40);
        8: if (rand_range(0, 9) == 0) do_reset(rand_range(1, 3));
        default: ;
      endcase
      step();
    end

    if (output_count < 50000 || sat_count < 100)
      $fatal(1, "too little activity: %0d outputs, %0d saturated", output_count, sat_count);
    for (int i = 0; i <= SDF_AGE_MAX; i++)
    if (age_hist[i] == 0) $fatal(1, "no request served at age %0d", i);
    if (multi_count == 0) $fatal(1, "no edge with outputs of two channels");
    $display(
        "TEST PASSED: sdf_comb checks=%0d acks=%0d outputs=%0d saturated=%0d multi=%0d age0=%0d age7=%0d",
        check_count, ack_count, output_count, sat_count, multi_count, age_hist[0],
        age_hist[SDF_AGE_MAX]);
    $finish;
  end

endmodule
