// Sigma-delta front end comparator event filter of one flag (sigma-delta front end specification,
// 6.3): the last W over and under decisions; the flag sets when at least T are over, else clears
// when at least T are under, one edge after the compare; bypass passes the hysteresis flag.
module sdf_evf (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       regs_run,
    input  wire       regs_vote,
    input  wire [4:0] regs_w_m1,
    input  wire [4:0] regs_t_m1,
    input  wire       cmp_dec_q,
    input  wire       cmp_over_q,
    input  wire       cmp_under_q,
    input  wire       cmp_flag_q,
    output wire       evf_flag
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "sdf_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer EVF_N = SDF_EVF_W_MAX;  // decisions kept
  localparam integer EVF_CW = SDF_EVF_CNT_W;  // counts 0..32
  localparam integer EVF_W_M1_MAX_I = EVF_N - 1;
  localparam [SDF_EVF_F_W-1:0] EVF_W_M1_MAX = EVF_W_M1_MAX_I[SDF_EVF_F_W-1:0];

  // Adder tree, five levels of 2, 3, 4, 5 and 6 bits, so that the count fits one cycle.
  function [EVF_CW-1:0] evf_popcount;
    input [EVF_N-1:0] bits;
    reg [2*16-1:0] lvl1;
    reg [3*8-1:0] lvl2;
    reg [4*4-1:0] lvl3;
    reg [5*2-1:0] lvl4;
    integer idx;
    begin
      for (idx = 0; idx < 16; idx = idx + 1) begin
        lvl1[2*idx+:2] = {1'b0, bits[2*idx]} + {1'b0, bits[2*idx+1]};
      end
      for (idx = 0; idx < 8; idx = idx + 1) begin
        lvl2[3*idx+:3] = {1'b0, lvl1[4*idx+:2]} + {1'b0, lvl1[4*idx+2+:2]};
      end
      for (idx = 0; idx < 4; idx = idx + 1) begin
        lvl3[4*idx+:4] = {1'b0, lvl2[6*idx+:3]} + {1'b0, lvl2[6*idx+3+:3]};
      end
      for (idx = 0; idx < 2; idx = idx + 1) begin
        lvl4[5*idx+:5] = {1'b0, lvl3[8*idx+:4]} + {1'b0, lvl3[8*idx+4+:4]};
      end
      evf_popcount = {1'b0, lvl4[0+:5]} + {1'b0, lvl4[5+:5]};
    end
  endfunction

  // The W - 1 decisions before the newest (bit 0 the latest); zero before the start.
  reg  [ EVF_N-2:0] evf_over_q;
  reg  [ EVF_N-2:0] evf_under_q;
  reg               evf_vote_q;

  wire [ EVF_N-1:0] evf_over_new;
  wire [ EVF_N-1:0] evf_under_new;
  wire [ EVF_N-1:0] evf_window;  // the newest W positions
  wire [EVF_CW-1:0] evf_n_over;
  wire [EVF_CW-1:0] evf_n_under;
  wire [EVF_CW-1:0] evf_thr_m1;
  wire              evf_set;
  wire              evf_clear;

  assign evf_over_new = {evf_over_q, cmp_over_q};
  assign evf_under_new = {evf_under_q, cmp_under_q};
  assign evf_window = {EVF_N{1'b1}} >> (EVF_W_M1_MAX - regs_w_m1);
  assign evf_n_over = evf_popcount(evf_over_new & evf_window);
  assign evf_n_under = evf_popcount(evf_under_new & evf_window);
  assign evf_thr_m1 = {{EVF_CW - SDF_EVF_F_W{1'b0}}, regs_t_m1};
  // count >= T is count > T - 1; setting wins when both reach T
  assign evf_set = (evf_n_over > evf_thr_m1);
  assign evf_clear = (evf_n_under > evf_thr_m1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evf_over_q  <= {EVF_N - 1{1'b0}};
      evf_under_q <= {EVF_N - 1{1'b0}};
      evf_vote_q  <= 1'b0;
    end else if (!regs_run) begin
      evf_over_q  <= {EVF_N - 1{1'b0}};
      evf_under_q <= {EVF_N - 1{1'b0}};
      evf_vote_q  <= 1'b0;
    end else if (cmp_dec_q) begin
      evf_over_q  <= evf_over_new[EVF_N-2:0];
      evf_under_q <= evf_under_new[EVF_N-2:0];
      if (evf_set) begin
        evf_vote_q <= 1'b1;
      end else if (evf_clear) begin
        evf_vote_q <= 1'b0;
      end
    end
  end

  assign evf_flag = regs_vote ? evf_vote_q : cmp_flag_q;

endmodule
