// Concurrent-SVA twins of the sdf_regs formal properties (formal/sdf_regs_props.sv, R1..R10)
// against the same register model (sdf_regs_model), with the APB4 master rules of the formal
// environment as assume properties (simulation checks that the stimulus obeys them).
// Bound to sdf_regs; fsva_hits counts non-vacuous evaluations, fsva_errors the PSLVERR ones.
module sdf_regs_formal_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         PSEL,
    input logic         PENABLE,
    input logic         PWRITE,
    input logic [ 11:0] PADDR,
    input logic [ 31:0] PWDATA,
    input logic [  3:0] PSTRB,
    input logic [  2:0] PPROT,
    input logic [ 31:0] PRDATA,
    input logic         PREADY,
    input logic         PSLVERR,
    input logic         sync_pin_q,
    input logic [  7:0] evf_hi,
    input logic [  7:0] evf_lo,
    input logic [  7:0] sup_loss_q,
    input logic [  7:0] sup_stuck_q,
    input logic [  7:0] sup_mderr_q,
    input logic [  7:0] fifo_drop_q,
    input logic [  4:0] fifo_level_q,
    input logic [  7:0] comb_valid_q,
    input logic [127:0] comb_data_q,
    input logic [  7:0] comb_sat_q,
    input logic [  7:0] integ_bound_q,
    input logic [  7:0] cmp_bound_q,
    input logic         regs_irq_q,
    input logic         regs_mclk_en,
    input logic [  5:0] regs_mclk_div,
    input logic [  7:0] regs_ch_en,
    input logic [  7:0] regs_df_run,
    input logic [  7:0] regs_cmp_run,
    input logic [  7:0] regs_sync_en,
    input logic         regs_sync_pulse,
    input logic [ 15:0] regs_mode,
    input logic [  7:0] regs_ckpol,
    input logic [ 55:0] regs_sdly,
    input logic [ 63:0] regs_mper,
    input logic [ 23:0] regs_df_ord,
    input logic [ 63:0] regs_df_ratio_m1,
    input logic [ 39:0] regs_df_shift,
    input logic [255:0] regs_df_ofs,
    input logic [ 15:0] regs_cmp_ord,
    input logic [ 39:0] regs_cmp_ratio_m1,
    input logic [127:0] regs_cmp_hyst,
    input logic [127:0] regs_thr_hi,
    input logic [127:0] regs_thr_lo,
    input logic [  7:0] regs_evf_hi_en,
    input logic [ 39:0] regs_evf_hi_w_m1,
    input logic [ 39:0] regs_evf_hi_t_m1,
    input logic [  7:0] regs_evf_lo_en,
    input logic [ 39:0] regs_evf_lo_w_m1,
    input logic [ 39:0] regs_evf_lo_t_m1,
    input logic [127:0] regs_timeout,
    input logic [ 63:0] regs_stuck_n,
    // state inside sdf_regs
    input logic [ 31:0] regs_status_q,
    input logic [  7:0] regs_status2_ovf_q,
    input logic [  7:0] regs_status2_mderr_q,
    input logic [ 31:0] regs_irq_en_q,
    input logic [  8:0] regs_irq_en2_q,
    input logic [  7:0] regs_irq_en2_mderr_q,
    input logic [  4:0] regs_fifo_thr_q,
    input logic [  7:0] regs_df_en_q,
    input logic [  7:0] regs_cmp_en_q
);
  `include "sdf_defs.vh"

  localparam integer SET_W = 1375;  // all settings outputs
  localparam integer LOCK_W = 78;  // the settings of one channel that CTRL.EN locks
  localparam integer FIXED_W = SET_W - 40 - 256 - 3 * 128;  // settings only a write changes

  // ------------------------------------------------------------ register model (section 9)
  logic             rm_err;
  logic             rm_wr_ok;
  logic [     31:0] rm_rd_word;
  logic [SET_W-1:0] rm_settings;
  logic [     31:0] rm_status;
  logic [     15:0] rm_status2;
  logic [     31:0] rm_live_rise;
  logic             rm_irq_next;
  logic             rm_sync_next;
  // verilator lint_off UNUSEDSIGNAL
  // proof lemmas of the formal wrapper: the properties here do not need them
  logic [      7:0] rm_df_en;
  logic [      7:0] rm_cmp_en;
  logic [    127:0] rm_data;
  logic [      7:0] rm_sat;
  logic [     31:0] rm_irq_en;
  logic [      8:0] rm_irq_en2;
  logic [      7:0] rm_irq_en2_mderr;
  logic [      4:0] rm_fifo_thr;
  logic [     31:0] rm_live_prev;
  logic             rm_pin_prev;
  logic [      7:0] rm_df_pend;
  logic [      7:0] rm_cmp_pend;
  logic [    295:0] rm_df_nxt;
  logic [    383:0] rm_cmp_nxt;
  logic [    127:0] rm_mdec;
  logic             rm_clean;
  // verilator lint_on UNUSEDSIGNAL

  sdf_regs_model u_model (.*);

  logic setup;
  logic access;
  assign setup  = PSEL && !PENABLE;
  assign access = PSEL && PENABLE;

  logic [SET_W-1:0] settings;
  assign settings = {
    regs_mclk_en,
    regs_mclk_div,
    regs_ch_en,
    regs_df_run,
    regs_cmp_run,
    regs_sync_en,
    regs_mode,
    regs_ckpol,
    regs_sdly,
    regs_mper,
    regs_df_ord,
    regs_df_ratio_m1,
    regs_df_shift,
    regs_df_ofs,
    regs_cmp_ord,
    regs_cmp_ratio_m1,
    regs_cmp_hyst,
    regs_thr_hi,
    regs_thr_lo,
    regs_evf_hi_en,
    regs_evf_hi_w_m1,
    regs_evf_hi_t_m1,
    regs_evf_lo_en,
    regs_evf_lo_w_m1,
    regs_evf_lo_t_m1,
    regs_timeout,
    regs_stuck_n
  };
  logic [FIXED_W-1:0] fixed_set;
  assign fixed_set = {
    regs_mclk_en,
    regs_mclk_div,
    regs_ch_en,
    regs_df_run,
    regs_cmp_run,
    regs_sync_en,
    regs_mode,
    regs_ckpol,
    regs_sdly,
    regs_mper,
    regs_df_ord,
    regs_df_ratio_m1,
    regs_cmp_ord,
    regs_cmp_ratio_m1,
    regs_evf_hi_en,
    regs_evf_hi_w_m1,
    regs_evf_hi_t_m1,
    regs_evf_lo_en,
    regs_evf_lo_w_m1,
    regs_evf_lo_t_m1,
    regs_timeout,
    regs_stuck_n
  };
  logic [15:0] regs_status2_q;
  assign regs_status2_q = {regs_status2_mderr_q, regs_status2_ovf_q};

  logic [7:0][LOCK_W-1:0] ch_locked;
  always_comb begin
    for (int c = 0; c < 8; c++) begin
      ch_locked[c] = {
        regs_mode[c*2+:2],
        regs_ckpol[c],
        regs_sdly[c*7+:7],
        regs_mper[c*8+:8],
        regs_df_ord[c*3+:3],
        regs_df_ratio_m1[c*8+:8],
        regs_cmp_ord[c*2+:2],
        regs_cmp_ratio_m1[c*5+:5],
        regs_evf_hi_en[c],
        regs_evf_hi_w_m1[c*5+:5],
        regs_evf_hi_t_m1[c*5+:5],
        regs_evf_lo_en[c],
        regs_evf_lo_w_m1[c*5+:5],
        regs_evf_lo_t_m1[c*5+:5],
        regs_timeout[c*16+:16],
        regs_stuck_n[c*8+:8]
      };
    end
  end

  logic [51:0] transfer;
  logic [69:0] wstate;
  assign transfer = {PADDR, PWRITE, PWDATA, PSTRB, PPROT};
  assign wstate = {
    regs_irq_en_q,
    regs_irq_en2_q,
    regs_irq_en2_mderr_q,
    regs_fifo_thr_q,
    regs_df_en_q,
    regs_cmp_en_q
  };

  // ------------------------------------------------------------ environment assumptions
  // APB4 master: the access cycle follows its setup cycle with the same transfer, and only it.
  m_setup_access :
  assume property (@(posedge clk) disable iff (!rst_n) setup |=> access && (transfer == $past(
      transfer
  )))
  else $fatal(1, "regs formal env: setup not followed by its access cycle");
  m_access_after_setup :
  assume property (@(posedge clk) disable iff (!rst_n) access |-> $past(setup && rst_n))
  else $fatal(1, "regs formal env: access cycle without a setup cycle");

  // ------------------------------------------------------------ properties
  // R1 PREADY is always 1: no wait states.
  a_pready :
  assert property (@(posedge clk) PREADY)
  else $fatal(1, "sdf_regs: PREADY low");
  // R2 PRDATA and PSLVERR are zero outside the access phase.
  a_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !access |-> (PRDATA == 32'd0) && !PSLVERR)
  else $fatal(1, "sdf_regs: PRDATA %h PSLVERR %0b outside the access phase", PRDATA, PSLVERR);
  // R3 In the access phase PSLVERR is 1 exactly for the transfers of section 9.1.
  a_slverr :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> PSLVERR == rm_err)
  else
    $fatal(1, "sdf_regs: PSLVERR %0b at %h (write %0b), model %0b", PSLVERR, PADDR, PWRITE, rm_err);
  // R4 A read without error returns the register as it was in the setup cycle; a write or an
  // error returns 0.
  a_rdata :
  assert property (@(posedge clk) disable iff (!rst_n)
      access |-> PRDATA == ((PWRITE || rm_err) ? 32'd0 : $past(
      rm_rd_word
  )))
  else $fatal(1, "sdf_regs: PRDATA %h at %h, model %h", PRDATA, PADDR, $past(rm_rd_word));
  // R5 A transfer with PSLVERR changes no register (the sets in force move only by a commit)
  // and clears no status bit.
  a_err_no_change :
  assert property (@(posedge clk) disable iff (!rst_n) access && PSLVERR |=> (fixed_set == $past(
      fixed_set
  )) && (wstate == $past(
      wstate
  )) && (($past(
      regs_status_q
  ) & ~regs_status_q) == 32'd0) && (($past(
      regs_status2_q
  ) & ~regs_status2_q) == 16'd0))
  else $fatal(1, "sdf_regs: state changed by a transfer with PSLVERR");
  // R6 Settings outputs follow the register model.
  a_settings :
  assert property (@(posedge clk) disable iff (!rst_n) settings == rm_settings)
  else $fatal(1, "sdf_regs: settings outputs differ from the register model");
  // R8 STATUS and STATUS2 are write one to clear, a set winning over a clear.
  a_w1c :
  assert property (@(posedge clk) disable iff (!rst_n)
      (regs_status_q == rm_status) && (regs_status2_q == rm_status2))
  else
    $fatal(
        1,
        "sdf_regs: STATUS %h STATUS2 %h, model %h %h",
        regs_status_q,
        regs_status2_q,
        rm_status,
        rm_status2
    );
  // R9 A sticky bit rises only with its live flag or a drop pulse.
  a_sticky_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (((regs_status_q & ~$past(
      regs_status_q
  )) & ~$past(
      rm_live_rise
  )) == 32'd0) && (((regs_status2_q & ~$past(
      regs_status2_q
  )) & ~$past(
      {sup_mderr_q, fifo_drop_q}
  )) == 16'd0))
  else $fatal(1, "sdf_regs: sticky bit set without its live flag");
  // R10 sdf_irq and the sync event are flops one edge behind their conditions.
  a_irq_sync :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (regs_irq_q == $past(
      rm_irq_next
  )) && (regs_sync_pulse == $past(
      rm_sync_next
  )))
  else
    $fatal(
        1,
        "sdf_regs: irq %0b sync %0b, model %0b %0b",
        regs_irq_q,
        regs_sync_pulse,
        $past(
            rm_irq_next
        ),
        $past(
            rm_sync_next
        )
    );

  // R7 A channel's CLK, SUP, EVF and the structure of DF and CMP do not change while its EN is 1.
  for (genvar c = 0; c < 8; c++) begin : g_lock
    a_locked :
    assert property (@(posedge clk) disable iff (!rst_n) regs_ch_en[c] |=> $stable(ch_locked[c]))
    else $fatal(1, "sdf_regs: channel %0d settings changed while EN is 1", c);
  end

  // ------------------------------------------------------------ non-vacuous evaluations
  int unsigned fsva_hits = 0;
  int unsigned fsva_errors = 0;
  int unsigned fsva_writes = 0;
  int unsigned fsva_reads = 0;
  int unsigned fsva_clears = 0;  // W1C writes that cleared a set bit
  always_ff @(posedge clk) begin
    if (rst_n) begin
      fsva_hits <= fsva_hits + 32'd1 + 32'(access) * 32'd3 + 32'(|regs_ch_en);
      if (access && PSLVERR) fsva_errors <= fsva_errors + 32'd1;
      if (rm_wr_ok) fsva_writes <= fsva_writes + 32'd1;
      if (access && !PWRITE && !PSLVERR) fsva_reads <= fsva_reads + 32'd1;
      if (rm_wr_ok && (PADDR == SDF_A_STATUS) && |(rm_status & PWDATA))
        fsva_clears <= fsva_clears + 32'd1;
    end
  end

endmodule
