// Comb schedule checker, bound to each sdf_integ (sigma-delta front end specification,
// section 5.4): a pending request is taken within 8 cycles, and while it waits its snapshot is
// not overwritten; the request only ends by the comb's ack or a stop; its age is the cycles it
// has waited (0 in its first cycle).
module sdf_comb_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        regs_run,
    input logic        comb_ack,
    input logic        integ_req_q,
    input logic [ 2:0] integ_age_q,
    input logic [32:0] integ_snap_q,
    input logic        integ_newest_q
);
  integer chk_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_wait_q <= 0;
    else if (integ_req_q && !comb_ack) chk_wait_q <= chk_wait_q + 1;
    else chk_wait_q <= 0;
  end

  a_ack_within_slots :
  assert property (@(posedge clk) disable iff (!rst_n) chk_wait_q < 8)
  else $error("sdf_comb_chk: request pending %0d cycles", chk_wait_q);

  a_age :
  assert property (@(posedge clk) disable iff (!rst_n) integ_req_q |-> integ_age_q == chk_wait_q)
  else $error("sdf_comb_chk: age %0d after %0d cycles pending", integ_age_q, chk_wait_q);

  a_ack_only_pending :
  assert property (@(posedge clk) disable iff (!rst_n) comb_ack |-> integ_req_q)
  else $error("sdf_comb_chk: ack without a request");

  a_snapshot_kept :
  assert property (@(posedge clk) disable iff (!rst_n) integ_req_q && !comb_ack && regs_run |=>
      integ_req_q && $stable(
      integ_snap_q
  ) && $stable(
      integ_newest_q
  ))
  else $error("sdf_comb_chk: pending snapshot overwritten or request lost");
endmodule
