// Band-energy alarm storage (band-energy alarm specification, sections 6 and 10.7): the BAND
// registers in flops and five bea_ram wrappers for thresholds, energies, averages and
// max-holds, with the APB word port and the decision pipeline's row ports.
module bea_mem (
    input  wire          clk,
    input  wire          rst_n,
    // APB side
    input  wire          regs_mem_wr_en,
    input  wire [   2:0] regs_mem_chan,
    input  wire [   2:0] regs_mem_band,
    input  wire [   2:0] regs_mem_reg,
    input  wire [  31:0] regs_mem_wr_data,
    output wire [  35:0] mem_apb_rd_data,
    output reg  [2047:0] mem_band_cfg,
    // bea_avg rows
    input  wire [   2:0] avg_rd_chan,
    output wire [ 287:0] mem_avg_row,
    output wire [ 287:0] mem_max_row,
    input  wire          avg_wr_en,
    input  wire [   2:0] avg_wr_chan,
    input  wire [ 287:0] avg_wr_e,
    input  wire [ 287:0] avg_wr_avg,
    input  wire [ 287:0] avg_wr_max,
    // bea_level rows
    input  wire [   2:0] lvl_rd_chan,
    output wire [ 511:0] mem_warn_row,
    output wire [ 511:0] mem_alarm_row
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "bea_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer MEM_NB = BEA_NBAND;
  localparam integer MEM_THR_COLS = 2 * BEA_NBAND;  // SET and CLR of each band
  localparam integer MEM_THR_COL_AW = BEA_BAND_W + 1;

  wire                              mem_wr_warn;
  wire                              mem_wr_alarm;
  wire [        MEM_THR_COL_AW-1:0] mem_thr_col;
  wire [          MEM_THR_COLS-1:0] mem_thr_mask;
  wire [MEM_THR_COLS*BEA_THR_W-1:0] mem_thr_data;
  wire [             BEA_THR_W-1:0] mem_warn_word;
  wire [             BEA_THR_W-1:0] mem_alarm_word;
  wire [               BEA_E_W-1:0] mem_e_word;
  wire [               BEA_E_W-1:0] mem_avg_word;
  wire [               BEA_E_W-1:0] mem_max_word;
  // verilator lint_off UNUSEDSIGNAL
  // ENERGY is read only by the APB, word by word; its row port stays unused
  wire [           BEA_ROW_E_W-1:0] mem_e_row;
  // verilator lint_on UNUSEDSIGNAL
  wire [             BEA_CFG_W-1:0] mem_band_word;
  wire [                MEM_NB-1:0] mem_row_mask;

  // ---------------------------------------------------------------- BAND registers
  genvar idx;
  generate
    for (idx = 0; idx < BEA_NBANDS_ALL; idx = idx + 1) begin : g_band
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mem_band_cfg[idx*BEA_CFG_W+:BEA_CFG_W] <= BEA_R_BAND_RST;
        end else if (regs_mem_wr_en && (regs_mem_reg == BEA_R_BAND)
            && ({regs_mem_chan, regs_mem_band} == idx)) begin
          mem_band_cfg[idx*BEA_CFG_W+:BEA_CFG_W] <= regs_mem_wr_data & BEA_M_BAND;
        end
      end
    end
  endgenerate

  assign mem_band_word = mem_band_cfg[{regs_mem_chan, regs_mem_band}*BEA_CFG_W+:BEA_CFG_W];

  // ---------------------------------------------------------------- thresholds
  // Column 2b is SET, 2b + 1 CLR of band b; the APB writes one column of the row.
  assign mem_wr_warn = regs_mem_wr_en
      && ((regs_mem_reg == BEA_R_WARN_SET) || (regs_mem_reg == BEA_R_WARN_CLR));
  assign mem_wr_alarm = regs_mem_wr_en
      && ((regs_mem_reg == BEA_R_ALARM_SET) || (regs_mem_reg == BEA_R_ALARM_CLR));
  assign mem_thr_col = {
    regs_mem_band, (regs_mem_reg == BEA_R_WARN_CLR) || (regs_mem_reg == BEA_R_ALARM_CLR)
  };
  assign mem_thr_data = {MEM_THR_COLS{regs_mem_wr_data}};

  generate
    for (idx = 0; idx < MEM_THR_COLS; idx = idx + 1) begin : g_col
      assign mem_thr_mask[idx] = (mem_thr_col == idx);
    end
  endgenerate

  bea_ram #(
      .ROWS  (BEA_NRAM_ROWS),
      .ROW_AW(BEA_CH_W),
      .COLS  (MEM_THR_COLS),
      .COL_AW(MEM_THR_COL_AW),
      .WIDTH (BEA_THR_W)
  ) u_ram_warn (
      .clk         (clk),
      .ram_wr_row  (regs_mem_chan),
      .ram_wr_mask (mem_wr_warn ? mem_thr_mask : {MEM_THR_COLS{1'b0}}),
      .ram_wr_data (mem_thr_data),
      .ram_rd_row  (lvl_rd_chan),
      .ram_rd_data (mem_warn_row),
      .ram_rd2_row (regs_mem_chan),
      .ram_rd2_col (mem_thr_col),
      .ram_rd2_data(mem_warn_word)
  );

  bea_ram #(
      .ROWS  (BEA_NRAM_ROWS),
      .ROW_AW(BEA_CH_W),
      .COLS  (MEM_THR_COLS),
      .COL_AW(MEM_THR_COL_AW),
      .WIDTH (BEA_THR_W)
  ) u_ram_alarm (
      .clk         (clk),
      .ram_wr_row  (regs_mem_chan),
      .ram_wr_mask (mem_wr_alarm ? mem_thr_mask : {MEM_THR_COLS{1'b0}}),
      .ram_wr_data (mem_thr_data),
      .ram_rd_row  (lvl_rd_chan),
      .ram_rd_data (mem_alarm_row),
      .ram_rd2_row (regs_mem_chan),
      .ram_rd2_col (mem_thr_col),
      .ram_rd2_data(mem_alarm_word)
  );

  // ---------------------------------------------------------------- ENERGY, AVG, MAX
  // The decision pipeline writes a whole row at the update edge.
  assign mem_row_mask = {MEM_NB{avg_wr_en}};

  bea_ram #(
      .ROWS  (BEA_NRAM_ROWS),
      .ROW_AW(BEA_CH_W),
      .COLS  (MEM_NB),
      .COL_AW(BEA_BAND_W),
      .WIDTH (BEA_E_W)
  ) u_ram_e (
      .clk         (clk),
      .ram_wr_row  (avg_wr_chan),
      .ram_wr_mask (mem_row_mask),
      .ram_wr_data (avg_wr_e),
      .ram_rd_row  (avg_rd_chan),
      .ram_rd_data (mem_e_row),
      .ram_rd2_row (regs_mem_chan),
      .ram_rd2_col (regs_mem_band),
      .ram_rd2_data(mem_e_word)
  );

  bea_ram #(
      .ROWS  (BEA_NRAM_ROWS),
      .ROW_AW(BEA_CH_W),
      .COLS  (MEM_NB),
      .COL_AW(BEA_BAND_W),
      .WIDTH (BEA_E_W)
  ) u_ram_avg (
      .clk         (clk),
      .ram_wr_row  (avg_wr_chan),
      .ram_wr_mask (mem_row_mask),
      .ram_wr_data (avg_wr_avg),
      .ram_rd_row  (avg_rd_chan),
      .ram_rd_data (mem_avg_row),
      .ram_rd2_row (regs_mem_chan),
      .ram_rd2_col (regs_mem_band),
      .ram_rd2_data(mem_avg_word)
  );

  bea_ram #(
      .ROWS  (BEA_NRAM_ROWS),
      .ROW_AW(BEA_CH_W),
      .COLS  (MEM_NB),
      .COL_AW(BEA_BAND_W),
      .WIDTH (BEA_E_W)
  ) u_ram_max (
      .clk         (clk),
      .ram_wr_row  (avg_wr_chan),
      .ram_wr_mask (mem_row_mask),
      .ram_wr_data (avg_wr_max),
      .ram_rd_row  (avg_rd_chan),
      .ram_rd_data (mem_max_row),
      .ram_rd2_row (regs_mem_chan),
      .ram_rd2_col (regs_mem_band),
      .ram_rd2_data(mem_max_word)
  );

  // ---------------------------------------------------------------- APB word
  assign mem_apb_rd_data =
      ((regs_mem_reg == BEA_R_BAND) ? {{BEA_E_W - BEA_CFG_W{1'b0}}, mem_band_word} : {BEA_E_W{1'b0}})
      | (((regs_mem_reg == BEA_R_WARN_SET) || (regs_mem_reg == BEA_R_WARN_CLR))
         ? {{BEA_E_W - BEA_THR_W{1'b0}}, mem_warn_word} : {BEA_E_W{1'b0}})
      | (((regs_mem_reg == BEA_R_ALARM_SET) || (regs_mem_reg == BEA_R_ALARM_CLR))
         ? {{BEA_E_W - BEA_THR_W{1'b0}}, mem_alarm_word} : {BEA_E_W{1'b0}})
      | ((regs_mem_reg == BEA_R_ENERGY) ? mem_e_word : {BEA_E_W{1'b0}})
      | ((regs_mem_reg == BEA_R_AVG) ? mem_avg_word : {BEA_E_W{1'b0}})
      | ((regs_mem_reg == BEA_R_MAX) ? mem_max_word : {BEA_E_W{1'b0}});

endmodule
