// Random-stimulus run of the usp_seq formal-property twins (usp_seq_formal_sva, bound):
// random programs that pass the loader's loop rules (nested and sequential loops, random
// counts), programs of garbage words without loops, start gaps, reset in the middle of runs.
module tb_formal_sva_seq;
  `include "usp_defs.vh"

  localparam integer PROGRAMS = 400;
  localparam integer PROG_LEN_MAX = 64;
  localparam integer WATCHDOG_CYCLES = 3000000;
  localparam integer OP_LSB = USP_F_SEQ_LSB + USP_F_SEQ_OP_OFS;
  localparam integer CNT_LSB = USP_F_SEQ_LSB + USP_F_SEQ_CNT_OFS;
  localparam integer END_LSB = USP_F_SEQ_LSB + USP_F_SEQ_END_OFS;

  logic         clk;
  logic         rst_n;
  logic         ctrl_seq_start;
  logic         seq_imem_rd_en;
  logic [  8:0] seq_imem_addr_f0;
  logic [159:0] imem_rd_data_f;
  logic [159:0] seq_ir_d;
  logic [  8:0] seq_pc_d;
  logic         seq_valid_d;
  logic         seq_end_d;
  logic         seq_busy;

  usp_seq dut (.*);

  bind usp_seq usp_seq_formal_sva u_formal_sva (.*);

  int unsigned         seed;
  int unsigned         cycle;
  int unsigned         runs_done;
  int unsigned         nested_pushes;
  int unsigned         resets_done;

  logic        [159:0] imem          [USP_IMEM_DEPTH];

  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: test hung");
    if (rst_n && seq_valid_d && (seq_ir_d[OP_LSB+:2] == USP_SEQ_LOOP) && dut.seq_lp0_vld_q) begin
      nested_pushes <= nested_pushes + 1;
    end
  end

  // IMEM model: registered read (section 5), data held between reads.
  always @(posedge clk) begin
    if (seq_imem_rd_en) imem_rd_data_f <= imem[seq_imem_addr_f0];
  end

  // ------------------------------------------------------------ program generator
  // Loop rules of section 4.8: end >= a + 3, end <= N - 2, depth at most 2, an inner loop
  // ends strictly before its outer loop; END only at N - 1.
  task automatic make_program(input bit garbage);
    int n;
    int depth;
    int end0;
    int end1;
    int hi;
    int e;
    logic [159:0] word;
    n = $urandom_range(PROG_LEN_MAX, 1);
    depth = 0;
    end0 = 0;
    end1 = 0;
    for (int j = 0; j < USP_IMEM_DEPTH; j++) begin
      word = {$urandom, $urandom, $urandom, $urandom, $urandom};
      word[OP_LSB+:2] = USP_SEQ_NOP;
      if (garbage) begin
        // any word but a LOOP: undefined op 3 and stray ENDs included
        word[OP_LSB+:2] = 2'($urandom_range(2));
        if (word[OP_LSB+:2] == USP_SEQ_LOOP) word[OP_LSB+:2] = 2'd3;
      end else if (j < n) begin
        if ((depth == 2) && (end1 < j)) depth = 1;
        if ((depth == 1) && (end0 < j)) depth = 0;
        if ((depth == 2) && (end1 < j)) depth = 1;
        if (j == n - 1) begin
          word[OP_LSB+:2] = USP_SEQ_END;
        end else if ((depth < 2) && ($urandom_range(99) < 30)) begin
          hi = (depth == 0) ? n - 2 : end0 - 1;
          if (hi >= j + 3) begin
            e = $urandom_range(hi, j + 3);
            word[OP_LSB+:2] = USP_SEQ_LOOP;
            word[END_LSB+:9] = 9'(e);
            word[CNT_LSB+:10] = ($urandom_range(99) < 5) ? 10'($urandom_range(40)) :
                10'($urandom_range(4));
            if (depth == 0) end0 = e;
            else end1 = e;
            depth++;
          end
        end
      end
      imem[j] = word;
    end
  endtask

  task automatic run_program(input bit garbage, input int unsigned reset_pct);
    int unsigned limit;
    make_program(garbage);
    repeat ($urandom_range(3)) @(posedge clk);
    #1;
    ctrl_seq_start = 1'b1;
    @(posedge clk);
    #1;
    ctrl_seq_start = 1'b0;
    limit = 200000;
    if ($urandom_range(99) < reset_pct) limit = $urandom_range(60, 1);
    while (seq_busy && (limit != 0)) begin
      @(posedge clk);
      #1;
      limit--;
    end
    if (seq_busy) begin
      // reset in the middle of a run
      rst_n = 1'b0;
      repeat ($urandom_range(3) + 1) @(posedge clk);
      #1;
      rst_n = 1'b1;
      resets_done++;
    end else begin
      runs_done++;
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    runs_done = 0;
    resets_done = 0;
    nested_pushes = 0;
    rst_n = 1'b0;
    ctrl_seq_start = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    // directed: garbage programs without loops (bad input)
    repeat (20) run_program(1'b1, 0);
    // seeded random legal programs, some runs cut by a reset
    repeat (PROGRAMS) run_program(1'b0, 10);
    if (runs_done == 0) $fatal(1, "no program completed");
    if (resets_done == 0) $fatal(1, "no reset in the middle of a run");
    if (nested_pushes == 0) $fatal(1, "no nested loop reached");
    if (dut.u_formal_sva.fsva_hits == 0) $fatal(1, "no property evaluated");
    $display("TEST PASSED: formal_sva_seq checks=%0d runs=%0d nested=%0d resets=%0d",
             dut.u_formal_sva.fsva_hits, runs_done, nested_pushes, resets_done);
    $finish;
  end

endmodule
