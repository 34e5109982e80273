// Concurrent-SVA twins of the sdf_cmp formal properties (formal/sdf_cmp_props.sv, K1..K4),
// with the formal environment's rules as assume properties (simulation checks that the
// stimulus obeys them). Here v is the filter's own value, cmp_value inside sdf_cmp.
// Bound to sdf_cmp; fsva_compares counts the compared outputs, fsva_* the flag events.
module sdf_cmp_formal_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        regs_run,
    input logic [ 1:0] regs_ord,
    input logic [ 4:0] regs_ratio_m1,
    input logic [15:0] regs_thr_hi,
    input logic [15:0] regs_thr_lo,
    input logic [15:0] regs_hyst,
    input logic        cap_valid_q,
    input logic        cmp_hi_q,
    input logic        cmp_lo_q,
    input logic [17:0] cmp_value
);
  `include "sdf_defs.vh"

  // ------------------------------------------------------------ compare instants (6.1, 6.3)
  localparam integer PIPE = SDF_CMP_LAT - 1;

  logic [     4:0] m_phase_q;
  logic [     1:0] m_outs_q;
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

  assign value = cmp_value;
  assign thr_hi = 18'(signed'(regs_thr_hi));
  assign thr_lo = 18'(signed'(regs_thr_lo));
  assign hyst = signed'({2'b00, regs_hyst});
  assign hi_next = (value >= thr_hi) || (cmp_hi_q && !(value < thr_hi - hyst));
  assign lo_next = (value <= thr_lo) || (cmp_lo_q && !(value > thr_lo + hyst));

  logic [54:0] settings;
  assign settings = {regs_ord, regs_ratio_m1, regs_thr_hi, regs_thr_lo, regs_hyst};

  // ------------------------------------------------------------ environment assumptions
  // Section 9: settings are locked while the comparator runs; CMP.ORD is 1..3.
  m_settings_locked :
  assume property (@(posedge clk) disable iff (!rst_n) regs_run |-> $stable(settings))
  else $fatal(1, "cmp formal env: settings changed while the comparator runs");
  m_ord :
  assume property (@(posedge clk) disable iff (!rst_n) regs_ord != 2'd0)
  else $fatal(1, "cmp formal env: CMP.ORD 0");
  // Section 6.1: |v| <= 32,768 at every compared output.
  m_value_range :
  assume property (@(posedge clk) disable iff (!rst_n)
      compare_now |-> (value >= -18'sd32768) && (value <= 18'sd32768))
  else $fatal(1, "cmp formal env: compared value %0d out of range", value);

  // ------------------------------------------------------------ properties
  // K1 The flags change only at a compared output or when the comparator stops.
  a_change_at_compare :
  assert property (@(posedge clk) disable iff (!rst_n) regs_run && !compare_now |=> $stable(
      cmp_hi_q
  ) && $stable(
      cmp_lo_q
  ))
  else $fatal(1, "sdf_cmp: flag changed without a compared output");
  // K2 Both flags are 0 while the comparator does not run.
  a_stop_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !regs_run |=> !cmp_hi_q && !cmp_lo_q)
  else $fatal(1, "sdf_cmp: flag set while the comparator does not run");
  // K3 HI sets when v >= THR_HI, clears when v < THR_HI - HYST, holds otherwise.
  a_hi :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_run && compare_now |=> cmp_hi_q == $past(
      hi_next
  ))
  else
    $fatal(
        1,
        "sdf_cmp: HI %0b after v = %0d, THR_HI %0d, HYST %0d",
        cmp_hi_q,
        $past(
            value
        ),
        $past(
            thr_hi
        ),
        $past(
            hyst
        )
    );
  // K4 LO sets when v <= THR_LO, clears when v > THR_LO + HYST, holds otherwise.
  a_lo :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_run && compare_now |=> cmp_lo_q == $past(
      lo_next
  ))
  else
    $fatal(
        1,
        "sdf_cmp: LO %0b after v = %0d, THR_LO %0d, HYST %0d",
        cmp_lo_q,
        $past(
            value
        ),
        $past(
            thr_lo
        ),
        $past(
            hyst
        )
    );

  // ------------------------------------------------------------ non-vacuous evaluations
  int unsigned fsva_compares = 0;
  int unsigned fsva_hi_sets = 0;
  int unsigned fsva_hi_clears = 0;
  int unsigned fsva_lo_sets = 0;
  int unsigned fsva_lo_clears = 0;
  int unsigned fsva_band_holds = 0;  // compares inside a hysteresis band that kept a flag at 1
  always_ff @(posedge clk) begin
    if (rst_n && regs_run && compare_now) begin
      fsva_compares <= fsva_compares + 32'd1;
      if (!cmp_hi_q && hi_next) fsva_hi_sets <= fsva_hi_sets + 32'd1;
      if (cmp_hi_q && !hi_next) fsva_hi_clears <= fsva_hi_clears + 32'd1;
      if (!cmp_lo_q && lo_next) fsva_lo_sets <= fsva_lo_sets + 32'd1;
      if (cmp_lo_q && !lo_next) fsva_lo_clears <= fsva_lo_clears + 32'd1;
      if ((cmp_hi_q && (value < thr_hi) && hi_next) || (cmp_lo_q && (value > thr_lo) && lo_next)) begin
        fsva_band_holds <= fsva_band_holds + 32'd1;
      end
    end
  end

endmodule
