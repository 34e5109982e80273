// AXI tap checker (band-energy alarm specification, sections 4.4 and 10.3), bound in
// bea_axitap: every W beat a tracked burst takes becomes a pair token the cycle after with its
// beat number, bins and channel (the tap never loses a beat), every close, bad and ok flag and
// event flag as the specification's bookkeeping (bea_tap_ref) says; at most one burst
// outstanding, an overlap with no B in its cycle closing the tracked burst it abandons with
// ok = 0, every open with no answering B tracked (the tap cannot lock up); and the bus rules the
// tap relies on: AW, W and B payloads hold while VALID waits for READY.
module bea_tap_chk (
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
    input logic [ 3:0] regs_tap_chans,
    input logic        tap_b_hs,
    input logic        tap_tok_valid_q,
    input logic        tap_tok_close_q,
    input logic [ 3:0] tap_tok_idx_q,
    input logic [15:0] tap_tok_x0_q,
    input logic [15:0] tap_tok_x1_q,
    input logic [ 2:0] tap_tok_chan_q,
    input logic        tap_tok_bad_q,
    input logic        tap_tok_ok_q,
    input logic        tap_outside_q,
    input logic        tap_overlap_q,
    input logic        tap_stray_q,
    // the tap's tracking flop (bound by name): a tracked burst waits for its B
    input logic        tap_trk_q
);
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
  logic        opened_q;  // a burst opened since the last B handshake (or reset)
  logic        bus_rules;  // the bus payload rules (off for a bench that breaks them)

  initial bus_rules = 1'b1;

  bea_tap_ref u_ref (.*);

  // One flag: a B answers every burst opened before its cycle, so a second B with no open
  // since the first is stray.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) opened_q <= 1'b0;
    else if (u_ref.open) opened_q <= 1'b1;
    else if (u_ref.b_hs) opened_q <= 1'b0;
  end

  a_tok_valid :
  assert property (@(posedge clk) disable iff (!rst_n) tap_tok_valid_q == ref_tok_valid_q)
  else $error("bea_tap_chk: pair token %b, a beat taken says %b", tap_tok_valid_q, ref_tok_valid_q);

  a_tok_payload :
  assert property (@(posedge clk) disable iff (!rst_n) ref_tok_valid_q |->
      tap_tok_idx_q == ref_tok_idx_q && tap_tok_x0_q == ref_tok_x0_q &&
      tap_tok_x1_q == ref_tok_x1_q && tap_tok_chan_q == ref_tok_chan_q)
  else
    $error(
        "bea_tap_chk: token beat %0d chan %0d bins %h %h, expected %0d %0d %h %h",
        tap_tok_idx_q,
        tap_tok_chan_q,
        tap_tok_x0_q,
        tap_tok_x1_q,
        ref_tok_idx_q,
        ref_tok_chan_q,
        ref_tok_x0_q,
        ref_tok_x1_q
    );

  a_close :
  assert property (@(posedge clk) disable iff (!rst_n) tap_tok_close_q == ref_tok_close_q)
  else $error("bea_tap_chk: close %b, expected %b", tap_tok_close_q, ref_tok_close_q);

  a_close_flags :
  assert property (@(posedge clk) disable iff (!rst_n) ref_tok_close_q |->
      tap_tok_chan_q == ref_tok_chan_q && tap_tok_bad_q == ref_tok_bad_q &&
      tap_tok_ok_q == ref_tok_ok_q)
  else
    $error(
        "bea_tap_chk: close chan %0d bad %b ok %b, expected %0d %b %b",
        tap_tok_chan_q,
        tap_tok_bad_q,
        tap_tok_ok_q,
        ref_tok_chan_q,
        ref_tok_bad_q,
        ref_tok_ok_q
    );

  a_events :
  assert property (@(posedge clk) disable iff (!rst_n)
      {tap_outside_q, tap_overlap_q, tap_stray_q} == {ref_outside_q, ref_overlap_q, ref_stray_q})
  else
    $error(
        "bea_tap_chk: outside/overlap/stray %b%b%b, expected %b%b%b",
        tap_outside_q,
        tap_overlap_q,
        tap_stray_q,
        ref_outside_q,
        ref_overlap_q,
        ref_stray_q
    );

  a_one_out :
  assert property (@(posedge clk) disable iff (!rst_n) u_ref.b_hs && !opened_q && regs_tap_en
      |=> tap_stray_q)
  else $error("bea_tap_chk: a B with no burst opened since the last B is not stray");

  a_abandon :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_ref.open && ref_out_q && !u_ref.b_hs && u_ref.trk_q && u_ref.use_q |-> ##2
      tap_tok_close_q && !tap_tok_ok_q && tap_tok_chan_q == $past(
      u_ref.chan_q, 2
  ))
  else $error("bea_tap_chk: an overlap abandoned a tracked burst without its close with ok 0");

  a_no_lockup :
  assert property (@(posedge clk) disable iff (!rst_n) u_ref.open && !(u_ref.b_hs && ref_out_q)
      |=> tap_trk_q)
  else $error("bea_tap_chk: a burst opened with no answering B is not tracked");

  a_b_hs :
  assert property (@(posedge clk) tap_b_hs == (tap_bvalid && tap_bready))
  else $error("bea_tap_chk: tap_b_hs is not the B handshake");

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !bus_rules) tap_awvalid && !tap_awready
      |=> tap_awvalid && $stable(
      {tap_awaddr, tap_awlen, tap_awsize, tap_awburst, tap_awid}
  ))
  else $error("bea_tap_chk: AW dropped or changed before AWREADY");

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !bus_rules) tap_wvalid && !tap_wready
      |=> tap_wvalid && $stable(
      {tap_wdata, tap_wstrb, tap_wlast}
  ))
  else $error("bea_tap_chk: W dropped or changed before WREADY");

  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !bus_rules) tap_bvalid && !tap_bready
      |=> tap_bvalid && $stable(
      {tap_bresp, tap_bid}
  ))
  else $error("bea_tap_chk: B dropped or changed before BREADY");

  c_b2b_beats :
  cover property (@(posedge clk) disable iff (!rst_n) ref_take ##1 ref_take);
  c_abandon :
  cover property (@(posedge clk) disable iff (!rst_n) u_ref.ab_close);
  c_overlap_in_b :
  cover property (@(posedge clk) disable iff (!rst_n) u_ref.overlap && u_ref.b_hs);
endmodule
