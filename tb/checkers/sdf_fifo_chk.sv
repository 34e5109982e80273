// Output FIFO checker, bound to sdf_fifo (sigma-delta front end specification, sections 8 and
// 10.10): level <= 16 and it moves by accepted writes minus handshakes; the samples offered at
// one edge enter in channel order, the i-th kept while level + i < 16, a dropped one with one
// fifo_drop_q pulse of its channel, never silently, and only then; samples leave in order with
// their payload and the GAP flag of an earlier drop.
module sdf_fifo_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [  7:0] comb_valid_q,
    input logic [127:0] comb_data_q,
    input logic [  7:0] comb_sat_q,
    input logic [  7:0] comb_first_q,
    input logic         sdf_out_valid,
    input logic         sdf_out_ready,
    input logic [ 15:0] sdf_out_data,
    input logic [  2:0] sdf_out_chan,
    input logic [  2:0] sdf_out_flags,
    input logic [  7:0] fifo_drop_q,
    input logic [  4:0] fifo_level_q
);
  localparam integer DEPTH = 16;

  logic pop;
  assign pop = sdf_out_valid && sdf_out_ready;

  // reference queue of the accepted words, GAP from the drops seen
  logic [21:0] chk_word_q[0:DEPTH-1];
  logic [3:0] chk_wr_q;
  logic [3:0] chk_rd_q;
  logic [4:0] chk_count_q;
  logic [7:0] chk_gap_q;
  logic [7:0] chk_drop_exp_q;  // the drop pulses this edge's offers give
  logic [7:0] drop_now;
  integer chk_multi_q;  // edges with more than one sample offered
  integer chk_drops_q;

  always_comb begin
    integer rank;
    drop_now = 8'd0;
    rank = 0;
    for (int c = 0; c < 8; c++) begin
      if (comb_valid_q[c]) begin
        if (int'(fifo_level_q) + rank >= DEPTH) drop_now[c] = 1'b1;
        rank++;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_wr_q <= 4'd0;
      chk_rd_q <= 4'd0;
      chk_count_q <= 5'd0;
      chk_gap_q <= 8'd0;
      chk_drop_exp_q <= 8'd0;
    end else begin
      logic [3:0] wr;
      logic [4:0] kept;
      logic [7:0] gap;
      wr   = chk_wr_q;
      kept = 5'd0;
      gap  = chk_gap_q;
      for (int c = 0; c < 8; c++) begin
        if (comb_valid_q[c] && !drop_now[c]) begin
          chk_word_q[wr] <= {comb_first_q[c], gap[c], comb_sat_q[c], 3'(c), comb_data_q[16*c+:16]};
          wr = wr + 4'd1;
          kept = kept + 5'd1;
          gap[c] = 1'b0;
        end else if (comb_valid_q[c]) begin
          gap[c] = 1'b1;
        end
      end
      chk_wr_q <= wr;
      chk_gap_q <= gap;
      chk_drop_exp_q <= drop_now;
      if (pop) chk_rd_q <= chk_rd_q + 4'd1;
      chk_count_q <= chk_count_q + kept - {4'd0, pop};
    end
  end

  initial begin
    chk_multi_q = 0;
    chk_drops_q = 0;
  end
  always @(posedge clk) begin
    if (rst_n && $countones(comb_valid_q) > 1) chk_multi_q = chk_multi_q + 1;
    if (rst_n) chk_drops_q = chk_drops_q + $countones(drop_now);
  end

  a_level_max :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_level_q <= DEPTH)
  else $error("sdf_fifo_chk: level %0d", fifo_level_q);

  a_level_counts :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_level_q == chk_count_q)
  else $error("sdf_fifo_chk: level %0d, writes minus handshakes %0d", fifo_level_q, chk_count_q);

  a_drop_pulses :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_drop_q == chk_drop_exp_q)
  else
    $error(
        "sdf_fifo_chk: drop pulses %b, the samples offered at full give %b",
        fifo_drop_q,
        chk_drop_exp_q
    );

  a_valid_holds_samples :
  assert property (@(posedge clk) disable iff (!rst_n) sdf_out_valid |-> chk_count_q != 0)
  else $error("sdf_fifo_chk: valid with no sample held");

  a_head_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      sdf_out_valid |-> {sdf_out_flags, sdf_out_chan, sdf_out_data} == chk_word_q[chk_rd_q])
  else
    $error(
        "sdf_fifo_chk: head %h, written in order %h",
        {
          sdf_out_flags, sdf_out_chan, sdf_out_data
        },
        chk_word_q[chk_rd_q]
    );
endmodule
