// Bound checkers of the top-level test that only the Verilator build compiles: the AXI4 master
// checker on the usp_top pins, the rotating-base checker on usp_rot, and engine invariants on the
// usp_top unit wiring (bank roles, fixed interval in each load, distinct write-port destinations,
// PC inside the program).
module usp_top_inv_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        ctrl_ibank_sel,
    input logic        ctrl_obank_sel,
    input logic        ctrl_fetch_start,
    input logic        ctrl_fetch_bank,
    input logic        ctrl_seq_start,
    input logic [ 2:0] ctrl_state,
    input logic        axrd_ibank_wr_en,
    input logic        axrd_ibank_wr_bank,
    input logic [ 1:0] axwr_bank_busy,
    input logic        alu_st_en_e1,
    input logic [ 2:0] xwr_wp_en_d,
    input logic [14:0] top_wdst_d,
    input logic        seq_valid_d,
    input logic [ 8:0] seq_pc_d,
    input logic        result_valid
);
  `include "usp_defs.vh"

  integer prog_count;  // instruction count N of the image at cfg_prog_base (set by the test)
  integer exp_latency;  // L of that image (set by the test)
  logic   late_drain_ok;  // a test that lets a drain run late lets stores meet it

  initial begin
    prog_count = USP_IMEM_DEPTH;
    exp_latency = 0;
    late_drain_ok = 1'b0;
  end

  // N and L belong to the image loaded (specification sections 4.8 and 9): every enable rise
  // leaves IDLE for CONFIG and LOAD, so they follow the test's values while the controller is
  // in IDLE (or in reset) and hold from the moment it leaves IDLE until it is back.
  integer chk_n_q;
  integer chk_l_q;
  always @(posedge clk) begin
    if (!rst_n || ctrl_state == USP_ST_IDLE) begin
      chk_n_q <= prog_count;
      chk_l_q <= exp_latency;
    end
  end

  // cycles since ctrl_seq_start (cycle T+1); result_valid comes in T+L. The reference interval
  // is the first of each load: it is taken afresh after reset and whenever the controller is
  // in IDLE, so that the next enable rise may load a program of another L.
  logic   chk_frame_q;
  integer chk_since_q;
  integer chk_first_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_frame_q <= 1'b0;
      chk_since_q <= 0;
      chk_first_q <= 0;
    end else begin
      if (ctrl_seq_start) begin
        chk_frame_q <= 1'b1;
        chk_since_q <= 1;
      end else if (result_valid) begin
        chk_frame_q <= 1'b0;
        if (chk_first_q == 0) chk_first_q <= chk_since_q;
      end else if (chk_frame_q) begin
        chk_since_q <= chk_since_q + 1;
      end
      if (ctrl_state == USP_ST_IDLE) chk_first_q <= 0;
    end
  end

  a_result_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> chk_frame_q)
  else $error("top: result_valid without a started frame");

  a_interval_fixed :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && chk_first_q != 0 |-> chk_since_q == chk_first_q)
  else
    $error(
        "top: frame interval %0d differs from the first %0d of this load", chk_since_q, chk_first_q
    );

  a_interval_is_l :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && chk_l_q != 0 |-> chk_since_q == chk_l_q - 1)
  else $error("top: seq_start to result_valid %0d, L - 1 = %0d", chk_since_q, chk_l_q - 1);

  a_result_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |=> !result_valid)
  else $error("top: result_valid longer than one cycle");

  // ------------------------------------------------------------ bank roles
  a_fill_not_compute :
  assert property (@(posedge clk) disable iff (!rst_n)
      axrd_ibank_wr_en |-> axrd_ibank_wr_bank != ctrl_ibank_sel)
  else $error("top: frame beat written into the input compute bank");

  a_fetch_into_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_fetch_start |-> ctrl_fetch_bank != ctrl_ibank_sel)
  else $error("top: fetch started into the input compute bank");

  a_store_not_draining :
  assert property (@(posedge clk) disable iff (!rst_n || late_drain_ok)
      alu_st_en_e1 |-> !axwr_bank_busy[ctrl_obank_sel])
  else $error("top: store into an output bank that is being drained");

  // ------------------------------------------------------------ datapath
  a_wp_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(xwr_wp_en_d[0] && xwr_wp_en_d[1] && top_wdst_d[4:0] == top_wdst_d[9:5]) &&
      !(xwr_wp_en_d[0] && xwr_wp_en_d[2] && top_wdst_d[4:0] == top_wdst_d[14:10]) &&
      !(xwr_wp_en_d[1] && xwr_wp_en_d[2] && top_wdst_d[9:5] == top_wdst_d[14:10]))
  else $error("top: two write ports name one register");

  a_pc_in_program :
  assert property (@(posedge clk) disable iff (!rst_n) seq_valid_d |-> {23'd0, seq_pc_d} < chk_n_q)
  else $error("top: PC %0d outside the program of %0d instructions", seq_pc_d, chk_n_q);

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_state <= USP_ST_STOPPING)
  else $error("top: controller state %0d", ctrl_state);

endmodule

bind usp_top usp_axi_chk u_axi_chk (.*);

bind usp_rot usp_rot_chk u_rot_chk (.*);

bind usp_top usp_top_inv_chk u_top_inv_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .ctrl_ibank_sel    (ctrl_ibank_sel),
    .ctrl_obank_sel    (ctrl_obank_sel),
    .ctrl_fetch_start  (ctrl_fetch_start),
    .ctrl_fetch_bank   (ctrl_fetch_bank),
    .ctrl_seq_start    (ctrl_seq_start),
    .ctrl_state        (ctrl_state),
    .axrd_ibank_wr_en  (axrd_ibank_wr_en),
    .axrd_ibank_wr_bank(axrd_ibank_wr_bank),
    .axwr_bank_busy    (axwr_bank_busy),
    .alu_st_en_e1      (alu_st_en_e1),
    .xwr_wp_en_d       (xwr_wp_en_d),
    .top_wdst_d        (top_wdst_d),
    .seq_valid_d       (seq_valid_d),
    .seq_pc_d          (seq_pc_d),
    .result_valid      (result_valid)
);

`include "tb_latency_sva.sv"
`include "tb_top_cover.sv"
