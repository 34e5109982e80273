// Concurrent-SVA twins of the lockstep comparator's formal properties (formal/lsc_*_props.sv),
// run in Verilator by the benches tb/lsc/unit/formal_sva_<proof>/: the same statements as
// implications, over the same wiring (formal/lsc_core.svh). PROPS selects the set: 0 latency,
// 1 two-rail, 2 self-test.
module lsc_formal_sva #(
    parameter integer PROPS = 0,
    parameter integer G = 3
) (
    input logic         clk,
    input logic         rsync_rst_n,
    input logic         sample_act,   // lsc_cmp_en && CTRL.EN in the sample's cycle
    input logic [G-1:0] sample_diff,  // groups where shadow != main delayed, same cycle
    input logic [G-1:0] regs_gmask,
    input logic         err_p_q,
    input logic         err_n_q,
    input logic         err_fatal_q,
    input logic         err_mis_q,
    input logic         err_fault_q,
    input logic         st_done_q,
    input logic [G-1:0] st_fail_q
);
  if (PROPS == 0) begin : g_latency
    a_latency :
    assert property (@(posedge clk) disable iff (!rsync_rst_n) $past(
        rsync_rst_n, 2
    ) && $past(
        sample_act, 2
    ) && (|($past(
        sample_diff, 2
    ) & $past(
        regs_gmask, 1
    ))) |-> err_fatal_q && err_p_q && !err_n_q)
    else $error("lsc_formal_sva: mismatch not on the pair and fatal at s + 1");
    a_fatal_holds :
    assert property (@(posedge clk) disable iff (!rsync_rst_n) err_fatal_q |=> err_fatal_q)
    else $error("lsc_formal_sva: fatal fell");
  end else if (PROPS == 1) begin : g_tworail
    a_two_rail :
    assert property (@(posedge clk) disable iff (!rsync_rst_n) err_p_q != err_n_q)
    else $error("lsc_formal_sva: error pair not a code word");
    a_no_fault :
    assert property (@(posedge clk) disable iff (!rsync_rst_n) !err_fault_q)
    else $error("lsc_formal_sva: fault on a fault-free comparator");
    a_pair_fatal :
    assert property (@(posedge clk) disable iff (!rsync_rst_n) err_p_q |-> err_fatal_q)
    else $error("lsc_formal_sva: mismatch on the pair without fatal");
    a_pulse_pair :
    assert property (@(posedge clk) disable iff (!rsync_rst_n) err_mis_q == err_p_q)
    else $error("lsc_formal_sva: mismatch pulse and pair disagree");
  end else begin : g_selftest
    a_no_fatal :
    assert property (@(posedge clk) disable iff (!rsync_rst_n) !err_fatal_q && !err_p_q && err_n_q)
    else $error("lsc_formal_sva: a self-test raised an error");
    a_pass :
    assert property (@(posedge clk) disable iff (!rsync_rst_n) st_done_q |-> st_fail_q == '0)
    else $error("lsc_formal_sva: a self-test failed on a fault-free comparator");
  end
endmodule
