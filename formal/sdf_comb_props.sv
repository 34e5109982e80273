// Formal property wrapper of sdf_comb (sigma-delta front end specification, sections 5.4 and
// 11): the comb schedule. Requests, snapshots, tags and settings are free; a request is served
// only while pending, at most one a cycle, within the slot bound, and every served request
// leaves as exactly one output of its channel at the fixed edge (none lost, duplicated, moved).
// The concurrent-SVA twin is tb/checkers/sdf_comb_formal_sva.sv.
module sdf_comb_props (
    input logic         clk,
    input logic         rst_n,
    input logic [  7:0] integ_req_q,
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

  logic [ 7:0] comb_ack;
  logic        comb_valid_q;
  logic [ 2:0] comb_chan_q;
  logic [15:0] comb_data_q;
  logic        comb_sat_q;
  logic        comb_first_q;

  sdf_comb u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .integ_req_q   (integ_req_q),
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
      .comb_chan_q   (comb_chan_q),
      .comb_data_q   (comb_data_q),
      .comb_sat_q    (comb_sat_q),
      .comb_first_q  (comb_first_q)
  );

  // ------------------------------------------------------------ reference (section 5.4)
  // A served request with emit leaves as comb_valid_q PIPE cycles after its service cycle.
  localparam integer PIPE = 7;
  localparam integer SLOTS = SDF_NSLOT;

  logic              take;
  logic [       2:0] take_chan;
  logic [      31:0] wait_q;  // per channel: cycles pending without service, 4 bits each
  logic [  PIPE-1:0] exp_vld_q;
  logic [PIPE*3-1:0] exp_chan_q;
  logic [  PIPE-1:0] exp_first_q;

  always_comb begin
    take_chan = 3'd0;
    for (int c = 0; c < SLOTS; c++) if (comb_ack[c]) take_chan = 3'(c);
  end
  assign take = |comb_ack;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q      <= 32'd0;
      exp_vld_q   <= {PIPE{1'b0}};
      exp_chan_q  <= {PIPE * 3{1'b0}};
      exp_first_q <= {PIPE{1'b0}};
    end else begin
      for (int c = 0; c < SLOTS; c++) begin
        if (integ_req_q[c] && !comb_ack[c]) begin
          if (wait_q[4*c+:4] != 4'hF) wait_q[4*c+:4] <= wait_q[4*c+:4] + 4'd1;
        end else begin
          wait_q[4*c+:4] <= 4'd0;
        end
      end
      exp_vld_q   <= {exp_vld_q[PIPE-2:0], take && integ_emit_q[take_chan]};
      exp_chan_q  <= {exp_chan_q[(PIPE-1)*3-1:0], take_chan};
      exp_first_q <= {exp_first_q[PIPE-2:0], integ_first_q[take_chan]};
    end
  end

  logic all_waits_short;
  always_comb begin
    all_waits_short = 1'b1;
    for (int c = 0; c < SLOTS; c++) if (wait_q[4*c+:4] >= 4'(SLOTS)) all_waits_short = 1'b0;
  end

  logic past_valid;
  initial past_valid = 1'b0;
  always_ff @(posedge clk) past_valid <= 1'b1;

  // Verification starts from reset; afterwards reset may come at any cycle.
  always_comb if (!past_valid) assume (!rst_n);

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
  // S4 Outputs are exactly the served requests with emit, PIPE cycles later, with their
  // channel and FIRST: none lost, duplicated or moved to another channel or cycle.
  p_out :
  assert property (@(posedge clk)
      !rst_n || ((comb_valid_q == exp_vld_q[PIPE-1]) &&
                 (!comb_valid_q || ((comb_chan_q == exp_chan_q[(PIPE-1)*3+:3]) &&
                                    (comb_first_q == exp_first_q[PIPE-1])))));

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
