// ubiety-spectra load-time validator (specification sections 4.1, 4.8, 4.9, 4.10 and 8):
// checks one 160-bit instruction word against the rules of section 8 in their priority order
// and returns the first failing code, or USP_ERR_NONE. Purely combinational.
module usp_validate #(
    parameter [32:0] LINK_MASK = {33{1'b1}}
) (
    input  wire [159:0] ldr_val_word,
    input  wire [  8:0] ldr_val_index,
    input  wire [  9:0] ldr_val_count,
    input  wire [  1:0] ldr_val_depth,
    input  wire [  8:0] ldr_val_top_end,
    input  wire [  5:0] ldr_val_rsz,
    output reg  [  3:0] val_err_code
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset of them
  `include "usp_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam [10:0] VAL_MIN_BODY = USP_LOOP_MIN_BODY[10:0];
  localparam [1:0] VAL_DEPTH_MAX = USP_LOOP_DEPTH[1:0];

  genvar gi;
  genvar gj;

  // per-field rule hits, reduced below
  wire [               USP_NRPORT-1:0] val_ra_bad;
  wire [               USP_NWPORT-1:0] val_wdst_bad;
  wire [                USP_NFUIN-1:0] val_sel_bad;
  wire [               USP_NWPORT-1:0] val_wsrc_bad;
  wire [                USP_NFUIN-1:0] val_sel_link_bad;
  wire [               USP_NWPORT-1:0] val_wsrc_link_bad;
  wire [                 USP_NMAC-1:0] val_ptr_bad;
  wire [               USP_NWPORT-1:0] val_wp_act;
  wire [USP_NWPORT*USP_F_WP_DST_W-1:0] val_wdst;
  wire [               USP_NWPORT-1:0] val_wconf_hit;

  wire [                          3:0] val_alu_op;
  wire [                          1:0] val_alu_am;
  wire [                          1:0] val_seq_op;
  wire [                          5:0] val_rstep_w;
  wire [                         10:0] val_end_w;
  wire [                         10:0] val_index_w;
  wire [                         10:0] val_count_w;
  wire [                         10:0] val_top_end_w;

  wire                                 val_reg_bad;
  wire                                 val_unit_bad;
  wire                                 val_link_bad;
  wire                                 val_op_bad;
  wire                                 val_rot_bad;
  wire                                 val_wconf_bad;
  wire                                 val_loop_bad;
  wire                                 val_end_bad;

  generate
    // REG: register codes 32..63 on a read port
    for (gi = 0; gi < USP_NRPORT; gi = gi + 1) begin : g_ra
      assign val_ra_bad[gi] = ldr_val_word[USP_F_RA_LSB+USP_F_RA_W*gi+USP_F_RA_W-1];
    end

    // FU-input selects: UNIT for codes 5..7, LINK for a code whose read link is absent
    for (gi = 0; gi < USP_NFUIN; gi = gi + 1) begin : g_sel
      wire [USP_F_SEL_W-1:0] val_sel;
      wire [ USP_NRPORT-1:0] val_sel_hit;
      assign val_sel = ldr_val_word[USP_F_SEL_LSB+USP_F_SEL_W*gi+:USP_F_SEL_W];
      assign val_sel_bad[gi] = (val_sel > USP_SEL_MAX);
      for (gj = 0; gj < USP_NRPORT; gj = gj + 1) begin : g_port
        localparam [USP_F_SEL_W-1:0] SEL_CODE = gj + 1;
        assign val_sel_hit[gj] = (val_sel == SEL_CODE) && !LINK_MASK[USP_NRPORT*gi+gj];
      end
      assign val_sel_link_bad[gi] = |val_sel_hit;
    end

    // Write ports: REG for destinations 32..63, UNIT for sources 4..7, LINK for an absent
    // write link
    for (gi = 0; gi < USP_NWPORT; gi = gi + 1) begin : g_wp
      wire [USP_F_WP_SRC_W-1:0] val_wsrc;
      wire [       USP_NFU-1:0] val_wsrc_hit;
      assign val_wsrc =
          ldr_val_word[USP_F_WP_LSB+USP_F_WP_STRIDE*gi+USP_F_WP_SRC_OFS+:USP_F_WP_SRC_W];
      assign val_wdst[USP_F_WP_DST_W*gi+:USP_F_WP_DST_W] =
          ldr_val_word[USP_F_WP_LSB+USP_F_WP_STRIDE*gi+USP_F_WP_DST_OFS+:USP_F_WP_DST_W];
      assign val_wdst_bad[gi] = val_wdst[USP_F_WP_DST_W*gi+USP_F_WP_DST_W-1];
      assign val_wsrc_bad[gi] = (val_wsrc > USP_WSRC_ALU);
      assign val_wp_act[gi] = (val_wsrc != USP_WSRC_NONE);
      for (gj = 0; gj < USP_NFU; gj = gj + 1) begin : g_fu
        localparam [USP_F_WP_SRC_W-1:0] SRC_CODE = gj + 1;
        assign val_wsrc_hit[gj] = (val_wsrc == SRC_CODE) &&
            !LINK_MASK[USP_LINK_WR_BASE+USP_NFU*gi+gj];
      end
      assign val_wsrc_link_bad[gi] = |val_wsrc_hit;
    end

    // OP: MAC pointer control 3
    for (gi = 0; gi < USP_NMAC; gi = gi + 1) begin : g_mac
      assign val_ptr_bad[gi] =
          (ldr_val_word[USP_F_MAC_LSB+USP_F_MAC_STRIDE*gi+USP_F_MAC_PTR_OFS+:USP_F_MAC_PTR_W]
           == USP_PTR_UNDEF);
    end
  endgenerate

  // WCONF: two active write ports with one destination (pairs 0-1, 0-2, 1-2)
  assign val_wconf_hit[0] = val_wp_act[0] && val_wp_act[1] &&
      (val_wdst[0*USP_F_WP_DST_W+:USP_F_WP_DST_W] == val_wdst[1*USP_F_WP_DST_W+:USP_F_WP_DST_W]);
  assign val_wconf_hit[1] = val_wp_act[0] && val_wp_act[2] &&
      (val_wdst[0*USP_F_WP_DST_W+:USP_F_WP_DST_W] == val_wdst[2*USP_F_WP_DST_W+:USP_F_WP_DST_W]);
  assign val_wconf_hit[2] = val_wp_act[1] && val_wp_act[2] &&
      (val_wdst[1*USP_F_WP_DST_W+:USP_F_WP_DST_W] == val_wdst[2*USP_F_WP_DST_W+:USP_F_WP_DST_W]);

  assign val_alu_op = ldr_val_word[USP_F_ALU_LSB+USP_F_ALU_OP_OFS+:USP_F_ALU_OP_W];
  assign val_alu_am = ldr_val_word[USP_F_ALU_LSB+USP_F_ALU_AM_OFS+:USP_F_ALU_AM_W];
  assign val_seq_op = ldr_val_word[USP_F_SEQ_LSB+USP_F_SEQ_OP_OFS+:USP_F_SEQ_OP_W];
  assign val_rstep_w = {1'b0, ldr_val_word[USP_F_ROT_LSB+:USP_F_ROT_W]};

  // Loop bounds in 11 bits so that j + 3 and end + 2 never wrap.
  assign val_end_w = {2'b00, ldr_val_word[USP_F_SEQ_LSB+USP_F_SEQ_END_OFS+:USP_F_SEQ_END_W]};
  assign val_index_w = {2'b00, ldr_val_index};
  assign val_count_w = {1'b0, ldr_val_count};
  assign val_top_end_w = {2'b00, ldr_val_top_end};

  assign val_reg_bad = (|val_ra_bad) || (|val_wdst_bad);
  assign val_unit_bad = (|val_sel_bad) || (|val_wsrc_bad);
  assign val_link_bad = (|val_sel_link_bad) || (|val_wsrc_link_bad);
  assign val_op_bad = (|val_ptr_bad) || (val_alu_op > USP_ALU_LAST) || (val_alu_am == 2'd3) ||
      ((val_alu_am != USP_AM_IMM) && (val_alu_op != USP_ALU_LD) && (val_alu_op != USP_ALU_ST)) ||
      (val_seq_op == 2'd3) || (ldr_val_word[USP_F_RSVD_LSB+:USP_F_RSVD_W] != {USP_F_RSVD_W{1'b0}});
  // ROT: a step needs a region and stays below its size (so RSZ = 0 allows step 0 only)
  assign val_rot_bad = (val_rstep_w != 6'd0) && (val_rstep_w >= ldr_val_rsz);
  assign val_wconf_bad = |val_wconf_hit;
  // LOOP: body too short, END inside the body, not strictly inside the active loop, or a
  // third nesting level
  assign val_loop_bad = (val_seq_op == USP_SEQ_LOOP) &&
      ((val_end_w < val_index_w + VAL_MIN_BODY) || (val_end_w + 11'd2 > val_count_w) ||
       ((ldr_val_depth == 2'd1) && (val_end_w >= val_top_end_w)) ||
       (ldr_val_depth >= VAL_DEPTH_MAX));
  // END: exactly one END, at N - 1
  assign val_end_bad = (val_seq_op == USP_SEQ_END) != (val_index_w + 11'd1 == val_count_w);

  // Section 8 priority order: REG, UNIT, LINK, OP, ROT, WCONF, LOOP, END.
  always @(*) begin
    if (val_reg_bad) begin
      val_err_code = USP_ERR_REG;
    end else if (val_unit_bad) begin
      val_err_code = USP_ERR_UNIT;
    end else if (val_link_bad) begin
      val_err_code = USP_ERR_LINK;
    end else if (val_op_bad) begin
      val_err_code = USP_ERR_OP;
    end else if (val_rot_bad) begin
      val_err_code = USP_ERR_ROT;
    end else if (val_wconf_bad) begin
      val_err_code = USP_ERR_WCONF;
    end else if (val_loop_bad) begin
      val_err_code = USP_ERR_LOOP;
    end else if (val_end_bad) begin
      val_err_code = USP_ERR_END;
    end else begin
      val_err_code = USP_ERR_NONE;
    end
  end

endmodule
