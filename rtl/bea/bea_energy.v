// Band-energy alarm band sums of one source (band-energy alarm specification, sections 5.1
// and 10.4): two squares per cycle from byte products, the pair's share of each of the
// channel's eight bands, and 36-bit band sums delivered when the spectrum closes.
module bea_energy (
    input  wire          clk,
    input  wire          rst_n,
    // pair tokens
    input  wire          tok_valid,
    input  wire          tok_close,
    input  wire [   3:0] tok_idx,
    input  wire [  15:0] tok_x0,
    input  wire [  15:0] tok_x1,
    input  wire [   2:0] tok_chan,
    input  wire          tok_bad,
    input  wire          tok_ok,
    // BAND registers (LO and HI used)
    // verilator lint_off UNUSEDSIGNAL
    // the other BAND fields are for bea_avg and bea_level
    input  wire [2047:0] mem_band_cfg,
    // verilator lint_on UNUSEDSIGNAL
    // frame result of a processed spectrum, zero otherwise (the top ORs the two sources)
    output reg           en_res_valid_q,
    output reg  [   2:0] en_res_chan_q,
    output reg           en_res_bad_q,
    output reg  [ 287:0] en_res_energy_q,
    output reg  [  63:0] en_res_row_q
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "bea_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer EN_NB = BEA_NBAND;
  localparam integer EN_PP_W = 2 * BEA_BYTE_W;  // byte product

  // ---------------------------------------------------------------- stage registers
  // e1: magnitudes and band membership
  reg  [           BEA_MAG_W-1:0] en_mag0_e1_q;
  reg  [           BEA_MAG_W-1:0] en_mag1_e1_q;
  reg  [               EN_NB-1:0] en_in0_e1_q;
  reg  [               EN_NB-1:0] en_in1_e1_q;
  // e2: byte products (high x high, high x low, low x low) of both bins
  reg  [             EN_PP_W-1:0] en_hh0_e2_q;
  reg  [             EN_PP_W-1:0] en_hl0_e2_q;
  reg  [             EN_PP_W-1:0] en_ll0_e2_q;
  reg  [             EN_PP_W-1:0] en_hh1_e2_q;
  reg  [             EN_PP_W-1:0] en_hl1_e2_q;
  reg  [             EN_PP_W-1:0] en_ll1_e2_q;
  reg  [               EN_NB-1:0] en_in0_e2_q;
  reg  [               EN_NB-1:0] en_in1_e2_q;
  // e3: squares
  reg  [            BEA_SQ_W-1:0] en_sq0_e3_q;
  reg  [            BEA_SQ_W-1:0] en_sq1_e3_q;
  reg  [               EN_NB-1:0] en_in0_e3_q;
  reg  [               EN_NB-1:0] en_in1_e3_q;
  // e4: the pair's contribution to each band
  reg  [EN_NB*BEA_PAIR_SUM_W-1:0] en_part_e4_q;
  // e5: band sums
  reg  [       EN_NB*BEA_E_W-1:0] en_acc_q;
  // close, channel, bad and ok ride along e1 .. e4
  reg  [                     3:1] en_close_q;
  reg  [               EN_NB-1:0] en_close_e4_q;  // one copy per band, for its 36 sum flops
  reg  [          4*BEA_CH_W-1:0] en_chan_q;
  reg  [                     4:1] en_bad_q;
  reg  [                     3:1] en_ok_q;
  reg  [               EN_NB-1:0] en_use_e4_q;  // close of a processed spectrum, per band

  wire [           BEA_MAG_W-1:0] en_mag0;
  wire [           BEA_MAG_W-1:0] en_mag1;
  wire [           BEA_IDX_W-1:0] en_k0;
  wire [           BEA_IDX_W-1:0] en_k1;
  wire [               EN_NB-1:0] en_in0;
  wire [               EN_NB-1:0] en_in1;
  wire [            BEA_SQ_W-1:0] en_sq0;
  wire [            BEA_SQ_W-1:0] en_sq1;
  wire [EN_NB*BEA_PAIR_SUM_W-1:0] en_part;
  wire [       EN_NB*BEA_E_W-1:0] en_sum;

  // |X| fits 16 bits unsigned, 32768 included.
  assign en_mag0 = tok_x0[BEA_BIN_W-1] ? (~tok_x0 + 1'b1) : tok_x0;
  assign en_mag1 = tok_x1[BEA_BIN_W-1] ? (~tok_x1 + 1'b1) : tok_x1;
  assign en_k0   = {tok_idx, 1'b0};
  assign en_k1   = {tok_idx, 1'b1};

  genvar band;
  generate
    for (band = 0; band < EN_NB; band = band + 1) begin : g_band
      wire [BEA_IDX_W-1:0] en_lo;
      wire [BEA_IDX_W-1:0] en_hi;
      assign en_lo = mem_band_cfg[(tok_chan*EN_NB+band)*BEA_CFG_W+BEA_F_LO_LSB+:BEA_IDX_W];
      assign en_hi = mem_band_cfg[(tok_chan*EN_NB+band)*BEA_CFG_W+BEA_F_HI_LSB+:BEA_IDX_W];
      assign en_in0[band] = tok_valid && (en_lo <= en_k0) && (en_k0 <= en_hi);
      assign en_in1[band] = tok_valid && (en_lo <= en_k1) && (en_k1 <= en_hi);

      assign en_part[band*BEA_PAIR_SUM_W+:BEA_PAIR_SUM_W] =
          (en_in0_e3_q[band] ? {1'b0, en_sq0_e3_q} : {BEA_PAIR_SUM_W{1'b0}})
          + (en_in1_e3_q[band] ? {1'b0, en_sq1_e3_q} : {BEA_PAIR_SUM_W{1'b0}});

      assign en_sum[band*BEA_E_W+:BEA_E_W] = en_acc_q[band*BEA_E_W+:BEA_E_W]
          + {{BEA_E_W - BEA_PAIR_SUM_W{1'b0}}, en_part_e4_q[band*BEA_PAIR_SUM_W+:BEA_PAIR_SUM_W]};
    end
  endgenerate

  // |X|^2 = hh 2^16 + 2 hl 2^8 + ll, exact in 31 bits (at most 2^30; hh <= 2^14).
  assign en_sq0 = ({{BEA_SQ_W - EN_PP_W{1'b0}}, en_hh0_e2_q} << 16)
      + {{BEA_SQ_W - EN_PP_W - 9{1'b0}}, en_hl0_e2_q, 9'd0}
      + {{BEA_SQ_W - EN_PP_W{1'b0}}, en_ll0_e2_q};
  assign en_sq1 = ({{BEA_SQ_W - EN_PP_W{1'b0}}, en_hh1_e2_q} << 16)
      + {{BEA_SQ_W - EN_PP_W - 9{1'b0}}, en_hl1_e2_q, 9'd0}
      + {{BEA_SQ_W - EN_PP_W{1'b0}}, en_ll1_e2_q};

  // ---------------------------------------------------------------- e1 .. e4
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_mag0_e1_q <= {BEA_MAG_W{1'b0}};
      en_mag1_e1_q <= {BEA_MAG_W{1'b0}};
      en_in0_e1_q  <= {EN_NB{1'b0}};
      en_in1_e1_q  <= {EN_NB{1'b0}};
      en_hh0_e2_q  <= {EN_PP_W{1'b0}};
      en_hl0_e2_q  <= {EN_PP_W{1'b0}};
      en_ll0_e2_q  <= {EN_PP_W{1'b0}};
      en_hh1_e2_q  <= {EN_PP_W{1'b0}};
      en_hl1_e2_q  <= {EN_PP_W{1'b0}};
      en_ll1_e2_q  <= {EN_PP_W{1'b0}};
      en_in0_e2_q  <= {EN_NB{1'b0}};
      en_in1_e2_q  <= {EN_NB{1'b0}};
      en_sq0_e3_q  <= {BEA_SQ_W{1'b0}};
      en_sq1_e3_q  <= {BEA_SQ_W{1'b0}};
      en_in0_e3_q  <= {EN_NB{1'b0}};
      en_in1_e3_q  <= {EN_NB{1'b0}};
      en_part_e4_q <= {EN_NB * BEA_PAIR_SUM_W{1'b0}};
      en_close_q   <= 3'd0;
      en_chan_q    <= {4 * BEA_CH_W{1'b0}};
      en_bad_q     <= 4'd0;
      en_ok_q      <= 3'd0;
    end else begin
      en_mag0_e1_q <= en_mag0;
      en_mag1_e1_q <= en_mag1;
      en_in0_e1_q  <= en_in0;
      en_in1_e1_q  <= en_in1;
      en_hh0_e2_q  <= {8'd0, en_mag0_e1_q[15:8]} * {8'd0, en_mag0_e1_q[15:8]};
      en_hl0_e2_q  <= {8'd0, en_mag0_e1_q[15:8]} * {8'd0, en_mag0_e1_q[7:0]};
      en_ll0_e2_q  <= {8'd0, en_mag0_e1_q[7:0]} * {8'd0, en_mag0_e1_q[7:0]};
      en_hh1_e2_q  <= {8'd0, en_mag1_e1_q[15:8]} * {8'd0, en_mag1_e1_q[15:8]};
      en_hl1_e2_q  <= {8'd0, en_mag1_e1_q[15:8]} * {8'd0, en_mag1_e1_q[7:0]};
      en_ll1_e2_q  <= {8'd0, en_mag1_e1_q[7:0]} * {8'd0, en_mag1_e1_q[7:0]};
      en_in0_e2_q  <= en_in0_e1_q;
      en_in1_e2_q  <= en_in1_e1_q;
      en_sq0_e3_q  <= en_sq0;
      en_sq1_e3_q  <= en_sq1;
      en_in0_e3_q  <= en_in0_e2_q;
      en_in1_e3_q  <= en_in1_e2_q;
      en_part_e4_q <= en_part;
      en_close_q   <= {en_close_q[2:1], tok_close};
      en_chan_q    <= {en_chan_q[3*BEA_CH_W-1:0], tok_chan};
      en_bad_q     <= {en_bad_q[3:1], tok_bad};
      en_ok_q      <= {en_ok_q[2:1], tok_ok};
    end
  end

  // The close and its use are registered at e4 once per band, and the row selects once per
  // word: the copies are kept apart in synthesis (keep), since they have equal inputs and merged
  // they would be one flop with the loads of all the bands. The synthesis also reduces the equal
  // bits of a kept multi-bit register to one, so each copy is a one-bit always block.
  generate
    for (band = 0; band < EN_NB; band = band + 1) begin : g_close
      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          en_close_e4_q[band] <= 1'b0;
        end else begin
          en_close_e4_q[band] <= en_close_q[3];
        end
      end
      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          en_use_e4_q[band] <= 1'b0;
        end else begin
          en_use_e4_q[band] <= en_close_q[3] && en_ok_q[3];
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------- e5: band sums
  // The sums restart from zero after a close; a close delivers them with its own pair added.
  // The result registers hold zero except in the cycle after the close of a processed spectrum.
  generate
    for (band = 0; band < EN_NB; band = band + 1) begin : g_acc
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          en_acc_q[band*BEA_E_W+:BEA_E_W] <= {BEA_E_W{1'b0}};
          en_res_energy_q[band*BEA_E_W+:BEA_E_W] <= {BEA_E_W{1'b0}};
        end else begin
          en_acc_q[band*BEA_E_W+:BEA_E_W] <= en_close_e4_q[band] ? {BEA_E_W{1'b0}}
              : en_sum[band*BEA_E_W+:BEA_E_W];
          en_res_energy_q[band*BEA_E_W+:BEA_E_W] <= en_use_e4_q[band]
              ? en_sum[band*BEA_E_W+:BEA_E_W] : {BEA_E_W{1'b0}};
        end
      end
    end
  endgenerate

  // Row selects of the decision pipeline's reads, one copy per band: row r of band b at
  // r*8 + b, set for the spectrum's channel.
  genvar row;
  generate
    for (row = 0; row < BEA_NRAM_ROWS; row = row + 1) begin : g_row
      for (band = 0; band < EN_NB; band = band + 1) begin : g_word
        (* keep *)
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            en_res_row_q[row*EN_NB+band] <= 1'b0;
          end else begin
            en_res_row_q[row*EN_NB+band] <=
                en_use_e4_q[band] && (en_chan_q[3*BEA_CH_W+:BEA_CH_W] == row);
          end
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_res_valid_q <= 1'b0;
      en_res_chan_q  <= {BEA_CH_W{1'b0}};
      en_res_bad_q   <= 1'b0;
    end else begin
      en_res_valid_q <= en_use_e4_q[0];
      en_res_chan_q  <= en_use_e4_q[0] ? en_chan_q[3*BEA_CH_W+:BEA_CH_W] : {BEA_CH_W{1'b0}};
      en_res_bad_q   <= en_use_e4_q[0] && en_bad_q[4];
    end
  end

endmodule
