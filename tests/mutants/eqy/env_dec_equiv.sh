#!/usr/bin/env bash
# Equivalence of a reset-value mutant of env_dec (ED03, ED04: the decimation sum or the group
# SAT bit of a channel reset to ones): the original and the mutant env_dec side by side on the
# same inputs from reset, dec_valid_q and the saturation pulses equal in every cycle and the
# payload equal with dec_valid_q (env_out reads it only then), for every input the sequencer can
# give (envelope demodulator specification, section 8.2: a channel's first final after reset
# is a restart, as CTRL.EN resets to 0 and its 0 -> 1 write starts a run). Proved by
# k-induction with the lemma that the state of every started channel agrees, and each output
# stage's valid bit, with its payload while valid. Usage: env_dec_equiv.sh <id> <repository> <mutant copy>.
set -eu
ID=$1
ROOT=$2
MUT=$3
WORK=$MUT/build/eqy_$ID
rm -rf "$WORK"
mkdir -p "$WORK"
sed -e 's/^module env_dec (/module env_dec_mut (/' "$MUT/rtl/env/env_dec.v" > "$WORK/env_dec_mut.v"
grep -q '^module env_dec_mut (' "$WORK/env_dec_mut.v"
cp "$ROOT/rtl/env/env_dec.v" "$ROOT/rtl/env/include/env_defs.vh" "$WORK/"
cat > "$WORK/env_dec_equiv.sv" <<'SV'
module env_dec_equiv (
    input logic        clk,
    input logic        rst_n,
    input logic        seq_fin_valid_q,
    input logic [ 2:0] seq_fin_chan_q,
    input logic [19:0] seq_fin_data_q,
    input logic        seq_fin_sat_q,
    input logic        seq_fin_gap_q,
    input logic        seq_fin_restart_q,
    input logic [ 5:0] seq_fin_dm1_q,
    input logic [ 4:0] seq_fin_shift_q
);
  logic [30:0] out_gold, out_mut;
  env_dec u_gold (
      .clk, .rst_n, .seq_fin_valid_q, .seq_fin_chan_q, .seq_fin_data_q, .seq_fin_sat_q,
      .seq_fin_gap_q, .seq_fin_restart_q, .seq_fin_dm1_q, .seq_fin_shift_q,
      .dec_valid_q(out_gold[0]), .dec_chan_q(out_gold[3:1]), .dec_data_q(out_gold[19:4]),
      .dec_flags_q(out_gold[22:20]), .dec_sat_pulse_q(out_gold[30:23]));
  env_dec_mut u_mut (
      .clk, .rst_n, .seq_fin_valid_q, .seq_fin_chan_q, .seq_fin_data_q, .seq_fin_sat_q,
      .seq_fin_gap_q, .seq_fin_restart_q, .seq_fin_dm1_q, .seq_fin_shift_q,
      .dec_valid_q(out_mut[0]), .dec_chan_q(out_mut[3:1]), .dec_data_q(out_mut[19:4]),
      .dec_flags_q(out_mut[22:20]), .dec_sat_pulse_q(out_mut[30:23]));
  logic past_valid;
  logic [7:0] started_q;
  initial past_valid = 1'b0;
  always_ff @(posedge clk) past_valid <= 1'b1;
  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) started_q <= 8'd0;
    else if (seq_fin_valid_q && seq_fin_restart_q) started_q[seq_fin_chan_q] <= 1'b1;
  always_comb begin
    if (!past_valid) assume (!rst_n);
    // the sequencer's first final of a channel after reset is a restart (8.2)
    if (seq_fin_valid_q && !seq_fin_restart_q) assume (started_q[seq_fin_chan_q]);
    assume (seq_fin_shift_q <= 5'd25);
  end
  p_equal :
  assert property (@(posedge clk)
      out_gold[0] == out_mut[0] && out_gold[30:23] == out_mut[30:23] &&
      (!out_gold[0] || out_gold[22:1] == out_mut[22:1]));
  logic [7:0] agree;
  for (genvar c = 0; c < 8; c++) begin : g_c
    assign agree[c] = !started_q[c] ||
        (u_gold.dec_sum_q[c*26+:26] == u_mut.dec_sum_q[c*26+:26] &&
         u_gold.dec_phase_q[c*6+:6] == u_mut.dec_phase_q[c*6+:6] &&
         u_gold.dec_gsat_q[c] == u_mut.dec_gsat_q[c] && u_gold.dec_ggap_q[c] == u_mut.dec_ggap_q[c] &&
         u_gold.dec_first_q[c] == u_mut.dec_first_q[c]);
  end
  l_state :
  assert property (@(posedge clk) !rst_n || (agree == 8'hFF &&
      u_gold.dec_a_valid_q == u_mut.dec_a_valid_q && u_gold.dec_b_valid_q == u_mut.dec_b_valid_q &&
      (!u_gold.dec_a_valid_q ||
       {u_gold.dec_a_chan_q, u_gold.dec_a_sum_q, u_gold.dec_a_shift_q, u_gold.dec_a_flags_q} ==
       {u_mut.dec_a_chan_q, u_mut.dec_a_sum_q, u_mut.dec_a_shift_q, u_mut.dec_a_flags_q}) &&
      (!u_gold.dec_b_valid_q ||
       {u_gold.dec_b_chan_q, u_gold.dec_b_rnd_q, u_gold.dec_b_shift_q, u_gold.dec_b_flags_q} ==
       {u_mut.dec_b_chan_q, u_mut.dec_b_rnd_q, u_mut.dec_b_shift_q, u_mut.dec_b_flags_q})));
endmodule
SV
cat > "$WORK/equiv.sby" <<'SBY'
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -I . env_dec_equiv.sv env_dec.v env_dec_mut.v --top env_dec_equiv
prep -top env_dec_equiv

[files]
env_dec_equiv.sv
env_dec.v
env_dec_mut.v
env_defs.vh
SBY
cd "$WORK"
sby -f equiv.sby -d run > sby.log 2>&1 || true
tail -5 sby.log
[ "$(awk 'NR==1{print $1}' run/status 2>/dev/null)" = PASS ]
