// Cover points of the lockstep comparator test plan, bound into lsc_top by the top-level and
// pair builds; tb/coverage_report.py reads them from the coverage data (module lsc_top_cover).
module lsc_top_cover #(
    parameter integer G = 7
) (
    input logic         clk,
    input logic         rsync_rst_n,
    input logic         lsc_err_p,
    input logic         lsc_err_n,
    input logic         lsc_fatal,
    input logic         lsc_irq,
    input logic         err_mis_q,
    input logic [G-1:0] err_grp_q,
    input logic         err_fault_q,
    input logic         err_act_q,
    input logic [ 31:0] err_cnt_q,
    input logic         st_busy_q,
    input logic         st_done_q,
    input logic [G-1:0] st_fail_q,
    input logic         st_eval_a_q,
    input logic         st_eval_b_q,
    input logic         regs_st_start,
    input logic         PSEL,
    input logic         PENABLE,
    input logic         PSLVERR
);
  c_mismatch :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) err_mis_q);
  c_mismatch_multi_group :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) err_mis_q && !$onehot(err_grp_q));
  c_mismatch_back_to_back :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) err_mis_q ##1 err_mis_q);
  c_mismatch_in_eval :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) (st_eval_a_q || st_eval_b_q) ##1 err_mis_q);
  c_fault :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) err_fault_q);
  c_code_violation :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) lsc_err_p == lsc_err_n);
  c_fatal :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) $rose(lsc_fatal));
  c_irq :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) $rose(lsc_irq));
  c_selftest_pass :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) st_done_q && st_fail_q == '0);
  c_selftest_fail :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) st_done_q && st_fail_q != '0);
  c_start_while_busy :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) st_busy_q && PSEL && PENABLE);
  c_compare_restart :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) !err_act_q ##1 err_act_q);
  c_counter_saturated :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) err_cnt_q == 32'hFFFF_FFFF);
  c_slverr :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) PSEL && PENABLE && PSLVERR);
endmodule
