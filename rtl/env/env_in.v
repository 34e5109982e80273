// Envelope demodulator input FIFO (envelope demodulator specification, sections 10 and 12.2):
// 8 samples including the head register, back-pressure through a registered ready, never a drop.
module env_in (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        env_in_valid,
    input  wire [15:0] env_in_data,
    input  wire [ 2:0] env_in_chan,
    input  wire [ 2:0] env_in_flags,
    output reg         env_in_ready,
    input  wire        seq_pop,
    output reg         in_valid_q,
    output reg  [15:0] in_data_q,
    output reg  [ 2:0] in_chan_q,
    output reg  [ 2:0] in_flags_q,
    output reg  [ 3:0] in_level_q,
    output wire        in_mem_wr_en,
    output wire [ 2:0] in_mem_wr_addr,
    output wire [21:0] in_mem_wr_data,
    output wire [ 2:0] in_mem_rd_addr,
    input  wire [21:0] imem_rd_data
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "env_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam [ENV_FIFO_LVL_W-1:0] IN_FULL = ENV_IN_DEPTH[ENV_FIFO_LVL_W-1:0];

  // The head register is the oldest sample; the memory holds the ones behind it (at most 7).
  reg  [   ENV_FIFO_AW-1:0] in_wr_ptr_q;
  reg  [   ENV_FIFO_AW-1:0] in_rd_ptr_q;

  wire                      in_write;
  wire                      in_pop;
  wire                      in_mem_empty;
  wire                      in_head_free;
  wire                      in_bypass;
  wire [ENV_FIFO_LVL_W-1:0] in_level_d;

  // Ready is a flop that is 1 only with room after its edge, so an offered sample always fits.
  assign in_write = env_in_valid && env_in_ready;
  assign in_pop = seq_pop && in_valid_q;
  assign in_mem_empty = (in_level_q == {{ENV_FIFO_LVL_W - 1{1'b0}}, in_valid_q});
  assign in_head_free = !in_valid_q || in_pop;
  assign in_bypass = in_head_free && in_mem_empty && in_write;
  assign in_level_d = in_level_q + {{ENV_FIFO_LVL_W - 1{1'b0}}, in_write} -
      {{ENV_FIFO_LVL_W - 1{1'b0}}, in_pop};

  assign in_mem_wr_en = in_write && !in_bypass;
  assign in_mem_wr_addr = in_wr_ptr_q;
  assign in_mem_wr_data = {env_in_flags, env_in_chan, env_in_data};
  assign in_mem_rd_addr = in_rd_ptr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_level_q   <= {ENV_FIFO_LVL_W{1'b0}};
      env_in_ready <= 1'b0;
      in_wr_ptr_q  <= {ENV_FIFO_AW{1'b0}};
      in_rd_ptr_q  <= {ENV_FIFO_AW{1'b0}};
      in_valid_q   <= 1'b0;
      in_data_q    <= {ENV_X_W{1'b0}};
      in_chan_q    <= {ENV_CH_W{1'b0}};
      in_flags_q   <= {ENV_FLAGS_W{1'b0}};
    end else begin
      in_level_q   <= in_level_d;
      env_in_ready <= (in_level_d != IN_FULL);
      if (in_mem_wr_en) begin
        in_wr_ptr_q <= in_wr_ptr_q + 1'b1;
      end
      if (in_head_free) begin
        if (!in_mem_empty) begin
          in_valid_q  <= 1'b1;
          in_data_q   <= imem_rd_data[ENV_X_W-1:0];
          in_chan_q   <= imem_rd_data[ENV_WORD_CH_LSB+:ENV_CH_W];
          in_flags_q  <= imem_rd_data[ENV_WORD_FLAGS_LSB+:ENV_FLAGS_W];
          in_rd_ptr_q <= in_rd_ptr_q + 1'b1;
        end else if (in_write) begin
          in_valid_q <= 1'b1;
          in_data_q  <= env_in_data;
          in_chan_q  <= env_in_chan;
          in_flags_q <= env_in_flags;
        end else begin
          in_valid_q <= 1'b0;
        end
      end
    end
  end

endmodule
