// Concurrent-SVA twins of the sdf_comb schedule properties (formal/sdf_comb_props.sv, S1..S4),
// bound to sdf_comb, with the proof's environment rules as assume properties (simulation checks
// that the stimulus obeys them): service only while pending, one a cycle, within the slot bound,
// every served request with emit out once on its channel 14 cycles after its start, with FIRST.
// fsva_* count the events so that the bench can show they happened.
module sdf_comb_formal_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [ 7:0] integ_req_q,
    input logic [23:0] integ_age_q,
    input logic [ 7:0] integ_emit_q,
    input logic [ 7:0] integ_first_q,
    input logic [ 7:0] comb_ack,
    input logic [ 7:0] comb_valid_q,
    input logic [ 7:0] comb_first_q
);
  `include "sdf_defs.vh"

  localparam integer LAT = 14;
  localparam integer GAP = 15;

  logic [7:0] req_prev_q;
  logic [7:0] ack_prev_q;
  logic [7:0] start;
  int unsigned fsva_wait_q[SDF_NCH];
  int unsigned fsva_since_q[SDF_NCH];
  logic [LAT-1:0] fsva_due_q[SDF_NCH];
  logic [LAT-1:0] fsva_due_first_q[SDF_NCH];
  int unsigned fsva_takes = 0;
  int unsigned fsva_outputs = 0;
  int unsigned fsva_long_waits = 0;  // requests served after 7 cycles (the bound)
  int unsigned fsva_multi = 0;  // edges with outputs of two or more channels

  assign start = integ_req_q & (~req_prev_q | ack_prev_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_prev_q <= 8'd0;
      ack_prev_q <= 8'd0;
      for (int c = 0; c < SDF_NCH; c++) begin
        fsva_wait_q[c] <= 0;
        fsva_since_q[c] <= GAP;
        fsva_due_q[c] <= '0;
        fsva_due_first_q[c] <= '0;
      end
    end else begin
      // event counts survive resets
      req_prev_q <= integ_req_q;
      ack_prev_q <= comb_ack;
      for (int c = 0; c < SDF_NCH; c++) begin
        if (integ_req_q[c] && !comb_ack[c]) fsva_wait_q[c] <= fsva_wait_q[c] + 1;
        else fsva_wait_q[c] <= 0;
        fsva_since_q[c] <= start[c] ? 1 : fsva_since_q[c] + 1;
        fsva_due_q[c] <= (fsva_due_q[c] >> 1) |
            ((comb_ack[c] && integ_emit_q[c]) ? (14'd1 << (13 - integ_age_q[3*c+:3])) : 14'd0);
        fsva_due_first_q[c] <= (fsva_due_first_q[c] >> 1) |
            ((comb_ack[c] && integ_first_q[c]) ? (14'd1 << (13 - integ_age_q[3*c+:3])) : 14'd0);
        if (comb_ack[c] && fsva_wait_q[c] == SDF_NSLOT - 1) fsva_long_waits <= fsva_long_waits + 1;
      end
      if (|comb_ack) fsva_takes <= fsva_takes + 1;
      fsva_outputs <= fsva_outputs + $countones(comb_valid_q);
      if ($countones(comb_valid_q) > 1) fsva_multi <= fsva_multi + 1;
    end
  end

  for (genvar gc = 0; gc < SDF_NCH; gc++) begin : g_ch
    // environment (the sdf_integ contract)
    m_age :
    assume property (@(posedge clk) disable iff (!rst_n)
        integ_req_q[gc] |-> integ_age_q[3*gc+:3] == (start[gc] ? 0 : fsva_wait_q[gc]))
    else $fatal(1, "comb formal env: channel %0d age %0d", gc, integ_age_q[3*gc+:3]);
    m_gap :
    assume property (@(posedge clk) disable iff (!rst_n) start[gc] |-> fsva_since_q[gc] >= GAP)
    else $fatal(1, "comb formal env: channel %0d requests closer than %0d cycles", gc, GAP);
    // S3
    a_wait :
    assert property (@(posedge clk) disable iff (!rst_n) fsva_wait_q[gc] < SDF_NSLOT)
    else $error("sdf_comb_formal_sva: channel %0d pending %0d cycles", gc, fsva_wait_q[gc]);
    // S4
    a_out :
    assert property (@(posedge clk) disable iff (!rst_n)
        comb_valid_q[gc] == fsva_due_q[gc][0] &&
        (!comb_valid_q[gc] || comb_first_q[gc] == fsva_due_first_q[gc][0]))
    else
      $error(
          "sdf_comb_formal_sva: channel %0d output %b, a served request due %b",
          gc,
          comb_valid_q[gc],
          fsva_due_q[gc][0]
      );
  end
  // S1
  a_ack_pending :
  assert property (@(posedge clk) disable iff (!rst_n) (comb_ack & ~integ_req_q) == 8'd0)
  else $error("sdf_comb_formal_sva: service without a pending request");
  // S2
  a_ack_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(comb_ack))
  else $error("sdf_comb_formal_sva: two requests served in one cycle");
endmodule
