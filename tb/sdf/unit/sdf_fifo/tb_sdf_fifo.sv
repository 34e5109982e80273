// Unit test of sdf_fifo with sdf_fifo_mem (sigma-delta front end specification, sections 8 and
// 10.10) against a queue model: up to eight samples offered at one edge, taken in channel order,
// the i-th kept while level + i < 16 (even when the head leaves) with its pulse and GAP, order,
// payload, level, hold until ready, presentation from the write edge when nothing is ahead,
// memory words in order at distinct addresses; the worst-case rate in bursts of eight with a
// sink ready 3 in 4 loses nothing; the storage alone. Random back-pressure and offers, stalls,
// reset in operation.
module tb_sdf_fifo;
  `include "sdf_defs.vh"

  localparam integer RANDOM_CYCLES = 200000;
  localparam integer WATCHDOG_CYCLES = 600000;
  localparam integer DEPTH = SDF_FIFO_DEPTH;
  localparam integer PRESENT_MAX = 0;  // section 8: presented from the write edge
  localparam integer LOG = 64;  // accepted words remembered for the memory-write check

  logic clk;
  logic rst_n;
  logic [SDF_NCH-1:0] comb_valid_q;
  logic [SDF_NCH*SDF_DATA_W-1:0] comb_data_q;
  logic [SDF_NCH-1:0] comb_sat_q;
  logic [SDF_NCH-1:0] comb_first_q;
  logic sdf_out_ready;
  logic sdf_out_valid;
  logic [SDF_DATA_W-1:0] sdf_out_data;
  logic [SDF_CH_W-1:0] sdf_out_chan;
  logic [SDF_FLAGS_W-1:0] sdf_out_flags;
  logic [SDF_NCH-1:0] fifo_drop_q;
  logic [SDF_FIFO_LVL_W-1:0] fifo_level_q;
  logic [SDF_NCH-1:0] fifo_mem_wr_en;
  logic [SDF_NCH*SDF_FIFO_AW-1:0] fifo_mem_wr_addr;
  logic [SDF_NCH*SDF_WORD_W-1:0] fifo_mem_wr_data;
  logic [SDF_FIFO_AW-1:0] fifo_mem_rd_addr;
  logic [SDF_WORD_W-1:0] fmem_rd_data;

  // sdf_fifo_mem on its own
  logic [SDF_NCH-1:0] alone_wr_en;
  logic [SDF_NCH*SDF_FIFO_AW-1:0] alone_wr_addr;
  logic [SDF_NCH*SDF_WORD_W-1:0] alone_wr_data;
  logic [SDF_FIFO_AW-1:0] alone_rd_addr;
  logic [SDF_WORD_W-1:0] alone_rd_data;
  logic [SDF_WORD_W-1:0] alone_model[1<<SDF_FIFO_AW];
  bit [(1<<SDF_FIFO_AW)-1:0] alone_known;

  int unsigned seed;
  int unsigned check_count;
  int unsigned cycle_count;
  int unsigned accept_count;
  int unsigned drop_count;
  int unsigned pop_count;
  int unsigned gap_count;
  int unsigned multi_count;  // edges with two or more samples kept
  int latency_min;

  // Queue model: words as the stream shows them, {flags, channel, data}.
  logic [SDF_WORD_W-1:0] queue[DEPTH];
  longint queue_edge[DEPTH];  // edge at which each word was written
  int queue_head;
  int queue_count;
  bit [SDF_NCH-1:0] gap_pending;
  bit [SDF_NCH-1:0] exp_drop;
  longint edge_no;
  int absent_cycles;  // cycles with a sample held and valid low
  bit prev_stall;  // valid and not ready in the cycle before
  logic [SDF_WORD_W-1:0] prev_payload;
  // Memory writes must be accepted words, in order.
  logic [SDF_WORD_W-1:0] accepted[LOG];
  longint accepted_total;
  longint mem_matched;

  int ready_pct;
  int offer_pct;
  int ready_pattern;  // 0 random, else a 4-cycle mask

  sdf_fifo u_fifo (
      .clk             (clk),
      .rst_n           (rst_n),
      .comb_valid_q    (comb_valid_q),
      .comb_data_q     (comb_data_q),
      .comb_sat_q      (comb_sat_q),
      .comb_first_q    (comb_first_q),
      .sdf_out_ready   (sdf_out_ready),
      .sdf_out_valid   (sdf_out_valid),
      .sdf_out_data    (sdf_out_data),
      .sdf_out_chan    (sdf_out_chan),
      .sdf_out_flags   (sdf_out_flags),
      .fifo_drop_q     (fifo_drop_q),
      .fifo_level_q    (fifo_level_q),
      .fifo_mem_wr_en  (fifo_mem_wr_en),
      .fifo_mem_wr_addr(fifo_mem_wr_addr),
      .fifo_mem_wr_data(fifo_mem_wr_data),
      .fifo_mem_rd_addr(fifo_mem_rd_addr),
      .fmem_rd_data    (fmem_rd_data)
  );

  sdf_fifo_mem u_mem (
      .clk             (clk),
      .fifo_mem_wr_en  (fifo_mem_wr_en),
      .fifo_mem_wr_addr(fifo_mem_wr_addr),
      .fifo_mem_wr_data(fifo_mem_wr_data),
      .fifo_mem_rd_addr(fifo_mem_rd_addr),
      .fmem_rd_data    (fmem_rd_data)
  );

  sdf_fifo_mem u_mem_alone (
      .clk             (clk),
      .fifo_mem_wr_en  (alone_wr_en),
      .fifo_mem_wr_addr(alone_wr_addr),
      .fifo_mem_wr_data(alone_wr_data),
      .fifo_mem_rd_addr(alone_rd_addr),
      .fmem_rd_data    (alone_rd_data)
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

  function automatic logic [SDF_WORD_W-1:0] stream_word;
    stream_word = {sdf_out_flags, sdf_out_chan, sdf_out_data};
  endfunction

  task automatic model_reset;
    queue_head = 0;
    queue_count = 0;
    gap_pending = '0;
    exp_drop = '0;
    absent_cycles = 0;
    prev_stall = 1'b0;
  endtask

  // Checks of the state after the last edge (flops), made before the next inputs are set.
  task automatic check_after_edge;
    if (fifo_level_q !== SDF_FIFO_LVL_W'(queue_count))
      $fatal(1, "edge %0d: fifo_level_q %0d, expected %0d", edge_no, fifo_level_q, queue_count);
    if (fifo_drop_q !== exp_drop)
      $fatal(1, "edge %0d: fifo_drop_q %b, expected %b", edge_no, fifo_drop_q, exp_drop);
    if (!rst_n && (sdf_out_valid !== 1'b0 || stream_word() !== '0))
      $fatal(1, "edge %0d: stream pins not 0 in reset", edge_no);
    if (prev_stall && (sdf_out_valid !== 1'b1 || stream_word() !== prev_payload))
      $fatal(1, "edge %0d: valid or payload changed without ready", edge_no);
    check_count++;
  endtask

  // The cycle's inputs are set; check the stream and the memory writes, then model the edge.
  task automatic cycle_checks_and_model;
    bit                          pop;
    bit                          accept;
    logic [      SDF_WORD_W-1:0] offered;
    bit                          found;
    int                          rank;
    int                          held_before;
    int                          kept;
    bit   [(1<<SDF_FIFO_AW)-1:0] addr_used;
    if (sdf_out_valid === 1'b1) begin
      if (queue_count == 0) $fatal(1, "edge %0d: valid with no sample held", edge_no);
      if (stream_word() !== queue[queue_head])
        $fatal(
            1, "edge %0d: stream shows %h, expected %h", edge_no, stream_word(), queue[queue_head]
        );
      check_count++;
    end else if (sdf_out_valid !== 1'b0) begin
      $fatal(1, "edge %0d: sdf_out_valid unknown", edge_no);
    end
    if (queue_count > 0 && sdf_out_valid !== 1'b1) begin
      absent_cycles++;
      if (absent_cycles > PRESENT_MAX)
        $fatal(
            1, "edge %0d: a sample held for %0d cycles is not presented", edge_no, absent_cycles
        );
    end else begin
      absent_cycles = 0;
    end
    pop = sdf_out_valid === 1'b1 && sdf_out_ready;
    prev_stall = sdf_out_valid === 1'b1 && !sdf_out_ready;
    prev_payload = stream_word();
    // the samples offered at this edge, in channel order: the i-th is kept if level + i < 16
    held_before = queue_count;
    rank = 0;
    for (int c = 0; c < SDF_NCH; c++) begin
      if (rst_n && comb_valid_q[c]) begin
        if (held_before + rank < DEPTH) begin
          accepted[accepted_total%LOG] = {
            comb_first_q[c], gap_pending[c], comb_sat_q[c], SDF_CH_W'(c), comb_data_q[c*16+:16]
          };
          accepted_total++;
        end
        rank++;
      end
    end
    // The memory writes hold accepted words (this cycle's or earlier ones), in port order, at
    // distinct addresses.
    addr_used = '0;
    for (int p = 0; p < SDF_NCH; p++) begin
      if (rst_n && fifo_mem_wr_en[p] === 1'b1) begin
        if (addr_used[fifo_mem_wr_addr[p*SDF_FIFO_AW+:SDF_FIFO_AW]])
          $fatal(1, "edge %0d: two memory writes to one address", edge_no + 1);
        addr_used[fifo_mem_wr_addr[p*SDF_FIFO_AW+:SDF_FIFO_AW]] = 1'b1;
        found = 1'b0;
        while (mem_matched < accepted_total && !found) begin
          if (accepted[mem_matched%LOG] === fifo_mem_wr_data[p*SDF_WORD_W+:SDF_WORD_W])
            found = 1'b1;
          mem_matched++;
        end
        if (!found)
          $fatal(
              1,
              "edge %0d: memory write %h (port %0d) is no accepted word in order",
              edge_no + 1,
              fifo_mem_wr_data[p*SDF_WORD_W+:SDF_WORD_W],
              p
          );
        check_count++;
      end
    end
    if (pop && sdf_out_valid === 1'b1) begin
      if (edge_no + 1 - queue_edge[queue_head] < latency_min)
        latency_min = int'(edge_no + 1 - queue_edge[queue_head]);
      queue_head = (queue_head + 1) % DEPTH;
      queue_count--;
      pop_count++;
    end
    // the edge: a drop is decided on the count held before it and the rank, pop or not
    exp_drop = '0;
    rank = 0;
    kept = 0;
    for (int c = 0; c < SDF_NCH; c++) begin
      if (rst_n && comb_valid_q[c]) begin
        offered = {
          comb_first_q[c], gap_pending[c], comb_sat_q[c], SDF_CH_W'(c), comb_data_q[c*16+:16]
        };
        if (held_before + rank < DEPTH) begin
          queue[(queue_head+queue_count)%DEPTH] = offered;
          queue_edge[(queue_head+queue_count)%DEPTH] = edge_no + 1;
          queue_count++;
          if (gap_pending[c]) gap_count++;
          gap_pending[c] = 1'b0;
          accept_count++;
          kept++;
        end else begin
          exp_drop[c] = 1'b1;
          gap_pending[c] = 1'b1;
          drop_count++;
        end
        rank++;
      end
    end
    if (kept > 1) multi_count++;
    if (!rst_n) model_reset();
  endtask

  // sdf_fifo_mem alone: the read follows its address at once; a write shows after the edge.
  task automatic mem_alone_check;
    if (alone_known[alone_rd_addr] && alone_rd_data !== alone_model[alone_rd_addr])
      $fatal(
          1,
          "sdf_fifo_mem: read %0d gives %h, expected %h",
          alone_rd_addr,
          alone_rd_data,
          alone_model[alone_rd_addr]
      );
    check_count++;
  endtask

  // Up to eight writes at distinct addresses.
  task automatic mem_alone_inputs;
    int base;
    base = rand_range(0, 15);
    for (int p = 0; p < SDF_NCH; p++) begin
      alone_wr_en[p] = rand_range(0, 3) == 0;
      alone_wr_addr[p*SDF_FIFO_AW+:SDF_FIFO_AW] = SDF_FIFO_AW'(base + 2 * p + (p % 2));
      alone_wr_data[p*SDF_WORD_W+:SDF_WORD_W] = SDF_WORD_W'($urandom);
    end
    alone_rd_addr = rand_range(0, 2) == 0 ? alone_wr_addr[0+:SDF_FIFO_AW] : SDF_FIFO_AW'($urandom);
  endtask

  // offer_pct per channel; burst_mask: these channels offer together this cycle
  int burst_mask;
  task automatic drive_inputs;
    for (int c = 0; c < SDF_NCH; c++) begin
      comb_valid_q[c] = burst_mask >= 0 ? burst_mask[c] : rand_range(1, 100) <= offer_pct;
      comb_data_q[c*16+:16] = SDF_DATA_W'($urandom);
      comb_sat_q[c] = 1'($urandom);
      comb_first_q[c] = rand_range(0, 7) == 0;
    end
    if (ready_pattern != 0) sdf_out_ready = ready_pattern[edge_no%4];
    else sdf_out_ready = rand_range(1, 100) <= ready_pct;
  endtask

  task automatic step;
    check_after_edge();
    // the memory alone: the read after the last edge, then a new address read at once
    mem_alone_check();
    drive_inputs();
    mem_alone_inputs();
    #1;
    mem_alone_check();
    cycle_checks_and_model();
    for (int p = 0; p < SDF_NCH; p++) begin
      if (alone_wr_en[p]) begin
        alone_model[alone_wr_addr[p*SDF_FIFO_AW+:SDF_FIFO_AW]] = alone_wr_data[p*SDF_WORD_W+:SDF_WORD_W];
        alone_known[alone_wr_addr[p*SDF_FIFO_AW+:SDF_FIFO_AW]] = 1'b1;
      end
    end
    @(negedge clk);
    edge_no++;
  endtask

  task automatic steps(input int count);
    repeat (count) step();
  endtask

  task automatic do_reset(input int cycles);
    rst_n = 1'b0;
    model_reset();
    #1;
    steps(cycles);
    rst_n = 1'b1;
  endtask

  initial begin
    int drops_before;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    check_count = 0;
    cycle_count = 0;
    accept_count = 0;
    drop_count = 0;
    pop_count = 0;
    gap_count = 0;
    latency_min = 1000;
    edge_no = 0;
    accepted_total = 0;
    mem_matched = 0;
    alone_known = '0;
    model_reset();
    comb_valid_q = '0;
    comb_data_q = '0;
    comb_sat_q = '0;
    comb_first_q = '0;
    burst_mask = -1;
    multi_count = 0;
    sdf_out_ready = 1'b0;
    alone_wr_en = '0;
    alone_wr_addr = '0;
    alone_wr_data = '0;
    alone_rd_addr = '0;
    ready_pct = 100;
    offer_pct = 0;
    ready_pattern = 0;
    // a falling reset edge, whatever the random initial value
    rst_n = 1'b1;
    #1;
    do_reset(3);

    // Empty FIFO, sink ready, sparse samples: the latency of one sample.
    ready_pct = 100;
    offer_pct = 1;
    steps(2000);

    // Worst-case rate 0.5 per cycle, sink ready 3 cycles in 4: nothing may be lost, one sample
    // a cycle every other cycle, then in bursts of all eight channels every 16 cycles.
    drops_before  = drop_count;
    ready_pattern = 4'b0111;
    for (int i = 0; i < 8000; i++) begin
      burst_mask = i < 4000 ? (i % 2 == 0 ? (1 << ((i / 2) % 8)) : 0) : (i % 16 == 0 ? 8'hFF : 0);
      step();
    end
    burst_mask = -1;
    if (drop_count != drops_before)
      $fatal(
          1,
          "0.5 samples per cycle, sink ready 3 in 4: %0d samples dropped",
          drop_count - drops_before
      );
    ready_pattern = 0;

    // Stall to full and past it at one sample per cycle, then drain: drops, GAP flags.
    ready_pct = 0;
    offer_pct = 15;
    steps(40);
    if (fifo_level_q !== 5'd16 || drop_count == drops_before)
      $fatal(1, "stalled sink: level %0d, no drop", fifo_level_q);
    ready_pct = 100;
    offer_pct = 30;
    steps(200);
    if (gap_count == 0) $fatal(1, "no GAP flag after drops");
    // Full with the head leaving at the same edge as an offer: still dropped.
    ready_pct = 0;
    offer_pct = 15;
    steps(30);
    ready_pct = 100;
    steps(3);

    // Random offer and ready densities, reset in operation.
    for (int cycle = 0; cycle < RANDOM_CYCLES; cycle++) begin
      if (cycle % 2000 == 0) begin
        offer_pct = rand_range(0, 3) == 0 ? rand_range(30, 100) : rand_range(1, 15);
        ready_pct = rand_range(0, 3) == 0 ? rand_range(0, 20) : rand_range(30, 100);
      end
      if (rand_range(0, 4999) == 0) do_reset(rand_range(1, 3));
      step();
    end

    if (drop_count < 1000 || gap_count < 500 || pop_count < 50000)
      $fatal(
          1, "too little activity: %0d drops, %0d GAP, %0d popped", drop_count, gap_count, pop_count
      );
    if (multi_count < 1000) $fatal(1, "too few edges with several samples kept: %0d", multi_count);
    $display("sdf_fifo: accepted=%0d dropped=%0d gap=%0d popped=%0d multi=%0d latency_min=%0d",
             accept_count, drop_count, gap_count, pop_count, multi_count, latency_min);
    $display("TEST PASSED: sdf_fifo checks=%0d", check_count);
    $finish;
  end

endmodule
