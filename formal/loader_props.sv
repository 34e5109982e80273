// Formal property wrapper of usp_loader (specification sections 6.8, 6.10 and 7): done and
// fail exclusive, memory writes only while busy, one burst request outstanding, requests held
// with a stable payload until acknowledged, no request crossing a 4 KB page. usp_axi_rd is
// an abstract environment; the image words on the bus are free.
// The concurrent-SVA twin is tb/checkers/usp_loader_formal_sva.sv.
module loader_props (
    input logic        clk,
    input logic        rst_n,
    input logic        ctrl_load_start,
    input logic        ctrl_load_abort,
    input logic [31:0] ctrl_prog_base,
    input logic        axrd_ldr_ack,
    input logic        axrd_ldr_valid,
    input logic [31:0] axrd_ldr_data,
    input logic        axrd_ldr_err,
    input logic        axrd_ldr_last
);
  `include "usp_defs.vh"

  logic         ldr_ar_req;
  logic [ 31:0] ldr_ar_addr;
  logic [  3:0] ldr_ar_len;
  logic         ldr_r_ready;
  logic         ldr_imem_wr_en;
  logic [  8:0] ldr_imem_wr_addr;
  logic [159:0] ldr_imem_wr_data;
  logic         ldr_coef0_wr_en;
  logic         ldr_coef1_wr_en;
  logic [  9:0] ldr_coef_wr_addr;
  logic [ 15:0] ldr_coef_wr_data;
  logic         ldr_done;
  logic         ldr_fail;
  logic [  3:0] ldr_err_code;
  logic [  8:0] ldr_err_index;
  logic         ldr_busy;

  usp_loader u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctrl_load_start (ctrl_load_start),
      .ctrl_load_abort (ctrl_load_abort),
      .ctrl_prog_base  (ctrl_prog_base),
      .ldr_ar_req      (ldr_ar_req),
      .ldr_ar_addr     (ldr_ar_addr),
      .ldr_ar_len      (ldr_ar_len),
      .ldr_r_ready     (ldr_r_ready),
      .axrd_ldr_ack    (axrd_ldr_ack),
      .axrd_ldr_valid  (axrd_ldr_valid),
      .axrd_ldr_data   (axrd_ldr_data),
      .axrd_ldr_err    (axrd_ldr_err),
      .axrd_ldr_last   (axrd_ldr_last),
      .ldr_imem_wr_en  (ldr_imem_wr_en),
      .ldr_imem_wr_addr(ldr_imem_wr_addr),
      .ldr_imem_wr_data(ldr_imem_wr_data),
      .ldr_coef0_wr_en (ldr_coef0_wr_en),
      .ldr_coef1_wr_en (ldr_coef1_wr_en),
      .ldr_coef_wr_addr(ldr_coef_wr_addr),
      .ldr_coef_wr_data(ldr_coef_wr_data),
      .ldr_done        (ldr_done),
      .ldr_fail        (ldr_fail),
      .ldr_err_code    (ldr_err_code),
      .ldr_err_index   (ldr_err_index),
      .ldr_busy        (ldr_busy),
      .ldr_rsz         ()
  );

  // ------------------------------------------------------------ history
  logic        past_valid;
  logic        prev_rst_n;
  logic        prev_req_wait;  // request high and not acknowledged in the previous cycle
  logic [35:0] prev_req_payload;
  logic [35:0] req_payload;

  assign req_payload = {ldr_ar_addr, ldr_ar_len};

  initial past_valid = 1'b0;
  always_ff @(posedge clk) begin
    past_valid       <= 1'b1;
    prev_rst_n       <= rst_n;
    prev_req_wait    <= ldr_ar_req && !axrd_ldr_ack;
    prev_req_payload <= req_payload;
  end

  // ------------------------------------------------------------ environment model
  // A loader burst is outstanding from its acknowledge until its last expected beat.
  logic env_out_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      env_out_q <= 1'b0;
    end else if (axrd_ldr_ack) begin
      env_out_q <= 1'b1;
    end else if (axrd_ldr_valid && axrd_ldr_last) begin
      env_out_q <= 1'b0;
    end
  end

  // ------------------------------------------------------------ assumptions (inputs only)
  // Verification starts from reset.
  always_comb if (!past_valid) assume (!rst_n);
  // Section 6.8: axrd_ldr_ack is a one-cycle pulse taking a pending request.
  always_comb assume (!rst_n || !axrd_ldr_ack || ldr_ar_req);
  // Section 6.8: loader beats (axrd_ldr_valid) belong to an acknowledged loader burst, and
  // none arrives in the acknowledge cycle (the AR handshake comes after it).
  always_comb assume (!rst_n || !axrd_ldr_valid || (env_out_q && !axrd_ldr_ack));

  // ------------------------------------------------------------ properties
  // L1 ldr_done and ldr_fail are never high in the same cycle.
  p_done_fail :
  assert property (@(posedge clk) !rst_n || !(ldr_done && ldr_fail));
  // L2 IMEM and coefficient writes happen only while the loader is busy.
  p_wr_busy :
  assert property (@(posedge clk)
      !rst_n || !(ldr_imem_wr_en || ldr_coef0_wr_en || ldr_coef1_wr_en) || ldr_busy);
  // L3 At most one burst request outstanding: no request while a burst is in flight.
  p_one_req :
  assert property (@(posedge clk) !rst_n || !ldr_ar_req || !env_out_q);
  // L4 A request is held with a stable address and length until acknowledged.
  p_req_hold :
  assert property (@(posedge clk)
      !(past_valid && rst_n && prev_rst_n && prev_req_wait) ||
      (ldr_ar_req && (req_payload == prev_req_payload)));
  // L5 A request is word aligned and never crosses a 4 KB page.
  p_req_4k :
  assert property (@(posedge clk)
      !rst_n || !ldr_ar_req ||
      ((ldr_ar_addr[1:0] == 2'd0) &&
       (({1'b0, ldr_ar_addr[11:2]} + {7'd0, ldr_ar_len}) <= 11'd1023)));

endmodule
