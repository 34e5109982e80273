// Unit bench of env_dec (envelope demodulator specification, sections 5.5 and 7.6): finals of
// eight channels with random D, S, sat, gap and restarts against a per-channel reference
// (26-bit sum, rnd, sat16, SAT/GAP/FIRST): output 3 cycles after the final, saturation pulses
// (stage A: a final with sat; stage C: a clamped output).
`timescale 1ns / 1ps
module tb_env_dec;
  `include "env_unit.svh"
  logic seq_fin_valid_q, seq_fin_sat_q, seq_fin_gap_q, seq_fin_restart_q;
  logic [2:0] seq_fin_chan_q;
  logic [19:0] seq_fin_data_q;
  logic [5:0] seq_fin_dm1_q;
  logic [4:0] seq_fin_shift_q;
  logic dec_valid_q;
  logic [2:0] dec_chan_q, dec_flags_q;
  logic [15:0] dec_data_q;
  logic [ 7:0] dec_sat_pulse_q;
  env_dec u_dut (.*);
  longint sum[8];
  int phase[8], m[8];
  logic gsat[8], ggap[8];
  int dm1[8], sh[8];
  logic started[8];
  typedef struct {
    int due;
    logic [2:0] ch;
    logic [15:0] y;
    logic [2:0] fl;
  } out_t;
  out_t outs[$];
  logic [7:0] pulse_exp[int];

  initial begin
    seq_fin_valid_q = 0;
    for (int c = 0; c < 8; c++) started[c] = 0;
    repeat (2) @(posedge clk);
    #1 rst_n = 1;
    for (int k = 0; k < 40000; k++) begin
      int c;
      seq_fin_valid_q = urand(3) == 0;
      c = urand(8);
      seq_fin_chan_q = 3'(c);
      seq_fin_restart_q = !started[c] || urand(300) == 0;
      seq_fin_dm1_q = seq_fin_restart_q ? 6'(urand(4) == 0 ? urand(64) : urand(8)) : 6'(dm1[c]);
      seq_fin_shift_q = seq_fin_restart_q ? 5'(urand(26)) : 5'(sh[c]);
      seq_fin_data_q = urand(10) == 0 ? (urand(2) ? 20'h7FFFF : 20'h80000) : 20'($random(seed));
      seq_fin_sat_q = urand(20) == 0;
      seq_fin_gap_q = urand(40) == 0;
      if (seq_fin_valid_q) begin
        if (seq_fin_restart_q) begin
          started[c] = 1;
          sum[c] = 0;
          phase[c] = 0;
          m[c] = 0;
          gsat[c] = 0;
          ggap[c] = 0;
          dm1[c] = seq_fin_dm1_q;
          sh[c] = seq_fin_shift_q;
        end
        sum[c] += longint'($signed(seq_fin_data_q));
        gsat[c] |= seq_fin_sat_q;
        ggap[c] |= seq_fin_gap_q;
        if (seq_fin_sat_q)
          pulse_exp[k+1] = pulse_exp.exists(k + 1) ? pulse_exp[k+1] | (8'd1 << c) : (8'd1 << c);
        if (phase[c] == dm1[c]) begin
          out_t   e;
          longint r;
          logic   cl;
          r = sh[c] == 0 ? sum[c] : (sum[c] + (64'sd1 <<< (sh[c] - 1))) >>> sh[c];
          cl = r > 32767 || r < -32768;
          e.due = k + 3;
          e.ch = 3'(c);
          e.y = cl ? (r > 0 ? 16'h7FFF : 16'h8000) : 16'(r);
          e.fl = {m[c] == 0, ggap[c], gsat[c] | cl};
          if (cl)
            pulse_exp[k+3] = pulse_exp.exists(k + 3) ? pulse_exp[k+3] | (8'd1 << c) : (8'd1 << c);
          outs.push_back(e);
          m[c]++;
          phase[c] = 0;
          sum[c]   = 0;
          gsat[c]  = 0;
          ggap[c]  = 0;
        end else phase[c]++;
      end
      #1;
      if (outs.size() > 0 && outs[0].due == k) begin
        check(
            dec_valid_q && dec_chan_q == outs[0].ch && dec_data_q == outs[0].y &&
              dec_flags_q == outs[0].fl,
            $sformatf(
            "output ch %0d %0d flags %b, model ch %0d %0d %b",
            dec_chan_q,
            $signed(
                dec_data_q
            ),
            dec_flags_q,
            outs[0].ch,
            $signed(
                outs[0].y
            ),
            outs[0].fl
            ));
        void'(outs.pop_front());
      end else check(!dec_valid_q, "dec_valid_q without an output");
      check(dec_sat_pulse_q == (pulse_exp.exists(k) ? pulse_exp[k] : 8'd0), $sformatf(
            "sat pulse %b, model %b", dec_sat_pulse_q, pulse_exp.exists(k) ? pulse_exp[k] : 8'd0));
      @(posedge clk);
      #1;
    end
    finish_test("env_dec");
  end
endmodule
