// Unit test of bea_mem (band-energy alarm specification, sections 6 and 10.7): BAND registers
// from reset (0x1111_03E0) and APB writes, thresholds, the ENERGY, AVG and MAX rows written by
// bea_avg, against an array model: the APB read word of every register, the averaging unit's
// rows, the level unit's threshold rows and the packed BAND settings, every cycle.
`timescale 1ns / 1ps
module tb_bea_mem;
  `include "bea_unit.svh"
  logic regs_mem_wr_en;
  logic [2:0] regs_mem_chan;
  logic [2:0] regs_mem_band;
  logic [2:0] regs_mem_reg;
  logic [31:0] regs_mem_wr_data;
  logic [35:0] mem_apb_rd_data;
  logic [2047:0] mem_band_cfg;
  logic [2:0] avg_rd_chan;
  logic [287:0] mem_avg_row;
  logic [287:0] mem_max_row;
  logic avg_wr_en;
  logic [2:0] avg_wr_chan;
  logic [287:0] avg_wr_e;
  logic [287:0] avg_wr_avg;
  logic [287:0] avg_wr_max;
  logic [2:0] lvl_rd_chan;
  logic [511:0] mem_warn_row;
  logic [511:0] mem_alarm_row;

  bea_mem u_dut (.*);

  logic [31:0] m_band[0:7][0:7];
  logic [31:0] m_thr[0:7][0:7][0:3];
  logic thr_known[0:7][0:7][0:3];
  logic [35:0] m_row[0:2][0:7][0:7];  // ENERGY, AVG, MAX
  logic row_known[0:7];
  integer reads;

  task automatic model_reset();
    integer c;
    integer b;
    for (c = 0; c < 8; c = c + 1) for (b = 0; b < 8; b = b + 1) m_band[c][b] = 32'h1111_03E0;
  endtask

  always @(posedge clk) begin
    integer b;
    integer k;
    if (!rst_n) model_reset();
    else begin
      if (regs_mem_wr_en) begin
        if (regs_mem_reg == 3'd0) m_band[regs_mem_chan][regs_mem_band] = regs_mem_wr_data;
        else if (regs_mem_reg <= 3'd4) begin
          m_thr[regs_mem_chan][regs_mem_band][regs_mem_reg-1] = regs_mem_wr_data;
          thr_known[regs_mem_chan][regs_mem_band][regs_mem_reg-1] = 1'b1;
        end
      end
      if (avg_wr_en) begin
        for (b = 0; b < 8; b = b + 1) begin
          m_row[0][avg_wr_chan][b] = avg_wr_e[36*b+:36];
          m_row[1][avg_wr_chan][b] = avg_wr_avg[36*b+:36];
          m_row[2][avg_wr_chan][b] = avg_wr_max[36*b+:36];
        end
        row_known[avg_wr_chan] = 1'b1;
      end
    end
  end

  task automatic compare();
    integer c;
    integer b;
    integer k;
    logic [35:0] want;
    for (c = 0; c < 8; c = c + 1)
      for (b = 0; b < 8; b = b + 1)
        check(mem_band_cfg[32*(8*c+b)+:32] == m_band[c][b], $sformatf("BAND %0d.%0d", c, b));
    for (b = 0; b < 8; b = b + 1) begin
      if (row_known[avg_rd_chan])
        check(
            mem_avg_row[36*b+:36] == m_row[1][avg_rd_chan][b] &&
                  mem_max_row[36*b+:36] == m_row[2][avg_rd_chan][b],
            "AVG or MAX row");
      for (k = 0; k < 2; k = k + 1) begin
        if (thr_known[lvl_rd_chan][b][k])
          check(mem_warn_row[64*b+32*k+:32] == m_thr[lvl_rd_chan][b][k], "WARN row");
        if (thr_known[lvl_rd_chan][b][2+k])
          check(mem_alarm_row[64*b+32*k+:32] == m_thr[lvl_rd_chan][b][2+k], "ALARM row");
      end
    end
    if (regs_mem_reg == 3'd0) begin
      check(mem_apb_rd_data[31:0] == m_band[regs_mem_chan][regs_mem_band], "APB word of BAND");
      reads = reads + 1;
    end else if (regs_mem_reg <= 3'd4) begin
      if (thr_known[regs_mem_chan][regs_mem_band][regs_mem_reg-1]) begin
        check(mem_apb_rd_data[31:0] == m_thr[regs_mem_chan][regs_mem_band][regs_mem_reg-1],
              "APB word of a threshold");
        reads = reads + 1;
      end
    end else if (row_known[regs_mem_chan]) begin
      want = m_row[regs_mem_reg-5][regs_mem_chan][regs_mem_band];
      check(mem_apb_rd_data == want, $sformatf(
            "APB word of %0d.%0d reg %0d: %h, expected %h",
            regs_mem_chan,
            regs_mem_band,
            regs_mem_reg,
            mem_apb_rd_data,
            want
            ));
      reads = reads + 1;
    end
  endtask

  initial begin
    integer n;
    integer b;
    integer c;
    integer k;
    reads = 0;
    for (c = 0; c < 8; c = c + 1) begin
      row_known[c] = 1'b0;
      for (b = 0; b < 8; b = b + 1) for (k = 0; k < 4; k = k + 1) thr_known[c][b][k] = 1'b0;
    end
    model_reset();
    regs_mem_wr_en = 1'b0;
    avg_wr_en = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2;
    rst_n = 1'b1;
    for (n = 0; n < 8000; n = n + 1) begin
      @(negedge clk);
      regs_mem_wr_en = rnd() % 100 < 30;
      regs_mem_chan  = rnd();
      regs_mem_band  = rnd();
      regs_mem_reg   = rnd() % 8;
      if (regs_mem_reg > 3'd4) regs_mem_wr_en = 1'b0;  // the register bank never writes them
      regs_mem_wr_data = rnd() & ((regs_mem_reg == 3'd0) ? 32'hFFFF_3FFF : 32'hFFFF_FFFF);
      avg_wr_en = rnd() % 100 < 20;
      avg_wr_chan = rnd();
      for (b = 0; b < 8; b = b + 1) begin
        avg_wr_e[36*b+:36]   = {rnd(), rnd()};
        avg_wr_avg[36*b+:36] = {rnd(), rnd()};
        avg_wr_max[36*b+:36] = {rnd(), rnd()};
      end
      avg_rd_chan = rnd();
      lvl_rd_chan = rnd();
      #1;
      compare();
      if (n == 4000) begin
        #2;
        rst_n = 1'b0;
        model_reset();
        #3;
        compare();
        #2;
        rst_n = 1'b1;
      end
    end
    check(reads > 3000, "too few APB words compared");
    pass("bea_mem");
  end
endmodule
