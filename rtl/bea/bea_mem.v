// Band-energy alarm storage (band-energy alarm specification, sections 6 and 10.7): the BAND
// registers in flops and five bea_ram wrappers for thresholds, energies, averages and
// max-holds, with the APB word port and the decision pipeline's row ports.
module bea_mem (
    input  wire          clk,
    input  wire          rst_n,
    // APB side: registered word select and register number, write at the access edge
    input  wire          regs_mem_wr_en,
    input  wire [  63:0] regs_mem_word_q,
    input  wire [   2:0] regs_mem_reg_q,
    input  wire [  31:0] regs_mem_wr_data,
    output wire [  35:0] mem_apb_rd_data,
    output reg  [2047:0] mem_band_cfg,
    // bea_avg rows
    input  wire [  63:0] top_frm_row,
    output wire [ 287:0] mem_avg_row,
    output wire [ 287:0] mem_max_row,
    input  wire [  63:0] avg_wr_sel,
    input  wire [ 287:0] avg_wr_e,
    input  wire [ 287:0] avg_wr_avg,
    input  wire [ 287:0] avg_wr_max,
    // bea_level rows
    input  wire [ 127:0] avg_out_sel,
    output wire [ 511:0] mem_warn_row,
    output wire [ 511:0] mem_alarm_row
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "bea_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer MEM_NB = BEA_NBAND;
  localparam integer MEM_ROWS = BEA_NRAM_ROWS;
  localparam integer MEM_NW = MEM_ROWS * MEM_NB;  // 64 band words
  localparam integer MEM_THR_COLS = 2 * BEA_NBAND;  // SET and CLR of each band
  localparam integer MEM_NT = MEM_ROWS * MEM_THR_COLS;  // 128 threshold words

  wire                              mem_is_band;
  wire                              mem_is_warn;
  wire                              mem_is_alarm;
  wire                              mem_is_clr;
  wire                              mem_is_e;
  wire                              mem_is_avg;
  wire                              mem_is_max;
  wire [                MEM_NT-1:0] mem_thr_sel;
  wire [                MEM_NT-1:0] mem_warn_sel;
  wire [                MEM_NT-1:0] mem_alarm_sel;
  wire [                MEM_NT-1:0] mem_warn_wr;
  wire [                MEM_NT-1:0] mem_alarm_wr;
  wire [                MEM_NW-1:0] mem_e_sel;
  wire [                MEM_NW-1:0] mem_avg_sel;
  wire [                MEM_NW-1:0] mem_max_sel;
  wire [MEM_THR_COLS*BEA_THR_W-1:0] mem_thr_data;
  wire [             BEA_THR_W-1:0] mem_warn_word;
  wire [             BEA_THR_W-1:0] mem_alarm_word;
  wire [               BEA_E_W-1:0] mem_e_word;
  wire [               BEA_E_W-1:0] mem_avg_word;
  wire [               BEA_E_W-1:0] mem_max_word;
  reg  [             BEA_CFG_W-1:0] mem_band_word;
  // verilator lint_off UNUSEDSIGNAL
  // ENERGY is read only by the APB, word by word; its row port stays unused
  wire [           BEA_ROW_E_W-1:0] mem_e_row;
  // verilator lint_on UNUSEDSIGNAL

  assign mem_is_band = (regs_mem_reg_q == BEA_R_BAND);
  assign mem_is_warn = (regs_mem_reg_q == BEA_R_WARN_SET) || (regs_mem_reg_q == BEA_R_WARN_CLR);
  assign mem_is_alarm = (regs_mem_reg_q == BEA_R_ALARM_SET) || (regs_mem_reg_q == BEA_R_ALARM_CLR);
  assign mem_is_clr = (regs_mem_reg_q == BEA_R_WARN_CLR) || (regs_mem_reg_q == BEA_R_ALARM_CLR);
  assign mem_is_e = (regs_mem_reg_q == BEA_R_ENERGY);
  assign mem_is_avg = (regs_mem_reg_q == BEA_R_AVG);
  assign mem_is_max = (regs_mem_reg_q == BEA_R_MAX);

  // ---------------------------------------------------------------- BAND registers
  genvar idx;
  generate
    for (idx = 0; idx < MEM_NW; idx = idx + 1) begin : g_band
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mem_band_cfg[idx*BEA_CFG_W+:BEA_CFG_W] <= BEA_R_BAND_RST;
        end else if (regs_mem_wr_en && mem_is_band && regs_mem_word_q[idx]) begin
          mem_band_cfg[idx*BEA_CFG_W+:BEA_CFG_W] <= regs_mem_wr_data & BEA_M_BAND;
        end
      end
    end
  endgenerate

  integer word;
  always @(*) begin
    mem_band_word = {BEA_CFG_W{1'b0}};
    for (word = 0; word < MEM_NW; word = word + 1) begin
      mem_band_word = mem_band_word | ({BEA_CFG_W{regs_mem_word_q[word] && mem_is_band}}
          & mem_band_cfg[word*BEA_CFG_W+:BEA_CFG_W]);
    end
  end

  // ---------------------------------------------------------------- thresholds
  // Word (c, 2b) is SET, (c, 2b + 1) CLR of band b of channel c; the APB writes one word.
  generate
    for (idx = 0; idx < MEM_NW; idx = idx + 1) begin : g_thr
      assign mem_thr_sel[2*idx]   = regs_mem_word_q[idx] && !mem_is_clr;
      assign mem_thr_sel[2*idx+1] = regs_mem_word_q[idx] && mem_is_clr;
    end
  endgenerate

  assign mem_warn_sel  = mem_is_warn ? mem_thr_sel : {MEM_NT{1'b0}};
  assign mem_alarm_sel = mem_is_alarm ? mem_thr_sel : {MEM_NT{1'b0}};
  assign mem_warn_wr   = regs_mem_wr_en ? mem_warn_sel : {MEM_NT{1'b0}};
  assign mem_alarm_wr  = regs_mem_wr_en ? mem_alarm_sel : {MEM_NT{1'b0}};
  assign mem_thr_data  = {MEM_THR_COLS{regs_mem_wr_data}};

  bea_ram #(
      .ROWS (MEM_ROWS),
      .COLS (MEM_THR_COLS),
      .WIDTH(BEA_THR_W)
  ) u_ram_warn (
      .clk         (clk),
      .ram_wr_sel  (mem_warn_wr),
      .ram_wr_data (mem_thr_data),
      .ram_rd_sel  (avg_out_sel),
      .ram_rd_data (mem_warn_row),
      .ram_rd2_sel (mem_warn_sel),
      .ram_rd2_data(mem_warn_word)
  );

  bea_ram #(
      .ROWS (MEM_ROWS),
      .COLS (MEM_THR_COLS),
      .WIDTH(BEA_THR_W)
  ) u_ram_alarm (
      .clk         (clk),
      .ram_wr_sel  (mem_alarm_wr),
      .ram_wr_data (mem_thr_data),
      .ram_rd_sel  (avg_out_sel),
      .ram_rd_data (mem_alarm_row),
      .ram_rd2_sel (mem_alarm_sel),
      .ram_rd2_data(mem_alarm_word)
  );

  // ---------------------------------------------------------------- ENERGY, AVG, MAX
  // The decision pipeline writes a whole row at the update edge.
  assign mem_e_sel   = mem_is_e ? regs_mem_word_q : {MEM_NW{1'b0}};
  assign mem_avg_sel = mem_is_avg ? regs_mem_word_q : {MEM_NW{1'b0}};
  assign mem_max_sel = mem_is_max ? regs_mem_word_q : {MEM_NW{1'b0}};

  bea_ram #(
      .ROWS (MEM_ROWS),
      .COLS (MEM_NB),
      .WIDTH(BEA_E_W)
  ) u_ram_e (
      .clk         (clk),
      .ram_wr_sel  (avg_wr_sel),
      .ram_wr_data (avg_wr_e),
      .ram_rd_sel  (top_frm_row),
      .ram_rd_data (mem_e_row),
      .ram_rd2_sel (mem_e_sel),
      .ram_rd2_data(mem_e_word)
  );

  bea_ram #(
      .ROWS (MEM_ROWS),
      .COLS (MEM_NB),
      .WIDTH(BEA_E_W)
  ) u_ram_avg (
      .clk         (clk),
      .ram_wr_sel  (avg_wr_sel),
      .ram_wr_data (avg_wr_avg),
      .ram_rd_sel  (top_frm_row),
      .ram_rd_data (mem_avg_row),
      .ram_rd2_sel (mem_avg_sel),
      .ram_rd2_data(mem_avg_word)
  );

  bea_ram #(
      .ROWS (MEM_ROWS),
      .COLS (MEM_NB),
      .WIDTH(BEA_E_W)
  ) u_ram_max (
      .clk         (clk),
      .ram_wr_sel  (avg_wr_sel),
      .ram_wr_data (avg_wr_max),
      .ram_rd_sel  (top_frm_row),
      .ram_rd_data (mem_max_row),
      .ram_rd2_sel (mem_max_sel),
      .ram_rd2_data(mem_max_word)
  );

  // ---------------------------------------------------------------- APB word
  // Every read port above is qualified by its register number, so the words are ORed.
  assign mem_apb_rd_data = {{BEA_E_W - BEA_CFG_W{1'b0}}, mem_band_word}
      | {{BEA_E_W - BEA_THR_W{1'b0}}, mem_warn_word} | {{BEA_E_W - BEA_THR_W{1'b0}}, mem_alarm_word}
      | mem_e_word | mem_avg_word | mem_max_word;

endmodule
