// Unit test of usp_ibank and usp_obank (spec sections 5 and 6.7): AXI beat writes and ALU
// sample reads of the input banks with the zero flag, ALU sample stores and AXI beat reads of
// the output banks, both banks, beat layout (sample 2i in bits 15:0), against array models.
module tb_banks;
  `include "usp_defs.vh"

  localparam integer RANDOM_CYCLES = 40000;
  localparam integer WATCHDOG_CYCLES = 200000;

  logic               clk;
  logic               chk_rst_n;

  logic               axrd_ibank_wr_en;
  logic               axrd_ibank_wr_bank;
  logic        [ 3:0] axrd_ibank_wr_beat;
  logic        [31:0] axrd_ibank_wr_data;
  logic               ctrl_ibank_sel;
  logic               ctrl_ibank_zero;
  logic        [ 4:0] alu_ld_addr_e1;
  logic        [15:0] ibank_rd_data_e1;

  logic               alu_st_en_e1;
  logic               ctrl_obank_sel;
  logic        [ 4:0] alu_st_addr_e1;
  logic        [15:0] alu_st_data_e1;
  logic               axwr_obank_rd_bank;
  logic        [ 3:0] axwr_obank_rd_beat;
  logic        [31:0] obank_rd_data;

  // Sample-level models: [bank][sample], with a written flag (the banks are not reset).
  logic        [15:0] ibank_model        [2][USP_FRAME_LEN];
  bit                 ibank_known        [2][USP_FRAME_LEN];
  logic        [15:0] obank_model        [2][USP_FRAME_LEN];
  bit                 obank_known        [2][USP_FRAME_LEN];

  int unsigned        seed;
  int unsigned        check_count;
  int unsigned        cycle_count;

  usp_ibank u_ibank (
      .clk               (clk),
      .axrd_ibank_wr_en  (axrd_ibank_wr_en),
      .axrd_ibank_wr_bank(axrd_ibank_wr_bank),
      .axrd_ibank_wr_beat(axrd_ibank_wr_beat),
      .axrd_ibank_wr_data(axrd_ibank_wr_data),
      .ctrl_ibank_sel    (ctrl_ibank_sel),
      .ctrl_ibank_zero   (ctrl_ibank_zero),
      .alu_ld_addr_e1    (alu_ld_addr_e1),
      .ibank_rd_data_e1  (ibank_rd_data_e1)
  );

  usp_obank u_obank (
      .clk               (clk),
      .alu_st_en_e1      (alu_st_en_e1),
      .ctrl_obank_sel    (ctrl_obank_sel),
      .alu_st_addr_e1    (alu_st_addr_e1),
      .alu_st_data_e1    (alu_st_data_e1),
      .axwr_obank_rd_bank(axwr_obank_rd_bank),
      .axwr_obank_rd_beat(axwr_obank_rd_beat),
      .obank_rd_data     (obank_rd_data)
  );

  bind tb_banks usp_banks_chk u_banks_chk (
      .clk               (clk),
      .rst_n             (chk_rst_n),
      .axrd_ibank_wr_en  (axrd_ibank_wr_en),
      .axrd_ibank_wr_bank(axrd_ibank_wr_bank),
      .axrd_ibank_wr_beat(axrd_ibank_wr_beat),
      .ctrl_ibank_sel    (ctrl_ibank_sel),
      .ctrl_ibank_zero   (ctrl_ibank_zero),
      .alu_ld_addr_e1    (alu_ld_addr_e1),
      .alu_st_en_e1      (alu_st_en_e1),
      .alu_st_addr_e1    (alu_st_addr_e1),
      .ctrl_obank_sel    (ctrl_obank_sel),
      .axwr_obank_rd_bank(axwr_obank_rd_bank),
      .axwr_obank_rd_beat(axwr_obank_rd_beat)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > WATCHDOG_CYCLES) $fatal(1, "watchdog: test hung");
  end

  // Models take the writes at the clock edge, like the flops.
  always @(posedge clk) begin
    if (axrd_ibank_wr_en === 1'b1) begin
      ibank_model[axrd_ibank_wr_bank][2*axrd_ibank_wr_beat]   <= axrd_ibank_wr_data[15:0];
      ibank_model[axrd_ibank_wr_bank][2*axrd_ibank_wr_beat+1] <= axrd_ibank_wr_data[31:16];
      ibank_known[axrd_ibank_wr_bank][2*axrd_ibank_wr_beat]   <= 1'b1;
      ibank_known[axrd_ibank_wr_bank][2*axrd_ibank_wr_beat+1] <= 1'b1;
    end
    if (alu_st_en_e1 === 1'b1) begin
      obank_model[ctrl_obank_sel][alu_st_addr_e1] <= alu_st_data_e1;
      obank_known[ctrl_obank_sel][alu_st_addr_e1] <= 1'b1;
    end
  end

  // Combinational read checks, made just before each edge when the inputs have settled.
  task automatic check_reads;
    logic [15:0] exp_ld;
    logic [31:0] exp_beat;
    int          sample;
    if (ctrl_ibank_zero || ibank_known[ctrl_ibank_sel][alu_ld_addr_e1]) begin
      exp_ld = ctrl_ibank_zero ? 16'h0000 : ibank_model[ctrl_ibank_sel][alu_ld_addr_e1];
      if (ibank_rd_data_e1 !== exp_ld)
        $fatal(
            1,
            "ibank read bank %0d sample %0d zero %0d: got %h expected %h",
            ctrl_ibank_sel,
            alu_ld_addr_e1,
            ctrl_ibank_zero,
            ibank_rd_data_e1,
            exp_ld
        );
      check_count++;
    end
    sample = 2 * axwr_obank_rd_beat;
    if (obank_known[axwr_obank_rd_bank][sample] && obank_known[axwr_obank_rd_bank][sample+1]) begin
      exp_beat = {
        obank_model[axwr_obank_rd_bank][sample+1], obank_model[axwr_obank_rd_bank][sample]
      };
      if (obank_rd_data !== exp_beat)
        $fatal(
            1,
            "obank read bank %0d beat %0d: got %h expected %h",
            axwr_obank_rd_bank,
            axwr_obank_rd_beat,
            obank_rd_data,
            exp_beat
        );
      check_count++;
    end
  endtask

  always @(negedge clk) check_reads();

  task automatic idle_inputs;
    axrd_ibank_wr_en   = 1'b0;
    axrd_ibank_wr_bank = 1'b0;
    axrd_ibank_wr_beat = 4'd0;
    axrd_ibank_wr_data = 32'd0;
    alu_st_en_e1       = 1'b0;
    alu_st_addr_e1     = 5'd0;
    alu_st_data_e1     = 16'd0;
  endtask

  // Fill every sample of both banks of both units through the write ports, compute banks
  // chosen so that the AXI fill never writes the input compute bank.
  task automatic fill_all(input bit pattern);
    for (int bank = 0; bank < 2; bank++) begin
      ctrl_ibank_sel = ~bank[0];
      ctrl_obank_sel = bank[0];
      for (int beat = 0; beat < USP_BEATS; beat++) begin
        @(posedge clk);
        #1;
        axrd_ibank_wr_en = 1'b1;
        axrd_ibank_wr_bank = bank[0];
        axrd_ibank_wr_beat = beat[3:0];
        axrd_ibank_wr_data = pattern ? {4'hA, bank[3:0], beat[7:0], 4'h5, bank[3:0], beat[7:0]} :
            $urandom;
        alu_st_en_e1 = 1'b1;
        alu_st_addr_e1 = 5'(2 * beat);
        alu_st_data_e1 = pattern ? {bank[3:0], 4'h0, 5'(2 * beat), 3'd0} : 16'($urandom);
        @(posedge clk);
        #1;
        axrd_ibank_wr_en = 1'b0;
        alu_st_addr_e1   = 5'(2 * beat + 1);
        alu_st_data_e1   = pattern ? {bank[3:0], 4'h1, 5'(2 * beat + 1), 3'd0} : 16'($urandom);
      end
    end
    @(posedge clk);
    #1;
    idle_inputs();
  endtask

  // Read every sample of both input banks and every beat of both output banks, directed.
  task automatic sweep_reads;
    for (int bank = 0; bank < 2; bank++) begin
      for (int zero = 0; zero < 2; zero++) begin
        for (int sample = 0; sample < USP_FRAME_LEN; sample ++) begin
          @(posedge clk);
          #1;
          ctrl_ibank_sel  = bank[0];
          ctrl_ibank_zero = zero[0];
          alu_ld_addr_e1  = sample[4:0];
        end
      end
      for (int beat = 0; beat < USP_BEATS; beat++) begin
        @(posedge clk);
        #1;
        axwr_obank_rd_bank = bank[0];
        axwr_obank_rd_beat = beat[3:0];
      end
    end
  endtask

  // Beat layout against fixed values, independent of the model: sample 2i in bits 15:0.
  task automatic check_layout;
    @(posedge clk);
    #1;
    ctrl_ibank_sel = 1'b1;
    axrd_ibank_wr_en = 1'b1;
    axrd_ibank_wr_bank = 1'b0;
    axrd_ibank_wr_beat = 4'd3;
    axrd_ibank_wr_data = 32'hBEEF_1234;
    alu_st_en_e1 = 1'b1;
    ctrl_obank_sel = 1'b1;
    alu_st_addr_e1 = 5'd9;
    alu_st_data_e1 = 16'hC0DE;
    @(posedge clk);
    #1;
    axrd_ibank_wr_en = 1'b0;
    alu_st_addr_e1   = 5'd8;
    alu_st_data_e1   = 16'h7A11;
    @(posedge clk);
    #1;
    idle_inputs();
    ctrl_ibank_sel = 1'b0;
    ctrl_ibank_zero = 1'b0;
    alu_ld_addr_e1 = 5'd6;
    axwr_obank_rd_bank = 1'b1;
    axwr_obank_rd_beat = 4'd4;
    #1;
    if (ibank_rd_data_e1 !== 16'h1234) $fatal(1, "ibank layout: sample 6 is %h", ibank_rd_data_e1);
    if (obank_rd_data !== 32'hC0DE_7A11) $fatal(1, "obank layout: beat 4 is %h", obank_rd_data);
    alu_ld_addr_e1 = 5'd7;
    #1;
    if (ibank_rd_data_e1 !== 16'hBEEF) $fatal(1, "ibank layout: sample 7 is %h", ibank_rd_data_e1);
    check_count += 3;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    check_count = 0;
    cycle_count = 0;
    for (int bank = 0; bank < 2; bank++) begin
      for (int sample = 0; sample < USP_FRAME_LEN; sample ++) begin
        ibank_known[bank][sample] = 1'b0;
        obank_known[bank][sample] = 1'b0;
      end
    end
    chk_rst_n = 1'b1;
    #1 chk_rst_n = 1'b0;
    idle_inputs();
    ctrl_ibank_sel = 1'b0;
    ctrl_ibank_zero = 1'b0;
    ctrl_obank_sel = 1'b0;
    alu_ld_addr_e1 = 5'd0;
    axwr_obank_rd_bank = 1'b0;
    axwr_obank_rd_beat = 4'd0;
    repeat (2) @(posedge clk);
    #1 chk_rst_n = 1'b1;

    // Directed: the flops start random, so reads are only checked once written or zeroed.
    sweep_reads();
    check_layout();
    fill_all(1'b1);
    sweep_reads();
    fill_all(1'b0);
    sweep_reads();

    // Seeded random traffic: fill the non-compute input bank, store to the output compute
    // bank, read anywhere; roles swap now and then as they do at an accepted tick.
    for (int cycle = 0; cycle < RANDOM_CYCLES; cycle++) begin
      @(posedge clk);
      #1;
      if ($urandom % 32 == 0) ctrl_ibank_sel = ~ctrl_ibank_sel;
      if ($urandom % 32 == 0) ctrl_obank_sel = ~ctrl_obank_sel;
      ctrl_ibank_zero    = ($urandom % 8 == 0);
      axrd_ibank_wr_en   = ($urandom % 2 == 0);
      axrd_ibank_wr_bank = ~ctrl_ibank_sel;
      axrd_ibank_wr_beat = 4'($urandom);
      axrd_ibank_wr_data = $urandom;
      alu_ld_addr_e1     = 5'($urandom);
      alu_st_en_e1       = ($urandom % 2 == 0);
      alu_st_addr_e1     = 5'($urandom);
      alu_st_data_e1     = 16'($urandom);
      axwr_obank_rd_bank = 1'($urandom);
      axwr_obank_rd_beat = 4'($urandom);
      // Bad input: X on the data of a disabled write must not reach the banks.
      if (!axrd_ibank_wr_en && ($urandom % 4 == 0)) axrd_ibank_wr_data = 32'bx;
      if (!alu_st_en_e1 && ($urandom % 4 == 0)) alu_st_data_e1 = 16'bx;
    end
    @(posedge clk);
    #1;
    idle_inputs();
    sweep_reads();
    // The banks have no reset: a reset elsewhere in the block leaves their contents.
    chk_rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 chk_rst_n = 1'b1;
    sweep_reads();

    if (check_count == 0) $fatal(1, "no checks ran");
    $display("TEST PASSED: banks checks=%0d", check_count);
    $finish;
  end

endmodule
