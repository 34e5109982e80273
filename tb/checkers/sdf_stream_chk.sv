// Output stream checker of sdf_top (sigma-delta front end specification, section 8): valid holds
// with its payload until ready; valid and, while valid, the payload are never unknown.
module sdf_stream_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        sdf_out_valid,
    input logic        sdf_out_ready,
    input logic [15:0] sdf_out_data,
    input logic [ 2:0] sdf_out_chan,
    input logic [ 2:0] sdf_out_flags
);
  logic [21:0] payload;
  assign payload = {sdf_out_flags, sdf_out_chan, sdf_out_data};

  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) sdf_out_valid && !sdf_out_ready |=>
      sdf_out_valid)
  else $error("sdf_stream_chk: valid fell without ready");

  a_payload_held :
  assert property (@(posedge clk) disable iff (!rst_n) sdf_out_valid && !sdf_out_ready |=> $stable(
      payload
  ))
  else $error("sdf_stream_chk: payload changed without ready");

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(sdf_out_valid))
  else $error("sdf_stream_chk: valid unknown");

  a_payload_known :
  assert property (@(posedge clk) disable iff (!rst_n) sdf_out_valid |-> !$isunknown(payload))
  else $error("sdf_stream_chk: payload unknown while valid");

  a_reset_idle :
  assert property (@(posedge clk) !rst_n |-> !sdf_out_valid && payload == 0)
  else $error("sdf_stream_chk: stream pins not 0 in reset");
endmodule
