// Unit test of usp_loader with the trimmed link mask (spec sections 6.10, 7 and 8), through
// the real usp_axi_rd, a slave model, usp_imem and both usp_coef_mem: images built here from
// the image format, checked word by word; the region size of the header on ldr_rsz; header
// faults, every instruction error class at the first, a middle and the last word, bus errors,
// abort and reset in the middle of a load.
module tb_loader;
  `include "usp_defs.vh"
  `include "trimmed/usp_link_mask.vh"

  localparam integer WATCHDOG_CYCLES = 8000000;
  localparam integer LOAD_TIMEOUT = 200000;
  localparam integer CLASS_NONE = 0;

  `include "tb_loader_harness.svh"

  int unsigned seed;
  int unsigned check_count;
  longint cycle;

  // Image under test and what the load must produce.
  logic [31:0] image[$];
  logic [159:0] prog[USP_IMEM_DEPTH];
  logic [15:0] coefs[2][USP_COEF_DEPTH];
  int prog_n;
  int prog_rsz;  // region size RSZ of the image under test (header word 1, bits 21:16)
  int coef_n[2];
  logic [31:0] image_base;
  bit expect_ok;
  logic [3:0] expect_code;
  logic [8:0] expect_index;
  bit check_reads;  // legal image: ARs must stay inside it, in order

  // Monitor counters.
  int imem_writes;
  int coef_writes[2];
  int done_count;
  int fail_count;
  bit rsz_held;  // from a done pulse to the next load start ldr_rsz must hold the image's RSZ
  bit rsz_after_start;
  bit rsz_seen;
  int rsz_load;  // RSZ the header of the image being loaded gives, or -1 for a header fault
  int rsz_cur;  // the same, taken by the monitor at the start pulse
  int rsz_expect;
  int rsz_checks;
  logic [31:0] next_read_addr;
  bit writes_free;  // after a fault or abort, writes are not compared


  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: test hung");
  end

  // ------------------------------------------------------------ monitor
  always @(posedge clk) begin
    cycle = cycle + 1;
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
        check_count++;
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
          check_count++;
        end
      end
      if (ldr_done === 1'b1) done_count++;
      if (ldr_fail === 1'b1) fail_count++;
      // ldr_rsz: 0 from the cycle after a load start until header word 1 has passed, then the
      // image's RSZ, held to the next load start (rsz_load < 0: word 1 fails its check).
      if (rsz_after_start) begin
        if (ldr_rsz !== 6'd0 && (rsz_cur < 0 || ldr_rsz !== 6'(rsz_cur)))
          $fatal(
              1,
              "cycle %0d: ldr_rsz %0d during a load of an image with RSZ %0d",
              cycle,
              ldr_rsz,
              rsz_cur
          );
        if (rsz_seen && ldr_rsz !== 6'(rsz_cur))
          $fatal(1, "cycle %0d: ldr_rsz fell back to %0d from %0d", cycle, ldr_rsz, rsz_cur);
        if (ldr_rsz !== 6'd0) rsz_seen = 1'b1;
        rsz_checks++;
      end
      if (ldr_done === 1'b1) begin
        rsz_held = 1'b1;
        rsz_after_start = 1'b0;
        rsz_expect = rsz_cur;
      end
      if (rsz_held) begin
        if (ldr_rsz !== 6'(rsz_expect))
          $fatal(
              1, "cycle %0d: ldr_rsz %0d, the loaded image has RSZ %0d", cycle, ldr_rsz, rsz_expect
          );
        rsz_checks++;
        check_count++;
      end
      if (ctrl_load_start === 1'b1) begin
        rsz_held = 1'b0;
        rsz_seen = 1'b0;
        rsz_after_start = 1'b1;
        rsz_cur = rsz_load;
      end
      // The image is read in order in bursts; a legal image is never read beyond its end.
      if (m_axi_arvalid && m_axi_arready && check_reads) begin
        if (m_axi_araddr !== next_read_addr)
          $fatal(
              1, "cycle %0d: image read at %h, expected %h", cycle, m_axi_araddr, next_read_addr
          );
        next_read_addr = m_axi_araddr + 32'(4 * (m_axi_arlen + 1));
        if (next_read_addr - image_base > 32'(4 * image.size()))
          $fatal(1, "cycle %0d: read beyond the image end", cycle);
        check_count++;
      end
    end else begin
      // Reset: 0 until the next load.
      rsz_held = 1'b0;
      rsz_after_start = 1'b0;
      if (ldr_rsz !== 6'd0) $fatal(1, "cycle %0d: ldr_rsz %0d in reset", cycle, ldr_rsz);
    end
  end

  // ------------------------------------------------------------ image construction
  function automatic logic [159:0] put(input logic [159:0] word, input int lsb, input int width,
                                       input int value);
    for (int bit_index = 0; bit_index < width; bit_index++) word[lsb+bit_index] = value[bit_index];
    return word;
  endfunction

  function automatic int pick_sel(input int fu_in);
    int code;
    if ($urandom % 2 == 0) return 0;
    code = 1 + $urandom % 4;
    return USP_LINK_MASK[4*fu_in+code-1] ? code : 0;
  endfunction

  function automatic int pick_src(input int port);
    int code;
    if ($urandom % 2 == 0) return 0;
    code = 1 + $urandom % 3;
    return USP_LINK_MASK[24+3*port+code-1] ? code : 0;
  endfunction

  // A legal word for the trimmed build, except for its sequencer fields.
  function automatic logic [159:0] legal_fields();
    logic [159:0] word;
    int           src  [3];
    int           dst  [3];
    int           op;
    word = 160'd0;
    for (int port = 0; port < USP_NRPORT; port++) word = put(word, 6 * port, 6, $urandom % 32);
    for (int fu_in = 0; fu_in < USP_NFUIN; fu_in++)
    word = put(word, USP_F_SEL_LSB + 3 * fu_in, 3, pick_sel(fu_in));
    for (int port = 0; port < USP_NWPORT; port++) begin
      src[port] = pick_src(port);
      dst[port] = $urandom % 32;
      for (int other = 0; other < port; other++)
      if (src[port] != 0 && src[other] != 0 && dst[port] == dst[other]) src[port] = 0;
      word = put(word, USP_F_WP_LSB + 9 * port, 3, src[port]);
      word = put(word, USP_F_WP_LSB + 9 * port + 3, 6, dst[port]);
    end
    for (int mac = 0; mac < 2; mac++) begin
      word = put(word, 69 + 21 * mac, 3, $urandom);
      word = put(word, 69 + 21 * mac + 3, 2, $urandom % 3);
      word = put(word, 69 + 21 * mac + 5, 16, $urandom);
    end
    op   = $urandom % 12;
    word = put(word, USP_F_ALU_LSB, 4, op);
    if (op == USP_ALU_LD || op == USP_ALU_ST) word = put(word, USP_F_ALU_LSB + 4, 2, $urandom % 3);
    word = put(word, USP_F_ALU_LSB + 6, 16, $urandom);
    // A rotation step below RSZ, none without a region.
    if (prog_rsz > 0 && $urandom % 2 == 0)
      word = put(word, USP_F_ROT_LSB, USP_F_ROT_W, $urandom % prog_rsz);
    return word;
  endfunction

  // A legal program of n words: random fields, loops nested at most twice, END last.
  task automatic make_program(input int n);
    int loop_ends[$];
    int limit;
    int loop_end;
    logic [159:0] word;
    for (int index = 0; index < n; index++) begin
      while (loop_ends.size() > 0 && loop_ends[$] < index) void'(loop_ends.pop_back());
      word = legal_fields();
      if (index == n - 1) begin
        word = put(word, USP_F_SEQ_LSB, 2, USP_SEQ_END);
      end else if (loop_ends.size() < 2 && $urandom % 4 == 0) begin
        limit = (loop_ends.size() == 0) ? n - 2 : loop_ends[$] - 1;
        if (limit >= index + 3) begin
          loop_end = index + 3 + $urandom % (limit - index - 2);
          word = put(word, USP_F_SEQ_LSB, 2, USP_SEQ_LOOP);
          word = put(word, USP_F_SEQ_LSB + 2, 10, $urandom);
          word = put(word, USP_F_SEQ_LSB + 12, 9, loop_end);
          loop_ends.push_back(loop_end);
        end
      end
      prog[index] = word;
    end
    prog_n = n;
  endtask

  // Break instruction k with one fault of class code (REG .. END); returns nothing else.
  task automatic break_word(input int k, input logic [3:0] code);
    logic [159:0] word;
    word = prog[k];
    case (code)
      USP_ERR_REG:
      if ($urandom % 2 == 0) word = put(word, 6 * ($urandom % 4), 6, 32 + $urandom % 32);
      else word = put(word, USP_F_WP_LSB + 9 * ($urandom % 3) + 3, 6, 32 + $urandom % 32);
      USP_ERR_UNIT:
      if ($urandom % 2 == 0)
        word = put(word, USP_F_SEL_LSB + 3 * ($urandom % 6), 3, 5 + $urandom % 3);
      else word = put(word, USP_F_WP_LSB + 9 * ($urandom % 3), 3, 4 + $urandom % 4);
      // MAC0.B has no link in the trimmed build.
      USP_ERR_LINK: word = put(word, USP_F_SEL_LSB + 3 * USP_IN_MAC0_B, 3, 1 + $urandom % 4);
      USP_ERR_OP: begin
        case ($urandom % 4)
          0: word = put(word, USP_F_ALU_LSB, 4, 12 + $urandom % 4);
          1: word = put(word, 69 + 21 * ($urandom % 2) + 3, 2, 3);
          2: word = put(word, USP_F_SEQ_LSB, 2, 3);
          default: word = put(word, USP_F_RSVD_LSB, USP_F_RSVD_W, 1);
        endcase
      end
      USP_ERR_WCONF: begin
        word = put(word, USP_F_WP_LSB, 3, USP_WSRC_MAC0);
        word = put(word, USP_F_WP_LSB + 3, 6, 17);
        word = put(word, USP_F_WP_LSB + 9, 3, USP_WSRC_MAC1);
        word = put(word, USP_F_WP_LSB + 12, 6, 17);
      end
      // A step at or above RSZ, or any step without a region.
      USP_ERR_ROT:
      word = put(
          word,
          USP_F_ROT_LSB,
          USP_F_ROT_W,
          (prog_rsz == 0) ? 1 + $urandom % 31 : prog_rsz + $urandom % (32 - prog_rsz)
      );
      USP_ERR_LOOP: begin
        word = put(word, USP_F_SEQ_LSB, 2, USP_SEQ_LOOP);
        word = put(word, USP_F_SEQ_LSB + 12, 9, k + 1);
      end
      default: word = put(word, USP_F_SEQ_LSB, 2, (k == prog_n - 1) ? USP_SEQ_NOP : USP_SEQ_END);
    endcase
    prog[k] = word;
  endtask

  task automatic make_coefs(input int count0, input int count1);
    coef_n[0] = count0;
    coef_n[1] = count1;
    for (int mac = 0; mac < 2; mac++)
      for (int index = 0; index < USP_COEF_DEPTH; index++) coefs[mac][index] = 16'($urandom);
  endtask

  // Image words from prog and coefs; header fields may be overridden for header faults.
  task automatic pack_image(input logic [31:0] magic, input logic [31:0] version,
                            input logic [31:0] count, input logic [31:0] counts);
    image.delete();
    image.push_back(magic);
    image.push_back(version);
    image.push_back(count);
    image.push_back(counts);
    for (int index = 0; index < prog_n; index++)
      for (int part = 0; part < USP_INSTR_WORDS; part++) image.push_back(prog[index][32*part+:32]);
    for (int mac = 0; mac < 2; mac++)
      for (int index = 0; index < coef_n[mac]; index += 2)
        image.push_back(
            {(index + 1 < coef_n[mac]) ? coefs[mac][index+1] : 16'($urandom), coefs[mac][index]});
  endtask

  task automatic pack_legal;
    pack_image(USP_IMAGE_MAGIC, {10'd0, 6'(prog_rsz), 16'(USP_IMAGE_VERSION)}, 32'(prog_n), {
               16'(coef_n[1]), 16'(coef_n[0])});
  endtask

  task automatic place_image(input logic [31:0] base);
    u_slave.mem_store.delete();
    image_base = base;
    for (int index = 0; index < image.size(); index++)
      u_slave.mem_store[base+32'(4*index)] = image[index];
  endtask

  function automatic logic [31:0] random_base();
    logic [31:0] base;
    base = {$urandom} & 32'hFFF0_FFFC;
    // Often just below a 4 KB boundary, so that bursts must split there.
    if ($urandom % 2 == 0) base[11:0] = 12'(4096 - 4 * (1 + $urandom % 40));
    return base;
  endfunction

  task automatic random_timing;
    u_slave.arready_pct   = 10 + $urandom % 91;
    u_slave.first_lat_min = 0;
    u_slave.first_lat_max = $urandom % 20;
    u_slave.wait_max      = $urandom % 9;
    u_slave.fault_kind    = 0;
  endtask

  // ------------------------------------------------------------ load and check
  task automatic step;
    @(posedge clk);
    #1;
  endtask

  task automatic start_load(input logic [31:0] base);
    imem_writes = 0;
    coef_writes[0] = 0;
    coef_writes[1] = 0;
    done_count = 0;
    fail_count = 0;
    next_read_addr = base;
    // The RSZ that header word 1 gives once it has passed its check, or none.
    rsz_load = (image.size() > 1 && image[1][15:0] == 16'(USP_IMAGE_VERSION) &&
                image[1][31:22] == 10'd0 && image[1][21:16] <= 6'(USP_RSZ_MAX)) ?
        int'(image[1][21:16]) : -1;
    ctrl_prog_base = base;
    ctrl_load_start = 1'b1;
    step();
    ctrl_load_start = 1'b0;
    ctrl_prog_base  = $urandom;
  endtask

  // Wait for done or fail; busy must hold until then and fall right after.
  task automatic wait_end(input string what);
    int waited;
    waited = 0;
    while (done_count == 0 && fail_count == 0) begin
      // Busy may fall with the done or fail pulse or one cycle after it.
      if (ldr_busy !== 1'b1 && ldr_done !== 1'b1 && ldr_fail !== 1'b1)
        $fatal(1, "%s: ldr_busy low before done or fail", what);
      step();
      waited++;
      if (waited > LOAD_TIMEOUT) $fatal(1, "%s: load never ended", what);
    end
    step();
    if (ldr_busy !== 1'b0) $fatal(1, "%s: ldr_busy still high after the end", what);
    if (done_count + fail_count != 1)
      $fatal(1, "%s: %0d done and %0d fail pulses", what, done_count, fail_count);
    check_count++;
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

  // A legal image: done, all words written once, read back through the engine ports.
  task automatic load_legal(input string what, input int n, input int count0, input int count1,
                            input logic [31:0] base);
    make_program(n);
    make_coefs(count0, count1);
    pack_legal();
    place_image(base);
    random_timing();
    writes_free = 1'b0;
    check_reads = 1'b1;
    start_load(base);
    wait_end(what);
    if (done_count != 1)
      $fatal(
          1, "%s: legal image failed with code %0d index %0d", what, ldr_err_code, ldr_err_index
      );
    if (imem_writes != n || coef_writes[0] != count0 || coef_writes[1] != count1)
      $fatal(
          1,
          "%s: %0d IMEM and %0d/%0d coefficient writes, expected %0d and %0d/%0d",
          what,
          imem_writes,
          coef_writes[0],
          coef_writes[1],
          n,
          count0,
          count1
      );
    if (next_read_addr != base + 32'(4 * image.size()))
      $fatal(
          1,
          "%s: image read up to %h, expected %h",
          what,
          next_read_addr,
          base + 32'(4 * image.size())
      );
    check_reads = 1'b0;
    wait_axi_idle(what);
    read_back(what);
  endtask

  // An image that must fail with code and index; the code holds until the next start.
  task automatic load_bad(input string what, input logic [31:0] base, input logic [3:0] code,
                          input logic [8:0] index);
    place_image(base);
    writes_free = 1'b1;
    check_reads = 1'b0;
    start_load(base);
    wait_end(what);
    if (fail_count != 1) $fatal(1, "%s: bad image loaded", what);
    if (ldr_err_code !== code || ldr_err_index !== index)
      $fatal(
          1,
          "%s: code %0d index %0d, expected %0d index %0d",
          what,
          ldr_err_code,
          ldr_err_index,
          code,
          index
      );
    wait_axi_idle(what);
    if (ldr_err_code !== code || ldr_err_index !== index)
      $fatal(1, "%s: code not held after the failure", what);
    check_count++;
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
    int n;
    int k;
    int position;
    int rsz_cases[6] = '{0, 1, 17, 20, 32, 2 + $urandom % 30};
    logic [31:0] base;
    logic [3:0] code;
    string what;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    check_count = 0;
    cycle = 0;
    writes_free = 1'b1;
    check_reads = 1'b0;
    image_base = 32'd0;
    prog_rsz = 0;
    rsz_held = 1'b0;
    rsz_after_start = 1'b0;
    rsz_seen = 1'b0;
    rsz_load = 0;
    rsz_cur = 0;
    rsz_checks = 0;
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

    // ---------------- legal images: sizes and coefficient counts odd, even, 0 and 1,024
    load_legal("single END", 1, 0, 0, random_base());
    load_legal("one coefficient each", 2, 1, 1, random_base());
    load_legal("C0 only, odd", 5, 7, 0, random_base());
    load_legal("C1 only, even", 6, 0, 10, random_base());
    load_legal("odd and even", 20, 3, 4, random_base());
    load_legal("full coefficient memories", 40, 1024, 1024, random_base());
    load_legal("1,023 and 1", 9, 1023, 1, random_base());
    load_legal("512 instructions", 512, 33, 32, 32'h0000_1000 - 4);
    for (int iteration = 0; iteration < 12; iteration++)
    load_legal("random legal", 1 + $urandom % 40, $urandom % 70, $urandom % 70, random_base());

    // ---------------- region size: RSZ 0, 1, 17, 20, 32 and random load, with steps below RSZ in
    // the program, and ldr_rsz holds the image's RSZ from done to the next load start
    foreach (rsz_cases[index]) begin
      prog_rsz = rsz_cases[index];
      $sformat(what, "RSZ %0d", prog_rsz);
      load_legal(what, 2 + $urandom % 30, $urandom % 20, $urandom % 20, random_base());
      repeat (20 + $urandom % 50) step();
    end
    prog_rsz = $urandom % 33;
    load_legal("random RSZ", 2 + $urandom % 30, $urandom % 20, $urandom % 20, random_base());
    if (rsz_checks == 0) $fatal(1, "ldr_rsz never checked");
    // RSZ over 32 and a non-zero bit in 31:22 of word 1 are header faults.
    make_program(6);
    make_coefs(4, 4);
    for (int fault = 0; fault < 5; fault++) begin
      random_timing();
      case (fault)
        0: pack_image(USP_IMAGE_MAGIC, {10'd0, 6'd33, 16'd1}, 6, {16'd4, 16'd4});
        1: pack_image(USP_IMAGE_MAGIC, {10'd0, 6'(34 + $urandom % 30), 16'd1}, 6, {16'd4, 16'd4});
        2: pack_image(USP_IMAGE_MAGIC, {10'd0, 6'd63, 16'd1}, 6, {16'd4, 16'd4});
        3:
        pack_image(USP_IMAGE_MAGIC, {10'(1 << ($urandom % 10)), 6'd20, 16'd1}, 6, {16'd4, 16'd4});
        default: pack_image(USP_IMAGE_MAGIC, {10'h3FF, 6'd0, 16'd1}, 6, {16'd4, 16'd4});
      endcase
      $sformat(what, "RSZ header fault %0d", fault);
      load_bad(what, random_base(), USP_ERR_HEADER, 9'd0);
    end
    prog_rsz = 0;

    // ---------------- header faults: code HEADER, index 0
    make_program(6);
    make_coefs(4, 4);
    for (int fault = 0; fault < 7; fault++) begin
      random_timing();
      case (fault)
        0: pack_image(USP_IMAGE_MAGIC ^ (32'd1 << ($urandom % 32)), 1, 6, {16'd4, 16'd4});
        1: pack_image(USP_IMAGE_MAGIC, 0, 6, {16'd4, 16'd4});
        2: pack_image(USP_IMAGE_MAGIC, 2 + $urandom % 100, 6, {16'd4, 16'd4});
        3: pack_image(USP_IMAGE_MAGIC, 1, 0, {16'd4, 16'd4});
        4: pack_image(USP_IMAGE_MAGIC, 1, 513 + $urandom % 1000, {16'd4, 16'd4});
        5: pack_image(USP_IMAGE_MAGIC, 1, 6, {16'd4, 16'd1025});
        default: pack_image(USP_IMAGE_MAGIC, 1, 6, {16'(1025 + $urandom % 60000), 16'd4});
      endcase
      $sformat(what, "header fault %0d", fault);
      load_bad(what, random_base(), USP_ERR_HEADER, 9'd0);
    end

    // ---------------- every instruction error class at the first, a middle and the last word
    for (code = USP_ERR_LINK; code <= USP_ERR_END; code++) begin
      for (position = 0; position < 3; position++) begin
        random_timing();
        prog_rsz = $urandom % 33;
        n = 3 + $urandom % 30;
        k = (position == 0) ? 0 : (position == 1) ? 1 + $urandom % (n - 2) : n - 1;
        make_program(n);
        make_coefs($urandom % 9, $urandom % 9);
        break_word(k, code);
        pack_legal();
        $sformat(what, "code %0d at word %0d of %0d", code, k, n);
        load_bad(what, random_base(), code, 9'(k));
      end
    end
    prog_rsz = 0;
    // A rotation step with no region, or at or above RSZ: code ROT, the last word included.
    for (int position = 0; position < 6; position++) begin
      random_timing();
      prog_rsz = (position % 3 == 0) ? 0 : (position % 3 == 1) ? 1 + $urandom % 16 : 31;
      n = 3 + $urandom % 30;
      k = (position < 2) ? 0 : (position < 4) ? 1 + $urandom % (n - 2) : n - 1;
      make_program(n);
      make_coefs($urandom % 9, $urandom % 9);
      break_word(k, USP_ERR_ROT);
      pack_legal();
      $sformat(what, "ROT at word %0d of %0d, RSZ %0d", k, n, prog_rsz);
      load_bad(what, random_base(), USP_ERR_ROT, 9'(k));
    end
    prog_rsz = 0;

    // END misplaced in a one-word program: the only word is not END.
    make_program(1);
    make_coefs(0, 0);
    prog[0] = put(prog[0], USP_F_SEQ_LSB, 2, USP_SEQ_NOP);
    pack_legal();
    load_bad("one word without END", random_base(), USP_ERR_END, 9'd0);

    // ---------------- bus errors: header, instruction and coefficient beats
    for (int fault = 0; fault < 12; fault++) begin
      random_timing();
      make_program(4 + $urandom % 10);
      make_coefs(1 + $urandom % 9, 1 + $urandom % 9);
      pack_legal();
      base = random_base();
      case (fault % 3)
        0: k = $urandom % 4;
        1: k = 4 + $urandom % (5 * prog_n);
        default:
        k = (fault % 2 == 0) ? image.size() - 1 : 4 + 5 * prog_n + $urandom % (image.size() - 4 - 5 * prog_n);
      endcase
      u_slave.fault_kind = 1 + fault % 4;
      u_slave.fault_addr = base + 32'(4 * k);
      $sformat(what, "bus fault kind %0d at image word %0d", 1 + fault % 4, k);
      load_bad(what, base, USP_ERR_LOAD_BUS, 9'd0);
      u_slave.fault_kind = 0;
      // Code and index are cleared by a good load after the failure.
      if (fault == 0) load_legal("legal after a bus fault", 3, 2, 2, random_base());
    end

    // ---------------- abort in the middle of a load, then a legal load
    for (int iteration = 0; iteration < 4; iteration++) begin
      random_timing();
      make_program(30 + $urandom % 30);
      make_coefs(600, 600);
      pack_legal();
      base = random_base();
      place_image(base);
      writes_free = 1'b1;
      start_load(base);
      repeat (5 + $urandom % 300) step();
      ctrl_load_abort = 1'b1;
      step();
      ctrl_load_abort = 1'b0;
      k = 0;
      while (ldr_busy === 1'b1) begin
        step();
        k++;
        if (k > 2000) $fatal(1, "abort: ldr_busy never fell");
      end
      if (done_count != 0 || fail_count != 0) $fatal(1, "abort: done or fail pulse after abort");
      wait_axi_idle("abort");
      load_legal("legal after abort", 5 + $urandom % 10, $urandom % 20, $urandom % 20,
                 random_base());
    end

    // ---------------- reset in the middle of a load, then a legal load
    for (int iteration = 0; iteration < 3; iteration++) begin
      random_timing();
      make_program(40);
      make_coefs(300, 300);
      pack_legal();
      base = random_base();
      place_image(base);
      writes_free = 1'b1;
      start_load(base);
      repeat (10 + $urandom % 400) step();
      do_reset(1 + $urandom % 3);
      if (ldr_busy !== 1'b0 || m_axi_arvalid !== 1'b0) $fatal(1, "reset mid-load: still busy");
      wait_axi_idle("reset");
      load_legal("legal after reset", 5 + $urandom % 10, $urandom % 20, $urandom % 20,
                 random_base());
    end

    if (check_count == 0) $fatal(1, "no checks ran");
    $display("TEST PASSED: loader checks=%0d", check_count);
    $finish;
  end

endmodule
