// Band-energy alarm AXI4 write tap (band-energy alarm specification, sections 4.4 and 10.3):
// observes AW, W and B without driving them, tracks one burst, maps its slot to a channel,
// turns each W beat into a token of two bins and closes the burst at its B response, or without
// a result when the next AW finds it still waiting for a B that will never come.
module bea_axitap (
    input  wire        clk,
    input  wire        rst_n,
    // engine write channels, observed
    input  wire [31:0] tap_awaddr,
    input  wire [ 7:0] tap_awlen,
    input  wire [ 2:0] tap_awsize,
    input  wire [ 1:0] tap_awburst,
    input  wire [ 3:0] tap_awid,
    input  wire        tap_awvalid,
    input  wire        tap_awready,
    input  wire [31:0] tap_wdata,
    input  wire [ 3:0] tap_wstrb,
    input  wire        tap_wlast,
    input  wire        tap_wvalid,
    input  wire        tap_wready,
    input  wire [ 1:0] tap_bresp,
    input  wire [ 3:0] tap_bid,
    input  wire        tap_bvalid,
    input  wire        tap_bready,
    // settings
    input  wire [ 7:0] regs_en,
    input  wire [ 7:0] regs_src,
    input  wire        regs_tap_en,
    input  wire [25:0] regs_tap_base,
    input  wire [25:0] regs_tap_stride,
    input  wire [ 3:0] regs_tap_chans,
    // B handshake, to bea_in
    output wire        tap_b_hs,
    // pair tokens
    output reg         tap_tok_valid_q,
    output reg         tap_tok_close_q,
    output reg  [ 3:0] tap_tok_idx_q,
    output reg  [15:0] tap_tok_x0_q,
    output reg  [15:0] tap_tok_x1_q,
    output reg  [ 2:0] tap_tok_chan_q,
    output reg         tap_tok_bad_q,
    output reg         tap_tok_ok_q,
    // counted events
    output reg         tap_outside_q,
    output reg         tap_overlap_q,
    output reg         tap_stray_q
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "bea_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer TAP_BEAT_W = BEA_PAIR_W + 1;  // beats 0..16, saturating at 16
  localparam [TAP_BEAT_W-1:0] TAP_BEAT_LAST = BEA_BEATS[TAP_BEAT_W-1:0] - 1'b1;  // 15
  localparam [TAP_BEAT_W-1:0] TAP_BEAT_FULL = BEA_BEATS[TAP_BEAT_W-1:0];  // 16

  // ---------------------------------------------------------------- state
  reg  [BEA_SLOT_W*BEA_NCH-1:0] tap_slot_q;  // slot start of channel c, address 31:6
  reg                           tap_aw_pend_q;  // the AWVALID in view has opened
  reg                           tap_out_q;  // a burst opened and not answered
  reg                           tap_trk_q;  // a tracked burst waits for its B
  reg                           tap_wopen_q;  // it takes W beats (before WLAST and B)
  reg                           tap_use_q;  // it is in a slot: its beats are summed
  reg  [          BEA_CH_W-1:0] tap_chan_q;
  reg                           tap_bad_q;
  reg                           tap_ok_q;
  reg  [        TAP_BEAT_W-1:0] tap_beat_q;  // beats taken so far
  // beat and close of the first stage (the handshake edge)
  reg                           tap_beat_val_q;
  reg  [        BEA_PAIR_W-1:0] tap_beat_idx_q;
  reg  [        BEA_AXI_DW-1:0] tap_beat_data_q;
  reg                           tap_close_q;
  reg                           tap_close_bad_q;
  reg                           tap_close_ok_q;
  reg  [          BEA_CH_W-1:0] tap_close_chan_q;  // the channel at the close's edge

  // ---------------------------------------------------------------- decode
  wire                          tap_w_hs;
  wire                          tap_open;
  wire                          tap_answer;
  wire                          tap_stray;
  wire                          tap_overlap;
  wire                          tap_trk_open;
  wire                          tap_trk_ovl;
  wire                          tap_abandon;
  wire [           BEA_NCH-1:0] tap_hit;
  wire                          tap_dec_in_slot;
  reg  [          BEA_CH_W-1:0] tap_dec_chan;
  wire                          tap_dec_bad;
  wire [          BEA_CH_W-1:0] tap_cur_chan;
  wire                          tap_cur_use;
  wire                          tap_ok_cycle;
  wire                          tap_ok_span;
  wire                          tap_take;
  wire [        TAP_BEAT_W-1:0] tap_beat_num;
  wire                          tap_beat_bad;
  wire                          tap_b_close;
  wire                          tap_bad_now;

  assign tap_b_hs = tap_bvalid && tap_bready;
  assign tap_w_hs = tap_wvalid && tap_wready;

  // A burst opens in the first cycle of its AWVALID and stays outstanding until a B answers it;
  // "outstanding" is taken before the cycle, so a B with none outstanding is stray. The engine
  // keeps at most one burst outstanding, so an open while one is outstanding (an overlap) means
  // that burst's B will never come (its drain was cut): the overlap abandons it and is tracked
  // in its place, so a lost B costs that burst and the overlap, not every later one. Only an
  // overlap opening in the cycle of the outstanding burst's B is not tracked: that B closes the
  // old burst.
  assign tap_open = tap_awvalid && !tap_aw_pend_q;
  assign tap_answer = tap_b_hs && tap_out_q;
  assign tap_stray = tap_b_hs && !tap_out_q;
  assign tap_overlap = tap_open && tap_out_q;
  assign tap_trk_open = tap_open && !tap_answer;
  assign tap_trk_ovl = tap_trk_open && tap_out_q;
  // An abandoned tracked burst closes with ok = 0: its partial sums are cleared, no result.
  assign tap_abandon = tap_trk_ovl && tap_trk_q;

  // Slot to channel: the lowest channel below TAP_CHANS whose slot holds the address.
  genvar ch;
  generate
    for (ch = 0; ch < BEA_NCH; ch = ch + 1) begin : g_slot
      localparam [BEA_CH_W-1:0] TAP_CH_K = ch;
      localparam [BEA_CHANS_W-1:0] TAP_CH_N = ch;
      // c * stride as shifted copies of the stride for the set bits of the constant c
      wire [BEA_SLOT_W-1:0] tap_stride_k;
      assign tap_stride_k = (TAP_CH_K[0] ? regs_tap_stride : {BEA_SLOT_W{1'b0}})
          + (TAP_CH_K[1] ? {regs_tap_stride[BEA_SLOT_W-2:0], 1'b0} : {BEA_SLOT_W{1'b0}})
          + (TAP_CH_K[2] ? {regs_tap_stride[BEA_SLOT_W-3:0], 2'b0} : {BEA_SLOT_W{1'b0}});
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tap_slot_q[ch*BEA_SLOT_W+:BEA_SLOT_W] <= {BEA_SLOT_W{1'b0}};
        end else begin
          tap_slot_q[ch*BEA_SLOT_W+:BEA_SLOT_W] <= regs_tap_base + tap_stride_k;
        end
      end
      assign tap_hit[ch] = (regs_tap_chans > TAP_CH_N)
          && (tap_awaddr[BEA_AXI_AW-1:BEA_SLOT_LSB] == tap_slot_q[ch*BEA_SLOT_W+:BEA_SLOT_W]);
    end
  endgenerate

  assign tap_dec_in_slot = |tap_hit;

  integer idx;
  always @(*) begin
    tap_dec_chan = {BEA_CH_W{1'b0}};
    for (idx = BEA_NCH - 1; idx >= 0; idx = idx - 1) begin
      if (tap_hit[idx]) begin
        tap_dec_chan = idx[BEA_CH_W-1:0];
      end
    end
  end

  assign tap_dec_bad = (tap_awaddr[BEA_SLOT_LSB-1:0] != {BEA_SLOT_LSB{1'b0}})
      || (tap_awlen != BEA_AXI_LEN) || (tap_awsize != BEA_AXI_SIZE_4B)
      || (tap_awburst != BEA_AXI_BURST_INCR) || (tap_awid != BEA_AXI_ID);

  // In the opening cycle the burst's channel and slot come straight from the decode.
  assign tap_cur_chan = tap_trk_open ? tap_dec_chan : tap_chan_q;
  assign tap_cur_use = tap_trk_open ? tap_dec_in_slot : tap_use_q;
  assign tap_ok_cycle = regs_tap_en && regs_en[tap_cur_chan]
      && (regs_src[tap_cur_chan] == BEA_SRC_TAP);
  assign tap_ok_span = (tap_trk_open || tap_ok_q) && tap_ok_cycle;

  // W beats go to the tracked burst from its opening cycle until its WLAST or its B.
  assign tap_take = tap_w_hs && (tap_trk_open || tap_wopen_q);
  assign tap_beat_num = tap_trk_open ? {TAP_BEAT_W{1'b0}} : tap_beat_q;
  assign tap_beat_bad = tap_take && ((tap_wstrb != BEA_AXI_STRB_ALL)
      || (tap_wlast != (tap_beat_num == TAP_BEAT_LAST)));

  // The tracked burst's B: bad unless OKAY and ID 0, and unless WLAST was taken before it.
  assign tap_b_close = tap_answer && tap_trk_q;
  assign tap_bad_now = tap_bad_q || tap_beat_bad || tap_wopen_q
      || (tap_bresp != BEA_AXI_RESP_OKAY) || (tap_bid != BEA_AXI_ID);

  // ---------------------------------------------------------------- burst bookkeeping
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_aw_pend_q <= 1'b0;
      tap_out_q     <= 1'b0;
    end else begin
      tap_aw_pend_q <= tap_awvalid && !tap_awready;
      // an open in the cycle of an answer leaves the new burst outstanding
      if (tap_open) begin
        tap_out_q <= 1'b1;
      end else if (tap_answer) begin
        tap_out_q <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_trk_q   <= 1'b0;
      tap_wopen_q <= 1'b0;
      tap_use_q   <= 1'b0;
      tap_chan_q  <= {BEA_CH_W{1'b0}};
      tap_bad_q   <= 1'b0;
      tap_ok_q    <= 1'b0;
      tap_beat_q  <= {TAP_BEAT_W{1'b0}};
    end else begin
      if (tap_trk_open) begin
        tap_trk_q  <= 1'b1;
        tap_use_q  <= tap_dec_in_slot;
        tap_chan_q <= tap_dec_chan;
      end else if (tap_b_close) begin
        tap_trk_q <= 1'b0;
      end
      if (tap_trk_open) begin
        tap_wopen_q <= !(tap_take && tap_wlast);
      end else if (tap_b_close || (tap_take && tap_wlast)) begin
        tap_wopen_q <= 1'b0;
      end
      // A tracked overlap is bad: the W beats that follow may be the abandoned burst's (a master
      // that issues a second AW before its B sends W beats in AW order), not its own.
      if (tap_trk_open) begin
        tap_bad_q <= tap_dec_bad || tap_beat_bad || tap_trk_ovl;
      end else if (tap_beat_bad) begin
        tap_bad_q <= 1'b1;
      end
      if (tap_trk_open || tap_trk_q) begin
        tap_ok_q <= tap_ok_span;
      end
      if (tap_take && (tap_beat_num != TAP_BEAT_FULL)) begin
        tap_beat_q <= tap_beat_num + 1'b1;
      end else if (tap_trk_open) begin
        tap_beat_q <= {TAP_BEAT_W{1'b0}};
      end
    end
  end

  // ---------------------------------------------------------------- first stage: handshake edge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_beat_val_q   <= 1'b0;
      tap_beat_idx_q   <= {BEA_PAIR_W{1'b0}};
      tap_beat_data_q  <= {BEA_AXI_DW{1'b0}};
      tap_close_q      <= 1'b0;
      tap_close_bad_q  <= 1'b0;
      tap_close_ok_q   <= 1'b0;
      tap_close_chan_q <= {BEA_CH_W{1'b0}};
      tap_outside_q    <= 1'b0;
      tap_overlap_q    <= 1'b0;
      tap_stray_q      <= 1'b0;
    end else begin
      tap_beat_val_q   <= tap_take && tap_cur_use && (tap_beat_num != TAP_BEAT_FULL);
      tap_beat_idx_q   <= tap_beat_num[BEA_PAIR_W-1:0];
      tap_beat_data_q  <= tap_wdata;
      tap_close_q      <= (tap_b_close || tap_abandon) && tap_use_q;
      // an abandoned burst had no B: only the rules of its opening and beats apply
      tap_close_bad_q  <= tap_abandon ? tap_bad_q : tap_bad_now;
      tap_close_ok_q   <= tap_ok_span && !tap_abandon;
      tap_close_chan_q <= tap_chan_q;
      tap_outside_q    <= tap_trk_open && !tap_dec_in_slot && regs_tap_en;
      tap_overlap_q    <= tap_overlap && regs_tap_en;
      tap_stray_q      <= tap_stray && regs_tap_en;
    end
  end

  // ---------------------------------------------------------------- tokens: one edge later, with
  // the channel registered at the opening edge; a close takes the channel held at its own edge,
  // since an abandoning open replaces tap_chan_q at that edge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_tok_valid_q <= 1'b0;
      tap_tok_close_q <= 1'b0;
      tap_tok_idx_q   <= {BEA_PAIR_W{1'b0}};
      tap_tok_x0_q    <= {BEA_BIN_W{1'b0}};
      tap_tok_x1_q    <= {BEA_BIN_W{1'b0}};
      tap_tok_chan_q  <= {BEA_CH_W{1'b0}};
      tap_tok_bad_q   <= 1'b0;
      tap_tok_ok_q    <= 1'b0;
    end else begin
      tap_tok_valid_q <= tap_beat_val_q;
      tap_tok_close_q <= tap_close_q;
      tap_tok_idx_q   <= tap_beat_idx_q;
      tap_tok_x0_q    <= tap_beat_data_q[BEA_BIN_W-1:0];
      tap_tok_x1_q    <= tap_beat_data_q[BEA_AXI_DW-1:BEA_BIN_W];
      tap_tok_chan_q  <= tap_close_q ? tap_close_chan_q : tap_chan_q;
      tap_tok_bad_q   <= tap_close_bad_q;
      tap_tok_ok_q    <= tap_close_ok_q;
    end
  end

endmodule
