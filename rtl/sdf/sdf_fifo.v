// Sigma-delta front end output FIFO (sigma-delta front end specification, section 8): 16
// samples including the output register, drop on full with a per-channel gap flag, and the
// valid/ready stream whose payload holds until taken.
module sdf_fifo (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        comb_valid_q,
    input  wire [ 2:0] comb_chan_q,
    input  wire [15:0] comb_data_q,
    input  wire        comb_sat_q,
    input  wire        comb_first_q,
    input  wire        sdf_out_ready,
    output reg         sdf_out_valid,
    output reg  [15:0] sdf_out_data,
    output reg  [ 2:0] sdf_out_chan,
    output reg  [ 2:0] sdf_out_flags,
    output reg  [ 7:0] fifo_drop_q,
    output reg  [ 4:0] fifo_level_q,
    output wire        fifo_mem_wr_en,
    output wire [ 3:0] fifo_mem_wr_addr,
    output wire [21:0] fifo_mem_wr_data,
    output wire [ 3:0] fifo_mem_rd_addr,
    input  wire [21:0] fmem_rd_data
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "sdf_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam [SDF_FIFO_LVL_W-1:0] FIFO_FULL = SDF_FIFO_DEPTH[SDF_FIFO_LVL_W-1:0];

  // The output register is the head; the memory holds the samples behind it (at most 15).
  reg  [SDF_FIFO_AW-1:0] fifo_wr_ptr_q;
  reg  [SDF_FIFO_AW-1:0] fifo_rd_ptr_q;
  reg  [    SDF_NCH-1:0] fifo_gap_q;  // channel c lost a sample since its last write

  wire                   fifo_full;
  wire                   fifo_pop;
  wire                   fifo_write;
  wire                   fifo_mem_empty;
  wire                   fifo_head_free;
  wire                   fifo_bypass;
  wire [SDF_FLAGS_W-1:0] fifo_flags;
  wire [    SDF_NCH-1:0] fifo_chan_hit;
  wire [ SDF_WORD_W-1:0] fifo_word;

  // Full counts the head, so a sample offered at 16 is dropped even if the head leaves.
  assign fifo_full = (fifo_level_q == FIFO_FULL);
  assign fifo_pop = sdf_out_valid && sdf_out_ready;
  assign fifo_write = comb_valid_q && !fifo_full;
  assign fifo_mem_empty = (fifo_level_q == {{SDF_FIFO_LVL_W - 1{1'b0}}, sdf_out_valid});
  assign fifo_head_free = !sdf_out_valid || fifo_pop;
  assign fifo_bypass = fifo_head_free && fifo_mem_empty && fifo_write;

  assign fifo_flags[SDF_FLAG_SAT] = comb_sat_q;
  assign fifo_flags[SDF_FLAG_GAP] = fifo_gap_q[comb_chan_q];
  assign fifo_flags[SDF_FLAG_FIRST] = comb_first_q;
  assign fifo_word = {fifo_flags, comb_chan_q, comb_data_q};

  assign fifo_mem_wr_en = fifo_write && !fifo_bypass;
  assign fifo_mem_wr_addr = fifo_wr_ptr_q;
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
      fifo_level_q <= fifo_level_q + fifo_write - fifo_pop;
      if (fifo_mem_wr_en) begin
        fifo_wr_ptr_q <= fifo_wr_ptr_q + 1'b1;
      end
      if (fifo_head_free) begin
        if (!fifo_mem_empty) begin
          sdf_out_valid <= 1'b1;
          sdf_out_data  <= fmem_rd_data[SDF_DATA_W-1:0];
          sdf_out_chan  <= fmem_rd_data[SDF_WORD_CH_LSB+:SDF_CH_W];
          sdf_out_flags <= fmem_rd_data[SDF_WORD_FLAGS_LSB+:SDF_FLAGS_W];
          fifo_rd_ptr_q <= fifo_rd_ptr_q + 1'b1;
        end else if (fifo_write) begin
          sdf_out_valid <= 1'b1;
          sdf_out_data  <= comb_data_q;
          sdf_out_chan  <= comb_chan_q;
          sdf_out_flags <= fifo_flags;
        end else begin
          sdf_out_valid <= 1'b0;
        end
      end
    end
  end

  // A sample written clears its channel's gap bit; a dropped one sets it.
  genvar ch;
  generate
    for (ch = 0; ch < SDF_NCH; ch = ch + 1) begin : g_ch
      assign fifo_chan_hit[ch] = comb_valid_q && (comb_chan_q == ch);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_gap_q  <= {SDF_NCH{1'b0}};
      fifo_drop_q <= {SDF_NCH{1'b0}};
    end else begin
      fifo_gap_q  <= (fifo_gap_q & ~fifo_chan_hit) | (fifo_chan_hit & {SDF_NCH{fifo_full}});
      fifo_drop_q <= fifo_chan_hit & {SDF_NCH{fifo_full}};
    end
  end

endmodule
