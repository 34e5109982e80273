// Sigma-delta front end Manchester decoder of one channel (sigma-delta front end specification,
// 4.3): locks on a full-period interval between transitions, then takes the first transition in
// the window 3P/4 .. 5P/4 after each mid-bit transition as the next one; none is a decode error.
module sdf_mdec (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       regs_en,
    input  wire [1:0] regs_mode,
    input  wire       regs_ckpol,
    input  wire [7:0] regs_mper,
    input  wire       sync_mdat_q,
    output reg        mdec_take_q,
    output reg        mdec_bit_q,
    output reg        mdec_err_q
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "sdf_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer MDEC_CW = SDF_MDEC_CNT_W;  // interval counters
  localparam integer MDEC_XW = SDF_MDEC_CNT_W + 2;  // 4 x interval, 3P, 5P
  localparam [MDEC_CW-1:0] MDEC_CNT_MAX = {MDEC_CW{1'b1}};
  localparam [MDEC_CW-1:0] MDEC_CNT_ONE = 1;

  reg                mdec_prev_q;  // data one edge behind the synchronizer output
  reg                mdec_locked_q;
  reg  [MDEC_CW-1:0] mdec_since_mid_q;  // edges from the last mid-bit transition (locked)
  reg  [MDEC_CW-1:0] mdec_since_any_q;  // edges from the last transition of any kind

  wire               mdec_run;
  wire               mdec_edge;  // the first stage changed one edge before the output did
  wire [MDEC_XW-1:0] mdec_per3;
  wire [MDEC_XW-1:0] mdec_per5;
  wire [MDEC_XW-1:0] mdec_mid_x4;
  wire [MDEC_XW-1:0] mdec_any_x4;
  wire               mdec_mid_in_win;
  wire               mdec_mid_late;
  wire               mdec_any_in_win;
  wire               mdec_accept;
  wire               mdec_error;
  wire [MDEC_CW-1:0] mdec_since_mid_inc;
  wire [MDEC_CW-1:0] mdec_since_any_inc;

  assign mdec_run = regs_en && (regs_mode == SDF_MODE_MAN);
  assign mdec_edge = (sync_mdat_q != mdec_prev_q);

  // Windows in exact integers: 3P <= 4 d <= 5P.
  assign mdec_per3 = {3'b000, regs_mper} + {2'b00, regs_mper, 1'b0};
  assign mdec_per5 = {3'b000, regs_mper} + {1'b0, regs_mper, 2'b00};
  assign mdec_mid_x4 = {mdec_since_mid_q, 2'b00};
  assign mdec_any_x4 = {mdec_since_any_q, 2'b00};
  assign mdec_mid_in_win = (mdec_mid_x4 >= mdec_per3) && (mdec_mid_x4 <= mdec_per5);
  assign mdec_mid_late = (mdec_mid_x4 > mdec_per5);
  assign mdec_any_in_win = (mdec_any_x4 >= mdec_per3) && (mdec_any_x4 <= mdec_per5);

  // Locked: the first transition in the window is the mid-bit one; unlocked: one full period
  // since the previous transition can only end on a mid-bit transition.
  assign mdec_accept = mdec_run && mdec_edge && (mdec_locked_q ? mdec_mid_in_win : mdec_any_in_win);
  assign mdec_error = mdec_run && mdec_locked_q && mdec_mid_late;

  assign mdec_since_mid_inc = (&mdec_since_mid_q) ? mdec_since_mid_q : mdec_since_mid_q + 1'b1;
  assign mdec_since_any_inc = (&mdec_since_any_q) ? mdec_since_any_q : mdec_since_any_q + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mdec_prev_q      <= 1'b0;
      mdec_locked_q    <= 1'b0;
      mdec_since_mid_q <= MDEC_CNT_MAX;
      mdec_since_any_q <= MDEC_CNT_MAX;
      mdec_take_q      <= 1'b0;
      mdec_bit_q       <= 1'b0;
      mdec_err_q       <= 1'b0;
    end else begin
      // runs with EN = 0, so that the first transition after enable is seen
      mdec_prev_q <= sync_mdat_q;
      mdec_take_q <= mdec_accept;
      mdec_err_q  <= mdec_error;
      if (mdec_accept) begin
        mdec_bit_q <= sync_mdat_q ^ regs_ckpol;
      end
      if (!mdec_run) begin
        // unlocked with no previous transition
        mdec_locked_q    <= 1'b0;
        mdec_since_mid_q <= MDEC_CNT_MAX;
        mdec_since_any_q <= MDEC_CNT_MAX;
      end else begin
        mdec_since_any_q <= mdec_edge ? MDEC_CNT_ONE : mdec_since_any_inc;
        if (mdec_accept) begin
          mdec_locked_q    <= 1'b1;
          mdec_since_mid_q <= MDEC_CNT_ONE;
        end else begin
          if (mdec_error) begin
            mdec_locked_q <= 1'b0;
          end
          mdec_since_mid_q <= mdec_since_mid_inc;
        end
      end
    end
  end

endmodule
