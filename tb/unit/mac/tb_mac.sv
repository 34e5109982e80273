// Unit test of usp_mac (spec 4.4, 4.5, 6.3) with a registered-read coefficient RAM model and
// a cycle-accurate model of stages D/E1/E2/E3/E4: output register and saturation flag every
// cycle, coefficient read enable and address in D. Data registers are unreset: the model
// treats them as unknown until written.
module tb_mac;
  `include "usp_defs.vh"

  localparam integer WATCHDOG_CYCLES = 2000000;
  localparam integer RANDOM_INSTRS = 60000;

  typedef struct {
    logic        a_en;
    logic [15:0] a;
    logic        b_en;
    logic [15:0] b;
    logic [1:0]  acc;
    logic        src;
    logic [1:0]  ptr;
    logic        cap;
    logic [4:0]  shift;
    logic [9:0]  imm;
  } instr_t;

  // An instruction in flight through E1..E4 in the model.
  typedef struct {
    logic [1:0]         acc;
    logic               cap;
    logic [4:0]         shift;
    logic signed [31:0] prod;
    bit                 prod_known;
  } packet_t;

  logic               clk;
  logic               rst_n;
  logic               xrd_a_en_d;
  logic        [15:0] xrd_a_d;
  logic               xrd_b_en_d;
  logic        [15:0] xrd_b_d;
  logic        [ 1:0] top_acc_d;
  logic               top_src_d;
  logic        [ 1:0] top_ptr_d;
  logic               top_cap_d;
  logic        [ 4:0] top_shift_d;
  logic        [ 9:0] top_imm_d;
  wire                mac_coef_rd_en_d;
  wire         [ 9:0] mac_coef_addr_d;
  logic        [15:0] coef_rd_data_e1;
  wire         [15:0] mac_out_q;
  wire                mac_sat_q;

  logic        [15:0] coef_ram         [USP_COEF_DEPTH];

  // model state
  logic        [ 9:0] model_ptr;
  logic signed [15:0] model_a;
  logic signed [15:0] model_b;
  bit                 model_a_known;
  bit                 model_b_known;
  logic signed [39:0] model_acc;
  bit                 model_acc_known;
  logic        [15:0] model_out;
  bit                 model_out_known;
  logic               model_sat;
  bit                 model_sat_known;
  packet_t            model_pipe       [           1:4];
  bit                 in_reset;

  int unsigned        seed;
  int unsigned        check_count;
  int unsigned        cycle_count;
  int unsigned        sat_seen;
  int unsigned        wrap_seen;

  usp_mac u_mac (
      .clk             (clk),
      .rst_n           (rst_n),
      .xrd_a_en_d      (xrd_a_en_d),
      .xrd_a_d         (xrd_a_d),
      .xrd_b_en_d      (xrd_b_en_d),
      .xrd_b_d         (xrd_b_d),
      .top_acc_d       (top_acc_d),
      .top_src_d       (top_src_d),
      .top_ptr_d       (top_ptr_d),
      .top_cap_d       (top_cap_d),
      .top_shift_d     (top_shift_d),
      .top_imm_d       (top_imm_d),
      .mac_coef_rd_en_d(mac_coef_rd_en_d),
      .mac_coef_addr_d (mac_coef_addr_d),
      .coef_rd_data_e1 (coef_rd_data_e1),
      .mac_out_q       (mac_out_q),
      .mac_sat_q       (mac_sat_q)
  );

  bind usp_mac usp_mac_chk u_mac_chk (
      .clk             (clk),
      .rst_n           (rst_n),
      .top_acc_d       (top_acc_d),
      .top_src_d       (top_src_d),
      .top_ptr_d       (top_ptr_d),
      .top_cap_d       (top_cap_d),
      .top_imm_d       (top_imm_d),
      .mac_coef_rd_en_d(mac_coef_rd_en_d),
      .mac_coef_addr_d (mac_coef_addr_d),
      .mac_out_q       (mac_out_q),
      .mac_sat_q       (mac_sat_q)
  );

  // Coefficient RAM model: one-cycle registered read, output held when not reading (spec 5).
  always @(posedge clk) begin
    if (mac_coef_rd_en_d) coef_rd_data_e1 <= coef_ram[mac_coef_addr_d];
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > WATCHDOG_CYCLES) $fatal(1, "tb_mac: watchdog expired");
  end

  // ---------------------------------------------------------------- model functions
  function automatic logic [15:0] sat16(input logic signed [39:0] value, output bit clamped);
    clamped = 1'b1;
    if (value > 40'sd32767) return 16'h7FFF;
    if (value < -40'sd32768) return 16'h8000;
    clamped = 1'b0;
    return value[15:0];
  endfunction

  function automatic logic signed [39:0] sext40(input logic signed [31:0] value);
    return {{8{value[31]}}, value};
  endfunction

  function automatic instr_t nop_instr();
    instr_t ins;
    ins.a_en  = 1'b0;
    ins.a     = 16'($urandom);
    ins.b_en  = 1'b0;
    ins.b     = 16'($urandom);
    ins.acc   = USP_ACC_HOLD;
    ins.src   = 1'($urandom);
    ins.ptr   = USP_PTR_HOLD;
    ins.cap   = 1'b0;
    ins.shift = 5'($urandom);
    ins.imm   = 10'($urandom);
    return ins;
  endfunction

  // Product instruction with A and B given (src = B).
  function automatic instr_t mul_ab(input logic [1:0] acc, input logic [15:0] a,
                                    input logic [15:0] b);
    instr_t ins;
    ins      = nop_instr();
    ins.a_en = 1'b1;
    ins.a    = a;
    ins.b_en = 1'b1;
    ins.b    = b;
    ins.acc  = acc;
    ins.src  = USP_MSRC_B;
    return ins;
  endfunction

  function automatic instr_t capture(input logic [4:0] shift);
    instr_t ins;
    ins       = nop_instr();
    ins.cap   = 1'b1;
    ins.shift = shift;
    return ins;
  endfunction

  task automatic drive(input instr_t ins);
    xrd_a_en_d  = ins.a_en;
    xrd_a_d     = ins.a;
    xrd_b_en_d  = ins.b_en;
    xrd_b_d     = ins.b;
    top_acc_d   = ins.acc;
    top_src_d   = ins.src;
    top_ptr_d   = ins.ptr;
    top_cap_d   = ins.cap;
    top_shift_d = ins.shift;
    top_imm_d   = ins.imm;
  endtask

  task automatic model_reset();
    model_ptr       = 10'd0;
    model_a_known   = 1'b0;
    model_b_known   = 1'b0;
    model_acc_known = 1'b0;
    model_out_known = 1'b0;
    model_sat       = 1'b0;
    model_sat_known = 1'b1;
    for (int stage = 1; stage <= 4; stage++) begin
      model_pipe[stage].acc        = USP_ACC_HOLD;
      model_pipe[stage].cap        = 1'b0;
      model_pipe[stage].shift      = 5'd0;
      model_pipe[stage].prod       = 32'sd0;
      model_pipe[stage].prod_known = 1'b0;
    end
  endtask

  // D-stage checks: coefficient read enable, and its address when reading.
  task automatic check_d_stage();
    logic exp_rd_en;
    logic [9:0] exp_addr;
    exp_rd_en = (top_acc_d != USP_ACC_HOLD) && (top_src_d == USP_MSRC_COEF);
    exp_addr  = (top_ptr_d == USP_PTR_SET) ? top_imm_d : model_ptr;
    check_count++;
    if (mac_coef_rd_en_d !== exp_rd_en)
      $fatal(
          1,
          "tb_mac: cycle %0d: coefficient read enable %b, expected %b",
          cycle_count,
          mac_coef_rd_en_d,
          exp_rd_en
      );
    if (exp_rd_en) begin
      check_count++;
      if (mac_coef_addr_d !== exp_addr)
        $fatal(
            1,
            "tb_mac: cycle %0d: coefficient address %0d, expected %0d",
            cycle_count,
            mac_coef_addr_d,
            exp_addr
        );
    end
  endtask

  // Clock edge in the model: E4 capture, E3 accumulate, E2 product, D operand/pointer.
  task automatic model_edge();
    packet_t launched;
    logic signed [15:0] next_a;
    logic signed [15:0] next_b;
    bit next_a_known;
    bit next_b_known;
    logic signed [15:0] coef;
    // E4: capture sees the accumulator after this instruction's own E3 step.
    if (model_pipe[4].cap) begin
      bit clamped;
      model_out       = sat16(model_acc >>> model_pipe[4].shift, clamped);
      model_sat       = clamped;
      model_out_known = model_acc_known;
      model_sat_known = model_acc_known;
      if (clamped && model_acc_known) sat_seen++;
    end else begin
      model_sat       = 1'b0;
      model_sat_known = 1'b1;
    end
    // E3
    case (model_pipe[3].acc)
      USP_ACC_START: begin
        model_acc       = sext40(model_pipe[3].prod);
        model_acc_known = model_pipe[3].prod_known;
      end
      USP_ACC_ADD: begin
        model_acc       = model_acc + sext40(model_pipe[3].prod);
        model_acc_known = model_acc_known && model_pipe[3].prod_known;
      end
      USP_ACC_SUB: begin
        model_acc       = model_acc - sext40(model_pipe[3].prod);
        model_acc_known = model_acc_known && model_pipe[3].prod_known;
      end
      default: ;
    endcase
    // D: operand registers, product operands of this instruction, pointer.
    next_a         = xrd_a_en_d ? xrd_a_d : model_a;
    next_a_known   = xrd_a_en_d ? 1'b1 : model_a_known;
    next_b         = xrd_b_en_d ? xrd_b_d : model_b;
    next_b_known   = xrd_b_en_d ? 1'b1 : model_b_known;
    coef           = coef_ram[(top_ptr_d==USP_PTR_SET)?top_imm_d : model_ptr];
    launched.acc   = top_acc_d;
    launched.cap   = top_cap_d;
    launched.shift = top_shift_d;
    if (top_src_d == USP_MSRC_B) begin
      launched.prod       = next_a * next_b;
      launched.prod_known = next_a_known && next_b_known;
    end else begin
      launched.prod       = next_a * coef;
      launched.prod_known = next_a_known;
    end
    model_pipe[4] = model_pipe[3];
    model_pipe[3] = model_pipe[2];
    model_pipe[2] = model_pipe[1];
    model_pipe[1] = launched;
    model_a       = next_a;
    model_a_known = next_a_known;
    model_b       = next_b;
    model_b_known = next_b_known;
    case (top_ptr_d)
      USP_PTR_INC: model_ptr = model_ptr + 10'd1;
      USP_PTR_SET: model_ptr = top_imm_d + 10'd1;
      default: ;
    endcase
  endtask

  task automatic check_outputs();
    if (model_out_known) begin
      check_count++;
      if (mac_out_q !== model_out)
        $fatal(
            1, "tb_mac: cycle %0d: mac_out_q %h, expected %h", cycle_count, mac_out_q, model_out
        );
    end
    if (model_sat_known) begin
      check_count++;
      if (mac_sat_q !== model_sat)
        $fatal(
            1, "tb_mac: cycle %0d: mac_sat_q %b, expected %b", cycle_count, mac_sat_q, model_sat
        );
    end
  endtask

  // One instruction in D: inputs after the falling edge, D checks, edge, output checks.
  task automatic run_instr(input instr_t ins);
    drive(ins);
    #1;
    check_d_stage();
    @(posedge clk);
    model_edge();
    #1;
    check_outputs();
    @(negedge clk);
  endtask

  task automatic run_nops(input int count);
    for (int idx = 0; idx < count; idx++) run_instr(nop_instr());
  endtask

  // Capture the current accumulator with every shift amount 0..31.
  task automatic capture_all_shifts();
    run_nops(3);
    for (int shift = 0; shift < 32; shift++) run_instr(capture(5'(shift)));
    run_nops(5);
  endtask

  // Reset asserted in the middle of a cycle, held two cycles, released after a falling edge.
  task automatic reset_pulse();
    #2;
    rst_n = 1'b0;
    drive(nop_instr());
    #1;
    check_count++;
    if (mac_sat_q !== 1'b0 || mac_coef_rd_en_d !== 1'b0)
      $fatal(1, "tb_mac: in reset: sat %b rd_en %b", mac_sat_q, mac_coef_rd_en_d);
    repeat (2) @(negedge clk);
    model_reset();
    rst_n = 1'b1;
  endtask

  function automatic instr_t random_instr(input int profile);
    instr_t ins;
    ins.a_en  = 1'($urandom_range(0, 3) != 0);
    ins.b_en  = 1'($urandom_range(0, 1));
    ins.a     = 16'($urandom);
    ins.b     = 16'($urandom);
    ins.acc   = 2'($urandom);
    ins.src   = 1'($urandom);
    ins.ptr   = 2'($urandom_range(0, 2));
    ins.cap   = 1'($urandom_range(0, 2) == 0);
    ins.shift = (profile == 0) ? 5'($urandom_range(14, 31)) : 5'($urandom);
    ins.imm   = 10'($urandom);
    if (profile == 2) begin
      // small operands: low shifts and unsaturated results are observable
      ins.a = 16'($signed(6'($urandom)));
      ins.b = 16'($signed(6'($urandom)));
    end
    if (profile == 3) begin
      ins.a = ($urandom_range(0, 1) != 0) ? 16'h8000 : 16'h7FFF;
      ins.b = ($urandom_range(0, 1) != 0) ? 16'h8000 : 16'h7FFF;
    end
    return ins;
  endfunction

  initial begin
    instr_t ins;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    check_count = 0;
    cycle_count = 0;
    sat_seen = 0;
    wrap_seen = 0;
    for (int addr = 0; addr < USP_COEF_DEPTH; addr++) coef_ram[addr] = 16'($urandom);
    coef_ram[0] = 16'h8000;
    coef_ram[1] = 16'h7FFF;
    coef_ram[1023] = 16'h8000;
    coef_ram[2] = 16'h0001;
    coef_ram[3] = 16'hFFFF;
    rst_n = 1'b0;
    drive(nop_instr());
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    run_nops(6);

    // Extremes: -32768 x -32768 = 2^30 and -32768 x 32767, over B and over COEF.
    run_instr(mul_ab(USP_ACC_START, 16'h8000, 16'h8000));
    capture_all_shifts();
    run_instr(mul_ab(USP_ACC_START, 16'h8000, 16'h7FFF));
    capture_all_shifts();
    run_instr(mul_ab(USP_ACC_START, 16'h7FFF, 16'h7FFF));
    capture_all_shifts();
    ins = mul_ab(USP_ACC_START, 16'h8000, 16'h0000);
    ins.src = USP_MSRC_COEF;
    ins.ptr = USP_PTR_SET;
    ins.imm = 10'd0;
    run_instr(ins);
    capture_all_shifts();
    ins.imm = 10'd1;
    run_instr(ins);
    capture_all_shifts();

    // Saturation boundaries both ways: 32767 and -32768 fit; 32768 and -32769 clamp.
    run_instr(mul_ab(USP_ACC_START, 16'sd32767, 16'sd1));
    run_instr(capture(5'd0));
    run_instr(mul_ab(USP_ACC_START, 16'sd16384, 16'sd2));
    run_instr(capture(5'd0));
    run_instr(mul_ab(USP_ACC_START, -16'sd32768, 16'sd1));
    run_instr(capture(5'd0));
    run_instr(mul_ab(USP_ACC_START, 16'sd3, -16'sd10923));
    run_instr(capture(5'd0));
    run_instr(mul_ab(USP_ACC_START, 16'sd65, 16'sd1008));  // 65520 >>> 1 = 32760
    run_instr(capture(5'd1));
    run_instr(mul_ab(USP_ACC_START, -16'sd1, 16'sd1));  // -1 >>> 31 = -1
    run_instr(capture(5'd31));
    run_nops(6);
    if (sat_seen < 4) $fatal(1, "tb_mac: directed saturation cases did not saturate");

    // 512 full-scale same-sign products: 0, then 512 x (acc -= 2^30) reaches -2^39 exactly.
    run_instr(mul_ab(USP_ACC_START, 16'h0000, 16'h8000));
    for (int idx = 0; idx < 512; idx++) begin
      ins = mul_ab(USP_ACC_SUB, 16'h8000, 16'h8000);
      ins.a_en = (idx == 0);  // the operands hold for the rest of the run
      ins.b_en = (idx == 0);
      ins.cap = 1'b1;
      ins.shift = 5'd31;
      run_instr(ins);
    end
    capture_all_shifts();
    // 512 near-full-scale positive products over COEF with INC: 512 x 32767 x 32767.
    for (int idx = 0; idx < 512; idx++) begin
      ins = mul_ab((idx == 0) ? USP_ACC_START : USP_ACC_ADD, 16'h7FFF, 16'h0);
      ins.src = USP_MSRC_COEF;
      ins.ptr = (idx == 0) ? USP_PTR_SET : USP_PTR_INC;
      ins.imm = 10'd512;
      ins.cap = 1'b1;
      ins.shift = 5'd31;
      coef_ram[512+idx] = 16'h7FFF;
      run_instr(ins);
    end
    capture_all_shifts();

    // 1,024 full-scale products of mixed sign whose true sum stays in range:
    // +2^30 x 256, -2^30 x 512, +2^30 x 256.
    for (int idx = 0; idx < 1024; idx++) begin
      ins = mul_ab(
          (idx == 0) ? USP_ACC_START : ((idx < 256 || idx >= 768) ? USP_ACC_ADD : USP_ACC_SUB),
          16'h8000,
          16'h8000
      );
      ins.cap = 1'b1;
      ins.shift = 5'($urandom_range(25, 31));
      run_instr(ins);
    end
    capture_all_shifts();
    // Modulo 2^40: 1,024 products of +2^30 pass 2^39 (wrapping to -2^39) and end at 0.
    for (int idx = 0; idx < 1024; idx++) begin
      ins = mul_ab((idx == 0) ? USP_ACC_START : USP_ACC_ADD, 16'h8000, 16'h8000);
      ins.cap = 1'b1;
      ins.shift = 5'd31;
      run_instr(ins);
      if (idx == 511) wrap_seen++;
    end
    capture_all_shifts();
    run_instr(mul_ab(USP_ACC_HOLD, 16'h1234, 16'h5678));
    capture_all_shifts();

    // Every shift over a few accumulator values, positive and negative.
    for (int trial = 0; trial < 6; trial++) begin
      run_instr(mul_ab(USP_ACC_START, 16'($urandom), 16'($urandom)));
      for (int extra = 0; extra < trial; extra++)
      run_instr(mul_ab(USP_ACC_ADD, 16'($urandom), 16'($urandom)));
      capture_all_shifts();
    end

    // START / ADD / SUB / HOLD, each followed by a capture in the same instruction.
    for (int trial = 0; trial < 200; trial++) begin
      ins = mul_ab(2'($urandom), 16'($signed(8'($urandom))), 16'($signed(8'($urandom))));
      ins.cap = 1'b1;
      ins.shift = 5'($urandom_range(0, 3));
      run_instr(ins);
    end
    run_nops(6);

    // Pointer: SET, INC, HOLD, wrap at 1,024 through INC and through SET 1023.
    ins = nop_instr();
    ins.ptr = USP_PTR_SET;
    ins.imm = 10'd1020;
    run_instr(ins);  // pointer moves also with acc HOLD (no read)
    for (int idx = 0; idx < 8; idx++) begin
      ins = mul_ab(USP_ACC_START, 16'sd1, 16'd0);
      ins.src = USP_MSRC_COEF;
      ins.ptr = (idx % 3 == 2) ? USP_PTR_HOLD : USP_PTR_INC;
      ins.cap = 1'b1;
      ins.shift = 5'd0;
      run_instr(ins);
    end
    ins = mul_ab(USP_ACC_START, 16'sd1, 16'd0);
    ins.src = USP_MSRC_COEF;
    ins.ptr = USP_PTR_SET;
    ins.imm = 10'd1023;
    ins.cap = 1'b1;
    run_instr(ins);
    ins.ptr = USP_PTR_HOLD;
    run_instr(ins);  // reads coefficient 0
    ins.ptr = USP_PTR_INC;
    run_instr(ins);
    run_instr(ins);
    for (int idx = 0; idx < 1030; idx++) begin
      ins = nop_instr();
      ins.ptr = USP_PTR_INC;
      run_instr(ins);
    end
    ins = mul_ab(USP_ACC_START, 16'sd1, 16'd0);
    ins.src = USP_MSRC_COEF;
    ins.cap = 1'b1;
    run_instr(ins);
    run_nops(6);

    // Source COEF versus B on the same operands, and operand hold on NONE with junk data.
    for (int trial = 0; trial < 100; trial++) begin
      ins = mul_ab(USP_ACC_START, 16'($urandom), 16'($urandom));
      ins.src = 1'(trial[0]);
      ins.ptr = USP_PTR_SET;
      ins.imm = 10'($urandom);
      ins.cap = 1'b1;
      ins.shift = 5'($urandom_range(15, 31));
      run_instr(ins);
      for (int hold = 0; hold < 3; hold++) begin
        ins.a_en = 1'b0;
        ins.b_en = 1'b0;
        ins.a = 16'($urandom);
        ins.b = 16'($urandom);
        ins.src = 1'($urandom);
        ins.acc = USP_ACC_ADD;
        ins.ptr = USP_PTR_INC;
        run_instr(ins);
      end
    end
    run_nops(6);

    // Seeded random instruction streams with resets in the middle.
    for (int idx = 0; idx < RANDOM_INSTRS; idx++) begin
      if (idx % 5000 == 4999) reset_pulse();
      run_instr(random_instr((idx / 1000) % 4));
    end
    run_nops(6);

    if (wrap_seen == 0 || sat_seen == 0)
      $fatal(1, "tb_mac: coverage of wrap or saturation missing");
    if (check_count == 0) $fatal(1, "tb_mac: no checks were made");
    $display("TEST PASSED: mac checks=%0d saturations=%0d", check_count, sat_seen);
    $finish;
  end
endmodule
