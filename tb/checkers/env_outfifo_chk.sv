// Envelope demodulator bound checker of env_out (envelope demodulator specification, section
// 10): level 0..8, valid exactly when an output is held, an output offered at 8 held is dropped
// with its channel's drop pulse at the next edge (never silently), otherwise written, and a drop
// pulse only after such an offer.
module env_outfifo_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       dec_valid_q,
    input logic [2:0] dec_chan_q,
    input logic       env_out_valid,
    input logic       env_out_ready,
    input logic [7:0] out_drop_q,
    input logic [3:0] out_level_q
);
  // the synchronized reset is a flop: checks start one edge after time 0
  bit chk_on = 1'b0;
  always @(posedge clk) chk_on <= 1'b1;
  logic past_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) past_q <= 1'b0;
    else past_q <= 1'b1;
  end
  logic pop;
  logic full;
  assign pop  = env_out_valid && env_out_ready;
  assign full = (out_level_q == 4'd8);

  a_level_max :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_on) out_level_q <= 4'd8)
  else $error("env_outfifo_chk: level %0d", out_level_q);
  a_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_on) env_out_valid == (out_level_q != 4'd0))
  else $error("env_outfifo_chk: valid %0d with level %0d", env_out_valid, out_level_q);
  a_level_move :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_on) past_q |=> out_level_q == $past(
      out_level_q
  ) + $past(
      dec_valid_q && !full
  ) - $past(
      pop
  ))
  else $error("env_outfifo_chk: level not moved by writes minus pops");
  a_drop_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_on) past_q |=> out_drop_q == ($past(
      dec_valid_q && full
  ) ? 8'd1 << $past(
      dec_chan_q
  ) : 8'd0))
  else $error("env_outfifo_chk: drop pulse %b", out_drop_q);
endmodule
