// Envelope demodulator bound checker of env_in (envelope demodulator specification, sections
// 10 and 12.2): level 0..8 moved by handshakes minus pops, ready exactly when fewer than 8 are
// held, so no offered sample is ever refused into a full FIFO (never a drop), the head valid
// exactly when a sample is held, a pop only of a valid head.
module env_infifo_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       env_in_valid,
    input logic       env_in_ready,
    input logic       seq_pop,
    input logic       in_valid_q,
    input logic [3:0] in_level_q
);
  // the synchronized reset is a flop: checks start one edge after time 0
  bit chk_on = 1'b0;
  always @(posedge clk) chk_on <= 1'b1;
  logic past_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) past_q <= 1'b0;
    else past_q <= 1'b1;
  end
  logic write;
  logic pop;
  assign write = env_in_valid && env_in_ready;
  assign pop   = seq_pop && in_valid_q;

  a_level_max :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_on) in_level_q <= 4'd8)
  else $error("env_infifo_chk: level %0d", in_level_q);
  a_level_move :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_on) past_q |=> in_level_q == $past(
      in_level_q
  ) + $past(
      write
  ) - $past(
      pop
  ))
  else $error("env_infifo_chk: level not moved by handshake minus pop");
  a_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_on) past_q |-> env_in_ready == (in_level_q < 4'd8))
  else $error("env_infifo_chk: ready %0d with level %0d", env_in_ready, in_level_q);
  a_no_drop :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_on) write |-> in_level_q < 4'd8)
  else $error("env_infifo_chk: a sample taken into a full FIFO");
  a_head :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_on) in_valid_q == (in_level_q != 4'd0))
  else $error("env_infifo_chk: head valid %0d with level %0d", in_valid_q, in_level_q);
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_on) seq_pop |-> in_valid_q)
  else $error("env_infifo_chk: pop of an empty head");
endmodule
