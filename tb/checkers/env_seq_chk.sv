// Envelope demodulator bound checker of env_seq (envelope demodulator specification, sections
// 6.2, 7.1 and 12.3): a sample is taken only when the previous one has written its last state
// word (no write-tagged sum whose result lands after this cycle, k + 5), one op per cycle with
// the ops of a sum consecutive, and a sample in process for at most 44 cycles (set-up to E).
module env_seq_chk (
    input logic clk,
    input logic rst_n,
    input logic seq_pop,
    input logic in_valid_q,
    input logic seq_op_valid_q,
    input logic seq_op_first_q,
    input logic seq_op_last_q,
    input logic seq_op_wr_q,
    input logic seq_busy_q
);
  // the synchronized reset is a flop: checks start one edge after time 0
  bit chk_on = 1'b0;
  always @(posedge clk) chk_on <= 1'b1;
  logic [4:0] wr_hist_q;  // bit i: a write-tagged last op issued i + 1 cycles ago
  logic       in_sum_q;  // an op of an unfinished sum issued in the previous cycle
  logic [6:0] busy_run_q;
  logic       wr_now;
  assign wr_now = seq_op_valid_q && seq_op_last_q && seq_op_wr_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_hist_q  <= 5'd0;
      in_sum_q   <= 1'b0;
      busy_run_q <= 7'd0;
    end else begin
      wr_hist_q <= {wr_hist_q[3:0], wr_now};
      if (seq_op_valid_q) in_sum_q <= !seq_op_last_q;
      busy_run_q <= (seq_pop && in_valid_q) ? 7'd0 : seq_busy_q ? busy_run_q + 7'd1 : 7'd0;
    end
  end

  // a result of an op issued in cycle k is written in k + 5: a take in cycle c needs none of
  // the write-tagged sums of cycles c - 4 .. c
  a_take_after_write :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_on)
                   seq_pop && in_valid_q |-> !wr_now && wr_hist_q[3:0] == 4'd0)
  else $error("env_seq_chk: sample taken before the previous one wrote its state");
  a_sum_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_on) in_sum_q |-> seq_op_valid_q && !seq_op_first_q)
  else $error("env_seq_chk: ops of a sum not consecutive");
  a_first_after_last :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_on)
                   seq_op_valid_q && !in_sum_q |-> seq_op_first_q)
  else $error("env_seq_chk: a sum without its first op");
  a_busy_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_on) busy_run_q <= 7'd44)
  else $error("env_seq_chk: sample in process for %0d cycles", busy_run_q);
endmodule
