// Envelope demodulator decimator (envelope demodulator specification, sections 5.5 and 7.6): per
// channel the exact sum of D final values, then rounding shift and sat16 in two more stages,
// with the output flags and the per-channel saturation pulses for the sticky status.
module env_dec (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        seq_fin_valid_q,
    input  wire [ 2:0] seq_fin_chan_q,
    input  wire [19:0] seq_fin_data_q,
    input  wire        seq_fin_sat_q,
    input  wire        seq_fin_gap_q,
    input  wire        seq_fin_restart_q,
    input  wire [ 5:0] seq_fin_dm1_q,
    input  wire [ 4:0] seq_fin_shift_q,
    output reg         dec_valid_q,
    output reg  [ 2:0] dec_chan_q,
    output reg  [15:0] dec_data_q,
    output reg  [ 2:0] dec_flags_q,
    output reg  [ 7:0] dec_sat_pulse_q
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "env_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam signed [ENV_DRND_W-1:0] DEC_MAX = {
    {ENV_DRND_W - ENV_X_W + 1{1'b0}}, {ENV_X_W - 1{1'b1}}
  };
  localparam signed [ENV_DRND_W-1:0] DEC_MIN = {
    {ENV_DRND_W - ENV_X_W + 1{1'b1}}, {ENV_X_W - 1{1'b0}}
  };

  // ---------------------------------------------------------------- per-channel group state
  reg  [ENV_NCH*ENV_DSUM_W-1:0] dec_sum_q;
  reg  [ ENV_NCH*ENV_DM1_W-1:0] dec_phase_q;
  reg  [           ENV_NCH-1:0] dec_gsat_q;
  reg  [           ENV_NCH-1:0] dec_ggap_q;
  reg  [           ENV_NCH-1:0] dec_first_q;  // the channel's next output is m = 0

  wire [         ENV_DM1_W-1:0] dec_phase;
  wire                          dec_group0;
  wire [        ENV_DSUM_W-1:0] dec_base;
  wire [        ENV_DSUM_W-1:0] dec_new_sum;
  wire                          dec_new_sat;
  wire                          dec_new_gap;
  wire                          dec_new_first;
  wire                          dec_complete;
  wire [           ENV_NCH-1:0] dec_fin_hit;

  // A restart begins a new group whatever the old phase (the partial sum is discarded).
  assign dec_phase = seq_fin_restart_q ? {ENV_DM1_W{1'b0}} :
      dec_phase_q[seq_fin_chan_q*ENV_DM1_W+:ENV_DM1_W];
  assign dec_group0 = (dec_phase == {ENV_DM1_W{1'b0}});
  assign dec_base = dec_group0 ? {ENV_DSUM_W{1'b0}} :
      dec_sum_q[seq_fin_chan_q*ENV_DSUM_W+:ENV_DSUM_W];
  assign dec_new_sum = dec_base + {{ENV_DSUM_W - ENV_DW{seq_fin_data_q[ENV_DW-1]}}, seq_fin_data_q};
  assign dec_new_sat = seq_fin_sat_q || (!dec_group0 && dec_gsat_q[seq_fin_chan_q]);
  assign dec_new_gap = seq_fin_gap_q || (!dec_group0 && dec_ggap_q[seq_fin_chan_q]);
  assign dec_new_first = seq_fin_restart_q || dec_first_q[seq_fin_chan_q];
  assign dec_complete = (dec_phase == seq_fin_dm1_q);

  genvar ch;
  generate
    for (ch = 0; ch < ENV_NCH; ch = ch + 1) begin : g_ch
      assign dec_fin_hit[ch] = seq_fin_valid_q && (seq_fin_chan_q == ch);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dec_sum_q[ch*ENV_DSUM_W+:ENV_DSUM_W] <= {ENV_DSUM_W{1'b0}};
          dec_phase_q[ch*ENV_DM1_W+:ENV_DM1_W] <= {ENV_DM1_W{1'b0}};
          dec_gsat_q[ch]                       <= 1'b0;
          dec_ggap_q[ch]                       <= 1'b0;
          dec_first_q[ch]                      <= 1'b0;
        end else if (dec_fin_hit[ch]) begin
          dec_sum_q[ch*ENV_DSUM_W+:ENV_DSUM_W] <= dec_new_sum;
          dec_gsat_q[ch]                       <= dec_new_sat;
          dec_ggap_q[ch]                       <= dec_new_gap;
          if (dec_complete) begin
            dec_phase_q[ch*ENV_DM1_W+:ENV_DM1_W] <= {ENV_DM1_W{1'b0}};
            dec_first_q[ch]                      <= 1'b0;
          end else begin
            dec_phase_q[ch*ENV_DM1_W+:ENV_DM1_W] <= dec_phase + 1'b1;
            dec_first_q[ch]                      <= dec_new_first;
          end
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------- stages A, B, C
  reg                           dec_a_valid_q;
  reg         [   ENV_CH_W-1:0] dec_a_chan_q;
  reg         [ ENV_DSUM_W-1:0] dec_a_sum_q;
  reg         [ENV_SHIFT_W-1:0] dec_a_shift_q;
  reg         [ENV_FLAGS_W-1:0] dec_a_flags_q;
  reg                           dec_b_valid_q;
  reg         [   ENV_CH_W-1:0] dec_b_chan_q;
  reg         [ ENV_DRND_W-1:0] dec_b_rnd_q;
  reg         [ENV_SHIFT_W-1:0] dec_b_shift_q;
  reg         [ENV_FLAGS_W-1:0] dec_b_flags_q;

  wire        [ ENV_DRND_W-1:0] dec_half;
  wire signed [ ENV_DRND_W-1:0] dec_shifted;
  wire                          dec_over;
  wire                          dec_under;
  wire        [    ENV_NCH-1:0] dec_clamp_hit;

  // rnd(sum, S): add 2^(S-1) for S >= 1, then floor by the arithmetic shift.
  assign dec_half = (dec_a_shift_q == {ENV_SHIFT_W{1'b0}}) ? {ENV_DRND_W{1'b0}} :
      ({{ENV_DRND_W - 1{1'b0}}, 1'b1} << (dec_a_shift_q - 1'b1));
  assign dec_shifted = $signed(dec_b_rnd_q) >>> dec_b_shift_q;
  assign dec_over = (dec_shifted > DEC_MAX);
  assign dec_under = (dec_shifted < DEC_MIN);

  generate
    for (ch = 0; ch < ENV_NCH; ch = ch + 1) begin : g_clamp
      assign dec_clamp_hit[ch] = dec_b_valid_q && (dec_over || dec_under) && (dec_b_chan_q == ch);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_a_valid_q   <= 1'b0;
      dec_a_chan_q    <= {ENV_CH_W{1'b0}};
      dec_a_sum_q     <= {ENV_DSUM_W{1'b0}};
      dec_a_shift_q   <= {ENV_SHIFT_W{1'b0}};
      dec_a_flags_q   <= {ENV_FLAGS_W{1'b0}};
      dec_b_valid_q   <= 1'b0;
      dec_b_chan_q    <= {ENV_CH_W{1'b0}};
      dec_b_rnd_q     <= {ENV_DRND_W{1'b0}};
      dec_b_shift_q   <= {ENV_SHIFT_W{1'b0}};
      dec_b_flags_q   <= {ENV_FLAGS_W{1'b0}};
      dec_valid_q     <= 1'b0;
      dec_chan_q      <= {ENV_CH_W{1'b0}};
      dec_data_q      <= {ENV_X_W{1'b0}};
      dec_flags_q     <= {ENV_FLAGS_W{1'b0}};
      dec_sat_pulse_q <= {ENV_NCH{1'b0}};
    end else begin
      dec_a_valid_q <= seq_fin_valid_q && dec_complete;
      dec_a_chan_q  <= seq_fin_chan_q;
      dec_a_sum_q   <= dec_new_sum;
      dec_a_shift_q <= seq_fin_shift_q;
      dec_a_flags_q <= {dec_new_first, dec_new_gap, dec_new_sat};
      dec_b_valid_q <= dec_a_valid_q;
      dec_b_chan_q  <= dec_a_chan_q;
      dec_b_rnd_q   <= {dec_a_sum_q[ENV_DSUM_W-1], dec_a_sum_q} + dec_half;
      dec_b_shift_q <= dec_a_shift_q;
      dec_b_flags_q <= dec_a_flags_q;
      dec_valid_q   <= dec_b_valid_q;
      dec_chan_q    <= dec_b_chan_q;
      if (dec_over) begin
        dec_data_q <= DEC_MAX[ENV_X_W-1:0];
      end else if (dec_under) begin
        dec_data_q <= DEC_MIN[ENV_X_W-1:0];
      end else begin
        dec_data_q <= dec_shifted[ENV_X_W-1:0];
      end
      dec_flags_q <= {
        dec_b_flags_q[ENV_FLAG_FIRST],
        dec_b_flags_q[ENV_FLAG_GAP],
        dec_b_flags_q[ENV_FLAG_SAT] || dec_over || dec_under
      };
      dec_sat_pulse_q <= (dec_fin_hit & {ENV_NCH{seq_fin_sat_q}}) | dec_clamp_hit;
    end
  end

endmodule
