// Directed unit test of usp_loader aborts at the end of a load (spec sections 6.10 and 9): an
// abort in each of the last cycles before ldr_done, in the done cycle and after it, on legal
// and faulty images, with a fixed and a random bus; reset in the last cycles; recovery loads.
module tb_loader_abort;
  `include "usp_defs.vh"
  `include "trimmed/usp_link_mask.vh"

  localparam integer WATCHDOG_CYCLES = 4000000;
  localparam integer LOAD_TIMEOUT = 100000;
  localparam integer ABORT_SWEEP = 4;  // aborts in the last cycles before the done pulse

  `include "tb_loader_harness.svh"

  int unsigned seed;
  int unsigned check_count;
  longint cycle;

  // Image under test and its expected load result.
  logic [31:0] image[$];
  logic [159:0] prog[USP_IMEM_DEPTH];
  logic [15:0] coefs[2][USP_COEF_DEPTH];
  int prog_n;
  int coef_n[2];

  // Monitor: pulses and writes since the last start, and the cycle of the abort edge.
  int imem_writes;
  int coef_writes[2];
  int done_count;
  int fail_count;
  longint abort_edge;
  int late_pulses;  // done or fail pulses after the abort edge
  bit writes_free;


  always @(posedge clk) begin
    if (cycle > longint'(WATCHDOG_CYCLES)) $fatal(1, "watchdog: test hung");
  end

  // ------------------------------------------------------------ monitor
  always @(posedge clk) begin
    cycle = cycle + 1;
    if (ctrl_load_abort === 1'b1) abort_edge = cycle;
    if (rst_n) begin
      if (ldr_imem_wr_en === 1'b1) begin
        if (!writes_free && ldr_imem_wr_data !== prog[ldr_imem_wr_addr])
          $fatal(
              1,
              "cycle %0d: IMEM write %0d data %h expected %h",
              cycle,
              ldr_imem_wr_addr,
              ldr_imem_wr_data,
              prog[ldr_imem_wr_addr]
          );
        imem_writes++;
      end
      for (int mac = 0; mac < 2; mac++) begin
        if ((mac == 0 ? ldr_coef0_wr_en : ldr_coef1_wr_en) === 1'b1) begin
          if (!writes_free && ldr_coef_wr_data !== coefs[mac][ldr_coef_wr_addr])
            $fatal(
                1,
                "cycle %0d: MAC%0d coefficient %0d data %h expected %h",
                cycle,
                mac,
                ldr_coef_wr_addr,
                ldr_coef_wr_data,
                coefs[mac][ldr_coef_wr_addr]
            );
          coef_writes[mac]++;
        end
      end
      // A pulse seen at this edge was set at the previous one; the abort edge is the edge at
      // which the abort is sampled, so a pulse seen after it was set at or after the abort.
      if (ldr_done === 1'b1 || ldr_fail === 1'b1) begin
        if (abort_edge != 0 && cycle > abort_edge) late_pulses++;
      end
      if (ldr_done === 1'b1) done_count++;
      if (ldr_fail === 1'b1) fail_count++;
    end
  end

  // ------------------------------------------------------------ images (section 7)
  function automatic logic [159:0] put(input logic [159:0] word, input int lsb, input int width,
                                       input int value);
    for (int bit_index = 0; bit_index < width; bit_index++) word[lsb+bit_index] = value[bit_index];
    return word;
  endfunction

  // Legal words: random read addresses and an LDI with a random immediate; END last. With
  // end_ok = 0 the last word is a NOP instead (code END at the last index).
  task automatic make_image(input int n, input int count0, input int count1, input bit end_ok);
    logic [159:0] word;
    for (int index = 0; index < n; index++) begin
      word = 160'd0;
      for (int port = 0; port < USP_NRPORT; port++) word = put(word, 6 * port, 6, $urandom % 32);
      word = put(word, USP_F_ALU_LSB, 4, int'(USP_ALU_LDI));
      word = put(word, USP_F_ALU_LSB + 6, 16, $urandom);
      if (index == n - 1 && end_ok) word = put(word, USP_F_SEQ_LSB, 2, int'(USP_SEQ_END));
      prog[index] = word;
    end
    prog_n = n;
    coef_n[0] = count0;
    coef_n[1] = count1;
    for (int mac = 0; mac < 2; mac++)
      for (int index = 0; index < USP_COEF_DEPTH; index++) coefs[mac][index] = 16'($urandom);
    image.delete();
    image.push_back(USP_IMAGE_MAGIC);
    image.push_back(USP_IMAGE_VERSION);
    image.push_back(32'(n));
    image.push_back({16'(count1), 16'(count0)});
    for (int index = 0; index < n; index++)
      for (int part = 0; part < USP_INSTR_WORDS; part++) image.push_back(prog[index][32*part+:32]);
    for (int mac = 0; mac < 2; mac++)
      for (int index = 0; index < coef_n[mac]; index += 2)
        image.push_back(
            {(index + 1 < coef_n[mac]) ? coefs[mac][index+1] : 16'($urandom), coefs[mac][index]});
  endtask

  task automatic place_image(input logic [31:0] base);
    u_slave.mem_store.delete();
    for (int index = 0; index < image.size(); index++)
      u_slave.mem_store[base+32'(4*index)] = image[index];
  endtask

  task automatic fixed_timing;
    u_slave.arready_pct   = 100;
    u_slave.first_lat_min = 0;
    u_slave.first_lat_max = 0;
    u_slave.wait_max      = 0;
    u_slave.long_wait_pct = 0;
    u_slave.fault_kind    = 0;
  endtask

  task automatic random_timing;
    u_slave.arready_pct   = 30 + $urandom % 71;
    u_slave.first_lat_min = 0;
    u_slave.first_lat_max = $urandom % 12;
    u_slave.wait_max      = $urandom % 5;
    u_slave.long_wait_pct = 3;
    u_slave.fault_kind    = 0;
  endtask

  // ------------------------------------------------------------ load steps
  task automatic step;
    @(posedge clk);
    #1;
  endtask

  task automatic start_load(input logic [31:0] base);
    imem_writes     = 0;
    coef_writes[0]  = 0;
    coef_writes[1]  = 0;
    done_count      = 0;
    fail_count      = 0;
    late_pulses     = 0;
    abort_edge      = 0;
    ctrl_prog_base  = base;
    ctrl_load_start = 1'b1;
    step();
    ctrl_load_start = 1'b0;
    ctrl_prog_base  = $urandom;
  endtask

  task automatic wait_axi_idle(input string what);
    int waited;
    waited = 0;
    while (!(axrd_idle === 1'b1 && !m_axi_rvalid && u_slave.burst_queue.size() == 0)) begin
      step();
      waited++;
      if (waited > LOAD_TIMEOUT) $fatal(1, "%s: read master never idle", what);
    end
    repeat (2) step();
  endtask

  // Cycles from the start edge to the first cycle with done or fail seen; busy must stay high
  // until then and be low one cycle later.
  task automatic run_to_end(input string what, output int end_cycles);
    end_cycles = 0;
    while (ldr_done !== 1'b1 && ldr_fail !== 1'b1) begin
      if (ldr_busy !== 1'b1 && ldr_done !== 1'b1 && ldr_fail !== 1'b1)
        $fatal(1, "%s: ldr_busy low before done or fail", what);
      step();
      end_cycles++;
      if (end_cycles > LOAD_TIMEOUT) $fatal(1, "%s: load never ended", what);
    end
    step();
    if (ldr_busy !== 1'b0) $fatal(1, "%s: ldr_busy high after the end", what);
    check_count++;
  endtask

  // Reference load of the current image: done or the expected failure, every write checked.
  task automatic load_ref(input string what, input logic [31:0] base, input bit expect_ok,
                          output int end_cycles);
    place_image(base);
    writes_free = !expect_ok;
    start_load(base);
    run_to_end(what, end_cycles);
    if (expect_ok) begin
      if (done_count != 1 || fail_count != 0)
        $fatal(
            1,
            "%s: %0d done %0d fail on a legal image (code %0d)",
            what,
            done_count,
            fail_count,
            ldr_err_code
        );
      if (imem_writes != prog_n || coef_writes[0] != coef_n[0] || coef_writes[1] != coef_n[1])
        $fatal(
            1,
            "%s: %0d IMEM and %0d/%0d coefficient writes, expected %0d and %0d/%0d",
            what,
            imem_writes,
            coef_writes[0],
            coef_writes[1],
            prog_n,
            coef_n[0],
            coef_n[1]
        );
    end else begin
      if (done_count != 0 || fail_count != 1) $fatal(1, "%s: faulty image not rejected", what);
      if (ldr_err_code !== USP_ERR_END || ldr_err_index !== 9'(prog_n - 1))
        $fatal(
            1,
            "%s: code %0d index %0d, expected END at %0d",
            what,
            ldr_err_code,
            ldr_err_index,
            prog_n - 1
        );
    end
    check_count++;
    wait_axi_idle(what);
  endtask

  // Load with an abort pulse sampled at the edge after_cycles cycles after the start edge.
  // An abort before the end gives neither done nor fail after it; one at or after the end
  // leaves the pulse that came before it.
  task automatic load_abort(input string what, input logic [31:0] base, input int after_cycles,
                            input int ref_end);
    int waited;
    place_image(base);
    writes_free = 1'b1;
    start_load(base);
    repeat (after_cycles) step();
    ctrl_load_abort = 1'b1;
    step();
    ctrl_load_abort = 1'b0;
    waited = 0;
    while (ldr_busy === 1'b1) begin
      step();
      waited++;
      if (waited > LOAD_TIMEOUT) $fatal(1, "%s: ldr_busy never fell after the abort", what);
    end
    repeat (3) step();
    if (late_pulses != 0) $fatal(1, "%s: done or fail pulse after the abort", what);
    if (done_count + fail_count > 1) $fatal(1, "%s: more than one end pulse", what);
    // On the fixed bus the end cycle is known: an abort sampled before it suppresses the end.
    if (ref_end > 0) begin
      if (after_cycles + 1 <= ref_end && (done_count + fail_count) != 0)
        $fatal(
            1,
            "%s: abort %0d cycles before the end did not stop the load",
            what,
            ref_end - after_cycles - 1
        );
      if (after_cycles + 1 > ref_end && (done_count + fail_count) != 1)
        $fatal(1, "%s: the end pulse before the abort is missing", what);
    end
    check_count++;
    wait_axi_idle(what);
  endtask

  task automatic read_back(input string what);
    for (int index = 0; index < prog_n; index++) begin
      seq_imem_rd_en   = 1'b1;
      seq_imem_addr_f0 = 9'(index);
      step();
      seq_imem_rd_en = 1'b0;
      #1;
      if (imem_rd_data_f !== prog[index])
        $fatal(1, "%s: IMEM %0d holds %h expected %h", what, index, imem_rd_data_f, prog[index]);
      check_count++;
    end
    for (int mac = 0; mac < 2; mac++) begin
      for (int index = 0; index < coef_n[mac]; index++) begin
        mac_coef_rd_en[mac] = 1'b1;
        mac_coef_addr[mac]  = 10'(index);
        step();
        mac_coef_rd_en[mac] = 1'b0;
        #1;
        if (coef_rd_data[mac] !== coefs[mac][index])
          $fatal(
              1,
              "%s: MAC%0d coefficient %0d holds %h expected %h",
              what,
              mac,
              index,
              coef_rd_data[mac],
              coefs[mac][index]
          );
        check_count++;
      end
    end
  endtask

  // Abort in each of the last cycles before the end, in the end cycle and after it, then a
  // clean load of the same image that must be read back exactly.
  task automatic sweep_end(input string what, input int n, input int count0, input int count1,
                           input bit end_ok);
    int ref_end;
    int dummy;
    string name;
    logic [31:0] base;
    base = {$urandom} & 32'h00FF_FFFC;
    make_image(n, count0, count1, end_ok);
    fixed_timing();
    load_ref({what, ", reference"}, base, end_ok, ref_end);
    for (int back = ABORT_SWEEP; back >= -2; back--) begin
      $sformat(name, "%s, abort %0d cycles before the end", what, back);
      load_abort(name, base, ref_end - 1 - back, ref_end);
    end
    load_ref({what, ", after the aborts"}, base, end_ok, dummy);
    if (dummy != ref_end) $fatal(1, "%s: end moved from %0d to %0d cycles", what, ref_end, dummy);
    if (end_ok) read_back(what);
  endtask

  task automatic do_reset(input int cycles);
    rst_n = 1'b0;
    ctrl_load_start = 1'b0;
    ctrl_load_abort = 1'b0;
    repeat (cycles) step();
    rst_n = 1'b1;
    step();
  endtask

  initial begin
    int ref_end;
    int offset;
    int n;
    logic [31:0] base;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    check_count = 0;
    cycle = 0;
    abort_edge = 0;
    writes_free = 1'b1;
    ctrl_load_start = 1'b0;
    ctrl_load_abort = 1'b0;
    ctrl_prog_base = 32'd0;
    seq_imem_rd_en = 1'b0;
    seq_imem_addr_f0 = 9'd0;
    for (int mac = 0; mac < 2; mac++) begin
      mac_coef_rd_en[mac] = 1'b0;
      mac_coef_addr[mac]  = 10'd0;
    end
    u_slave.data_salt = $urandom;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) step();
    rst_n = 1'b1;
    step();
    if (ldr_busy !== 1'b0 || ldr_done !== 1'b0 || ldr_fail !== 1'b0)
      $fatal(1, "loader outputs not cleared by reset");

    // ---------------- directed: end after the last instruction, MAC0 and MAC1 coefficients
    sweep_end("no coefficients", 3, 0, 0, 1'b1);
    sweep_end("MAC0 coefficients only", 4, 5, 0, 1'b1);
    sweep_end("both coefficient lists", 6, 3, 4, 1'b1);
    // ---------------- bad input: END missing, aborts around the failure pulse
    sweep_end("END missing", 5, 2, 2, 1'b0);

    // ---------------- seeded random: random bus, abort anywhere near the end
    for (int iteration = 0; iteration < 16; iteration++) begin
      n = 1 + $urandom % 12;
      make_image(n, $urandom % 9, $urandom % 9, 1'b1);
      base = {$urandom} & 32'h00FF_FFFC;
      random_timing();
      load_ref("random reference", base, 1'b1, ref_end);
      offset = (ref_end > 8) ? ref_end - 8 + $urandom % 10 : $urandom % (ref_end + 2);
      load_abort("random abort", base, offset, 0);
      load_ref("random reload", base, 1'b1, ref_end);
      read_back("random reload");
    end

    // ---------------- reset in the last cycles of a load, then a clean load
    for (int back = 0; back < 3; back++) begin
      make_image(4, 3, 2, 1'b1);
      base = {$urandom} & 32'h00FF_FFFC;
      fixed_timing();
      load_ref("reset reference", base, 1'b1, ref_end);
      place_image(base);
      writes_free = 1'b1;
      start_load(base);
      repeat (ref_end - 1 - back) step();
      do_reset(1 + $urandom % 2);
      if (ldr_busy !== 1'b0 || ldr_done !== 1'b0 || m_axi_arvalid !== 1'b0)
        $fatal(1, "reset near the end: loader outputs not cleared");
      check_count++;
      wait_axi_idle("reset");
      load_ref("after reset", base, 1'b1, ref_end);
      read_back("after reset");
    end

    if (check_count == 0) $fatal(1, "no checks ran");
    $display("TEST PASSED: loader_abort checks=%0d", check_count);
    $finish;
  end

endmodule
