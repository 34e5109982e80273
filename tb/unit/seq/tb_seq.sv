// Unit test of usp_seq (spec 4.1, 4.3, 4.8, 6.5, 9) with a registered-read IMEM model:
// fetch address order, instruction register, valid, END timing and busy against a model of
// the hardware loops, over directed loop shapes, random legal programs and mid-run resets.
module tb_seq;
  `include "usp_defs.vh"

  localparam integer WATCHDOG_CYCLES = 20000000;
  localparam integer MAX_EXEC = 1 << 21;
  localparam integer SEQ_OP_LSB = USP_F_SEQ_LSB + USP_F_SEQ_OP_OFS;
  localparam integer SEQ_CNT_LSB = USP_F_SEQ_LSB + USP_F_SEQ_CNT_OFS;
  localparam integer SEQ_END_LSB = USP_F_SEQ_LSB + USP_F_SEQ_END_OFS;

  logic                          clk;
  logic                          rst_n;
  logic                          ctrl_seq_start;
  wire                           seq_imem_rd_en;
  wire         [            8:0] seq_imem_addr_f0;
  logic        [USP_INSTR_W-1:0] imem_rd_data_f;
  wire         [USP_INSTR_W-1:0] seq_ir_d;
  wire         [            8:0] seq_pc_d;
  wire                           seq_valid_d;
  wire                           seq_end_d;
  wire                           seq_busy;

  logic        [USP_INSTR_W-1:0] imem_model       [USP_IMEM_DEPTH];
  logic        [            8:0] prog_last_addr;
  int                            prog_len;
  int                            exec_addr        [             $];
  int unsigned                   seed;
  int unsigned                   check_count;
  int unsigned                   cycle_count;
  int unsigned                   run_count;

  usp_seq u_seq (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctrl_seq_start  (ctrl_seq_start),
      .seq_imem_rd_en  (seq_imem_rd_en),
      .seq_imem_addr_f0(seq_imem_addr_f0),
      .imem_rd_data_f  (imem_rd_data_f),
      .seq_ir_d        (seq_ir_d),
      .seq_pc_d        (seq_pc_d),
      .seq_valid_d     (seq_valid_d),
      .seq_end_d       (seq_end_d),
      .seq_busy        (seq_busy)
  );

  bind usp_seq usp_seq_chk u_seq_chk (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctrl_seq_start(ctrl_seq_start),
      .prog_last_addr(tb_seq.prog_last_addr),
      .seq_ir_d      (seq_ir_d),
      .seq_pc_d      (seq_pc_d),
      .seq_valid_d   (seq_valid_d),
      .seq_end_d     (seq_end_d),
      .seq_busy      (seq_busy)
  );

  // IMEM model: one-cycle registered read, output held when not reading (spec 5).
  always @(posedge clk) begin
    if (seq_imem_rd_en) imem_rd_data_f <= imem_model[seq_imem_addr_f0];
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > WATCHDOG_CYCLES) $fatal(1, "tb_seq: watchdog expired");
  end

  // ---------------------------------------------------------------- instruction words
  // Fields outside the sequencer's are random: the sequencer passes them through untouched.
  function automatic logic [USP_INSTR_W-1:0] random_fields();
    logic [USP_INSTR_W-1:0] word;
    for (int part = 0; part < USP_INSTR_W / 32; part++) word[32*part+:32] = $urandom;
    word[USP_F_RSVD_LSB+:USP_F_RSVD_W] = '0;
    return word;
  endfunction

  // NOP and END carry random count and end fields, which only LOOP uses.
  function automatic logic [USP_INSTR_W-1:0] word_nop();
    logic [USP_INSTR_W-1:0] word;
    word = random_fields();
    word[SEQ_OP_LSB+:USP_F_SEQ_OP_W] = USP_SEQ_NOP;
    return word;
  endfunction

  function automatic logic [USP_INSTR_W-1:0] word_end();
    logic [USP_INSTR_W-1:0] word;
    word = random_fields();
    word[SEQ_OP_LSB+:USP_F_SEQ_OP_W] = USP_SEQ_END;
    return word;
  endfunction

  function automatic logic [USP_INSTR_W-1:0] word_loop(input int count, input int end_addr);
    logic [USP_INSTR_W-1:0] word;
    word = random_fields();
    word[SEQ_OP_LSB+:USP_F_SEQ_OP_W] = USP_SEQ_LOOP;
    word[SEQ_CNT_LSB+:USP_F_SEQ_CNT_W] = USP_F_SEQ_CNT_W'(count - 1);
    word[SEQ_END_LSB+:USP_F_SEQ_END_W] = USP_F_SEQ_END_W'(end_addr);
    return word;
  endfunction

  // ---------------------------------------------------------------- program building
  logic [USP_INSTR_W-1:0] prog_words[USP_IMEM_DEPTH];

  task automatic prog_begin(input int length);
    prog_len = length;
    for (int addr = 0; addr < length - 1; addr++) prog_words[addr] = word_nop();
    prog_words[length-1] = word_end();
  endtask

  task automatic prog_loop(input int addr, input int count, input int end_addr);
    prog_words[addr] = word_loop(count, end_addr);
  endtask

  // Load rules of spec 4.8 and 8 (LOOP, END): a test program must be one the loader accepts.
  function automatic bit prog_is_legal();
    int ends[$];
    if (prog_len < 1 || prog_len > USP_IMEM_DEPTH) return 1'b0;
    for (int addr = 0; addr < prog_len; addr++) begin
      logic [1:0] op;
      int end_addr;
      op = prog_words[addr][SEQ_OP_LSB+:USP_F_SEQ_OP_W];
      end_addr = int'(prog_words[addr][SEQ_END_LSB+:USP_F_SEQ_END_W]);
      while (ends.size() > 0 && ends[$] < addr) void'(ends.pop_back());
      if (op == USP_SEQ_END && addr != prog_len - 1) return 1'b0;
      if (op != USP_SEQ_END && addr == prog_len - 1) return 1'b0;
      if (op == 2'd3) return 1'b0;
      if (op == USP_SEQ_LOOP) begin
        if (end_addr < addr + USP_LOOP_MIN_BODY || end_addr > prog_len - 2) return 1'b0;
        if (ends.size() >= USP_LOOP_DEPTH) return 1'b0;
        if (ends.size() > 0 && end_addr >= ends[$]) return 1'b0;
        ends.push_back(end_addr);
      end
    end
    return 1'b1;
  endfunction

  // Executed address sequence from the loop semantics of spec 4.8: LOOP at a with count n
  // and end e runs once, then the body a+1..e n times; END runs once and stops.
  task automatic model_execute();
    int pc;
    int loop_start[$];
    int loop_end  [$];
    int loop_left [$];
    exec_addr.delete();
    pc = 0;
    forever begin
      logic [1:0] op;
      int next_pc;
      if (exec_addr.size() >= MAX_EXEC) $fatal(1, "tb_seq: model program does not terminate");
      exec_addr.push_back(pc);
      op = prog_words[pc][SEQ_OP_LSB+:USP_F_SEQ_OP_W];
      if (op == USP_SEQ_END) break;
      next_pc = pc + 1;
      if (op == USP_SEQ_LOOP) begin
        loop_start.push_back(pc + 1);
        loop_end.push_back(int'(prog_words[pc][SEQ_END_LSB+:USP_F_SEQ_END_W]));
        loop_left.push_back(int'(prog_words[pc][SEQ_CNT_LSB+:USP_F_SEQ_CNT_W]) + 1);
      end else begin
        while (loop_end.size() > 0 && loop_end[$] == pc) begin
          loop_left[$] = loop_left[$] - 1;
          if (loop_left[$] > 0) begin
            next_pc = loop_start[$];
            break;
          end
          void'(loop_start.pop_back());
          void'(loop_end.pop_back());
          void'(loop_left.pop_back());
        end
      end
      pc = next_pc;
    end
  endtask

  // ---------------------------------------------------------------- checking
  task automatic check_idle_outputs(input string when_text);
    check_count++;
    if (seq_valid_d !== 1'b0 || seq_end_d !== 1'b0 || seq_ir_d !== '0)
      $fatal(
          1,
          "tb_seq: %s: valid %b end %b ir %h while no instruction is in D",
          when_text,
          seq_valid_d,
          seq_end_d,
          seq_ir_d
      );
  endtask

  // One idle cycle (no run active): no fetch, nothing in D, not busy.
  task automatic idle_cycle();
    ctrl_seq_start = 1'b0;
    #1;
    check_idle_outputs("idle");
    check_count++;
    if (seq_busy !== 1'b0 || seq_imem_rd_en !== 1'b0)
      $fatal(1, "tb_seq: idle: busy %b rd_en %b", seq_busy, seq_imem_rd_en);
    @(negedge clk);
  endtask

  // Run the program in prog_words: start pulse in cycle S; instruction k of the executed
  // order is fetched (F0) in S+k and is in D in S+2+k; END in D in S+1+n_exec; busy from
  // S+1 through S+1+n_exec. With reset_at >= 0, reset is asserted in cycle S+reset_at and
  // the run is abandoned. Afterwards the sequencer must be idle.
  task automatic run_program(input int reset_at, input int idle_after);
    int n_exec;
    int last_cycle;
    ctrl_seq_start = 1'b0;
    if (!prog_is_legal()) $fatal(1, "tb_seq: test program %0d is not legal", run_count);
    model_execute();
    n_exec = exec_addr.size();
    for (int addr = 0; addr < USP_IMEM_DEPTH; addr++)
      imem_model[addr] = (addr < prog_len) ? prog_words[addr] : random_fields();
    prog_last_addr = 9'(prog_len - 1);
    run_count++;
    last_cycle = n_exec + 1;
    for (int rel = 0; rel <= last_cycle; rel++) begin
      ctrl_seq_start = (rel == 0);
      if (rel == reset_at) begin
        #2;
        rst_n = 1'b0;
        #1;
        ctrl_seq_start = 1'b0;
        check_idle_outputs("in reset");
        check_count++;
        if (seq_busy !== 1'b0 || seq_imem_rd_en !== 1'b0)
          $fatal(1, "tb_seq: in reset: busy %b rd_en %b", seq_busy, seq_imem_rd_en);
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        break;
      end
      #1;
      // fetch side
      if (rel < n_exec) begin
        check_count++;
        if (seq_imem_rd_en !== 1'b1 || int'(seq_imem_addr_f0) != exec_addr[rel])
          $fatal(
              1,
              "tb_seq: run %0d cycle S+%0d: fetch rd_en %b addr %0d, expected addr %0d",
              run_count,
              rel,
              seq_imem_rd_en,
              seq_imem_addr_f0,
              exec_addr[rel]
          );
      end
      // decode side
      if (rel >= 2) begin
        int step;
        step = rel - 2;
        check_count++;
        if (seq_valid_d !== 1'b1 || int'(seq_pc_d) != exec_addr[step] ||
            seq_ir_d !== prog_words[exec_addr[step]] || seq_end_d !== (step == n_exec - 1))
          $fatal(
              1,
              "tb_seq: run %0d step %0d (S+%0d): valid %b pc %0d end %b, expected pc %0d end %b%s",
              run_count,
              step,
              rel,
              seq_valid_d,
              seq_pc_d,
              seq_end_d,
              exec_addr[step],
              (step == n_exec - 1),
              (seq_ir_d !== prog_words[exec_addr[step]]) ? " (instruction register differs)" : ""
          );
      end else begin
        check_idle_outputs($sformatf("run %0d cycle S+%0d", run_count, rel));
      end
      if (rel >= 1) begin
        check_count++;
        if (seq_busy !== 1'b1) $fatal(1, "tb_seq: run %0d cycle S+%0d: busy low", run_count, rel);
      end
      @(negedge clk);
    end
    ctrl_seq_start = 1'b0;
    // From S+2+n_exec on (also after a reset): the two words fetched behind END are
    // discarded, nothing is valid, no fetch, not busy. With idle_after = 0 the next start
    // comes in the first cycle busy is low.
    for (int idle = 0; idle < idle_after; idle++) idle_cycle();
  endtask

  // Random legal program: loops of depth up to 2, every body at least the minimum length.
  task automatic build_random_program(input int max_len, input int max_count);
    int ends[$];
    int length;
    length = $urandom_range(1, max_len);
    prog_begin(length);
    for (int addr = 0; addr < length - 1; addr++) begin
      int limit;
      while (ends.size() > 0 && ends[$] < addr) void'(ends.pop_back());
      limit = (ends.size() == 0) ? length - 2 : ends[$] - 1;
      if (ends.size() < USP_LOOP_DEPTH && addr + USP_LOOP_MIN_BODY <= limit && $urandom_range(
              0, 3
          ) == 0) begin
        int end_addr;
        int count;
        end_addr =
            $urandom_range(addr + USP_LOOP_MIN_BODY, (limit < addr + 12) ? limit : addr + 12);
        count = ($urandom_range(0, 4) == 0) ? 1 : $urandom_range(1, max_count);
        prog_loop(addr, count, end_addr);
        ends.push_back(end_addr);
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    check_count = 0;
    cycle_count = 0;
    run_count = 0;
    ctrl_seq_start = 1'b0;
    prog_last_addr = 9'd0;
    prog_len = 1;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) idle_cycle();

    // Straight line: a lone END, two instructions, and a long straight program.
    prog_begin(1);
    run_program(-1, 3);
    prog_begin(2);
    run_program(-1, 1);
    prog_begin(40);
    run_program(-1, 2);
    prog_begin(USP_IMEM_DEPTH);
    run_program(-1, 2);

    // Single loop, LOOP as the first instruction, minimum body, END right after the loop.
    prog_begin(5);
    prog_loop(0, 5, 3);
    run_program(-1, 1);
    // count 1 and count 1,024
    prog_begin(12);
    prog_loop(2, 1, 6);
    run_program(-1, 1);
    prog_begin(12);
    prog_loop(2, USP_LOOP_CNT_MAX, 5);
    run_program(-1, 1);
    prog_begin(7);
    prog_loop(1, USP_LOOP_CNT_MAX, 5);
    run_program(-1, 1);
    // longer body
    prog_begin(30);
    prog_loop(3, 7, 20);
    run_program(-1, 1);

    // Nested at the minimum: outer LOOP at a, inner LOOP at a+1 ending a+4, outer ends a+5.
    prog_begin(7);
    prog_loop(0, 3, 5);
    prog_loop(1, 4, 4);
    run_program(-1, 1);
    // equal minimum distances, inner not first in the body; outer count 1 and inner count 1
    prog_begin(10);
    prog_loop(1, 2, 7);
    prog_loop(3, 3, 6);
    run_program(-1, 1);
    prog_begin(9);
    prog_loop(0, 1, 5);
    prog_loop(1, 1, 4);
    run_program(-1, 1);
    // nested with count 1,024 on each level
    prog_begin(8);
    prog_loop(0, USP_LOOP_CNT_MAX, 5);
    prog_loop(1, 2, 4);
    run_program(-1, 1);
    prog_begin(8);
    prog_loop(0, 2, 5);
    prog_loop(1, USP_LOOP_CNT_MAX, 4);
    run_program(-1, 1);
    // nested, END right after the outer loop
    prog_begin(11);
    prog_loop(2, 3, 9);
    prog_loop(4, 2, 7);
    run_program(-1, 1);

    // Back-to-back LOOPs: a loop right after a loop, at the top level and inside an outer loop.
    prog_begin(10);
    prog_loop(0, 2, 3);
    prog_loop(4, 3, 7);
    run_program(-1, 1);
    prog_begin(15);
    prog_loop(0, 2, 13);
    prog_loop(1, 3, 4);
    prog_loop(5, 2, 8);
    prog_loop(9, 4, 12);
    run_program(-1, 1);
    // loop ending right before a loop that ends at N-2
    prog_begin(9);
    prog_loop(0, 3, 3);
    prog_loop(4, 3, 7);
    run_program(-1, 0);

    // Back-to-back runs: a start in the first cycle busy is low.
    for (int trial = 0; trial < 8; trial++) begin
      build_random_program(24, 4);
      run_program(-1, 0);
    end

    // Reset in the middle of a run (fetch, loop body, END), then a clean run.
    for (int trial = 0; trial < 12; trial++) begin
      int n_exec_pre;
      build_random_program(30, 4);
      model_execute();
      n_exec_pre = exec_addr.size();
      run_program($urandom_range(1, n_exec_pre + 1), 2);
      build_random_program(30, 4);
      run_program(-1, $urandom_range(0, 3));
    end

    // Seeded random legal programs.
    for (int trial = 0; trial < 300; trial++) begin
      build_random_program((trial % 10 == 0) ? USP_IMEM_DEPTH : 48, (trial % 7 == 0) ? 40 : 5);
      run_program(-1, $urandom_range(0, 3));
    end

    repeat (2) idle_cycle();
    if (check_count == 0) $fatal(1, "tb_seq: no checks were made");
    $display("TEST PASSED: seq checks=%0d runs=%0d", check_count, run_count);
    $finish;
  end
endmodule
