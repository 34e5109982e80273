// Envelope demodulator bound checker: one valid/ready stream (input or output, envelope
// demodulator specification, sections 3 and 10): valid holds with its payload until the
// handshake, and neither valid nor a presented payload is unknown out of reset.
module env_stream_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        valid,
    input logic        ready,
    input logic [15:0] data,
    input logic [ 2:0] chan,
    input logic [ 2:0] flags
);
  // the synchronized reset is a flop: checks start one edge after time 0
  bit chk_on = 1'b0;
  always @(posedge clk) chk_on <= 1'b1;
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_on) valid && !ready |=> valid && $stable(
      data
  ) && $stable(
      chan
  ) && $stable(
      flags
  ))
  else $error("env_stream_chk: %m: valid or payload changed before the handshake");
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_on) !$isunknown(
      valid
  ) && !$isunknown(
      ready
  ) && (!valid || !$isunknown(
      {data, chan, flags}
  )))
  else $error("env_stream_chk: %m: unknown valid, ready or payload");
endmodule
