// Unit bench of env_mac (envelope demodulator specification, sections 7.1 and 12.4): random
// sums of 1..8 consecutive ops with every coefficient and data source, negation, zero mask and
// write tag, against an exact 64-bit reference: mac_data_e1 after the issue cycle, the result, its
// saturation flag and write tag in cycle k + 5 of the last op, held until the next result.
`timescale 1ns / 1ps
module tb_env_mac;
  `include "env_unit.svh"
  logic seq_op_valid_q, seq_op_first_q, seq_op_last_q, seq_op_neg_q, seq_op_dzero_q, seq_op_wr_q;
  logic [1:0] seq_op_csel_q;
  logic [2:0] seq_op_dsel_q;
  logic [6:0] seq_op_waddr_q;
  logic [23:0] cmem_rd_data, hil_coef;
  logic [19:0] smem_rd_data, dem_d;
  logic [16:0] hil_diff;
  logic [15:0] seq_x_q;
  logic [19:0] mac_data_e1, mac_res_q;
  logic [19:0] dv_prev;
  logic dv_prev_valid = 0;
  logic mac_res_valid_q, mac_sat_q, mac_wr_q;
  logic [6:0] mac_waddr_q;
  env_mac u_dut (.*);

  longint acc;
  logic [19:0] ref_res;  // expected mac_res_q (held)
  typedef struct {
    int due;
    logic [19:0] res;
    logic sat, wr;
    logic [6:0] waddr;
  } pend_t;
  pend_t pend[$];
  int left;  // ops still to issue in the current sum
  logic res_known;

  function automatic longint sx(input longint v, input int w);
    return (v << (64 - w)) >>> (64 - w);
  endfunction

  initial begin
    seq_op_valid_q = 0;
    left = 0;
    res_known = 0;
    repeat (2) @(posedge clk);
    #1 rst_n = 1;
    for (int k = 0; k < 20000; k++) begin
      longint c, dv, p;
      // op fields of this cycle
      cmem_rd_data = 24'($random(seed));
      hil_coef = 24'($random(seed));
      smem_rd_data = 20'($random(seed));
      dem_d = 20'($random(seed));
      hil_diff = 17'($random(seed));
      seq_x_q = 16'($random(seed));
      if (urand(8) == 0) cmem_rd_data = urand(2) ? 24'h7FFFFF : 24'h800000;
      if (urand(8) == 0) smem_rd_data = urand(2) ? 20'h7FFFF : 20'h80000;
      if (left == 0 && urand(4) == 0) begin
        seq_op_valid_q = 0;
      end else begin
        seq_op_first_q = (left == 0);
        if (left == 0) left = 1 + urand(8);
        seq_op_valid_q = 1;
        seq_op_last_q  = (left == 1);
      end
      if (seq_op_valid_q) begin
        seq_op_neg_q  = urand(2);
        seq_op_csel_q = 2'(urand(3));
        seq_op_dsel_q = 3'(urand(5));
        if (seq_op_dsel_q == 1 && !res_known) seq_op_dsel_q = 0;
        seq_op_dzero_q = urand(6) == 0;
        seq_op_wr_q = urand(2);
        seq_op_waddr_q = 7'(urand(128));
      end else begin
        {seq_op_neg_q, seq_op_dzero_q, seq_op_wr_q} = 3'($random(seed));
        seq_op_csel_q = 2'($random(seed));
        seq_op_dsel_q = 3'(urand(5));
      end
      #1;
      // reference data operand and coefficient
      case (seq_op_dsel_q)
        0: dv = sx(smem_rd_data, 20);
        1: dv = sx(ref_res, 20);
        2: dv = 16 * sx(seq_x_q, 16);
        3: dv = sx(dem_d, 20);
        default: dv = sx(hil_diff, 17);
      endcase
      if (seq_op_dzero_q) dv = 0;
      // the data operand registered at the end of the issue cycle (port A write data)
      if (dv_prev_valid)
        check(mac_data_e1 == dv_prev, $sformatf("mac_data_e1 %h, model %h", mac_data_e1, dv_prev));
      case (seq_op_csel_q)
        0: c = sx(cmem_rd_data, 24);
        1: c = sx(hil_coef, 24);
        default: c = 8 * dv;
      endcase
      if (seq_op_valid_q) begin
        p = c * dv;
        if (seq_op_neg_q) p = -p;
        acc = seq_op_first_q ? p : acc + p;
        left--;
        if (seq_op_last_q) begin
          longint r;
          pend_t  e;
          r = (acc + (64'sd1 <<< 21)) >>> 22;
          e.sat = (r > 524287) || (r < -524288);
          e.res = e.sat ? (r > 0 ? 20'h7FFFF : 20'h80000) : 20'(r);
          e.due = k + 5;
          e.wr = seq_op_wr_q;
          e.waddr = seq_op_waddr_q;
          pend.push_back(e);
        end
      end
      // results due in this cycle
      if (pend.size() > 0 && pend[0].due == k) begin
        check(
            mac_res_valid_q && mac_res_q == pend[0].res && mac_sat_q == pend[0].sat &&
              mac_wr_q == pend[0].wr && (!pend[0].wr || mac_waddr_q == pend[0].waddr),
            $sformatf(
            "result %h sat %b wr %b, model %h %b %b",
            mac_res_q,
            mac_sat_q,
            mac_wr_q,
            pend[0].res,
            pend[0].sat,
            pend[0].wr
            ));
        void'(pend.pop_front());
      end else begin
        check(!mac_res_valid_q, "mac_res_valid_q without a result");
        if (res_known) check(mac_res_q == ref_res, "mac_res_q not held");
      end
      dv_prev = 20'(dv);
      dv_prev_valid = seq_op_valid_q;
      @(posedge clk);
      if (pend.size() > 0 && pend[0].due == k + 1) begin
        ref_res = pend[0].res;
      end
      if (pend.size() > 0 && pend[0].due == k + 1) res_known = 1;
      #1;
    end
    finish_test("env_mac");
  end
endmodule
