// Envelope demodulator output FIFO (envelope demodulator specification, section 10): 8 outputs
// including the head register, drop on full with a per-channel gap flag, and the valid/ready
// stream whose payload holds until taken.
module env_out (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        dec_valid_q,
    input  wire [ 2:0] dec_chan_q,
    input  wire [15:0] dec_data_q,
    input  wire [ 2:0] dec_flags_q,
    input  wire        env_out_ready,
    output reg         env_out_valid,
    output reg  [15:0] env_out_data,
    output reg  [ 2:0] env_out_chan,
    output reg  [ 2:0] env_out_flags,
    output reg  [ 7:0] out_drop_q,
    output reg  [ 3:0] out_level_q,
    output wire        out_mem_wr_en,
    output wire [ 2:0] out_mem_wr_addr,
    output wire [21:0] out_mem_wr_data,
    output wire [ 2:0] out_mem_rd_addr,
    input  wire [21:0] omem_rd_data
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "env_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam [ENV_FIFO_LVL_W-1:0] OUT_FULL = ENV_OUT_DEPTH[ENV_FIFO_LVL_W-1:0];

  // The head register is the oldest output; the memory holds the ones behind it (at most 7).
  reg  [   ENV_FIFO_AW-1:0] out_wr_ptr_q;
  reg  [   ENV_FIFO_AW-1:0] out_rd_ptr_q;
  reg  [       ENV_NCH-1:0] out_gap_q;  // channel c lost an output since its last write

  wire                      out_full;
  wire                      out_pop;
  wire                      out_write;
  wire                      out_mem_empty;
  wire                      out_head_free;
  wire                      out_bypass;
  wire [   ENV_FLAGS_W-1:0] out_flags;
  wire [       ENV_NCH-1:0] out_chan_hit;
  wire [ENV_FIFO_LVL_W-1:0] out_level_d;

  // Full counts the head, so an output offered at 8 is dropped even if the head leaves.
  assign out_full = (out_level_q == OUT_FULL);
  assign out_pop = env_out_valid && env_out_ready;
  assign out_write = dec_valid_q && !out_full;
  assign out_mem_empty = (out_level_q == {{ENV_FIFO_LVL_W - 1{1'b0}}, env_out_valid});
  assign out_head_free = !env_out_valid || out_pop;
  assign out_bypass = out_head_free && out_mem_empty && out_write;
  assign out_level_d = out_level_q + {{ENV_FIFO_LVL_W - 1{1'b0}}, out_write} -
      {{ENV_FIFO_LVL_W - 1{1'b0}}, out_pop};

  assign out_flags[ENV_FLAG_SAT] = dec_flags_q[ENV_FLAG_SAT];
  assign out_flags[ENV_FLAG_GAP] = dec_flags_q[ENV_FLAG_GAP] || out_gap_q[dec_chan_q];
  assign out_flags[ENV_FLAG_FIRST] = dec_flags_q[ENV_FLAG_FIRST];

  assign out_mem_wr_en = out_write && !out_bypass;
  assign out_mem_wr_addr = out_wr_ptr_q;
  assign out_mem_wr_data = {out_flags, dec_chan_q, dec_data_q};
  assign out_mem_rd_addr = out_rd_ptr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_level_q   <= {ENV_FIFO_LVL_W{1'b0}};
      out_wr_ptr_q  <= {ENV_FIFO_AW{1'b0}};
      out_rd_ptr_q  <= {ENV_FIFO_AW{1'b0}};
      env_out_valid <= 1'b0;
      env_out_data  <= {ENV_X_W{1'b0}};
      env_out_chan  <= {ENV_CH_W{1'b0}};
      env_out_flags <= {ENV_FLAGS_W{1'b0}};
    end else begin
      out_level_q <= out_level_d;
      if (out_mem_wr_en) begin
        out_wr_ptr_q <= out_wr_ptr_q + 1'b1;
      end
      if (out_head_free) begin
        if (!out_mem_empty) begin
          env_out_valid <= 1'b1;
          env_out_data  <= omem_rd_data[ENV_X_W-1:0];
          env_out_chan  <= omem_rd_data[ENV_WORD_CH_LSB+:ENV_CH_W];
          env_out_flags <= omem_rd_data[ENV_WORD_FLAGS_LSB+:ENV_FLAGS_W];
          out_rd_ptr_q  <= out_rd_ptr_q + 1'b1;
        end else if (out_write) begin
          env_out_valid <= 1'b1;
          env_out_data  <= dec_data_q;
          env_out_chan  <= dec_chan_q;
          env_out_flags <= out_flags;
        end else begin
          env_out_valid <= 1'b0;
        end
      end
    end
  end

  // An output written clears its channel's gap bit; a dropped one sets it.
  genvar ch;
  generate
    for (ch = 0; ch < ENV_NCH; ch = ch + 1) begin : g_ch
      assign out_chan_hit[ch] = dec_valid_q && (dec_chan_q == ch);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_gap_q  <= {ENV_NCH{1'b0}};
      out_drop_q <= {ENV_NCH{1'b0}};
    end else begin
      out_gap_q  <= (out_gap_q & ~out_chan_hit) | (out_chan_hit & {ENV_NCH{out_full}});
      out_drop_q <= out_chan_hit & {ENV_NCH{out_full}};
    end
  end

endmodule
