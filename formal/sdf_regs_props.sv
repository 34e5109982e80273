// Formal property wrapper of sdf_regs (sigma-delta front end specification, sections 9 and 11,
// release 1.1) against a register model written from the register map: PREADY = 1; PRDATA and
// PSLVERR loaded at the end of the setup phase, zero outside the access phase; PSLVERR exactly
// for the access rules; no state change on PSLVERR; locked settings; the settings in force
// (staged live sets included); write one to clear; sync event and interrupt. The APB master,
// the status sources, the boundaries and the samples are free inputs.
// The concurrent-SVA twin is tb/checkers/sdf_regs_formal_sva.sv.
module sdf_regs_props (
    input logic         clk,
    input logic         rst_n,
    input logic         PSEL,
    input logic         PENABLE,
    input logic         PWRITE,
    input logic [ 11:0] PADDR,
    input logic [ 31:0] PWDATA,
    input logic [  3:0] PSTRB,
    input logic [  2:0] PPROT,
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
    input logic [  7:0] cmp_bound_q
);
  `include "sdf_defs.vh"

  localparam integer SET_W = 1375;  // all settings outputs
  localparam integer LOCK_W = 78;  // the settings of one channel that CTRL.EN locks

  logic [ 31:0] PRDATA;
  logic         PREADY;
  logic         PSLVERR;
  logic         regs_irq_q;
  logic         regs_mclk_en;
  logic [  5:0] regs_mclk_div;
  logic [  7:0] regs_ch_en;
  logic [  7:0] regs_df_run;
  logic [  7:0] regs_cmp_run;
  logic [  7:0] regs_sync_en;
  logic         regs_sync_pulse;
  logic [ 15:0] regs_mode;
  logic [  7:0] regs_ckpol;
  logic [ 55:0] regs_sdly;
  logic [ 63:0] regs_mper;
  logic [ 23:0] regs_df_ord;
  logic [ 63:0] regs_df_ratio_m1;
  logic [ 39:0] regs_df_shift;
  logic [255:0] regs_df_ofs;
  logic [ 15:0] regs_cmp_ord;
  logic [ 39:0] regs_cmp_ratio_m1;
  logic [127:0] regs_cmp_hyst;
  logic [127:0] regs_thr_hi;
  logic [127:0] regs_thr_lo;
  logic [  7:0] regs_evf_hi_en;
  logic [ 39:0] regs_evf_hi_w_m1;
  logic [ 39:0] regs_evf_hi_t_m1;
  logic [  7:0] regs_evf_lo_en;
  logic [ 39:0] regs_evf_lo_w_m1;
  logic [ 39:0] regs_evf_lo_t_m1;
  logic [127:0] regs_timeout;
  logic [ 63:0] regs_stuck_n;

  sdf_regs u_dut (.*);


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

  sdf_regs_model u_model (.*);

  logic setup;
  logic access;
  assign setup  = PSEL && !PENABLE;
  assign access = PSEL && PENABLE;

  // settings outputs, in the order of the sdf_regs port list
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

  // the design's per-channel state (inside its generate blocks)
  logic [  7:0] dut_df_pend;
  logic [  7:0] dut_cmp_pend;
  logic [295:0] dut_df_nxt;
  logic [383:0] dut_cmp_nxt;
  logic [127:0] dut_mdec;
  for (genvar gc = 0; gc < 8; gc++) begin : g_probe
    assign dut_df_pend[gc] = u_dut.g_ch[gc].regs_df_pend_q;
    assign dut_cmp_pend[gc] = u_dut.g_ch[gc].regs_cmp_pend_q;
    assign dut_df_nxt[gc*37+:37] = {
      u_dut.g_ch[gc].regs_df_ofs_nxt_q, u_dut.g_ch[gc].regs_df_shift_nxt_q
    };
    assign dut_cmp_nxt[gc*48+:48] = {
      u_dut.g_ch[gc].regs_thr_hi_nxt_q,
      u_dut.g_ch[gc].regs_thr_lo_nxt_q,
      u_dut.g_ch[gc].regs_cmp_hyst_nxt_q
    };
    assign dut_mdec[gc*16+:16] = u_dut.g_ch[gc].regs_mderr_cnt_q;
  end
  logic [15:0] dut_status2;
  assign dut_status2 = {u_dut.regs_status2_mderr_q, u_dut.regs_status2_ovf_q};

  // settings that only a write changes (the sets in force also change at a commit) and the
  // next sets
  localparam integer FIXED_W = SET_W - 40 - 256 - 3 * 128 + 296 + 384;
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
    regs_stuck_n,
    dut_df_nxt,
    dut_cmp_nxt
  };

  // per channel, the settings that CTRL.EN locks (sections 9.3, 9.4: RW*, and the structural
  // fields of DF and CMP; the live fields are staged, not locked)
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



  // ------------------------------------------------------------ history
  logic past_valid;
  logic prev_rst_n;
  logic prev_setup;
  logic prev_err_access;  // an access cycle that returned PSLVERR
  logic [51:0] prev_transfer;  // PADDR, PWRITE, PWDATA, PSTRB, PPROT
  logic [31:0] prev_rd_word;
  logic prev_irq_next;
  logic prev_sync_next;
  logic [FIXED_W-1:0] prev_fixed;
  logic [31:0] prev_status;
  logic [15:0] prev_status2;
  logic [69:0] prev_wstate;
  logic [31:0] prev_live_rise;
  logic [15:0] prev_drop;  // MDERR events 15:8, drop pulses 7:0
  logic [7:0] prev_en;
  logic [7:0][LOCK_W-1:0] prev_ch_locked;
  logic [51:0] transfer;
  logic [69:0] wstate;  // writable state that no output shows
  logic [7:0] lock_broken;
  assign transfer = {PADDR, PWRITE, PWDATA, PSTRB, PPROT};
  assign wstate = {
    u_dut.regs_irq_en_q,
    u_dut.regs_irq_en2_q,
    u_dut.regs_irq_en2_mderr_q,
    u_dut.regs_fifo_thr_q,
    u_dut.regs_df_en_q,
    u_dut.regs_cmp_en_q
  };

  initial past_valid = 1'b0;
  always_ff @(posedge clk) begin
    past_valid      <= 1'b1;
    prev_rst_n      <= rst_n;
    prev_setup      <= setup;
    prev_err_access <= access && PSLVERR;
    prev_transfer   <= transfer;
    prev_rd_word    <= rm_rd_word;
    prev_irq_next   <= rm_irq_next;
    prev_sync_next  <= rm_sync_next;
    prev_fixed      <= fixed_set;
    prev_status     <= u_dut.regs_status_q;
    prev_status2    <= dut_status2;
    prev_wstate     <= wstate;
    prev_live_rise  <= rm_live_rise;
    prev_drop       <= {sup_mderr_q, fifo_drop_q};
    prev_en         <= regs_ch_en;
    prev_ch_locked  <= ch_locked;
  end

  always_comb begin
    for (int c = 0; c < 8; c++) begin
      lock_broken[c] = prev_en[c] && (ch_locked[c] != prev_ch_locked[c]);
    end
  end

  // ------------------------------------------------------------ assumptions (inputs only)
  // Verification starts from reset; afterwards reset may come at any cycle.
  always_comb if (!past_valid) assume (!rst_n);
  // APB4 master: a setup cycle is followed by the access cycle of the same transfer (PREADY
  // is 1, so every access is the last), and an access cycle follows a setup cycle.
  always_comb
    assume (!(past_valid && rst_n && prev_rst_n && prev_setup) ||
            (access && (transfer == prev_transfer)));
  always_comb assume (!(rst_n && access) || (past_valid && prev_rst_n && prev_setup));

  // ------------------------------------------------------------ properties
  // R1 PREADY is always 1: no wait states.
  p_pready :
  assert property (@(posedge clk) PREADY);
  // R2 PRDATA and PSLVERR are zero outside the access phase.
  p_idle_zero :
  assert property (@(posedge clk) access || ((PRDATA == 32'd0) && !PSLVERR));
  // R3 In the access phase PSLVERR is 1 exactly for the transfers of section 9.1.
  p_slverr :
  assert property (@(posedge clk) !(rst_n && access) || (PSLVERR == rm_err));
  // R4 PRDATA in the access phase: a read without error returns the register as it was in the
  // setup cycle; a write or an error returns 0.
  p_rdata :
  assert property (@(posedge clk)
      !(rst_n && access) || (PRDATA == ((PWRITE || rm_err) ? 32'd0 : prev_rd_word)));
  // R5 A transfer with PSLVERR changes no register (the sets in force move only by a commit,
  // R6 and R11) and clears no status bit.
  p_err_no_change :
  assert property (@(posedge clk)
      !(past_valid && rst_n && prev_rst_n && prev_err_access) ||
      ((fixed_set == prev_fixed) && (wstate == prev_wstate) &&
       ((prev_status & ~u_dut.regs_status_q) == 32'd0) &&
       ((prev_status2 & ~dut_status2) == 16'd0)));
  // R6 Settings outputs follow the register model: writes act at the end of the access phase,
  // strobed lanes only, reserved bits ignored, nothing else changes them.
  p_settings :
  assert property (@(posedge clk) !rst_n || (settings == rm_settings));
  // R7 A channel's CLK, SUP, EVF and the structure of DF and CMP do not change while its EN is 1.
  p_locked :
  assert property (@(posedge clk) !(past_valid && rst_n && prev_rst_n) || (lock_broken == 8'd0));
  // R8 STATUS and STATUS2 are write one to clear: a bit sets on the rise of its live flag (or
  // a drop pulse), clears only by a write of 1 in a strobed lane, and a set wins over a clear.
  p_w1c :
  assert property (@(posedge clk)
      !rst_n || ((u_dut.regs_status_q == rm_status) && (dut_status2 == rm_status2)));
  // R9 A sticky bit rises only with its live flag, a drop pulse or a decode-error event.
  p_sticky_rise :
  assert property (@(posedge clk)
      !(past_valid && rst_n && prev_rst_n) ||
      ((((u_dut.regs_status_q & ~prev_status) & ~prev_live_rise) == 32'd0) &&
       (((dut_status2 & ~prev_status2) & ~prev_drop) == 16'd0)));
  // R11 PEND, the next sets and the decode-error counts follow the model (9.4, 7).
  p_staged :
  assert property (@(posedge clk)
      !rst_n || ((dut_df_pend == rm_df_pend) && (dut_cmp_pend == rm_cmp_pend) &&
                 (dut_df_nxt == rm_df_nxt) && (dut_cmp_nxt == rm_cmp_nxt) &&
                 (dut_mdec == rm_mdec)));
  // R10 sdf_irq and the sync event are flops one edge behind their conditions.
  p_irq_sync :
  assert property (@(posedge clk)
      !(past_valid && rst_n && prev_rst_n) ||
      ((regs_irq_q == prev_irq_next) && (regs_sync_pulse == prev_sync_next)));

  // ------------------------------------------------------------ lemmas (proved as well)
  // The model's words hold no reserved bits; state that no output shows equals the model's.
  l_model :
  assert property (@(posedge clk) !rst_n || rm_clean);
  l_state :
  assert property (@(posedge clk)
      !rst_n || ((u_dut.regs_df_en_q == rm_df_en) && (u_dut.regs_cmp_en_q == rm_cmp_en) &&
                 (u_dut.regs_data_q == rm_data) && (u_dut.regs_data_sat_q == rm_sat) &&
                 (u_dut.regs_irq_en_q == rm_irq_en) && (u_dut.regs_irq_en2_q == rm_irq_en2) &&
                 (u_dut.regs_irq_en2_mderr_q == rm_irq_en2_mderr) &&
                 (u_dut.regs_fifo_thr_q == rm_fifo_thr) && (u_dut.regs_live_prev_q == rm_live_prev) &&
                 (u_dut.regs_pin_prev_q == rm_pin_prev)));

endmodule
