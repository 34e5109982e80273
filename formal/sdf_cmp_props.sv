// Formal property wrapper of sdf_cmp (sigma-delta front end specification, sections 6 and 11):
// the HI and LO hysteresis state machines change only at a compared output (seven edges after
// the capture of its last bit) or when the comparator stops, and there take the values of the
// table of 6.2. The compared value v is cut from the filter (sdf_cmp.sby) and free in every
// cycle within the specification's range |v| <= 32,768; thresholds and hysteresis are free.
// The concurrent-SVA twin is tb/checkers/sdf_cmp_formal_sva.sv.
module sdf_cmp_props (
    input logic        clk,
    input logic        rst_n,
    input logic        regs_run,
    input logic [ 1:0] regs_ord,
    input logic [ 4:0] regs_ratio_m1,
    input logic [15:0] regs_thr_hi,
    input logic [15:0] regs_thr_lo,
    input logic [15:0] regs_hyst,
    input logic        cap_valid_q,
    input logic        cap_bit_q
);
  `include "sdf_defs.vh"

  logic cmp_hi_q;
  logic cmp_lo_q;

  sdf_cmp u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .regs_run     (regs_run),
      .regs_ord     (regs_ord),
      .regs_ratio_m1(regs_ratio_m1),
      .regs_thr_hi  (regs_thr_hi),
      .regs_thr_lo  (regs_thr_lo),
      .regs_hyst    (regs_hyst),
      .cap_valid_q  (cap_valid_q),
      .cap_bit_q    (cap_bit_q),
      .cmp_hi_q     (cmp_hi_q),
      .cmp_lo_q     (cmp_lo_q)
  );

  // ------------------------------------------------------------ compare instants (6.1, 6.3)
  // Bits count from the first capture while the comparator runs; output m ends at bit
  // (m + 1) Rc - 1 and is compared for m >= Nc - 1. The flag takes it at edge c_k + 7: the
  // capture's cycle (cap_valid_q) plus six; a cycle without run drops what is in flight.
  localparam integer PIPE = SDF_CMP_LAT - 1;

  logic [     4:0] m_phase_q;
  logic [     1:0] m_outs_q;  // outputs so far, saturating at Nc - 1
  logic [PIPE-1:0] m_pipe_q;
  logic            take;
  logic            window_end;
  logic            compared;
  logic            compare_now;

  assign take = cap_valid_q && regs_run;
  assign window_end = (m_phase_q == regs_ratio_m1);
  assign compared = (m_outs_q == regs_ord - 2'd1);
  assign compare_now = m_pipe_q[PIPE-1] && regs_run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_phase_q <= 5'd0;
      m_outs_q  <= 2'd0;
      m_pipe_q  <= {PIPE{1'b0}};
    end else begin
      if (!regs_run) begin
        m_phase_q <= 5'd0;
        m_outs_q  <= 2'd0;
      end else if (take) begin
        m_phase_q <= window_end ? 5'd0 : m_phase_q + 5'd1;
        if (window_end && !compared) m_outs_q <= m_outs_q + 2'd1;
      end
      m_pipe_q <= {m_pipe_q[PIPE-2:0] & {(PIPE - 1) {regs_run}}, take && window_end && compared};
    end
  end

  // ------------------------------------------------------------ hysteresis (6.2), 18 bits exact
  logic signed [17:0] value;
  logic signed [17:0] thr_hi;
  logic signed [17:0] thr_lo;
  logic signed [17:0] hyst;
  logic               hi_next;
  logic               lo_next;

  assign value = u_dut.cmp_value;
  assign thr_hi = 18'(signed'(regs_thr_hi));
  assign thr_lo = 18'(signed'(regs_thr_lo));
  assign hyst = signed'({2'b00, regs_hyst});
  assign hi_next = (value >= thr_hi) || (cmp_hi_q && !(value < thr_hi - hyst));
  assign lo_next = (value <= thr_lo) || (cmp_lo_q && !(value > thr_lo + hyst));

  // ------------------------------------------------------------ history
  logic past_valid;
  logic prev_rst_n;
  logic prev_run;
  logic prev_compare;
  logic prev_hi;
  logic prev_lo;
  logic prev_hi_next;
  logic prev_lo_next;
  logic [54:0] settings;
  logic [54:0] prev_settings;
  assign settings = {regs_ord, regs_ratio_m1, regs_thr_hi, regs_thr_lo, regs_hyst};

  initial past_valid = 1'b0;
  always_ff @(posedge clk) begin
    past_valid    <= 1'b1;
    prev_rst_n    <= rst_n;
    prev_run      <= regs_run;
    prev_compare  <= compare_now;
    prev_hi       <= cmp_hi_q;
    prev_lo       <= cmp_lo_q;
    prev_hi_next  <= hi_next;
    prev_lo_next  <= lo_next;
    prev_settings <= settings;
  end

  // ------------------------------------------------------------ assumptions (inputs only)
  // Verification starts from reset; afterwards reset may come at any cycle.
  always_comb if (!past_valid) assume (!rst_n);
  // Section 9: CMP and CMP_THR are locked while CTRL.EN is 1, and a settings write and the
  // CTRL write that starts the comparator are separate transfers; CMP.ORD is 1..3.
  always_comb assume (!(past_valid && regs_run) || (settings == prev_settings));
  always_comb assume (regs_ord != 2'd0);
  // Section 6.1: |v| <= 32,768.
  always_comb assume ((value >= -18'sd32768) && (value <= 18'sd32768));

  // ------------------------------------------------------------ properties
  // K1 The flags change only at a compared output or when the comparator stops.
  p_change_at_compare :
  assert property (@(posedge clk)
      !(past_valid && rst_n && prev_rst_n) || !prev_run || prev_compare ||
      ((cmp_hi_q == prev_hi) && (cmp_lo_q == prev_lo)));
  // K2 Both flags are 0 while the comparator does not run (one edge after CTRL stops it).
  p_stop_clear :
  assert property (@(posedge clk) !(past_valid && rst_n && prev_rst_n && !prev_run) ||
                                  (!cmp_hi_q && !cmp_lo_q));
  // K3 HI sets when v >= THR_HI, clears when v < THR_HI - HYST, holds otherwise.
  p_hi :
  assert property (@(posedge clk)
      !(past_valid && rst_n && prev_rst_n && prev_run && prev_compare) || (cmp_hi_q == prev_hi_next));
  // K4 LO sets when v <= THR_LO, clears when v > THR_LO + HYST, holds otherwise.
  p_lo :
  assert property (@(posedge clk)
      !(past_valid && rst_n && prev_rst_n && prev_run && prev_compare) || (cmp_lo_q == prev_lo_next));

  // ------------------------------------------------------------ lemmas (proved as well)
  // The model's bit count is the comparator's (the restart flag reads as phase and count 0;
  // its count saturates at Nc, the model's at Nc - 1), and each pipeline stage carries a
  // compared output exactly when the model's does.
  logic [4:0] rtl_phase;
  logic [1:0] rtl_outs;
  logic [1:0] ord_m1;
  logic [PIPE-1:0] rtl_pipe;
  assign rtl_phase = u_dut.cmp_restart_q ? 5'd0 : u_dut.cmp_phase_q;
  assign rtl_outs = u_dut.cmp_restart_q ? 2'd0 : u_dut.cmp_outs_q;
  assign ord_m1 = regs_ord - 2'd1;
  assign rtl_pipe = {
    u_dut.cmp_c_vld_q & u_dut.cmp_c_cmpd_q,
    u_dut.cmp_tag_vld_q & u_dut.cmp_tag_last_q & u_dut.cmp_tag_cmpd_q
  };

  l_count :
  assert property (@(posedge clk)
      !(rst_n && regs_run) ||
      ((m_phase_q == rtl_phase) && (rtl_outs <= regs_ord) &&
       (m_outs_q == ((rtl_outs >= ord_m1) ? ord_m1 : rtl_outs))));
  l_pipe :
  assert property (@(posedge clk) !rst_n || (m_pipe_q == rtl_pipe));

endmodule
