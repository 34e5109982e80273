// Formal wrapper of lsc_top itself (lockstep comparator specification, sections 5 to 8): the
// whole block at W 6, G 3 (groups of two bits), DELAY 2, with free vectors, compare enable and a
// free APB4 master (setup then access, stable in between), so that the register bank's settings,
// self-tests and W1C writes come as software can make them. Proves the detection edge of an
// active mismatch in an enabled group (pair (1, 0) and fatal at s + 1), the pair always a code
// word with no FAULT on the fault-free block, and, while the shadow equals the delayed main, no
// fatal and no failing self-test. Twin: tb/checkers/lsc_formal_sva.sv on the same block.
module lsc_top_props (
    input logic        clk,
    input logic        rst_n,
    input logic [ 5:0] lsc_main,
    input logic [ 5:0] lsc_diff,
    input logic        lsc_cmp_en,
    input logic        PSEL,
    input logic        PENABLE,
    input logic        PWRITE,
    input logic [11:0] PADDR,
    input logic [31:0] PWDATA,
    input logic [ 3:0] PSTRB,
    input logic [ 2:0] PPROT,
    input logic        no_diff      // when 1 for the whole run: the shadow equals the delayed main
);
  localparam integer W = 6;
  localparam integer G = 3;
  localparam integer DELAY = 2;
  localparam logic [G*16-1:0] GEND = {16'd5, 16'd3, 16'd1};

  logic [W-1:0] lsc_shadow;
  logic [31:0] PRDATA;
  logic PREADY;
  logic PSLVERR;
  logic lsc_err_p;
  logic lsc_err_n;
  logic lsc_fatal;
  logic lsc_irq;

  lsc_top #(
      .W        (W),
      .G        (G),
      .DELAY    (DELAY),
      .GROUP_END(GEND)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .lsc_main  (lsc_main),
      .lsc_shadow(lsc_shadow),
      .lsc_cmp_en(lsc_cmp_en),
      .PSEL      (PSEL),
      .PENABLE   (PENABLE),
      .PWRITE    (PWRITE),
      .PADDR     (PADDR),
      .PWDATA    (PWDATA),
      .PSTRB     (PSTRB),
      .PPROT     (PPROT),
      .PRDATA    (PRDATA),
      .PREADY    (PREADY),
      .PSLVERR   (PSLVERR),
      .lsc_err_p (lsc_err_p),
      .lsc_err_n (lsc_err_n),
      .lsc_fatal (lsc_fatal),
      .lsc_irq   (lsc_irq)
  );

  // the bench's delay line of the main vector (reset with the block's synchronized reset)
  logic [W-1:0] own_dly_q[0:DELAY-1];
  always @(posedge clk or negedge u_dut.rsync_rst_n) begin
    if (!u_dut.rsync_rst_n) begin
      own_dly_q[0] <= '0;
      own_dly_q[1] <= '0;
    end else begin
      own_dly_q[0] <= lsc_main;
      own_dly_q[1] <= own_dly_q[0];
    end
  end
  assign lsc_shadow = own_dly_q[DELAY-1] ^ (no_diff ? 6'd0 : lsc_diff);

  // the run starts in reset; APB master rules; no_diff fixed for the run
  logic past_valid;
  logic prev_setup;
  logic prev_no_diff;
  logic [11:0] prev_addr;
  logic prev_write;
  logic [31:0] prev_wdata;
  logic [3:0] prev_strb;
  initial past_valid = 1'b0;
  always @(posedge clk) begin
    past_valid <= 1'b1;
    prev_setup <= PSEL && !PENABLE;
    prev_addr <= PADDR;
    prev_write <= PWRITE;
    prev_wdata <= PWDATA;
    prev_strb <= PSTRB;
    prev_no_diff <= no_diff;
  end
  always @(*) if (!past_valid) assume (!rst_n);
  always @(posedge clk) begin
    if (past_valid) assume (no_diff == prev_no_diff);
    if (PENABLE) assume (PSEL);
    if (past_valid && prev_setup)
      assume (PSEL && PENABLE && PADDR == prev_addr && PWRITE == prev_write &&
              PWDATA == prev_wdata && PSTRB == prev_strb);
    if (past_valid && !prev_setup && PSEL) assume (!PENABLE);
  end

  // sample of edge s: difference per group and activity; the expectation at s + 1
  logic [G-1:0] diff_q;
  logic act_q;
  logic expect_q;
  always @(posedge clk or negedge u_dut.rsync_rst_n) begin
    if (!u_dut.rsync_rst_n) begin
      diff_q <= '0;
      act_q <= 1'b0;
      expect_q <= 1'b0;
    end else begin
      diff_q <= {
        |(own_dly_q[DELAY-1][5:4] ^ lsc_shadow[5:4]),
        |(own_dly_q[DELAY-1][3:2] ^ lsc_shadow[3:2]),
        |(own_dly_q[DELAY-1][1:0] ^ lsc_shadow[1:0])
      };
      act_q <= lsc_cmp_en && u_dut.regs_en;
      expect_q <= act_q && |(diff_q & u_dut.regs_gmask);
    end
  end

  always @(posedge clk) begin
    if (u_dut.rsync_rst_n) begin
      // lemmas: the delay lines agree; the settings' complement copies; the offsets the bank
      // accepts (groups of two bits); the self-test step one-hot, busy while it runs
      assert (u_dut.dly_main == own_dly_q[DELAY-1]);
      assert (u_dut.regs_en_n == !u_dut.regs_en && u_dut.regs_gmask_n == ~u_dut.regs_gmask);
      assert (u_dut.regs_st_bit[7:1] == 7'd0 && u_dut.regs_st_bit[15:9] == 7'd0 &&
              u_dut.regs_st_bit[23:17] == 7'd0);
      assert ((u_dut.u_selftest.st_seq_q & (u_dut.u_selftest.st_seq_q - 4'd1)) == 4'd0);
      assert (u_dut.st_busy_q == (|u_dut.u_selftest.st_seq_q[2:0]));
      assert (!expect_q || (lsc_fatal && lsc_err_p && !lsc_err_n));
      assert (lsc_err_p != lsc_err_n);
      assert (!u_dut.err_fault_q);
      assert (!no_diff || (!lsc_fatal && !lsc_err_p));
      assert (!no_diff || !u_dut.st_done_q || u_dut.st_fail_q == '0);
    end
  end
endmodule
