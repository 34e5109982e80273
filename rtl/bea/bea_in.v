// Band-energy alarm bin-stream input (band-energy alarm specification, sections 4.2, 4.3 and
// 10.2): handshake, framing rules and protocol errors, bin pairs as tokens for bea_energy.
module bea_in (
    input  wire        clk,
    input  wire        rst_n,
    // bin stream
    input  wire        bea_in_valid,
    output wire        bea_in_ready,
    input  wire [15:0] bea_in_bin,
    input  wire [ 4:0] bea_in_index,
    input  wire [ 2:0] bea_in_chan,
    input  wire        bea_in_last,
    input  wire        bea_in_bad,
    // tap B handshake: the stream pauses in the next cycle
    input  wire        tap_b_hs,
    // settings
    input  wire [ 7:0] regs_en,
    input  wire [ 7:0] regs_src,
    // pair tokens
    output reg         in_tok_valid_q,
    output reg         in_tok_close_q,
    output reg  [ 3:0] in_tok_idx_q,
    output reg  [15:0] in_tok_x0_q,
    output reg  [15:0] in_tok_x1_q,
    output reg  [ 2:0] in_tok_chan_q,
    output reg         in_tok_bad_q,
    output reg         in_tok_ok_q,
    output reg         in_seq_err_q
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "bea_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam [BEA_POS_W-1:0] IN_POS_ZERO = {BEA_POS_W{1'b0}};
  localparam [BEA_POS_W-1:0] IN_POS_LAST = BEA_NBINS[BEA_POS_W-1:0] - 1'b1;  // 31
  localparam [BEA_POS_W-1:0] IN_POS_FULL = BEA_NBINS[BEA_POS_W-1:0];  // 32: "32 or more"

  reg                  in_ready_q;
  reg  [BEA_POS_W-1:0] in_pos_q;  // position of the next bin, 0..32 (saturating)
  reg  [ BEA_CH_W-1:0] in_chan_q;  // channel of the spectrum in progress
  reg                  in_bad_q;  // a bad flag or protocol error so far
  reg                  in_ok_q;  // EN and SRC held in every cycle of the span so far
  reg  [BEA_BIN_W-1:0] in_held_q;  // bin at the last even position

  wire                 in_hs;
  wire                 in_first;
  wire                 in_over;
  wire [ BEA_CH_W-1:0] in_frame_chan;
  wire                 in_ok_cycle;
  wire                 in_ok_span;
  wire                 in_err;
  wire                 in_bad_span;
  wire                 in_pair;

  assign in_hs = bea_in_valid && in_ready_q;
  assign in_first = (in_pos_q == IN_POS_ZERO);
  assign in_over = (in_pos_q == IN_POS_FULL);
  assign in_frame_chan = in_first ? bea_in_chan : in_chan_q;

  // The span runs from the first bin's cycle through the last bin's (section 4.1).
  assign in_ok_cycle = regs_en[in_frame_chan] && (regs_src[in_frame_chan] == BEA_SRC_IN);
  assign in_ok_span = (in_first || in_ok_q) && in_ok_cycle;

  assign in_err = in_over || (bea_in_index != in_pos_q[BEA_IDX_W-1:0])
      || (bea_in_last && (in_pos_q != IN_POS_LAST)) || (!in_first && (bea_in_chan != in_chan_q));
  assign in_bad_span = (!in_first && in_bad_q) || bea_in_bad || in_err;

  // A pair leaves with the bin at an odd position, or with the last bin (early last: bad).
  assign in_pair = in_hs && !in_over && (in_pos_q[0] || bea_in_last);

  // The stream pauses in the cycle after a tap B handshake, the only cycle in which its
  // spectrum could reach the shared decision pipeline together with the tap's (section 7).
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_ready_q <= 1'b0;
    end else begin
      in_ready_q <= !tap_b_hs;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_pos_q  <= IN_POS_ZERO;
      in_chan_q <= {BEA_CH_W{1'b0}};
      in_bad_q  <= 1'b0;
      in_ok_q   <= 1'b0;
      in_held_q <= {BEA_BIN_W{1'b0}};
    end else if (in_hs) begin
      if (bea_in_last) begin
        in_pos_q <= IN_POS_ZERO;
      end else if (!in_over) begin
        in_pos_q <= in_pos_q + 1'b1;
      end
      in_chan_q <= in_frame_chan;
      in_bad_q  <= in_bad_span;
      in_ok_q   <= in_ok_span;
      if (!in_pos_q[0]) begin
        in_held_q <= bea_in_bin;
      end
    end else if (!in_first) begin
      in_ok_q <= in_ok_span;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_tok_valid_q <= 1'b0;
      in_tok_close_q <= 1'b0;
      in_tok_idx_q   <= {BEA_PAIR_W{1'b0}};
      in_tok_x0_q    <= {BEA_BIN_W{1'b0}};
      in_tok_x1_q    <= {BEA_BIN_W{1'b0}};
      in_tok_chan_q  <= {BEA_CH_W{1'b0}};
      in_tok_bad_q   <= 1'b0;
      in_tok_ok_q    <= 1'b0;
      in_seq_err_q   <= 1'b0;
    end else begin
      in_tok_valid_q <= in_pair;
      in_tok_close_q <= in_hs && bea_in_last;
      in_tok_idx_q   <= in_pos_q[BEA_IDX_W-1:1];
      in_tok_x0_q    <= in_held_q;
      in_tok_x1_q    <= bea_in_bin;
      in_tok_chan_q  <= in_frame_chan;
      in_tok_bad_q   <= in_bad_span;
      in_tok_ok_q    <= in_ok_span;
      in_seq_err_q   <= in_hs && in_err;
    end
  end

  assign bea_in_ready = in_ready_q;

endmodule
