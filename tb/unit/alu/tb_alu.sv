// Unit test of usp_alu (spec 4.4, 4.6, 6.4) with a combinational input-bank model and an
// output-bank write monitor: every op over boundary and random operands, saturation flags,
// every shift, LD/ST addressing and pointer wrap, operand hold, and resets mid-stream.
module tb_alu;
  `include "usp_defs.vh"

  localparam integer WATCHDOG_CYCLES = 1000000;
  localparam integer RANDOM_INSTRS = 60000;
  localparam integer NBOUND = 15;
  localparam logic [15:0] BOUNDARY[NBOUND] = '{
      16'h0000,
      16'h0001,
      16'hFFFF,
      16'h7FFF,
      16'h8000,
      16'h4000,
      16'hBFFF,
      16'h3FFF,
      16'hC000,
      16'h0002,
      16'hFFFE,
      16'h00FF,
      16'hFF00,
      16'h7FFE,
      16'h8001
  };

  typedef struct {
    logic        a_en;
    logic [15:0] a;
    logic        b_en;
    logic [15:0] b;
    logic [3:0]  op;
    logic [1:0]  am;
    logic [15:0] imm;
  } instr_t;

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

  logic        [15:0] ibank_model         [USP_FRAME_LEN];
  logic        [15:0] obank_expect        [USP_FRAME_LEN];
  bit                 obank_expect_written[USP_FRAME_LEN];
  logic        [15:0] obank_seen          [USP_FRAME_LEN];

  // model state
  logic        [ 4:0] model_ld_ptr;
  logic        [ 4:0] model_st_ptr;
  logic signed [15:0] model_a;
  logic signed [15:0] model_b;
  bit                 model_a_known;
  bit                 model_b_known;
  logic        [15:0] model_out;
  bit                 model_out_known;
  logic               model_sat;
  // the instruction in E1
  logic        [ 3:0] e1_op;
  logic        [15:0] e1_imm;
  logic        [ 4:0] e1_addr;

  int unsigned        seed;
  int unsigned        check_count;
  int unsigned        cycle_count;
  int unsigned        sat_seen;
  int unsigned        store_count;

  usp_alu u_alu (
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

  // Input bank model: combinational read (spec 6.7).
  assign ibank_rd_data_e1 = ibank_model[alu_ld_addr_e1];

  // Output bank monitor: records every write at the end of E1.
  always @(posedge clk) begin
    if (rst_n && alu_st_en_e1) obank_seen[alu_st_addr_e1] <= alu_st_data_e1;
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > WATCHDOG_CYCLES) $fatal(1, "tb_alu: watchdog expired");
  end

  // ---------------------------------------------------------------- model functions
  function automatic logic [15:0] clamp(input longint value, input longint low, input longint high,
                                        output bit clamped);
    clamped = 1'b1;
    if (value > high) return 16'(high);
    if (value < low) return 16'(low);
    clamped = 1'b0;
    return 16'(value);
  endfunction

  // Result of one op in E1 (spec 4.6); writes = the output register is written.
  task automatic alu_result(
      input logic [3:0] op, input logic signed [15:0] a, input logic signed [15:0] b,
      input logic [15:0] imm, input logic [15:0] ld_data, output logic [15:0] result,
      output bit writes, output bit clamped, output bit needs_a, output bit needs_b);
    int shift;
    shift   = int'(imm[3:0]);
    writes  = 1'b1;
    clamped = 1'b0;
    needs_a = 1'b1;
    needs_b = 1'b0;
    result  = 16'd0;
    case (op)
      USP_ALU_ADD: begin
        result  = a + b;
        needs_b = 1'b1;
      end
      USP_ALU_SUB: begin
        result  = a - b;
        needs_b = 1'b1;
      end
      USP_ALU_ADDS: begin
        result  = clamp(longint'(a) + longint'(b), -32768, 32767, clamped);
        needs_b = 1'b1;
      end
      USP_ALU_SUBS: begin
        result  = clamp(longint'(a) - longint'(b), -32768, 32767, clamped);
        needs_b = 1'b1;
      end
      USP_ALU_SRA: result = a >>> shift;
      USP_ALU_SLS: result = clamp(longint'(a) * (longint'(1) << shift), -32768, 32767, clamped);
      USP_ALU_SATN:
      result = clamp(longint'(a), -(longint'(1) << shift), (longint'(1) << shift) - 1, clamped);
      USP_ALU_MOV: result = a;
      USP_ALU_LDI: begin
        result  = imm;
        needs_a = 1'b0;
      end
      USP_ALU_LD: begin
        result  = ld_data;
        needs_a = 1'b0;
      end
      default: begin
        writes  = 1'b0;
        needs_a = 1'b0;
      end
    endcase
  endtask

  function automatic instr_t make_instr(input logic [3:0] op, input logic [15:0] a,
                                        input logic [15:0] b, input logic [15:0] imm);
    instr_t ins;
    ins.a_en = 1'b1;
    ins.a    = a;
    ins.b_en = 1'b1;
    ins.b    = b;
    ins.op   = op;
    ins.am   = USP_AM_IMM;
    ins.imm  = imm;
    return ins;
  endfunction

  function automatic instr_t nop_instr();
    instr_t ins;
    ins      = make_instr(USP_ALU_NOP, 16'($urandom), 16'($urandom), 16'($urandom));
    ins.a_en = 1'b0;
    ins.b_en = 1'b0;
    return ins;
  endfunction

  function automatic instr_t mem_instr(input logic [3:0] op, input logic [1:0] am,
                                       input logic [15:0] imm);
    instr_t ins;
    ins      = make_instr(op, 16'($urandom), 16'($urandom), imm);
    ins.am   = am;
    ins.b_en = 1'($urandom);
    return ins;
  endfunction

  task automatic drive(input instr_t ins);
    xrd_a_en_d = ins.a_en;
    xrd_a_d    = ins.a;
    xrd_b_en_d = ins.b_en;
    xrd_b_d    = ins.b;
    top_op_d   = ins.op;
    top_am_d   = ins.am;
    top_imm_d  = ins.imm;
  endtask

  task automatic model_reset();
    model_ld_ptr    = 5'd0;
    model_st_ptr    = 5'd0;
    model_a_known   = 1'b0;
    model_b_known   = 1'b0;
    model_out_known = 1'b0;
    model_sat       = 1'b0;
    e1_op           = USP_ALU_NOP;
    e1_imm          = 16'd0;
    e1_addr         = 5'd0;
  endtask

  // E1 checks (before the edge): store port and load address of the instruction in E1.
  task automatic check_e1_stage();
    check_count++;
    if (alu_st_en_e1 !== (e1_op == USP_ALU_ST))
      $fatal(1, "tb_alu: cycle %0d: store enable %b for op %0d", cycle_count, alu_st_en_e1, e1_op);
    if (e1_op == USP_ALU_ST) begin
      check_count++;
      if (alu_st_addr_e1 !== e1_addr || (model_a_known && alu_st_data_e1 !== model_a))
        $fatal(
            1,
            "tb_alu: cycle %0d: store %h at %0d, expected %h at %0d",
            cycle_count,
            alu_st_data_e1,
            alu_st_addr_e1,
            model_a,
            e1_addr
        );
    end
    if (e1_op == USP_ALU_LD) begin
      check_count++;
      if (alu_ld_addr_e1 !== e1_addr)
        $fatal(
            1,
            "tb_alu: cycle %0d: load address %0d, expected %0d",
            cycle_count,
            alu_ld_addr_e1,
            e1_addr
        );
    end
  endtask

  // Clock edge in the model: E1 result, then D operand capture, address and pointers.
  task automatic model_edge();
    logic [15:0] result;
    bit writes;
    bit clamped;
    bit needs_a;
    bit needs_b;
    logic [4:0] addr;
    alu_result(e1_op, model_a, model_b, e1_imm, ibank_model[e1_addr], result, writes, clamped,
               needs_a, needs_b);
    if (e1_op == USP_ALU_ST) begin
      obank_expect[e1_addr] = model_a;
      obank_expect_written[e1_addr] = model_a_known;
      store_count++;
    end
    model_sat = clamped;
    if (clamped) sat_seen++;
    if (writes) begin
      model_out = result;
      model_out_known = (!needs_a || model_a_known) && (!needs_b || model_b_known);
    end
    if (xrd_a_en_d) begin
      model_a = xrd_a_d;
      model_a_known = 1'b1;
    end
    if (xrd_b_en_d) begin
      model_b = xrd_b_d;
      model_b_known = 1'b1;
    end
    addr = top_imm_d[4:0];
    if (top_op_d == USP_ALU_LD) begin
      if (top_am_d == USP_AM_PINC) begin
        addr = model_ld_ptr;
        model_ld_ptr = model_ld_ptr + 5'd1;
      end else if (top_am_d == USP_AM_PSET) model_ld_ptr = top_imm_d[4:0] + 5'd1;
    end
    if (top_op_d == USP_ALU_ST) begin
      if (top_am_d == USP_AM_PINC) begin
        addr = model_st_ptr;
        model_st_ptr = model_st_ptr + 5'd1;
      end else if (top_am_d == USP_AM_PSET) model_st_ptr = top_imm_d[4:0] + 5'd1;
    end
    e1_op   = top_op_d;
    e1_imm  = top_imm_d;
    e1_addr = addr;
  endtask

  task automatic check_outputs();
    if (model_out_known) begin
      check_count++;
      if (alu_out_q !== model_out)
        $fatal(
            1, "tb_alu: cycle %0d: alu_out_q %h, expected %h", cycle_count, alu_out_q, model_out
        );
    end
    check_count++;
    if (alu_sat_q !== model_sat)
      $fatal(1, "tb_alu: cycle %0d: alu_sat_q %b, expected %b", cycle_count, alu_sat_q, model_sat);
  endtask

  task automatic run_instr(input instr_t ins);
    drive(ins);
    #1;
    check_e1_stage();
    @(posedge clk);
    model_edge();
    #1;
    check_outputs();
    @(negedge clk);
  endtask

  task automatic run_nops(input int count);
    for (int idx = 0; idx < count; idx++) run_instr(nop_instr());
  endtask

  task automatic reset_pulse();
    #2;
    rst_n = 1'b0;
    drive(nop_instr());
    #1;
    check_count++;
    if (alu_sat_q !== 1'b0 || alu_st_en_e1 !== 1'b0)
      $fatal(1, "tb_alu: in reset: sat %b store %b", alu_sat_q, alu_st_en_e1);
    repeat (2) @(negedge clk);
    model_reset();
    rst_n = 1'b1;
  endtask

  function automatic logic [15:0] random_operand();
    if ($urandom_range(0, 2) == 0) return BOUNDARY[$urandom_range(0, NBOUND-1)];
    return 16'($urandom);
  endfunction

  function automatic instr_t random_instr();
    instr_t ins;
    logic [3:0] op;
    op = 4'($urandom_range(0, int'(USP_ALU_LAST)));
    ins = make_instr(op, random_operand(), random_operand(), 16'($urandom));
    ins.a_en = 1'($urandom_range(0, 3) != 0);
    ins.b_en = 1'($urandom_range(0, 3) != 0);
    if (op == USP_ALU_LD || op == USP_ALU_ST) ins.am = 2'($urandom_range(0, 2));
    return ins;
  endfunction

  initial begin
    instr_t ins;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    check_count = 0;
    cycle_count = 0;
    sat_seen = 0;
    store_count = 0;
    for (int addr = 0; addr < USP_FRAME_LEN; addr++) begin
      ibank_model[addr] = 16'($urandom);
      obank_expect_written[addr] = 1'b0;
    end
    rst_n = 1'b0;
    drive(nop_instr());
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    run_nops(3);

    // Every arithmetic op over every pair of boundary operands, back to back.
    for (int op = int'(USP_ALU_ADD); op <= int'(USP_ALU_SUBS); op++) begin
      for (int idx_a = 0; idx_a < NBOUND; idx_a++) begin
        for (int idx_b = 0; idx_b < NBOUND; idx_b++)
        run_instr(make_instr(4'(op), BOUNDARY[idx_a], BOUNDARY[idx_b], 16'($urandom)));
      end
    end
    // SRA, SLS, SATN with every shift 0..15 over the boundary operands; the upper immediate
    // bits carry junk (only imm[3:0] is the shift).
    for (int op = int'(USP_ALU_SRA); op <= int'(USP_ALU_SATN); op++) begin
      for (int shift = 0; shift < 16; shift++) begin
        for (int idx_a = 0; idx_a < NBOUND; idx_a++)
        run_instr(make_instr(4'(op), BOUNDARY[idx_a], 16'($urandom), {12'($urandom), 4'(shift)}));
        for (int trial = 0; trial < 8; trial++)
        run_instr(make_instr(4'(op), 16'($urandom), 16'($urandom), {12'($urandom), 4'(shift)}));
      end
    end
    // SATN edges: exactly at the limits and one beyond, every width.
    for (int shift = 0; shift < 16; shift++) begin
      int limit;
      limit = 1 << shift;
      run_instr(make_instr(USP_ALU_SATN, 16'(limit - 1), 16'd0, 16'(shift)));
      run_instr(make_instr(USP_ALU_SATN, 16'(limit), 16'd0, 16'(shift)));
      run_instr(make_instr(USP_ALU_SATN, 16'(-limit), 16'd0, 16'(shift)));
      run_instr(make_instr(USP_ALU_SATN, 16'(-limit - 1), 16'd0, 16'(shift)));
    end
    if (sat_seen == 0) $fatal(1, "tb_alu: directed saturation cases did not saturate");
    // MOV, LDI over boundary values; NOP keeps the output register.
    for (int idx = 0; idx < NBOUND; idx++) begin
      run_instr(make_instr(USP_ALU_MOV, BOUNDARY[idx], 16'($urandom), 16'($urandom)));
      run_instr(make_instr(USP_ALU_LDI, 16'($urandom), 16'($urandom), BOUNDARY[idx]));
      run_instr(nop_instr());
      run_instr(nop_instr());
      run_instr(nop_instr());
    end

    // LD and ST with IMM over every address.
    for (int addr = 0; addr < USP_FRAME_LEN; addr++) begin
      run_instr(mem_instr(USP_ALU_LD, USP_AM_IMM, {11'($urandom), 5'(addr)}));
      run_instr(mem_instr(USP_ALU_ST, USP_AM_IMM, {11'($urandom), 5'(addr)}));
    end
    // PSET then PINC across the wrap at 32, loads and stores interleaved (separate pointers).
    run_instr(mem_instr(USP_ALU_LD, USP_AM_PSET, 16'd29));
    run_instr(mem_instr(USP_ALU_ST, USP_AM_PSET, 16'd3));
    for (int idx = 0; idx < 40; idx++) begin
      run_instr(mem_instr(USP_ALU_LD, USP_AM_PINC, 16'($urandom)));
      if (idx % 3 != 0) run_instr(mem_instr(USP_ALU_ST, USP_AM_PINC, 16'($urandom)));
      if (idx % 5 == 0) run_instr(make_instr(USP_ALU_ADD, 16'($urandom), 16'($urandom), 16'd0));
    end
    run_instr(mem_instr(USP_ALU_LD, USP_AM_PSET, 16'hFFFF));  // ptr = 31 + 1 = 0
    run_instr(mem_instr(USP_ALU_ST, USP_AM_PSET, 16'h001F));
    for (int idx = 0; idx < 4; idx++) begin
      run_instr(mem_instr(USP_ALU_ST, USP_AM_PINC, 16'($urandom)));
      run_instr(mem_instr(USP_ALU_LD, USP_AM_PINC, 16'($urandom)));
    end
    // The input bank changes between loads.
    for (int idx = 0; idx < 64; idx++) begin
      ibank_model[idx%32] = 16'($urandom);
      run_instr(mem_instr(USP_ALU_LD, USP_AM_IMM, 16'(idx % 32)));
    end
    // Load result moved straight on: back-to-back loads, then an ADD of the held operands.
    for (int idx = 0; idx < 32; idx++) run_instr(mem_instr(USP_ALU_LD, USP_AM_PINC, 16'd0));

    // Operand hold on NONE: junk on the data inputs with the enables low.
    for (int trial = 0; trial < 100; trial++) begin
      run_instr(make_instr(USP_ALU_ADD, random_operand(), random_operand(), 16'd0));
      for (int hold = 0; hold < 3; hold++) begin
        ins = make_instr(4'($urandom_range(1, 8)), 16'($urandom), 16'($urandom), 16'($urandom));
        ins.a_en = (hold == 1) ? 1'b0 : 1'($urandom);
        ins.b_en = 1'b0;
        run_instr(ins);
      end
      ins = mem_instr(USP_ALU_ST, USP_AM_IMM, 16'($urandom));
      ins.a_en = 1'b0;
      run_instr(ins);
    end

    // Seeded random streams with resets in the middle.
    for (int idx = 0; idx < RANDOM_INSTRS; idx++) begin
      if (idx % 4000 == 3999) reset_pulse();
      if (idx % 97 == 0) ibank_model[$urandom_range(0, 31)] = 16'($urandom);
      run_instr(random_instr());
    end
    run_nops(4);

    // Output bank monitor against the expected stores.
    for (int addr = 0; addr < USP_FRAME_LEN; addr++) begin
      if (obank_expect_written[addr]) begin
        check_count++;
        if (obank_seen[addr] !== obank_expect[addr])
          $fatal(
              1,
              "tb_alu: output bank %0d holds %h, expected %h",
              addr,
              obank_seen[addr],
              obank_expect[addr]
          );
      end
    end

    if (store_count == 0 || sat_seen == 0)
      $fatal(1, "tb_alu: coverage of stores or saturation missing");
    if (check_count == 0) $fatal(1, "tb_alu: no checks were made");
    $display("TEST PASSED: alu checks=%0d saturations=%0d stores=%0d", check_count, sat_seen,
             store_count);
    $finish;
  end
endmodule
