// Lockstep comparator error stage (lockstep comparator specification, sections 5, 6 and 9.4):
// two error rails fed by their own tree and their own copy of enable and mask, the two-rail
// error pair, the comparator fault checks, the fatal latch, the compared-sample counter, the
// sticky mismatch and group mask and the first mismatch.
module lsc_err #(
    parameter integer G = 7
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         lsc_cmp_en,
    input  wire         regs_en,
    input  wire         regs_en_n,
    input  wire [G-1:0] regs_gmask,
    input  wire [G-1:0] regs_gmask_n,
    input  wire [G-1:0] cmp_mis_a_q,
    input  wire [G-1:0] cmp_eq_b_q,
    input  wire [G-1:0] cmp_dis,
    input  wire         st_eval_a_q,
    input  wire         st_eval_b_q,
    input  wire         regs_mis_clr,
    input  wire [G-1:0] regs_gsticky_clr,
    output reg          err_act_q,
    output reg          err_p_q,
    output reg          err_n_q,
    output reg          err_fatal_q,
    output reg          err_fault_q,
    output reg  [ 31:0] err_cnt_q,
    output wire         err_dis_any,
    output reg          err_mis_st_q,
    output reg  [G-1:0] err_gsticky_q,
    output reg  [G-1:0] err_first_grp_q,
    output reg  [ 31:0] err_first_cyc_q
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "lsc_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam [LSC_CNT_W-1:0] ERR_CNT_MAX = {LSC_CNT_W{1'b1}};

  reg          err_act_b_q;  // rail B's active flag, from the complement copy of CTRL.EN
  reg          err_mis_q;  // the sample of the edge before was a mismatch
  reg  [G-1:0] err_grp_q;  // with err_mis_q: its groups
  reg  [ 31:0] err_cyc_q;  // with err_mis_q: its count
  wire         err_first_take;

  wire [G-1:0] err_en_a;
  wire [G-1:0] err_en_b;
  wire [G-1:0] err_mis_a;
  wire [G-1:0] err_eq_b;
  // the rails' per-group nets are kept apart: each rail is built from its own tree and copies
  (* keep *)
  wire [G-1:0] err_hit_a;
  (* keep *)
  wire [G-1:0] err_ok_b;
  wire         err_any_a;
  wire         err_all_ok_b;
  wire         err_mis_now;
  wire         err_tree_fault;
  wire         err_rail_fault;
  wire         err_cfg_fault;
  wire         err_out_fault;
  wire         err_stat_fault;
  wire         err_fault_now;

  assign err_en_a = {G{err_act_q}} & regs_gmask;
  assign err_en_b = {G{err_act_b_q}} & ~regs_gmask_n;

  // In a self-test evaluation cycle the injected tree is replaced by the other one.
  assign err_mis_a = st_eval_a_q ? ~cmp_eq_b_q : cmp_mis_a_q;
  assign err_eq_b = st_eval_b_q ? ~cmp_mis_a_q : cmp_eq_b_q;

  // rail A: active high "some enabled group differs"; rail B: active high "all enabled equal"
  assign err_hit_a = err_en_a & err_mis_a;
  assign err_ok_b = ~err_en_b | err_eq_b;
  assign err_any_a = |err_hit_a;
  assign err_all_ok_b = &err_ok_b;
  assign err_mis_now = err_any_a || !err_all_ok_b;

  // Comparator faults: trees disagree (expected while the self-test evaluates), rails
  // disagree, a setting and its complement copy agree, the output pair is not a code word or
  // disagrees with the mismatch pulse that feeds the fatal latch and the status.
  // the self-test checks this OR too: it must see the injected disagreement
  assign err_dis_any = |cmp_dis;
  assign err_tree_fault = err_dis_any && !(st_eval_a_q || st_eval_b_q);
  assign err_rail_fault = (err_any_a == err_all_ok_b);
  assign err_cfg_fault = (regs_en == regs_en_n) || (|(regs_gmask ~^ regs_gmask_n));
  assign err_out_fault = (err_p_q == err_n_q);
  assign err_stat_fault = (err_mis_q != (err_p_q || !err_n_q));
  assign err_fault_now = err_tree_fault || err_rail_fault || err_cfg_fault || err_out_fault
      || err_stat_fault;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_act_q   <= 1'b0;
      err_act_b_q <= 1'b0;
      err_p_q     <= LSC_PAIR_OK[1];
      err_n_q     <= LSC_PAIR_OK[0];
      err_fatal_q <= 1'b0;
      err_mis_q   <= 1'b0;
      err_grp_q   <= {G{1'b0}};
      err_cyc_q   <= {LSC_CNT_W{1'b0}};
      err_fault_q <= 1'b0;
      err_cnt_q   <= {LSC_CNT_W{1'b0}};
    end else begin
      // the active flags travel with the sample into the tree flops
      err_act_q   <= regs_en && lsc_cmp_en;
      err_act_b_q <= !regs_en_n && lsc_cmp_en;
      err_p_q     <= err_any_a;
      err_n_q     <= err_all_ok_b;
      // only reset clears the fatal latch
      err_fatal_q <= err_fatal_q || err_mis_now || err_fault_now;
      err_mis_q   <= err_mis_now;
      err_grp_q   <= err_hit_a | ~err_ok_b;
      err_cyc_q   <= err_cnt_q;
      err_fault_q <= err_fault_now;
      // count of active samples since the last inactive one, saturating
      if (!err_act_q) begin
        err_cnt_q <= {LSC_CNT_W{1'b0}};
      end else if (err_cnt_q != ERR_CNT_MAX) begin
        err_cnt_q <= err_cnt_q + 1'b1;
      end
    end
  end

  // Sticky mismatch (STATUS.MISMATCH), group mask and first mismatch, one edge after the pulse.
  // The first mismatch is taken when MISMATCH is clear or cleared in the same edge; a bit that
  // sets in the edge of its clearing write stays set.
  assign err_first_take = err_mis_q && (!err_mis_st_q || regs_mis_clr);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_mis_st_q    <= 1'b0;
      err_gsticky_q   <= {G{1'b0}};
      err_first_grp_q <= {G{1'b0}};
      err_first_cyc_q <= {LSC_CNT_W{1'b0}};
    end else begin
      err_mis_st_q  <= (err_mis_st_q && !regs_mis_clr) || err_mis_q;
      err_gsticky_q <= (err_gsticky_q & ~regs_gsticky_clr) | err_grp_q;
      if (err_first_take) begin
        err_first_grp_q <= err_grp_q;
        err_first_cyc_q <= err_cyc_q;
      end
    end
  end

endmodule
