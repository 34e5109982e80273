// Sigma-delta front end output FIFO (sigma-delta front end specification, section 8): 16
// samples including the output register, up to eight writes per edge in channel order, drop on
// full with a per-channel gap flag, and the valid/ready stream whose payload holds until taken.
module sdf_fifo (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [  7:0] comb_valid_q,
    input  wire [127:0] comb_data_q,
    input  wire [  7:0] comb_sat_q,
    input  wire [  7:0] comb_first_q,
    input  wire         sdf_out_ready,
    output reg          sdf_out_valid,
    output reg  [ 15:0] sdf_out_data,
    output reg  [  2:0] sdf_out_chan,
    output reg  [  2:0] sdf_out_flags,
    output reg  [  7:0] fifo_drop_q,
    output reg  [  4:0] fifo_level_q,
    output wire [  7:0] fifo_mem_wr_en,
    output wire [ 31:0] fifo_mem_wr_addr,
    output wire [175:0] fifo_mem_wr_data,
    output wire [  3:0] fifo_mem_rd_addr,
    input  wire [ 21:0] fmem_rd_data
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "sdf_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer FIFO_RW = SDF_CH_W;  // rank of a sample among those offered, 0..7
  localparam integer FIFO_SUM_W = SDF_FIFO_LVL_W + 1;  // level + rank
  localparam integer FIFO_NW = SDF_CH_W + 1;  // samples kept at one edge, 0..8
  localparam [FIFO_SUM_W-1:0] FIFO_CAP = SDF_FIFO_DEPTH[FIFO_SUM_W-1:0];

  // The output register is the head; the memory holds the samples behind it (at most 15).
  reg  [       SDF_FIFO_AW-1:0] fifo_wr_ptr_q;
  reg  [       SDF_FIFO_AW-1:0] fifo_rd_ptr_q;
  reg  [           SDF_NCH-1:0] fifo_gap_q;  // channel c lost a sample since its last write

  wire [   SDF_NCH*FIFO_RW-1:0] fifo_rank;  // offered samples of lower channels
  wire [           SDF_NCH-1:0] fifo_kept;
  wire [           SDF_NCH-1:0] fifo_first_sel;  // the lowest offered sample (rank 0)
  wire [SDF_NCH*SDF_WORD_W-1:0] fifo_word;
  wire [        SDF_WORD_W-1:0] fifo_first_word;
  wire [           FIFO_NW-1:0] fifo_n_kept;
  wire                          fifo_any_kept;
  wire                          fifo_pop;
  wire                          fifo_mem_empty;
  wire                          fifo_head_free;
  wire                          fifo_bypass;
  wire [       SDF_FIFO_AW-1:0] fifo_wr_base;  // memory address of the rank-0 sample

  // Ranks: a running count over the channels in index order.
  assign fifo_rank[0+:FIFO_RW] = {FIFO_RW{1'b0}};
  genvar ch;
  generate
    for (ch = 1; ch < SDF_NCH; ch = ch + 1) begin : g_rank
      assign fifo_rank[ch*FIFO_RW+:FIFO_RW] = fifo_rank[(ch-1)*FIFO_RW+:FIFO_RW]
          + {{FIFO_RW - 1{1'b0}}, comb_valid_q[ch-1]};
    end
  endgenerate

  // The i-th sample offered is kept while level + i < 16; full counts the head, so a sample
  // offered at 16 is dropped even if the head leaves at that edge.
  generate
    for (ch = 0; ch < SDF_NCH; ch = ch + 1) begin : g_word
      wire [SDF_FLAGS_W-1:0] fifo_flags;
      wire [ FIFO_SUM_W-1:0] fifo_pos;
      assign fifo_pos = {1'b0, fifo_level_q}
          + {{FIFO_SUM_W - FIFO_RW{1'b0}}, fifo_rank[ch*FIFO_RW+:FIFO_RW]};
      assign fifo_kept[ch] = comb_valid_q[ch] && (fifo_pos < FIFO_CAP);
      assign fifo_first_sel[ch] = comb_valid_q[ch]
          && (fifo_rank[ch*FIFO_RW+:FIFO_RW] == {FIFO_RW{1'b0}});
      assign fifo_flags[SDF_FLAG_SAT] = comb_sat_q[ch];
      assign fifo_flags[SDF_FLAG_GAP] = fifo_gap_q[ch];
      assign fifo_flags[SDF_FLAG_FIRST] = comb_first_q[ch];
      assign fifo_word[ch*SDF_WORD_W+:SDF_WORD_W] = {
        fifo_flags, ch[SDF_CH_W-1:0], comb_data_q[ch*SDF_DATA_W+:SDF_DATA_W]
      };
    end
  endgenerate

  // Number of samples kept at this edge, 0..8.
  function [FIFO_NW-1:0] fifo_count;
    input [SDF_NCH-1:0] bits;
    integer idx;
    begin
      fifo_count = {FIFO_NW{1'b0}};
      for (idx = 0; idx < SDF_NCH; idx = idx + 1) begin
        fifo_count = fifo_count + {{FIFO_NW - 1{1'b0}}, bits[idx]};
      end
    end
  endfunction

  // One-hot select of the rank-0 word for the bypass into the output register.
  function [SDF_WORD_W-1:0] fifo_select;
    input [SDF_NCH-1:0] sel;
    input [SDF_NCH*SDF_WORD_W-1:0] words;
    integer idx;
    begin
      fifo_select = {SDF_WORD_W{1'b0}};
      for (idx = 0; idx < SDF_NCH; idx = idx + 1) begin
        fifo_select = fifo_select | (words[idx*SDF_WORD_W+:SDF_WORD_W] & {SDF_WORD_W{sel[idx]}});
      end
    end
  endfunction

  assign fifo_n_kept = fifo_count(fifo_kept);
  assign fifo_any_kept = |fifo_kept;
  assign fifo_first_word = fifo_select(fifo_first_sel, fifo_word);
  assign fifo_pop = sdf_out_valid && sdf_out_ready;
  assign fifo_mem_empty = (fifo_level_q == {{SDF_FIFO_LVL_W - 1{1'b0}}, sdf_out_valid});
  assign fifo_head_free = !sdf_out_valid || fifo_pop;
  // The rank-0 sample goes straight to a free head when nothing waits in the memory.
  assign fifo_bypass = fifo_head_free && fifo_mem_empty && fifo_any_kept;
  assign fifo_wr_base = fifo_wr_ptr_q - {{SDF_FIFO_AW - 1{1'b0}}, fifo_bypass};

  generate
    for (ch = 0; ch < SDF_NCH; ch = ch + 1) begin : g_port
      assign fifo_mem_wr_en[ch] = fifo_kept[ch] && !(fifo_bypass && fifo_first_sel[ch]);
      assign fifo_mem_wr_addr[ch*SDF_FIFO_AW+:SDF_FIFO_AW] = fifo_wr_base
          + {{SDF_FIFO_AW - FIFO_RW{1'b0}}, fifo_rank[ch*FIFO_RW+:FIFO_RW]};
    end
  endgenerate
  assign fifo_mem_wr_data = fifo_word;
  assign fifo_mem_rd_addr = fifo_rd_ptr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_level_q  <= {SDF_FIFO_LVL_W{1'b0}};
      fifo_wr_ptr_q <= {SDF_FIFO_AW{1'b0}};
      fifo_rd_ptr_q <= {SDF_FIFO_AW{1'b0}};
      sdf_out_valid <= 1'b0;
      sdf_out_data  <= {SDF_DATA_W{1'b0}};
      sdf_out_chan  <= {SDF_CH_W{1'b0}};
      sdf_out_flags <= {SDF_FLAGS_W{1'b0}};
    end else begin
      fifo_level_q <= fifo_level_q + {{SDF_FIFO_LVL_W - FIFO_NW{1'b0}}, fifo_n_kept}
          - {{SDF_FIFO_LVL_W - 1{1'b0}}, fifo_pop};
      fifo_wr_ptr_q <= fifo_wr_base + fifo_n_kept[SDF_FIFO_AW-1:0];
      if (fifo_head_free) begin
        if (!fifo_mem_empty) begin
          sdf_out_valid <= 1'b1;
          sdf_out_data  <= fmem_rd_data[SDF_DATA_W-1:0];
          sdf_out_chan  <= fmem_rd_data[SDF_WORD_CH_LSB+:SDF_CH_W];
          sdf_out_flags <= fmem_rd_data[SDF_WORD_FLAGS_LSB+:SDF_FLAGS_W];
          fifo_rd_ptr_q <= fifo_rd_ptr_q + 1'b1;
        end else if (fifo_bypass) begin
          sdf_out_valid <= 1'b1;
          sdf_out_data  <= fifo_first_word[SDF_DATA_W-1:0];
          sdf_out_chan  <= fifo_first_word[SDF_WORD_CH_LSB+:SDF_CH_W];
          sdf_out_flags <= fifo_first_word[SDF_WORD_FLAGS_LSB+:SDF_FLAGS_W];
        end else begin
          sdf_out_valid <= 1'b0;
        end
      end
    end
  end

  // A sample written clears its channel's gap bit; a dropped one sets it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_gap_q  <= {SDF_NCH{1'b0}};
      fifo_drop_q <= {SDF_NCH{1'b0}};
    end else begin
      fifo_gap_q  <= (fifo_gap_q & ~comb_valid_q) | (comb_valid_q & ~fifo_kept);
      fifo_drop_q <= comb_valid_q & ~fifo_kept;
    end
  end

endmodule
