// Functional cover points of the sigma-delta front end test plan (section 5, release 1.1),
// bound to sdf_top in the Verilator build. Each cover property is counted by --coverage-user;
// the coverage target fails when one of them is never hit in the top tests.
module sdf_top_cover (
    input logic        clk,
    input logic        rsync_rst_n,
    input logic [ 7:0] comb_valid_q,
    input logic [ 7:0] comb_ack,
    input logic [23:0] integ_age_q,
    input logic [ 7:0] integ_bound_q,
    input logic [ 7:0] cmp_bound_q,
    input logic [ 7:0] regs_df_run,
    input logic [ 7:0] regs_cmp_run,
    input logic [ 7:0] df_pend,
    input logic [ 7:0] cmp_pend,
    input logic [ 7:0] evf_hi,
    input logic [ 7:0] evf_lo,
    input logic [ 7:0] regs_evf_hi_en,
    input logic [ 7:0] regs_evf_lo_en,
    input logic [ 7:0] mdec_take_q,
    input logic [ 7:0] mdec_err_q,
    input logic [ 7:0] fifo_drop_q,
    input logic [16:0] sync_held_q
);
  logic [7:0] served_age0;
  logic [7:0] served_age7;
  always_comb begin
    for (int c = 0; c < 8; c++) begin
      served_age0[c] = comb_ack[c] && (integ_age_q[3*c+:3] == 3'd0);
      served_age7[c] = comb_ack[c] && (integ_age_q[3*c+:3] == 3'd7);
    end
  end

  // ------------------------------------------------------------ fixed latency (5.4), FIFO (8)
  c_req_age0 :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) |served_age0);
  c_req_age7 :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) |served_age7);
  c_fifo_two_writes :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) $countones(comb_valid_q) >= 2);
  c_fifo_four_writes :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) $countones(comb_valid_q) >= 4);
  c_fifo_drop_two :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) $countones(fifo_drop_q) >= 2);
  // ------------------------------------------------------------ staged sets (5.5, 6.5)
  c_df_commit_bound :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) |(df_pend & integ_bound_q));
  c_df_commit_stop :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) |(df_pend & ~regs_df_run));
  c_cmp_commit_bound :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) |(cmp_pend & cmp_bound_q));
  c_cmp_commit_stop :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) |(cmp_pend & ~regs_cmp_run));
  // ------------------------------------------------------------ event filters (6.3)
  c_evf_hi_vote_set :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) |(evf_hi & ~$past(
      evf_hi
  ) & regs_evf_hi_en));
  c_evf_lo_vote_set :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) |(evf_lo & ~$past(
      evf_lo
  ) & regs_evf_lo_en));
  c_evf_hi_vote_clear :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) |(~evf_hi & $past(
      evf_hi
  ) & regs_evf_hi_en & regs_cmp_run));
  c_evf_bypass_set :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) |(evf_hi & ~$past(
      evf_hi
  ) & ~regs_evf_hi_en));
  // ------------------------------------------------------------ Manchester (4.3), meta (4.4)
  c_man_bit :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) |mdec_take_q);
  c_man_two_bits :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) $countones(mdec_take_q) >= 2);
  c_man_error :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) |mdec_err_q);
  c_meta_hold :
  cover property (@(posedge clk) disable iff (!rsync_rst_n) |sync_held_q);
endmodule
