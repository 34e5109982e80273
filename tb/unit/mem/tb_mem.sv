// Unit test of usp_sram_sp (three DEPTH/WIDTH/AW sets), usp_imem and usp_coef_mem (spec 5,
// 6.6) against a memory model: random writes and reads, read data exactly one cycle after the
// read and held otherwise, no write without the enable, and write priority in the wrappers.
module tb_mem;
  `include "usp_defs.vh"

  localparam integer NMEM = 5;  // 0..2 usp_sram_sp, 3 usp_imem, 4 usp_coef_mem
  localparam integer MAXW = 160;
  localparam integer MAXD = 1024;
  localparam integer WATCHDOG_CYCLES = 400000;
  localparam integer RANDOM_CYCLES = 40000;

  localparam int MEM_DEPTH[NMEM] = '{16, 24, 1024, USP_IMEM_DEPTH, USP_COEF_DEPTH};
  localparam int MEM_WIDTH[NMEM] = '{8, 33, 16, USP_INSTR_W, USP_DATA_W};
  localparam string MEM_NAME[NMEM] = '{"sram16x8", "sram24x33", "sram1024x16", "imem", "coef_mem"};

  logic clk;
  logic chk_rst_n;

  // Generic stimulus per memory: a write request and a read request.
  logic op_write[NMEM];
  logic op_read[NMEM];
  logic [9:0] wr_addr[NMEM];
  logic [9:0] rd_addr[NMEM];
  logic [MAXW-1:0] wr_data[NMEM];
  logic junk_we[NMEM];
  logic [9:0] junk_addr[NMEM];

  // DUT pins
  logic sram0_en, sram0_we;
  logic [3:0] sram0_addr;
  logic [7:0] sram0_wdata;
  wire  [7:0] sram0_rdata;
  logic sram1_en, sram1_we;
  logic [ 4:0] sram1_addr;
  logic [32:0] sram1_wdata;
  wire  [32:0] sram1_rdata;
  logic sram2_en, sram2_we;
  logic [9:0] sram2_addr;
  logic [15:0] sram2_wdata;
  wire [15:0] sram2_rdata;
  wire [USP_INSTR_W-1:0] imem_rd_data_f;
  wire [USP_DATA_W-1:0] coef_rd_data_e1;

  logic [MAXW-1:0] model_mem[NMEM][MAXD];
  bit model_known[NMEM][MAXD];
  logic [MAXW-1:0] model_rdata[NMEM];
  bit model_rdata_known[NMEM];
  logic [MAXW-1:0] dut_rdata[NMEM];

  int unsigned seed;
  int unsigned check_count;
  int unsigned cycle_count;

  // usp_sram_sp: one port; an idle cycle carries a random we and address.
  always_comb begin
    sram0_en    = op_write[0] || op_read[0];
    sram0_we    = sram0_en ? op_write[0] : junk_we[0];
    sram0_addr  = 4'(op_write[0] ? wr_addr[0] : (op_read[0] ? rd_addr[0] : junk_addr[0]));
    sram0_wdata = wr_data[0][7:0];
    sram1_en    = op_write[1] || op_read[1];
    sram1_we    = sram1_en ? op_write[1] : junk_we[1];
    sram1_addr  = 5'(op_write[1] ? wr_addr[1] : (op_read[1] ? rd_addr[1] : junk_addr[1]));
    sram1_wdata = wr_data[1][32:0];
    sram2_en    = op_write[2] || op_read[2];
    sram2_we    = sram2_en ? op_write[2] : junk_we[2];
    sram2_addr  = 10'(op_write[2] ? wr_addr[2] : (op_read[2] ? rd_addr[2] : junk_addr[2]));
    sram2_wdata = wr_data[2][15:0];
  end

  always_comb begin
    dut_rdata[0] = MAXW'(sram0_rdata);
    dut_rdata[1] = MAXW'(sram1_rdata);
    dut_rdata[2] = MAXW'(sram2_rdata);
    dut_rdata[3] = MAXW'(imem_rd_data_f);
    dut_rdata[4] = MAXW'(coef_rd_data_e1);
  end

  usp_sram_sp #(
      .DEPTH(16),
      .WIDTH(8),
      .AW   (4)
  ) u_sram0 (
      .clk       (clk),
      .sram_en   (sram0_en),
      .sram_we   (sram0_we),
      .sram_addr (sram0_addr),
      .sram_wdata(sram0_wdata),
      .sram_rdata(sram0_rdata)
  );

  usp_sram_sp #(
      .DEPTH(24),
      .WIDTH(33),
      .AW   (5)
  ) u_sram1 (
      .clk       (clk),
      .sram_en   (sram1_en),
      .sram_we   (sram1_we),
      .sram_addr (sram1_addr),
      .sram_wdata(sram1_wdata),
      .sram_rdata(sram1_rdata)
  );

  usp_sram_sp #(
      .DEPTH(1024),
      .WIDTH(16),
      .AW   (10)
  ) u_sram2 (
      .clk       (clk),
      .sram_en   (sram2_en),
      .sram_we   (sram2_we),
      .sram_addr (sram2_addr),
      .sram_wdata(sram2_wdata),
      .sram_rdata(sram2_rdata)
  );

  usp_imem u_imem (
      .clk             (clk),
      .ldr_imem_wr_en  (op_write[3]),
      .ldr_imem_wr_addr(wr_addr[3][8:0]),
      .ldr_imem_wr_data(wr_data[3]),
      .seq_imem_rd_en  (op_read[3]),
      .seq_imem_addr_f0(rd_addr[3][8:0]),
      .imem_rd_data_f  (imem_rd_data_f)
  );

  usp_coef_mem u_coef_mem (
      .clk             (clk),
      .ldr_coef_wr_en  (op_write[4]),
      .ldr_coef_wr_addr(wr_addr[4]),
      .ldr_coef_wr_data(wr_data[4][15:0]),
      .mac_coef_rd_en_d(op_read[4]),
      .mac_coef_addr_d (rd_addr[4]),
      .coef_rd_data_e1 (coef_rd_data_e1)
  );

  // Bind parameters are evaluated in the target's scope: literal sizes of spec 5.
  bind usp_imem usp_mem_chk #(
      .DEPTH(512),
      .AW   (9)
  ) u_imem_chk (
      .clk    (clk),
      .rst_n  (tb_mem.chk_rst_n),
      .wr_en  (ldr_imem_wr_en),
      .wr_addr(ldr_imem_wr_addr),
      .rd_en  (seq_imem_rd_en),
      .rd_addr(seq_imem_addr_f0)
  );

  bind usp_coef_mem usp_mem_chk #(
      .DEPTH(1024),
      .AW   (10)
  ) u_coef_mem_chk (
      .clk    (clk),
      .rst_n  (tb_mem.chk_rst_n),
      .wr_en  (ldr_coef_wr_en),
      .wr_addr(ldr_coef_wr_addr),
      .rd_en  (mac_coef_rd_en_d),
      .rd_addr(mac_coef_addr_d)
  );

  bind usp_sram_sp usp_mem_chk #(
      .DEPTH(DEPTH),
      .AW   (AW)
  ) u_sram_chk (
      .clk    (clk),
      .rst_n  (tb_mem.chk_rst_n),
      .wr_en  (sram_en && sram_we),
      .wr_addr(sram_addr),
      .rd_en  (sram_en && !sram_we),
      .rd_addr(sram_addr)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > WATCHDOG_CYCLES) $fatal(1, "tb_mem: watchdog expired");
  end

  function automatic logic [MAXW-1:0] width_mask(input int mem);
    return (MAXW'(1) << MEM_WIDTH[mem]) - MAXW'(1);
  endfunction

  function automatic logic [MAXW-1:0] random_word();
    logic [MAXW-1:0] word;
    for (int part = 0; part < MAXW / 32; part++) word[32*part+:32] = $urandom;
    return word;
  endfunction

  task automatic check_rdata(input string when_text);
    for (int mem = 0; mem < NMEM; mem++) begin
      if (model_rdata_known[mem]) begin
        check_count++;
        if ((dut_rdata[mem] & width_mask(mem)) !== model_rdata[mem])
          $fatal(
              1,
              "tb_mem: %s read data %h, expected %h (%s)",
              MEM_NAME[mem],
              dut_rdata[mem],
              model_rdata[mem],
              when_text
          );
      end
    end
  endtask

  // One cycle: inputs set after the falling edge. The read data must still show the previous
  // read (no combinational path); after the edge it shows this cycle's read.
  task automatic run_cycle();
    #1;
    check_rdata("before the edge");
    @(posedge clk);
    for (int mem = 0; mem < NMEM; mem++) begin
      if (op_write[mem]) begin
        model_mem[mem][wr_addr[mem]]   = wr_data[mem] & width_mask(mem);
        model_known[mem][wr_addr[mem]] = 1'b1;
      end else if (op_read[mem]) begin
        model_rdata[mem]       = model_mem[mem][rd_addr[mem]];
        model_rdata_known[mem] = model_known[mem][rd_addr[mem]];
      end
    end
    #1;
    check_rdata("after the edge");
    @(negedge clk);
  endtask

  task automatic drive_idle();
    for (int mem = 0; mem < NMEM; mem++) begin
      op_write[mem]  = 1'b0;
      op_read[mem]   = 1'b0;
      wr_addr[mem]   = 10'($urandom_range(0, MEM_DEPTH[mem] - 1));
      rd_addr[mem]   = 10'($urandom_range(0, MEM_DEPTH[mem] - 1));
      wr_data[mem]   = random_word();
      junk_we[mem]   = 1'($urandom);
      junk_addr[mem] = 10'($urandom_range(0, MEM_DEPTH[mem] - 1));
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    check_count = 0;
    cycle_count = 0;
    chk_rst_n   = 1'b0;
    for (int mem = 0; mem < NMEM; mem++) begin
      model_rdata_known[mem] = 1'b0;
      for (int addr = 0; addr < MAXD; addr++) model_known[mem][addr] = 1'b0;
    end
    drive_idle();
    @(negedge clk);
    chk_rst_n = 1'b1;

    // Directed: fill every address of every memory, then read each back in order.
    for (int addr = 0; addr < MAXD; addr++) begin
      drive_idle();
      for (int mem = 0; mem < NMEM; mem++) begin
        if (addr < MEM_DEPTH[mem]) begin
          op_write[mem] = 1'b1;
          wr_addr[mem]  = 10'(addr);
        end
      end
      run_cycle();
    end
    for (int addr = 0; addr < MAXD; addr++) begin
      drive_idle();
      for (int mem = 0; mem < NMEM; mem++) begin
        op_read[mem] = 1'b1;
        rd_addr[mem] = 10'(addr % MEM_DEPTH[mem]);
      end
      run_cycle();
    end
    for (int mem = 0; mem < NMEM; mem++) begin
      for (int addr = 0; addr < MEM_DEPTH[mem]; addr++)
      if (!model_known[mem][addr])
        $fatal(1, "tb_mem: %s address %0d not filled", MEM_NAME[mem], addr);
    end

    // Directed: read, then idle cycles and writes (also to the read address): data holds.
    for (int trial = 0; trial < 50; trial++) begin
      drive_idle();
      for (int mem = 0; mem < NMEM; mem++) op_read[mem] = 1'b1;
      run_cycle();
      for (int hold = 0; hold < 4; hold++) begin
        drive_idle();
        for (int mem = 0; mem < NMEM; mem++) begin
          op_write[mem] = hold[0];
          wr_addr[mem]  = rd_addr[mem];
        end
        run_cycle();
      end
      // read right after the write of the same address returns the new data
      drive_idle();
      for (int mem = 0; mem < NMEM; mem++) begin
        op_write[mem] = 1'b1;
        wr_addr[mem]  = 10'(trial % MEM_DEPTH[mem]);
      end
      run_cycle();
      for (int mem = 0; mem < NMEM; mem++) begin
        op_write[mem] = 1'b0;
        op_read[mem]  = 1'b1;
        rd_addr[mem]  = 10'(trial % MEM_DEPTH[mem]);
      end
      run_cycle();
    end

    // Seeded random: reads, writes and idle cycles (idle carries a random we and address).
    for (int cyc = 0; cyc < RANDOM_CYCLES; cyc++) begin
      drive_idle();
      for (int mem = 0; mem < NMEM; mem++) begin
        case ($urandom_range(
            0, 3
        ))
          0: op_write[mem] = 1'b1;
          1, 2: op_read[mem] = 1'b1;
          default: ;
        endcase
      end
      run_cycle();
    end

    // Write priority in the wrappers: both ports in one cycle write and do not read. The
    // controller never does this, so the conflict checker is disabled for these cycles.
    chk_rst_n = 1'b0;
    for (int trial = 0; trial < 64; trial++) begin
      drive_idle();
      for (int mem = 3; mem < NMEM; mem++) begin
        op_write[mem] = 1'b1;
        op_read[mem]  = 1'b1;
        if (trial[0]) rd_addr[mem] = wr_addr[mem];
      end
      run_cycle();
      drive_idle();
      for (int mem = 3; mem < NMEM; mem++) begin
        op_read[mem] = 1'b1;
        rd_addr[mem] = 10'($urandom_range(0, MEM_DEPTH[mem] - 1));
      end
      run_cycle();
    end
    drive_idle();
    run_cycle();
    chk_rst_n = 1'b1;

    // Final read-back of every address of every memory.
    for (int addr = 0; addr < MAXD; addr++) begin
      drive_idle();
      for (int mem = 0; mem < NMEM; mem++) begin
        op_read[mem] = 1'b1;
        rd_addr[mem] = 10'(addr % MEM_DEPTH[mem]);
      end
      run_cycle();
    end

    if (check_count == 0) $fatal(1, "tb_mem: no checks were made");
    $display("TEST PASSED: mem checks=%0d", check_count);
    $finish;
  end
endmodule
