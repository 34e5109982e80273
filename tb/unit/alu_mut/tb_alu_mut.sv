// Directed test of usp_alu across reset (spec 4.6, 4.7, 6.4): the output register is data state
// and holds through a reset; the E1 op, store enable, load and store addresses, pointers and the
// saturation flag restart at 0; undefined op codes 12..15 act as NOP and leave the output.
module tb_alu_mut;
  `include "usp_defs.vh"

  localparam integer WATCHDOG_CYCLES = 400000;
  localparam integer ROUNDS = 500;

  logic               clk;
  logic               rst_n;
  logic               xrd_a_en_d;
  logic        [15:0] xrd_a_d;
  logic               xrd_b_en_d;
  logic        [15:0] xrd_b_d;
  logic        [ 3:0] top_op_d;
  logic        [ 1:0] top_am_d;
  logic        [15:0] top_imm_d;
  wire         [ 4:0] alu_ld_addr_e1;
  wire         [15:0] ibank_rd_data_e1;
  wire                alu_st_en_e1;
  wire         [ 4:0] alu_st_addr_e1;
  wire         [15:0] alu_st_data_e1;
  wire         [15:0] alu_out_q;
  wire                alu_sat_q;

  int unsigned        seed;
  int unsigned        check_count;
  int unsigned        cycle_count;

  usp_alu u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .xrd_a_en_d      (xrd_a_en_d),
      .xrd_a_d         (xrd_a_d),
      .xrd_b_en_d      (xrd_b_en_d),
      .xrd_b_d         (xrd_b_d),
      .top_op_d        (top_op_d),
      .top_am_d        (top_am_d),
      .top_imm_d       (top_imm_d),
      .alu_ld_addr_e1  (alu_ld_addr_e1),
      .ibank_rd_data_e1(ibank_rd_data_e1),
      .alu_st_en_e1    (alu_st_en_e1),
      .alu_st_addr_e1  (alu_st_addr_e1),
      .alu_st_data_e1  (alu_st_data_e1),
      .alu_out_q       (alu_out_q),
      .alu_sat_q       (alu_sat_q)
  );

  bind usp_alu usp_alu_chk u_alu_chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .top_op_d    (top_op_d),
      .alu_st_en_e1(alu_st_en_e1),
      .alu_out_q   (alu_out_q),
      .alu_sat_q   (alu_sat_q)
  );

  // Input bank model: sample k of the compute bank reads as a fixed hash of k (spec 6.7).
  function automatic logic [15:0] bank_sample(input logic [4:0] addr);
    return 16'h5A00 ^ {addr, addr, addr, 1'b1};
  endfunction
  assign ibank_rd_data_e1 = bank_sample(alu_ld_addr_e1);

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle_count++;
    if (cycle_count > WATCHDOG_CYCLES)
      $fatal(1, "tb_alu_mut: watchdog after %0d cycles", cycle_count);
  end

  task automatic drive(input logic a_en, input logic [15:0] a, input logic b_en,
                       input logic [15:0] b, input logic [3:0] op, input logic [1:0] am,
                       input logic [15:0] imm);
    xrd_a_en_d = a_en;
    xrd_a_d    = a;
    xrd_b_en_d = b_en;
    xrd_b_d    = b;
    top_op_d   = op;
    top_am_d   = am;
    top_imm_d  = imm;
  endtask

  task automatic drive_nop();
    drive(1'b0, 16'($urandom), 1'b0, 16'($urandom), USP_ALU_NOP, USP_AM_IMM, 16'($urandom));
  endtask

  // Advance one cycle: the DUT samples at the rising edge, the testbench acts at the falling one.
  task automatic step();
    @(negedge clk);
  endtask

  task automatic expect_eq(input string what, input logic [15:0] got, input logic [15:0] want);
    check_count++;
    if (got !== want)
      $fatal(1, "tb_alu_mut: cycle %0d: %s %h, expected %h", cycle_count, what, got, want);
  endtask

  // After a reset the pipeline control state is 0 (spec 4.7) and the output register holds.
  task automatic expect_idle(input logic [15:0] held);
    expect_eq("alu_out_q", alu_out_q, held);
    expect_eq("alu_sat_q", 16'(alu_sat_q), 16'd0);
    expect_eq("alu_st_en_e1", 16'(alu_st_en_e1), 16'd0);
    expect_eq("alu_ld_addr_e1", 16'(alu_ld_addr_e1), 16'd0);
    expect_eq("alu_st_addr_e1", 16'(alu_st_addr_e1), 16'd0);
  endtask

  task automatic one_round(input int round);
    logic [15:0] held;
    logic [ 4:0] ld_addr;
    logic [ 4:0] st_addr;
    int          reset_cycles;
    int          after_cycles;
    logic [ 3:0] op;
    // move both E1 addresses and pointers away from 0
    ld_addr = 5'(1 + $urandom % 31);
    st_addr = 5'(1 + $urandom % 31);
    drive(1'b1, 16'($urandom), 1'b0, 16'd0, USP_ALU_ST, USP_AM_PSET, {11'd0, st_addr});
    step();
    drive(1'b0, 16'd0, 1'b0, 16'd0, USP_ALU_LD, USP_AM_PSET, {11'd0, ld_addr});
    step();
    expect_eq("alu_st_addr_e1 before reset", 16'(alu_st_addr_e1), 16'(st_addr));
    // a known value in the output register (directed values first, then random ones)
    held = (round == 0) ? 16'h7FFF : (round == 1) ? 16'h8000 : 16'($urandom);
    drive(1'b0, 16'd0, 1'b0, 16'd0, USP_ALU_LDI, USP_AM_IMM, held);
    step();
    expect_eq("alu_ld_addr_e1 before reset", 16'(alu_ld_addr_e1), 16'(ld_addr));
    // operands whose sum, difference and shifts differ from the held value
    drive(1'b1, ~held, 1'b1, 16'(1 + $urandom % 16'h7FFF), USP_ALU_NOP, USP_AM_IMM, 16'($urandom));
    step();
    expect_eq("alu_out_q after LDI", alu_out_q, held);
    drive_nop();
    // reset in the middle of operation: asserted between edges, random ops while it is held
    reset_cycles = 1 + $urandom % 6;
    rst_n = 1'b0;
    for (int cyc = 0; cyc < reset_cycles; cyc++) begin
      op = 4'($urandom);
      drive(1'($urandom), 16'($urandom), 1'($urandom), 16'($urandom), op, 2'($urandom % 3),
            16'($urandom));
      step();
      expect_idle(held);
    end
    rst_n = 1'b1;
    // after the release: NOP and the undefined op codes 12..15 (bad input) leave everything
    after_cycles = 1 + $urandom % 4;
    for (int cyc = 0; cyc < after_cycles; cyc++) begin
      op = ($urandom % 2) ? USP_ALU_NOP : 4'(12 + $urandom % 4);
      drive(1'($urandom), 16'($urandom), 1'($urandom), 16'($urandom), op, USP_AM_IMM,
            16'($urandom));
      step();
      expect_idle(held);
    end
    drive_nop();
    step();
    expect_idle(held);
    // pointers restart at 0: PINC loads and stores address 0, then 1
    drive(1'b1, 16'($urandom), 1'b0, 16'd0, USP_ALU_LD, USP_AM_PINC, 16'($urandom));
    step();
    expect_eq("alu_ld_addr_e1 of the first PINC", 16'(alu_ld_addr_e1), 16'd0);
    drive(1'b1, 16'($urandom), 1'b0, 16'd0, USP_ALU_ST, USP_AM_PINC, 16'($urandom));
    step();
    expect_eq("alu_out_q of the LD", alu_out_q, bank_sample(5'd0));
    expect_eq("alu_st_en_e1 of the ST", 16'(alu_st_en_e1), 16'd1);
    expect_eq("alu_st_addr_e1 of the first PINC", 16'(alu_st_addr_e1), 16'd0);
    drive(1'b0, 16'd0, 1'b0, 16'd0, USP_ALU_LD, USP_AM_PINC, 16'($urandom));
    step();
    expect_eq("alu_ld_addr_e1 of the second PINC", 16'(alu_ld_addr_e1), 16'd1);
    drive_nop();
    step();
    expect_eq("alu_out_q of the second LD", alu_out_q, bank_sample(5'd1));
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    check_count = 0;
    cycle_count = 0;
    rst_n = 1'b0;
    drive_nop();
    repeat (3) step();
    rst_n = 1'b1;
    step();
    for (int round = 0; round < ROUNDS; round++) one_round(round);
    if (check_count == 0) $fatal(1, "tb_alu_mut: no checks ran");
    $display("TEST PASSED: alu_mut checks=%0d", check_count);
    $finish;
  end

endmodule
