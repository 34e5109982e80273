// Formal property wrapper of sdf_comb (sigma-delta front end specification, sections 5.4 and
// 11): the comb schedule and the fixed latency. Requests, snapshots, tags and settings are free,
// within the contract of sdf_integ: a request holds until served or dropped, its age counts the
// cycles it waited, a channel's requests start at least 15 cycles apart. A request is served
// only while pending, at most one a cycle, within the slot bound, and every served request
// leaves as exactly one output of its channel, 14 cycles after the request started (edge
// c_k + 19), whatever its slot: none lost, duplicated, moved or early.
// The concurrent-SVA twin is tb/checkers/sdf_comb_formal_sva.sv.
module sdf_comb_props (
    input logic         clk,
    input logic         rst_n,
    input logic [  7:0] integ_req_q,
    input logic [ 23:0] integ_age_q,
    input logic [263:0] integ_snap_q,
    input logic [  7:0] integ_newest_q,
    input logic [  7:0] integ_fresh_q,
    input logic [  7:0] integ_emit_q,
    input logic [  7:0] integ_first_q,
    input logic [ 23:0] regs_df_ord,
    input logic [ 39:0] regs_df_shift,
    input logic [255:0] regs_df_ofs
);
  `include "sdf_defs.vh"

  logic [  7:0] comb_ack;
  logic [  7:0] comb_valid_q;
  logic [127:0] comb_data_q;
  logic [  7:0] comb_sat_q;
  logic [  7:0] comb_first_q;

  sdf_comb u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .integ_req_q   (integ_req_q),
      .integ_age_q   (integ_age_q),
      .integ_snap_q  (integ_snap_q),
      .integ_newest_q(integ_newest_q),
      .integ_fresh_q (integ_fresh_q),
      .integ_emit_q  (integ_emit_q),
      .integ_first_q (integ_first_q),
      .regs_df_ord   (regs_df_ord),
      .regs_df_shift (regs_df_shift),
      .regs_df_ofs   (regs_df_ofs),
      .comb_ack      (comb_ack),
      .comb_valid_q  (comb_valid_q),
      .comb_data_q   (comb_data_q),
      .comb_sat_q    (comb_sat_q),
      .comb_first_q  (comb_first_q)
  );

  // ------------------------------------------------------------ reference (section 5.4)
  // A request that starts in cycle t0 and is served in cycle t0 + age leaves in cycle t0 + 14:
  // served with age A, it is due 14 - A cycles later (position 13 - A of its channel's due
  // vector, which shifts one place a cycle).
  localparam integer LAT = 14;
  localparam integer SLOTS = SDF_NSLOT;
  localparam integer GAP = 15;  // fewest cycles between two request starts of one channel

  logic [  7:0] req_prev_q;
  logic [  7:0] ack_prev_q;
  logic [  7:0] start;
  logic [ 31:0] wait_q;  // per channel: cycles pending without service, 4 bits each
  logic [ 39:0] since_q;  // per channel: cycles since the request start, saturating, 5 bits
  logic [111:0] due_q;  // per channel: 14 due bits
  logic [111:0] due_first_q;  // FIRST of the output due at that position

  assign start = integ_req_q & (~req_prev_q | ack_prev_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_prev_q  <= 8'd0;
      ack_prev_q  <= 8'd0;
      wait_q      <= 32'd0;
      since_q     <= {8{5'd31}};
      due_q       <= 112'd0;
      due_first_q <= 112'd0;
    end else begin
      req_prev_q <= integ_req_q;
      ack_prev_q <= comb_ack;
      for (int c = 0; c < SLOTS; c++) begin
        if (integ_req_q[c] && !comb_ack[c]) begin
          if (wait_q[4*c+:4] != 4'hF) wait_q[4*c+:4] <= wait_q[4*c+:4] + 4'd1;
        end else begin
          wait_q[4*c+:4] <= 4'd0;
        end
        if (start[c]) since_q[5*c+:5] <= 5'd1;
        else if (since_q[5*c+:5] != 5'd31) since_q[5*c+:5] <= since_q[5*c+:5] + 5'd1;
        due_q[LAT*c+:LAT] <= (due_q[LAT*c+:LAT] >> 1) |
            ((comb_ack[c] && integ_emit_q[c]) ? (14'd1 << (13 - integ_age_q[3*c+:3])) : 14'd0);
        due_first_q[LAT*c+:LAT] <= (due_first_q[LAT*c+:LAT] >> 1) |
            ((comb_ack[c] && integ_first_q[c]) ? (14'd1 << (13 - integ_age_q[3*c+:3])) : 14'd0);
      end
    end
  end

  logic all_waits_short;
  logic outs_match;
  always_comb begin
    all_waits_short = 1'b1;
    outs_match = 1'b1;
    for (int c = 0; c < SLOTS; c++) begin
      if (wait_q[4*c+:4] >= 4'(SLOTS)) all_waits_short = 1'b0;
      if (comb_valid_q[c] != due_q[LAT*c]) outs_match = 1'b0;
      if (comb_valid_q[c] && (comb_first_q[c] != due_first_q[LAT*c])) outs_match = 1'b0;
    end
  end

  logic past_valid;
  initial past_valid = 1'b0;
  always_ff @(posedge clk) past_valid <= 1'b1;

  // ------------------------------------------------------------ assumptions (inputs only)
  // Verification starts from reset; afterwards reset may come at any cycle. The sdf_integ
  // contract: the age is the cycles waited; a channel's requests start 15 or more cycles apart
  // (outputs of one channel at clk/4 and R >= 4).
  always_comb if (!past_valid) assume (!rst_n);
  logic env_ok;
  always_comb begin
    env_ok = 1'b1;
    for (int c = 0; c < SLOTS; c++) begin
      if (integ_req_q[c] && (integ_age_q[3*c+:3] != (start[c] ? 3'd0 : wait_q[4*c+:3])))
        env_ok = 1'b0;
      if (integ_req_q[c] && !start[c] && wait_q[4*c+:4] > 4'd7) env_ok = 1'b0;
      if (start[c] && since_q[5*c+:5] < 5'(GAP)) env_ok = 1'b0;
    end
  end
  always_comb if (rst_n) assume (env_ok);

  // ------------------------------------------------------------ properties
  // S1 A request is served only while it is pending.
  p_ack_pending :
  assert property (@(posedge clk) !rst_n || ((comb_ack & ~integ_req_q) == 8'd0));
  // S2 At most one request is served a cycle.
  p_ack_one :
  assert property (@(posedge clk) !rst_n || ((comb_ack & (comb_ack - 8'd1)) == 8'd0));
  // S3 No request waits 8 cycles: each is served within its slot bound.
  p_wait :
  assert property (@(posedge clk) !rst_n || all_waits_short);
  // S4 Each channel's outputs are exactly its served requests with emit, 14 cycles after their
  // start, with their FIRST: none lost, duplicated, moved to another channel or cycle.
  p_out :
  assert property (@(posedge clk) !rst_n || outs_match);

  // ------------------------------------------------------------ lemma (proved as well)
  // A request pending w cycles unserved has seen w slots that were not its own.
  logic waits_fit;
  always_comb begin
    waits_fit = 1'b1;
    for (int c = 0; c < SLOTS; c++)
    if (wait_q[4*c+:4] > {1'b0, 3'(u_dut.comb_slot_q - 3'(c) - 3'd1)}) waits_fit = 1'b0;
  end
  l_wait_slot :
  assert property (@(posedge clk) !rst_n || waits_fit);

endmodule
