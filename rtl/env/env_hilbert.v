// Envelope demodulator Hilbert branch (envelope demodulator specification, sections 5.4 and
// 7.2): delay-line addresses of the symmetric tap pairs, pair pre-add (older minus newer), the
// eight odd tap constants and the centre-tap latch; the products run on the shared MAC.
module env_hilbert (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        seq_hil_rd_q,
    input  wire [ 2:0] seq_hil_idx_q,
    input  wire        seq_hil_i_rd_q,
    input  wire [ 2:0] seq_chan_q,
    input  wire [ 4:0] seq_wp_q,
    input  wire [ 4:0] seq_cnt_q,
    input  wire [15:0] smem_dl_data_a,
    input  wire [15:0] smem_dl_data_b,
    output wire [ 7:0] hil_rd_addr_a,
    output wire [ 7:0] hil_rd_addr_b,
    output wire [ 7:0] hil_dl_waddr,
    output wire [16:0] hil_diff,
    output reg  [23:0] hil_coef,
    output reg  [15:0] hil_i_q
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "env_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer HIL_LAG_W = 6;  // lags 1..31 and signed index arithmetic
  localparam [HIL_LAG_W-1:0] HIL_CTR = ENV_HIL_CTR[HIL_LAG_W-1:0];
  localparam [HIL_LAG_W-1:0] HIL_LEN = ENV_HIL_LEN[HIL_LAG_W-1:0];

  wire [HIL_LAG_W-1:0] hil_k;
  wire [HIL_LAG_W-1:0] hil_lag_a;
  wire [HIL_LAG_W-1:0] hil_lag_b;
  wire [HIL_LAG_W-1:0] hil_idx_a;
  wire [HIL_LAG_W-1:0] hil_idx_b;
  wire [ENV_DL_AW-1:0] hil_base;
  wire [  ENV_V_W-1:0] hil_va;
  wire [  ENV_V_W-1:0] hil_vb;

  // Tap pair j is at distance k = 2j + 1 from the centre lag 16 (section 5.4).
  assign hil_k = {2'b00, seq_hil_idx_q, 1'b1};
  assign hil_lag_a = seq_hil_i_rd_q ? HIL_CTR : (HIL_CTR + hil_k);
  assign hil_lag_b = HIL_CTR - hil_k;

  // v[n - lag] sits at (n - lag) mod 31 of the channel's 31 words.
  function automatic [HIL_LAG_W-1:0] hil_index;
    input [HIL_LAG_W-1:0] wp;
    input [HIL_LAG_W-1:0] lag;
    reg [HIL_LAG_W-1:0] diff;
    begin
      diff = wp - lag;
      hil_index = diff[HIL_LAG_W-1] ? (diff + HIL_LEN) : diff;
    end
  endfunction

  assign hil_idx_a = hil_index({1'b0, seq_wp_q}, hil_lag_a);
  assign hil_idx_b = hil_index({1'b0, seq_wp_q}, hil_lag_b);
  assign hil_base = {seq_chan_q, {ENV_CNT_W{1'b0}}} - {{ENV_DL_AW - ENV_CH_W{1'b0}}, seq_chan_q};
  assign hil_rd_addr_a = hil_base + {{ENV_DL_AW - HIL_LAG_W{1'b0}}, hil_idx_a};
  assign hil_rd_addr_b = hil_base + {{ENV_DL_AW - HIL_LAG_W{1'b0}}, hil_idx_b};
  assign hil_dl_waddr = hil_base + {{ENV_DL_AW - ENV_CNT_W{1'b0}}, seq_wp_q};

  // A value older than the channel's run reads as 0: lag above min(n, 31).
  assign hil_va = ({1'b0, seq_cnt_q} >= hil_lag_a) ? smem_dl_data_a : {ENV_V_W{1'b0}};
  assign hil_vb = ({1'b0, seq_cnt_q} >= hil_lag_b) ? smem_dl_data_b : {ENV_V_W{1'b0}};
  assign hil_diff = seq_hil_rd_q ? ({hil_va[ENV_V_W-1], hil_va} - {hil_vb[ENV_V_W-1], hil_vb}) :
      {ENV_DIFF_W{1'b0}};

  always @(*) begin
    case (seq_hil_idx_q)
      3'd0: hil_coef = ENV_HIL_H1;
      3'd1: hil_coef = ENV_HIL_H3;
      3'd2: hil_coef = ENV_HIL_H5;
      3'd3: hil_coef = ENV_HIL_H7;
      3'd4: hil_coef = ENV_HIL_H9;
      3'd5: hil_coef = ENV_HIL_H11;
      3'd6: hil_coef = ENV_HIL_H13;
      default: hil_coef = ENV_HIL_H15;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hil_i_q <= {ENV_V_W{1'b0}};
    end else if (seq_hil_i_rd_q) begin
      hil_i_q <= hil_va;
    end
  end

endmodule
