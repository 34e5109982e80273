// Bound checker for usp_mac (spec 4.5, 6.3): the coefficient RAM is read exactly for a
// product from the coefficients, at the SET immediate for SET; the output register changes
// and the saturation flag rises only five cycles after a capture.
module usp_mac_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 1:0] top_acc_d,
    input logic        top_src_d,
    input logic [ 1:0] top_ptr_d,
    input logic        top_cap_d,
    input logic [ 9:0] top_imm_d,
    input logic        mac_coef_rd_en_d,
    input logic [ 9:0] mac_coef_addr_d,
    input logic [15:0] mac_out_q,
    input logic        mac_sat_q
);
  `include "usp_defs.vh"

  // Capture history: bit k = a capture was in D k+1 cycles ago (cleared by reset, as the
  // pipeline control bits are).
  logic [4:0] chk_cap_hist_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_cap_hist_q <= 5'd0;
    else chk_cap_hist_q <= {chk_cap_hist_q[3:0], top_cap_d};
  end

  coef_read_exact_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   mac_coef_rd_en_d == ((top_acc_d != USP_ACC_HOLD) && (top_src_d == USP_MSRC_COEF)))
  else
    $fatal(
        1,
        "usp_mac_chk: coefficient read enable %b for acc %0d src %0d",
        mac_coef_rd_en_d,
        top_acc_d,
        top_src_d
    );

  coef_addr_set_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (mac_coef_rd_en_d && (top_ptr_d == USP_PTR_SET)) |-> (mac_coef_addr_d == top_imm_d))
  else $fatal(1, "usp_mac_chk: SET read at %0d, immediate %0d", mac_coef_addr_d, top_imm_d);

  sat_after_capture_a :
  assert property (@(posedge clk) disable iff (!rst_n) mac_sat_q |-> chk_cap_hist_q[4])
  else $fatal(1, "usp_mac_chk: saturation flag without a capture five cycles earlier");

  out_changes_on_capture_a :
  assert property (@(posedge clk) disable iff (!rst_n) !chk_cap_hist_q[4] |-> $stable(mac_out_q))
  else $fatal(1, "usp_mac_chk: output register changed without a capture");

endmodule
