// Bin-stream checker of bea_top (band-energy alarm specification, sections 4.2 and 4.3): the
// source holds valid and its payload until ready; bea_in_ready is 0 in reset and exactly in the
// cycle after each tap B handshake, 1 otherwise (rsync_rst_n: the synchronized reset).
module bea_stream_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        rsync_rst_n,
    input logic        bea_in_valid,
    input logic        bea_in_ready,
    input logic [15:0] bea_in_bin,
    input logic [ 4:0] bea_in_index,
    input logic [ 2:0] bea_in_chan,
    input logic        bea_in_last,
    input logic        bea_in_bad,
    input logic        tap_bvalid,
    input logic        tap_bready
);
  logic [25:0] payload;
  logic after_first;  // the first edge may be the one that resets (random power-up state)
  initial after_first = 1'b0;
  always @(posedge clk) after_first <= 1'b1;
  assign payload = {bea_in_bin, bea_in_index, bea_in_chan, bea_in_last, bea_in_bad};

  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) bea_in_valid && !bea_in_ready |=>
      bea_in_valid && $stable(
      payload
  ))
  else $error("bea_stream_chk: the source dropped or changed a bin without ready");

  a_ready_reset :
  assert property (@(posedge clk) after_first && !rsync_rst_n |=> !bea_in_ready)
  else $error("bea_stream_chk: bea_in_ready high after a reset cycle");

  a_ready_rule :
  assert property (@(posedge clk) disable iff (!rsync_rst_n) $past(
      rsync_rst_n
  ) |-> bea_in_ready == !$past(
      tap_bvalid && tap_bready
  ))
  else
    $error(
        "bea_stream_chk: bea_in_ready %b, a B in the cycle before %b",
        bea_in_ready,
        $past(
            tap_bvalid && tap_bready
        )
    );
endmodule
