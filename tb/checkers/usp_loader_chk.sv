// Loader checker (spec sections 6.10 and 7): memory writes only while busy and inside the
// header's counts, burst requests held and inside 4 KB, done and fail exclusive one-cycle
// pulses. N, C0 and C1 are taken from the header beats as they arrive.
module usp_loader_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        ctrl_load_start,
    input logic        ctrl_load_abort,
    input logic        ldr_ar_req,
    input logic [31:0] ldr_ar_addr,
    input logic [ 3:0] ldr_ar_len,
    input logic        axrd_ldr_ack,
    input logic        axrd_ldr_valid,
    input logic [31:0] axrd_ldr_data,
    input logic        ldr_imem_wr_en,
    input logic [ 8:0] ldr_imem_wr_addr,
    input logic        ldr_coef0_wr_en,
    input logic        ldr_coef1_wr_en,
    input logic [ 9:0] ldr_coef_wr_addr,
    input logic        ldr_done,
    input logic        ldr_fail,
    input logic        ldr_busy
);
  `include "usp_defs.vh"

  logic [ 2:0] chk_hdr_beat_q;
  logic [31:0] chk_n_q;
  logic [15:0] chk_c0_q;
  logic [15:0] chk_c1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_hdr_beat_q <= 3'd0;
      chk_n_q        <= 32'd0;
      chk_c0_q       <= 16'd0;
      chk_c1_q       <= 16'd0;
    end else if (ctrl_load_start) begin
      chk_hdr_beat_q <= 3'd0;
      chk_n_q        <= 32'd0;
      chk_c0_q       <= 16'd0;
      chk_c1_q       <= 16'd0;
    end else if (axrd_ldr_valid && chk_hdr_beat_q != 3'd4) begin
      chk_hdr_beat_q <= chk_hdr_beat_q + 3'd1;
      if (chk_hdr_beat_q == 3'd2) chk_n_q <= axrd_ldr_data;
      if (chk_hdr_beat_q == 3'd3) begin
        chk_c0_q <= axrd_ldr_data[15:0];
        chk_c1_q <= axrd_ldr_data[31:16];
      end
    end
  end

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {ldr_ar_req, ldr_imem_wr_en, ldr_coef0_wr_en, ldr_coef1_wr_en, ldr_done, ldr_fail, ldr_busy}
  ))
  else $error("LDR: a control output is X");

  a_writes_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldr_imem_wr_en || ldr_coef0_wr_en || ldr_coef1_wr_en |-> ldr_busy)
  else $error("LDR: memory write while not busy");

  a_writes_after_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldr_imem_wr_en || ldr_coef0_wr_en || ldr_coef1_wr_en |-> chk_hdr_beat_q == 3'd4)
  else $error("LDR: memory write before the header arrived");

  a_imem_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldr_imem_wr_en |-> {23'd0, ldr_imem_wr_addr} < chk_n_q)
  else $error("LDR: IMEM write at or above N");

  a_coef0_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldr_coef0_wr_en |-> {6'd0, ldr_coef_wr_addr} < chk_c0_q)
  else $error("LDR: MAC0 coefficient write at or above C0");

  a_coef1_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldr_coef1_wr_en |-> {6'd0, ldr_coef_wr_addr} < chk_c1_q)
  else $error("LDR: MAC1 coefficient write at or above C1");

  a_one_coef_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(ldr_coef0_wr_en && ldr_coef1_wr_en))
  else $error("LDR: both coefficient memories written in one cycle");

  a_done_fail_excl :
  assert property (@(posedge clk) disable iff (!rst_n) !(ldr_done && ldr_fail))
  else $error("LDR: ldr_done and ldr_fail together");

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ldr_done |=> !ldr_done)
  else $error("LDR: ldr_done longer than one cycle");

  a_fail_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ldr_fail |=> !ldr_fail)
  else $error("LDR: ldr_fail longer than one cycle");

  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldr_ar_req && !axrd_ldr_ack && !ctrl_load_abort |=> ldr_ar_req && $stable(
      {ldr_ar_addr, ldr_ar_len}
  ))
  else $error("LDR: burst request dropped or changed before its acknowledge");

  a_req_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldr_ar_req |-> ldr_ar_addr[1:0] == 2'b00 &&
      ({1'b0, ldr_ar_addr[11:0]} + {7'd0, ldr_ar_len, 2'b00} + 13'd4) <= 13'd4096)
  else $error("LDR: burst request misaligned or crossing a 4 KB boundary");

endmodule
