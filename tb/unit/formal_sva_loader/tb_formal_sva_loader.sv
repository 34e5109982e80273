// Random-stimulus run of the usp_loader formal-property twins (usp_loader_formal_sva, bound):
// a read-master model with random acknowledge and beat delays and bus errors, images at
// random bases (near 4 KB page ends too), corrupted headers and instructions, aborts and
// reset in the middle of loads.
module tb_formal_sva_loader;
  `include "usp_defs.vh"

  localparam integer LOADS = 300;
  localparam integer IMAGE_MAX = 4 + 5 * 24 + 64;
  localparam integer WATCHDOG_CYCLES = 2000000;

  logic         clk;
  logic         rst_n;
  logic         ctrl_load_start;
  logic         ctrl_load_abort;
  logic [ 31:0] ctrl_prog_base;
  logic         ldr_ar_req;
  logic [ 31:0] ldr_ar_addr;
  logic [  3:0] ldr_ar_len;
  logic         ldr_r_ready;
  logic         axrd_ldr_ack;
  logic         axrd_ldr_valid;
  logic [ 31:0] axrd_ldr_data;
  logic         axrd_ldr_err;
  logic         axrd_ldr_last;
  logic         ldr_imem_wr_en;
  logic [  8:0] ldr_imem_wr_addr;
  logic [159:0] ldr_imem_wr_data;
  logic         ldr_coef0_wr_en;
  logic         ldr_coef1_wr_en;
  logic [  9:0] ldr_coef_wr_addr;
  logic [ 15:0] ldr_coef_wr_data;
  logic         ldr_done;
  logic         ldr_fail;
  logic [  3:0] ldr_err_code;
  logic [  8:0] ldr_err_index;
  logic         ldr_busy;
  logic [  5:0] ldr_rsz;

  usp_loader dut (.*);

  bind usp_loader usp_loader_formal_sva u_formal_sva (.*);

  int unsigned seed;
  int unsigned cycle;
  int unsigned loads_done;
  int unsigned loads_failed;
  int unsigned resets_done;
  int unsigned fault_pm;

  logic [31:0] image[IMAGE_MAX];
  int unsigned image_len;

  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: test hung");
  end

  // ------------------------------------------------------------ image (section 7)
  task automatic make_image(input int unsigned corrupt_pct);
    int unsigned n;
    int unsigned c0;
    int unsigned c1;
    int unsigned w;
    n = $urandom_range(24, 1);
    c0 = ($urandom_range(3) == 0) ? 0 : $urandom_range(40);
    c1 = ($urandom_range(3) == 0) ? 0 : $urandom_range(40);
    image[0] = USP_IMAGE_MAGIC;
    image[1] = USP_IMAGE_VERSION;
    image[2] = n;
    image[3] = {16'(c1), 16'(c0)};
    w = 4;
    for (int unsigned j = 0; j < n; j++) begin
      for (int k = 0; k < USP_INSTR_WORDS; k++) image[w+k] = 32'd0;
      // all-zero no-ops, END last (seq.op at bits 134:133, word 4 bits 6:5)
      if (j == n - 1) image[w+4] = {25'd0, USP_SEQ_END, 5'd0};
      w += USP_INSTR_WORDS;
    end
    for (int unsigned k = 0; k < (c0 + 1) / 2 + (c1 + 1) / 2; k++) begin
      image[w] = $urandom;
      w++;
    end
    image_len = w;
    // bad input: a corrupted header or instruction word
    if ($urandom_range(99) < corrupt_pct) image[$urandom_range(image_len-1)] = $urandom;
  endtask

  // ------------------------------------------------------------ read master model
  bit                 rd_out;
  int unsigned        rd_idx;
  int unsigned        rd_left;
  int unsigned        ack_wait;
  logic        [31:0] base;

  task automatic master_reset();
    rd_out = 0;
    rd_left = 0;
    ack_wait = 0;
    axrd_ldr_ack = 1'b0;
    axrd_ldr_valid = 1'b0;
    axrd_ldr_data = 32'd0;
    axrd_ldr_err = 1'b0;
    axrd_ldr_last = 1'b0;
  endtask

  // One step right after a clock edge; the loader outputs are this cycle's flops.
  task automatic master_step();
    int unsigned idx;
    if (axrd_ldr_ack) begin
      rd_out  = 1;
      rd_idx  = (ldr_ar_addr - base) >> 2;
      rd_left = int'(ldr_ar_len) + 1;
    end
    axrd_ldr_ack = 1'b0;
    if (ldr_ar_req && !rd_out && (ack_wait == 0) && !axrd_ldr_ack) begin
      ack_wait = $urandom_range(6, 1);
    end
    if (ack_wait > 0) begin
      ack_wait--;
      // the acknowledge takes the request only while it is still raised
      if ((ack_wait == 0) && ldr_ar_req) axrd_ldr_ack = 1'b1;
    end
    axrd_ldr_valid = 1'b0;
    axrd_ldr_last  = 1'b0;
    axrd_ldr_err   = 1'b0;
    if (rd_out && !axrd_ldr_ack && ldr_r_ready && ($urandom_range(99) < 70)) begin
      idx = rd_idx;
      axrd_ldr_valid = 1'b1;
      axrd_ldr_data = (idx < image_len) ? image[idx] : $urandom;
      axrd_ldr_err = ($urandom_range(999) < fault_pm);
      axrd_ldr_last = (rd_left == 1);
      rd_idx++;
      rd_left--;
      if (rd_left == 0) rd_out = 0;
    end
  endtask

  task automatic run_load(input int unsigned corrupt_pct, input int unsigned abort_pct,
                          input int unsigned reset_pct, input bit bad_magic);
    int unsigned cut;
    int unsigned limit;
    make_image(corrupt_pct);
    if (bad_magic) image[0] = ~USP_IMAGE_MAGIC;
    // bases near the end of a 4 KB page make bursts split at the page boundary
    base = {20'($urandom), 12'd0} + (($urandom_range(1) == 1) ? 32'd4096 -
                                     4 * $urandom_range(40, 1) : {20'd0, 10'($urandom), 2'd0});
    ctrl_prog_base = base;
    cut = 0;
    if ($urandom_range(99) < abort_pct) cut = 1;
    else if ($urandom_range(99) < reset_pct) cut = 2;
    @(posedge clk);
    #1;
    ctrl_load_start = 1'b1;
    master_step();
    @(posedge clk);
    #1;
    ctrl_load_start = 1'b0;
    limit = (cut == 0) ? 100000 : bad_magic ? $urandom_range(8, 1) : $urandom_range(200, 2);
    while (ldr_busy && (limit != 0)) begin
      master_step();
      if (ldr_done) loads_done++;
      if (ldr_fail) loads_failed++;
      @(posedge clk);
      #1;
      limit--;
    end
    if (ldr_done) loads_done++;
    if (ldr_fail) loads_failed++;
    if (ldr_busy && (cut == 1)) begin
      // abort: the loader drains the outstanding burst, then goes idle
      ctrl_load_abort = 1'b1;
      master_step();
      @(posedge clk);
      #1;
      ctrl_load_abort = 1'b0;
      while (ldr_busy) begin
        master_step();
        @(posedge clk);
        #1;
      end
    end else if (ldr_busy) begin
      // reset in the middle of a load
      rst_n = 1'b0;
      master_reset();
      repeat ($urandom_range(3) + 1) @(posedge clk);
      #1;
      rst_n = 1'b1;
      resets_done++;
    end
    // let the read master finish a burst the loader no longer waits for
    while (rd_out || axrd_ldr_ack) begin
      master_step();
      @(posedge clk);
      #1;
    end
    master_reset();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    loads_done = 0;
    loads_failed = 0;
    resets_done = 0;
    rst_n = 1'b0;
    ctrl_load_start = 1'b0;
    ctrl_load_abort = 1'b0;
    ctrl_prog_base = 32'd0;
    master_reset();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    // directed: clean images, no faults
    fault_pm = 0;
    repeat (30) run_load(0, 0, 0, 1'b0);
    // directed: a bad magic word, aborted while the failed header burst drains
    repeat (30) run_load(0, 100, 0, 1'b1);
    // seeded random: corrupted images, bus errors, aborts and resets in the middle of loads
    fault_pm = 3;
    repeat (LOADS) run_load(20, 10, 10, 1'b0);
    if (loads_done == 0) $fatal(1, "no load completed");
    if (loads_failed == 0) $fatal(1, "no load failed");
    if (resets_done == 0) $fatal(1, "no reset in the middle of a load");
    if (dut.u_formal_sva.fsva_hits == 0) $fatal(1, "no property evaluated");
    $display("TEST PASSED: formal_sva_loader checks=%0d done=%0d failed=%0d resets=%0d",
             dut.u_formal_sva.fsva_hits, loads_done, loads_failed, resets_done);
    $finish;
  end

endmodule
