// Output FIFO checker, bound to sdf_fifo (sigma-delta front end specification, sections 8 and
// 10.8): level <= 16 and it moves by accepted writes minus handshakes; a sample offered while
// 16 are held is dropped with one fifo_drop_q pulse of its channel, never silently, and only
// then; samples leave in order with their payload and the GAP flag of an earlier drop.
module sdf_fifo_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        comb_valid_q,
    input logic [ 2:0] comb_chan_q,
    input logic [15:0] comb_data_q,
    input logic        comb_sat_q,
    input logic        comb_first_q,
    input logic        sdf_out_valid,
    input logic        sdf_out_ready,
    input logic [15:0] sdf_out_data,
    input logic [ 2:0] sdf_out_chan,
    input logic [ 2:0] sdf_out_flags,
    input logic [ 7:0] fifo_drop_q,
    input logic [ 4:0] fifo_level_q
);
  localparam integer DEPTH = 16;

  logic full;
  logic offer;
  logic accept;
  logic pop;
  assign full   = fifo_level_q == DEPTH;
  assign offer  = comb_valid_q;
  assign accept = offer && !full;
  assign pop    = sdf_out_valid && sdf_out_ready;

  // reference queue of the accepted words, GAP from the drops seen
  logic [21:0] chk_word_q[0:DEPTH-1];
  logic [3:0] chk_wr_q;
  logic [3:0] chk_rd_q;
  logic [4:0] chk_count_q;
  logic [7:0] chk_gap_q;
  logic [21:0] offered_word;
  assign offered_word = {
    comb_first_q, chk_gap_q[comb_chan_q], comb_sat_q, comb_chan_q, comb_data_q
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_wr_q <= 4'd0;
      chk_rd_q <= 4'd0;
      chk_count_q <= 5'd0;
      chk_gap_q <= 8'd0;
    end else begin
      if (accept) begin
        chk_word_q[chk_wr_q] <= offered_word;
        chk_wr_q <= chk_wr_q + 4'd1;
        chk_gap_q[comb_chan_q] <= 1'b0;
      end else if (offer) begin
        chk_gap_q[comb_chan_q] <= 1'b1;
      end
      if (pop) chk_rd_q <= chk_rd_q + 4'd1;
      chk_count_q <= chk_count_q + {4'd0, accept} - {4'd0, pop};
    end
  end

  a_level_max :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_level_q <= DEPTH)
  else $error("sdf_fifo_chk: level %0d", fifo_level_q);

  a_level_counts :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_level_q == chk_count_q)
  else $error("sdf_fifo_chk: level %0d, writes minus handshakes %0d", fifo_level_q, chk_count_q);

  a_drop_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) offer && full |=>
      fifo_drop_q == (8'd1 << $past(
      comb_chan_q
  )))
  else $error("sdf_fifo_chk: sample offered at full without its drop pulse");

  a_drop_only_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) !(offer && full) |=> fifo_drop_q == 8'd0)
  else $error("sdf_fifo_chk: drop pulse %b without a sample offered at full", fifo_drop_q);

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
