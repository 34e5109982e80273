// Concurrent-SVA twins of the sdf_comb schedule properties (formal/sdf_comb_props.sv, S1..S4),
// bound to sdf_comb: service only while pending, one a cycle, within the slot bound, every
// served request with emit out once, seven cycles later, with its channel and FIRST.
// fsva_* count the events so that the bench can show they happened.
module sdf_comb_formal_sva (
    input logic       clk,
    input logic       rst_n,
    input logic [7:0] integ_req_q,
    input logic [7:0] integ_emit_q,
    input logic [7:0] integ_first_q,
    input logic [7:0] comb_ack,
    input logic       comb_valid_q,
    input logic [2:0] comb_chan_q,
    input logic       comb_first_q
);
  `include "sdf_defs.vh"

  localparam integer PIPE = 7;

  logic              take;
  logic              take_emit;
  logic              take_first;
  logic        [2:0] take_chan;
  int unsigned       fsva_wait_q                                                        [SDF_NCH];
  int unsigned       fsva_takes = 0;
  int unsigned       fsva_outputs = 0;
  int unsigned       fsva_long_waits = 0;  // requests served after 7 cycles (the bound)

  always_comb begin
    take_chan = 3'd0;
    for (int c = 0; c < SDF_NCH; c++) if (comb_ack[c]) take_chan = 3'(c);
  end
  assign take = |comb_ack;
  assign take_emit = take && integ_emit_q[take_chan];
  assign take_first = integ_first_q[take_chan];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < SDF_NCH; c++) fsva_wait_q[c] <= 0;
    end else begin
      // event counts survive resets
      for (int c = 0; c < SDF_NCH; c++) begin
        if (integ_req_q[c] && !comb_ack[c]) fsva_wait_q[c] <= fsva_wait_q[c] + 1;
        else fsva_wait_q[c] <= 0;
        if (comb_ack[c] && fsva_wait_q[c] == SDF_NSLOT - 1) fsva_long_waits <= fsva_long_waits + 1;
      end
      if (take) fsva_takes <= fsva_takes + 1;
      if (comb_valid_q) fsva_outputs <= fsva_outputs + 1;
    end
  end

  // S1
  a_ack_pending :
  assert property (@(posedge clk) disable iff (!rst_n) (comb_ack & ~integ_req_q) == 8'd0)
  else $error("sdf_comb_formal_sva: service without a pending request");
  // S2
  a_ack_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(comb_ack))
  else $error("sdf_comb_formal_sva: two requests served in one cycle");
  // S3
  for (genvar gc = 0; gc < SDF_NCH; gc++) begin : g_wait
    a_wait :
    assert property (@(posedge clk) disable iff (!rst_n) fsva_wait_q[gc] < SDF_NSLOT)
    else $error("sdf_comb_formal_sva: channel %0d pending %0d cycles", gc, fsva_wait_q[gc]);
  end
  // S4: each served request with emit leaves PIPE cycles later with its channel and FIRST ...
  a_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_emit |-> ##PIPE
      comb_valid_q && comb_chan_q == $past(
      take_chan, PIPE
  ) && comb_first_q == $past(
      take_first, PIPE
  ))
  else $error("sdf_comb_formal_sva: served request lost or moved");
  // ... and no output comes without one
  a_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) !take_emit |-> ##PIPE !comb_valid_q)
  else $error("sdf_comb_formal_sva: output without a served request");
endmodule
