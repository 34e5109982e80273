// Concurrent-SVA twins of the sdf_fifo formal properties (formal/sdf_fifo_props.sv, F1..F5):
// up to eight samples offered at an edge, the i-th kept while level + i < 16. The watched
// sample is picked at random among the writes and picked anew once it has left.
// Bound to sdf_fifo; fsva_hits counts non-vacuous evaluations, fsva_watched the watched samples.
module sdf_fifo_formal_sva (
    input logic         clk,
    input logic         rst_n,
    input logic [  7:0] comb_valid_q,
    input logic [127:0] comb_data_q,
    input logic [  7:0] comb_sat_q,
    input logic [  7:0] comb_first_q,
    input logic         sdf_out_ready,
    input logic         sdf_out_valid,
    input logic [ 15:0] sdf_out_data,
    input logic [  2:0] sdf_out_chan,
    input logic [  2:0] sdf_out_flags,
    input logic [  7:0] fifo_drop_q,
    input logic [  4:0] fifo_level_q
);
  localparam [4:0] DEPTH = 5'd16;

  // ------------------------------------------------------------ reference model (section 8)
  logic [ 4:0] ref_count_q;
  logic [ 7:0] ref_gap_q;
  logic [ 7:0] kept;
  logic [23:0] rank;
  logic [ 4:0] n_kept;
  logic        pop;
  logic [21:0] head_word;
  logic        watch;
  logic [ 2:0] watch_ch;
  logic [21:0] wch_offer;
  logic        wch_on_q;
  logic [21:0] wch_word_q;
  logic [ 4:0] wch_ahead_q;
  logic [ 7:0] drops;

  always_comb begin
    logic [3:0] count;
    count  = 4'd0;
    n_kept = 5'd0;
    for (int c = 0; c < 8; c++) begin
      rank[3*c+:3] = count[2:0];
      kept[c] = comb_valid_q[c] && ({1'b0, ref_count_q} + {2'b0, count} < 6'd16);
      if (comb_valid_q[c]) count = count + 4'd1;
      if (kept[c]) n_kept = n_kept + 5'd1;
    end
  end
  assign drops = comb_valid_q & ~kept;
  assign pop = sdf_out_valid && sdf_out_ready;
  assign wch_offer = {
    comb_first_q[watch_ch],
    ref_gap_q[watch_ch],
    comb_sat_q[watch_ch],
    watch_ch,
    comb_data_q[16*watch_ch+:16]
  };
  assign head_word = {sdf_out_flags, sdf_out_chan, sdf_out_data};

  always_ff @(posedge clk) begin
    watch <= ($urandom_range(3) == 0);
    watch_ch <= 3'($urandom_range(7));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_count_q <= 5'd0;
      ref_gap_q   <= 8'd0;
      wch_on_q    <= 1'b0;
      wch_word_q  <= 22'd0;
      wch_ahead_q <= 5'd0;
    end else begin
      ref_count_q <= ref_count_q + n_kept - {4'd0, pop};
      ref_gap_q   <= (ref_gap_q & ~comb_valid_q) | drops;
      if (kept[watch_ch] && watch && !wch_on_q) begin
        wch_on_q    <= 1'b1;
        wch_word_q  <= wch_offer;
        wch_ahead_q <= ref_count_q - {4'd0, pop} + {2'd0, rank[3*watch_ch+:3]};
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
  // F3 A sample not kept raises the one-cycle drop pulse of its channel, and only then.
  a_drop :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> fifo_drop_q == $past(drops))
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
  int unsigned fsva_multi = 0;  // edges with two or more samples kept
  always_ff @(posedge clk) begin
    if (rst_n) begin
      fsva_hits <= fsva_hits + 32'd1 + 32'($countones(
          comb_valid_q
      )) + 32'(sdf_out_valid && !sdf_out_ready);
      if (wch_on_q && (wch_ahead_q == 5'd0) && pop) fsva_watched <= fsva_watched + 32'd1;
      fsva_drops <= fsva_drops + 32'($countones(drops));
      if (n_kept > 5'd1) fsva_multi <= fsva_multi + 32'd1;
    end
  end

endmodule
