// Concurrent-SVA twins of the sdf_fifo formal properties (formal/sdf_fifo_props.sv, F1..F5).
// The watched sample is picked at random among the writes and picked anew once it has left.
// Bound to sdf_fifo; fsva_hits counts non-vacuous evaluations, fsva_watched the watched samples.
module sdf_fifo_formal_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        comb_valid_q,
    input logic [ 2:0] comb_chan_q,
    input logic [15:0] comb_data_q,
    input logic        comb_sat_q,
    input logic        comb_first_q,
    input logic        sdf_out_ready,
    input logic        sdf_out_valid,
    input logic [15:0] sdf_out_data,
    input logic [ 2:0] sdf_out_chan,
    input logic [ 2:0] sdf_out_flags,
    input logic [ 7:0] fifo_drop_q,
    input logic [ 4:0] fifo_level_q
);
  localparam [4:0] DEPTH = 5'd16;

  // ------------------------------------------------------------ reference model (section 8)
  logic [ 4:0] ref_count_q;
  logic [ 7:0] ref_gap_q;
  logic        ref_full;
  logic        offer;
  logic        accept;
  logic        pop;
  logic [21:0] offer_word;
  logic [21:0] head_word;
  logic        watch;
  logic        wch_on_q;
  logic [21:0] wch_word_q;
  logic [ 4:0] wch_ahead_q;

  assign ref_full = (ref_count_q == DEPTH);
  assign offer = comb_valid_q;
  assign accept = offer && !ref_full;
  assign pop = sdf_out_valid && sdf_out_ready;
  assign offer_word = {comb_first_q, ref_gap_q[comb_chan_q], comb_sat_q, comb_chan_q, comb_data_q};
  assign head_word = {sdf_out_flags, sdf_out_chan, sdf_out_data};

  always_ff @(posedge clk) watch <= ($urandom_range(3) == 0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_count_q <= 5'd0;
      ref_gap_q   <= 8'd0;
      wch_on_q    <= 1'b0;
      wch_word_q  <= 22'd0;
      wch_ahead_q <= 5'd0;
    end else begin
      ref_count_q <= ref_count_q + {4'd0, accept} - {4'd0, pop};
      if (offer) begin
        ref_gap_q[comb_chan_q] <= ref_full;
      end
      if (accept && watch && !wch_on_q) begin
        wch_on_q    <= 1'b1;
        wch_word_q  <= offer_word;
        wch_ahead_q <= ref_count_q - {4'd0, pop};
      end else if (wch_on_q && pop) begin
        if (wch_ahead_q == 5'd0) begin
          wch_on_q <= 1'b0;
        end else begin
          wch_ahead_q <= wch_ahead_q - 5'd1;
        end
      end
    end
  end

  // ------------------------------------------------------------ properties
  // F1 The level counts the samples written and not yet taken, never above 16.
  a_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fifo_level_q == ref_count_q) && (ref_count_q <= DEPTH))
  else $fatal(1, "sdf_fifo: level %0d, model %0d", fifo_level_q, ref_count_q);
  // F2 A sample is presented whenever one is held.
  a_valid :
  assert property (@(posedge clk) disable iff (!rst_n) sdf_out_valid == (ref_count_q != 5'd0))
  else $fatal(1, "sdf_fifo: valid %0b with %0d held", sdf_out_valid, ref_count_q);
  // F3 A sample offered at full raises the one-cycle drop pulse of its channel, and only then.
  a_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      (offer && ref_full |=> fifo_drop_q == (8'd1 << $past(
      comb_chan_q
  ))) and(!(offer && ref_full) |=> fifo_drop_q == 8'd0))
  else $fatal(1, "sdf_fifo: drop pulse %b", fifo_drop_q);
  // F4 Valid and payload hold while the sink is not ready.
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sdf_out_valid && !sdf_out_ready |=> sdf_out_valid && $stable(
      head_word
  ))
  else $fatal(1, "sdf_fifo: head changed while not taken");
  // F5 The watched sample reaches the head intact once the samples before it have left.
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      wch_on_q && (wch_ahead_q == 5'd0) |-> sdf_out_valid && (head_word == wch_word_q))
  else $fatal(1, "sdf_fifo: head %h, watched sample %h", head_word, wch_word_q);

  // ------------------------------------------------------------ non-vacuous evaluations
  int unsigned fsva_hits = 0;
  int unsigned fsva_watched = 0;
  int unsigned fsva_drops = 0;
  always_ff @(posedge clk) begin
    if (rst_n) begin
      fsva_hits <= fsva_hits + 32'd1 + 32'(offer) + 32'(sdf_out_valid && !sdf_out_ready);
      if (wch_on_q && (wch_ahead_q == 5'd0) && pop) fsva_watched <= fsva_watched + 32'd1;
      if (offer && ref_full) fsva_drops <= fsva_drops + 32'd1;
    end
  end

endmodule
