// Formal property wrapper of bea_axitap (band-energy alarm specification, sections 4.4 and
// 10.3): against the specification's bookkeeping (tb/checkers/bea_tap_ref.sv), every W beat
// a tracked burst takes is a pair token one edge after its first stage with its beat number,
// bins and channel (the tap never loses a beat), every close carries the burst's bad and ok
// flags, the event flags follow opens and Bs; at most one burst is outstanding (a B with no open
// since the last B is stray), an overlap with no B in its cycle closes the tracked burst it
// abandons with ok = 0, and every open with no answering B is tracked (the tap cannot lock up);
// for any bus activity and any settings. The lemmas tie the reference's state to the tap's so
// that k-induction closes; they are proved with it. The concurrent-SVA twin is
// tb/checkers/bea_tap_chk.sv.
module bea_tap_props (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] tap_awaddr,
    input logic [ 7:0] tap_awlen,
    input logic [ 2:0] tap_awsize,
    input logic [ 1:0] tap_awburst,
    input logic [ 3:0] tap_awid,
    input logic        tap_awvalid,
    input logic        tap_awready,
    input logic [31:0] tap_wdata,
    input logic [ 3:0] tap_wstrb,
    input logic        tap_wlast,
    input logic        tap_wvalid,
    input logic        tap_wready,
    input logic [ 1:0] tap_bresp,
    input logic [ 3:0] tap_bid,
    input logic        tap_bvalid,
    input logic        tap_bready,
    input logic [ 7:0] regs_en,
    input logic [ 7:0] regs_src,
    input logic        regs_tap_en,
    input logic [25:0] regs_tap_base,
    input logic [25:0] regs_tap_stride,
    input logic [ 3:0] regs_tap_chans
);
  logic        tap_b_hs;
  logic        tap_tok_valid_q;
  logic        tap_tok_close_q;
  logic [ 3:0] tap_tok_idx_q;
  logic [15:0] tap_tok_x0_q;
  logic [15:0] tap_tok_x1_q;
  logic [ 2:0] tap_tok_chan_q;
  logic        tap_tok_bad_q;
  logic        tap_tok_ok_q;
  logic        tap_outside_q;
  logic        tap_overlap_q;
  logic        tap_stray_q;
  logic        ref_tok_valid_q;
  logic        ref_tok_close_q;
  logic [ 3:0] ref_tok_idx_q;
  logic [15:0] ref_tok_x0_q;
  logic [15:0] ref_tok_x1_q;
  logic [ 2:0] ref_tok_chan_q;
  logic        ref_tok_bad_q;
  logic        ref_tok_ok_q;
  logic        ref_outside_q;
  logic        ref_overlap_q;
  logic        ref_stray_q;
  logic        ref_take;
  logic        ref_tok_abandon_q;
  logic        ref_out_q;

  bea_axitap u_dut (.*);
  bea_tap_ref u_ref (.*);

  logic past_valid;
  initial past_valid = 1'b0;
  always @(posedge clk) past_valid <= 1'b1;

  // reset first; TAP_CHANS is range-checked by the register bank (1..8)
  always_comb if (!past_valid) assume (!rst_n);
  always_comb assume (regs_tap_chans >= 4'd1 && regs_tap_chans <= 4'd8);

  // the antecedents of the temporal properties, registered (one and two edges back)
  logic opened_q;  // a burst opened since the last B handshake (or reset)
  logic stray_due_q;  // last cycle: a TAP_EN B with no open since the B before it
  logic trk_due_q;  // last cycle: an open with no answering B
  logic ab1_q;  // last cycle: an overlap with no B abandoned a tracked burst in a slot
  logic ab2_q;  // the cycle before last: the same
  logic [2:0] ab1_chan_q;
  logic [2:0] ab2_chan_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opened_q <= 1'b0;
      stray_due_q <= 1'b0;
      trk_due_q <= 1'b0;
      ab1_q <= 1'b0;
      ab2_q <= 1'b0;
      ab1_chan_q <= 3'd0;
      ab2_chan_q <= 3'd0;
    end else begin
      if (u_ref.open) opened_q <= 1'b1;
      else if (u_ref.b_hs) opened_q <= 1'b0;
      stray_due_q <= u_ref.b_hs && !opened_q && regs_tap_en;
      trk_due_q <= u_ref.open && !(u_ref.b_hs && ref_out_q);
      ab1_q <= u_ref.open && ref_out_q && !u_ref.b_hs && u_ref.trk_q && u_ref.use_q;
      ab1_chan_q <= u_ref.chan_q;
      ab2_q <= ab1_q;
      ab2_chan_q <= ab1_chan_q;
    end
  end

  // ------------------------------------------------------------ properties
  a_tok_valid :
  assert property (@(posedge clk) !rst_n || tap_tok_valid_q == ref_tok_valid_q);
  a_tok_payload :
  assert property (@(posedge clk) !rst_n || !ref_tok_valid_q ||
      {tap_tok_idx_q, tap_tok_x0_q, tap_tok_x1_q, tap_tok_chan_q} ==
      {ref_tok_idx_q, ref_tok_x0_q, ref_tok_x1_q, ref_tok_chan_q});
  a_close :
  assert property (@(posedge clk) !rst_n || tap_tok_close_q == ref_tok_close_q);
  a_close_flags :
  assert property (@(posedge clk) !rst_n || !ref_tok_close_q ||
      {tap_tok_chan_q, tap_tok_bad_q, tap_tok_ok_q} == {ref_tok_chan_q, ref_tok_bad_q,
                                                        ref_tok_ok_q});
  a_events :
  assert property (@(posedge clk) !rst_n ||
      {tap_outside_q, tap_overlap_q, tap_stray_q} == {ref_outside_q, ref_overlap_q, ref_stray_q});
  a_one_out :
  assert property (@(posedge clk) !rst_n || !stray_due_q || tap_stray_q);
  a_abandon :
  assert property (@(posedge clk) !rst_n || !ab2_q ||
      (tap_tok_close_q && !tap_tok_ok_q && tap_tok_chan_q == ab2_chan_q));
  a_no_lockup :
  assert property (@(posedge clk) !rst_n || !trk_due_q || u_dut.tap_trk_q);
  a_b_hs :
  assert property (@(posedge clk) tap_b_hs == (tap_bvalid && tap_bready));

  // ------------------------------------------------------------ lemmas
  logic [4:0] ref_beat_sat;
  assign ref_beat_sat = (u_ref.beat_q > 5'd16) ? 5'd16 : u_ref.beat_q;

  l_out :
  assert property (@(posedge clk) !rst_n || u_dut.tap_out_q == ref_out_q);
  l_opened :
  assert property (@(posedge clk) !rst_n || opened_q == ref_out_q);
  l_trk_out :
  assert property (@(posedge clk) !rst_n || !u_ref.trk_q || ref_out_q);
  l_due :
  assert property (@(posedge clk) !rst_n ||
      (stray_due_q == ref_stray_q && (!trk_due_q || u_ref.trk_q)));
  l_abandon :
  assert property (@(posedge clk) !rst_n ||
      (ab1_q == u_ref.s1_tok_abandon_q && ab2_q == ref_tok_abandon_q &&
       (!ab1_q || (ab1_chan_q == u_ref.s1_tok_chan_q && u_ref.s1_tok_close_q &&
                   !u_ref.s1_tok_ok_q)) &&
       (!ab2_q || (ab2_chan_q == ref_tok_chan_q && ref_tok_close_q && !ref_tok_ok_q))));
  l_aw :
  assert property (@(posedge clk) !rst_n || u_dut.tap_aw_pend_q == u_ref.aw_seen_q);
  l_trk :
  assert property (@(posedge clk) !rst_n || u_dut.tap_trk_q == u_ref.trk_q);
  l_burst :
  assert property (@(posedge clk) !rst_n || !u_ref.trk_q ||
      {u_dut.tap_wopen_q, u_dut.tap_use_q, u_dut.tap_chan_q, u_dut.tap_bad_q, u_dut.tap_ok_q,
       u_dut.tap_beat_q} ==
      {u_ref.wopen_q, u_ref.use_q, u_ref.chan_q, u_ref.bad_q, u_ref.ok_q, ref_beat_sat});
  l_beat_range :
  assert property (@(posedge clk) !rst_n || u_ref.beat_q <= 5'd17);
  l_wlast :
  assert property (@(posedge clk) !rst_n || !u_ref.trk_q || u_ref.wlast_q == !u_ref.wopen_q);
  l_wopen :
  assert property (@(posedge clk) !rst_n || u_ref.trk_q || (!u_dut.tap_wopen_q && !u_ref.wopen_q));
  l_slots :
  assert property (@(posedge clk) !rst_n || u_dut.tap_slot_q ==
      {u_ref.slot_q[7], u_ref.slot_q[6], u_ref.slot_q[5], u_ref.slot_q[4], u_ref.slot_q[3],
       u_ref.slot_q[2], u_ref.slot_q[1], u_ref.slot_q[0]});
  l_stage1 :
  assert property (@(posedge clk) !rst_n || (u_dut.tap_beat_val_q == u_ref.s1_tok_valid_q &&
      u_dut.tap_close_q == u_ref.s1_tok_close_q));
  // a token rides with a close on the closing burst's channel
  l_stage1_beat :
  assert property (@(posedge clk) !rst_n || !u_ref.s1_tok_valid_q ||
      ({u_dut.tap_beat_idx_q, u_dut.tap_beat_data_q} ==
       {u_ref.s1_tok_idx_q, u_ref.s1_tok_x1_q, u_ref.s1_tok_x0_q} &&
       (u_dut.tap_close_q ? u_dut.tap_close_chan_q : u_dut.tap_chan_q) == u_ref.s1_tok_chan_q));
  l_stage1_close :
  assert property (@(posedge clk) !rst_n || !u_ref.s1_tok_close_q ||
      ({u_dut.tap_close_bad_q, u_dut.tap_close_ok_q} == {u_ref.s1_tok_bad_q, u_ref.s1_tok_ok_q} &&
       u_dut.tap_close_chan_q == u_ref.s1_tok_chan_q));
endmodule
