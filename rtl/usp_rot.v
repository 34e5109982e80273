// ubiety-spectra rotating register base (specification sections 4.10 and 6.1a): maps the four
// read codes and three write destinations of the instruction in D to physical registers, and
// steps the base RRB after each instruction. RRB and RSZ - RRB are both registered so that
// stage D needs one 5-bit add or subtract, two compares and a 3:1 select per code.
module usp_rot (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [ 5:0] ldr_rsz,
    input  wire        ctrl_seq_start,
    input  wire        seq_valid_d,
    input  wire [ 4:0] top_rstep_d,
    input  wire [19:0] top_ra_d,
    input  wire [14:0] top_wdst_d,
    output wire [19:0] rot_ra_d,
    output wire [14:0] rot_wdst_d,
    output reg  [ 4:0] rot_rrb_q
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset of them
  `include "usp_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer ROT_IDX_W = USP_RF_IDX_W;  // register index width
  localparam integer ROT_SZ_W = USP_HDR_RSZ_W;  // region size width, 0..32
  localparam integer ROT_NCODE = USP_NRPORT + USP_NWPORT;  // codes mapped per instruction

  reg  [           ROT_SZ_W-1:0] rot_wrap_q;  // RSZ - RRB: first logical code that wraps to r0

  wire [ROT_NCODE*ROT_IDX_W-1:0] rot_code_d;
  wire [ROT_NCODE*ROT_IDX_W-1:0] rot_phys_d;
  wire [           ROT_SZ_W-1:0] rot_step_w;
  wire                           rot_step_wraps;
  wire [          USP_RRB_W-1:0] rot_rrb_next;
  wire [           ROT_SZ_W-1:0] rot_wrap_next;

  genvar code_gi;

  assign rot_code_d = {top_wdst_d, top_ra_d};

  // Logical to physical, per code: static above the region, otherwise (q + RRB) mod RSZ as
  // one of two precomputed sums chosen by a compare against the registered RSZ - RRB.
  generate
    for (code_gi = 0; code_gi < ROT_NCODE; code_gi = code_gi + 1) begin : g_code
      wire [ROT_IDX_W-1:0] rot_q_d;
      wire                 rot_static_d;
      wire                 rot_wrap_d;
      wire [ROT_IDX_W-1:0] rot_up_d;
      wire [ROT_IDX_W-1:0] rot_down_d;
      assign rot_q_d = rot_code_d[code_gi*ROT_IDX_W+:ROT_IDX_W];
      assign rot_static_d = ({1'b0, rot_q_d} >= ldr_rsz);
      assign rot_wrap_d = ({1'b0, rot_q_d} >= rot_wrap_q);
      assign rot_up_d = rot_q_d + rot_rrb_q;
      // only selected with q >= RSZ - RRB, so RSZ - RRB <= 31 there and 5 bits suffice
      assign rot_down_d = rot_q_d - rot_wrap_q[ROT_IDX_W-1:0];
      assign rot_phys_d[code_gi*ROT_IDX_W+:ROT_IDX_W] =
          rot_static_d ? rot_q_d : (rot_wrap_d ? rot_down_d : rot_up_d);
    end
  endgenerate

  assign rot_ra_d = rot_phys_d[0+:USP_NRPORT*ROT_IDX_W];
  assign rot_wdst_d = rot_phys_d[USP_NRPORT*ROT_IDX_W+:USP_NWPORT*ROT_IDX_W];

  // Step: RRB + step reaches RSZ exactly when step >= RSZ - RRB; the validator keeps
  // step < RSZ, so one conditional subtraction is the modulo and both registers follow.
  assign rot_step_w = {1'b0, top_rstep_d};
  assign rot_step_wraps = (rot_step_w >= rot_wrap_q);
  assign rot_rrb_next   = rot_step_wraps ? top_rstep_d - rot_wrap_q[USP_RRB_W-1:0] :
      rot_rrb_q + top_rstep_d;
  assign rot_wrap_next  = rot_step_wraps ? ldr_rsz + rot_wrap_q - rot_step_w :
      rot_wrap_q - rot_step_w;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_rrb_q  <= {USP_RRB_W{1'b0}};
      rot_wrap_q <= {ROT_SZ_W{1'b0}};
    end else if (ctrl_seq_start) begin
      // every frame starts at RRB = 0
      rot_rrb_q  <= {USP_RRB_W{1'b0}};
      rot_wrap_q <= ldr_rsz;
    end else if (seq_valid_d) begin
      rot_rrb_q  <= rot_rrb_next;
      rot_wrap_q <= rot_wrap_next;
    end
  end

endmodule
