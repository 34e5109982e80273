// Unit test of bea_mem (band-energy alarm specification, sections 6 and 10.7): BAND registers
// from reset (0x1111_03E0) and APB writes through the one-hot word select, thresholds, the
// ENERGY, AVG and MAX rows written by bea_avg's word selects, against an array model: the APB
// read word of every register, the rows selected for the averaging unit (top_frm_row) and for
// the level unit (avg_out_sel), zero without a select, and the packed BAND settings.
`timescale 1ns / 1ps
module tb_bea_mem;
  `include "bea_unit.svh"
  logic regs_mem_wr_en;
  logic [63:0] regs_mem_word_q;
  logic [2:0] regs_mem_reg_q;
  logic [2:0] regs_mem_chan;  // the bench's view of the one-hot word
  logic [2:0] regs_mem_band;
  logic regs_mem_any;
  logic [2:0] regs_mem_reg;
  logic [31:0] regs_mem_wr_data;
  logic [35:0] mem_apb_rd_data;
  logic [2047:0] mem_band_cfg;
  logic [63:0] top_frm_row;
  logic [2:0] avg_rd_chan;
  logic avg_rd_any;
  logic [287:0] mem_avg_row;
  logic [287:0] mem_max_row;
  logic [63:0] avg_wr_sel;
  logic avg_wr_en;
  logic [2:0] avg_wr_chan;
  logic [287:0] avg_wr_e;
  logic [287:0] avg_wr_avg;
  logic [287:0] avg_wr_max;
  logic [127:0] avg_out_sel;
  logic [2:0] lvl_rd_chan;
  logic lvl_rd_any;
  logic [511:0] mem_warn_row;
  logic [511:0] mem_alarm_row;

  bea_mem u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .regs_mem_wr_en  (regs_mem_wr_en),
      .regs_mem_word_q (regs_mem_word_q),
      .regs_mem_reg_q  (regs_mem_reg_q),
      .regs_mem_wr_data(regs_mem_wr_data),
      .mem_apb_rd_data (mem_apb_rd_data),
      .mem_band_cfg    (mem_band_cfg),
      .top_frm_row     (top_frm_row),
      .mem_avg_row     (mem_avg_row),
      .mem_max_row     (mem_max_row),
      .avg_wr_sel      (avg_wr_sel),
      .avg_wr_e        (avg_wr_e),
      .avg_wr_avg      (avg_wr_avg),
      .avg_wr_max      (avg_wr_max),
      .avg_out_sel     (avg_out_sel),
      .mem_warn_row    (mem_warn_row),
      .mem_alarm_row   (mem_alarm_row)
  );
  assign regs_mem_word_q = regs_mem_any ? 64'd1 << {regs_mem_chan, regs_mem_band} : 64'd0;
  assign regs_mem_reg_q = regs_mem_reg;
  assign top_frm_row = avg_rd_any ? 64'hFF << (8 * avg_rd_chan) : 64'd0;
  assign avg_wr_sel = avg_wr_en ? 64'hFF << (8 * avg_wr_chan) : 64'd0;
  assign avg_out_sel = lvl_rd_any ? 128'hFFFF << (16 * lvl_rd_chan) : 128'd0;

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
    if (!avg_rd_any) check(mem_avg_row == 0 && mem_max_row == 0, "rows without a select not 0");
    if (!lvl_rd_any) check(mem_warn_row == 0 && mem_alarm_row == 0, "threshold rows not 0");
    if (!regs_mem_any) check(mem_apb_rd_data == 0, "APB word without a select not 0");
    for (b = 0; b < 8; b = b + 1) begin
      if (avg_rd_any && row_known[avg_rd_chan])
        check(
            mem_avg_row[36*b+:36] == m_row[1][avg_rd_chan][b] &&
                  mem_max_row[36*b+:36] == m_row[2][avg_rd_chan][b],
            "AVG or MAX row");
      for (k = 0; k < 2; k = k + 1) begin
        if (lvl_rd_any && thr_known[lvl_rd_chan][b][k])
          check(mem_warn_row[64*b+32*k+:32] == m_thr[lvl_rd_chan][b][k], "WARN row");
        if (lvl_rd_any && thr_known[lvl_rd_chan][b][2+k])
          check(mem_alarm_row[64*b+32*k+:32] == m_thr[lvl_rd_chan][b][2+k], "ALARM row");
      end
    end
    if (!regs_mem_any) begin
      // no word selected
    end else if (regs_mem_reg == 3'd0) begin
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
    regs_mem_any = 1'b0;
    avg_rd_any = 1'b0;
    lvl_rd_any = 1'b0;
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
      regs_mem_any   = rnd() % 8 != 0;
      if (regs_mem_reg > 3'd4 || !regs_mem_any)
        regs_mem_wr_en = 1'b0;  // the register bank never writes them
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
      avg_rd_any  = rnd() % 6 != 0;
      lvl_rd_any  = rnd() % 6 != 0;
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
