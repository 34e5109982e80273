// Reference models of the lockstep comparator's units, written from the lockstep comparator
// specification (sections 5 to 9): behavioural, cycle for cycle, with the unit interfaces of
// section 9. lsc_ref_top wires them like the top level; the unit benches compare each unit of
// the design with its model. Every module takes the synchronized reset of its unit.
`timescale 1ns / 1ps

// ------------------------------------------------------------------ reset synchronizer
module lsc_ref_rst_sync (
    input  logic clk,
    input  logic rst_n,
    output logic rsync_rst_n
);
  logic meta_q;
  logic out_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_q <= 1'b0;
      out_q  <= 1'b0;
    end else begin
      meta_q <= 1'b1;
      out_q  <= meta_q;
    end
  end
  assign rsync_rst_n = out_q;
endmodule

// ------------------------------------------------------------------ delay line
module lsc_ref_delay #(
    parameter integer W = 8,
    parameter integer DELAY = 2
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [W-1:0] dly_in,
    output logic [W-1:0] dly_out
);
  logic [W-1:0] stage_q[0:4];
  always @(posedge clk or negedge rst_n) begin
    integer k;
    if (!rst_n) begin
      for (k = 0; k < 5; k = k + 1) stage_q[k] <= '0;
    end else begin
      stage_q[0] <= dly_in;
      for (k = 1; k < 5; k = k + 1) stage_q[k] <= stage_q[k-1];
    end
  end
  assign dly_out = (DELAY == 0) ? dly_in : stage_q[(DELAY==0)?0 : DELAY-1];
endmodule

// ------------------------------------------------------------------ both trees and the cross-check
module lsc_ref_cmp #(
    parameter integer W = 181,
    parameter integer G = 7,
    parameter logic [G*16-1:0] GROUP_END = '0
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [W-1:0] dly_main,
    input  logic [W-1:0] lsc_shadow,
    input  logic [W-1:0] st_flip_a,
    input  logic [W-1:0] st_flip_b,
    output logic [G-1:0] cmp_mis_a_q,
    output logic [G-1:0] cmp_eq_b_q,
    output logic [G-1:0] cmp_dis
);
  logic [G-1:0] mis_d;
  logic [G-1:0] eq_d;
  always_comb begin
    integer g;
    integer b;
    integer first;
    first = 0;
    for (g = 0; g < G; g = g + 1) begin
      mis_d[g] = 1'b0;
      eq_d[g]  = 1'b1;
      for (b = first; b <= int'(GROUP_END[16*g+:16]); b = b + 1) begin
        // tree A: main ^ shadow ^ flip_a; tree B: equality of ~main and ~(shadow ^ flip_b)
        if (dly_main[b] ^ lsc_shadow[b] ^ st_flip_a[b]) mis_d[g] = 1'b1;
        if ((~dly_main[b]) != (~(lsc_shadow[b] ^ st_flip_b[b]))) eq_d[g] = 1'b0;
      end
      first = int'(GROUP_END[16*g+:16]) + 1;
    end
  end
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_mis_a_q <= '0;
      cmp_eq_b_q  <= '1;
    end else begin
      cmp_mis_a_q <= mis_d;
      cmp_eq_b_q  <= eq_d;
    end
  end
  assign cmp_dis = ~(cmp_mis_a_q ^ cmp_eq_b_q);
endmodule

// ------------------------------------------------------------------ error rails
module lsc_ref_err #(
    parameter integer G = 7
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         lsc_cmp_en,
    input  logic         regs_en,
    input  logic         regs_en_n,
    input  logic [G-1:0] regs_gmask,
    input  logic [G-1:0] regs_gmask_n,
    input  logic [G-1:0] cmp_mis_a_q,
    input  logic [G-1:0] cmp_eq_b_q,
    input  logic [G-1:0] cmp_dis,
    input  logic         st_eval_a_q,
    input  logic         st_eval_b_q,
    input  logic         regs_mis_clr,
    input  logic [G-1:0] regs_gsticky_clr,
    output logic         err_act_q,
    output logic         err_p_q,
    output logic         err_n_q,
    output logic         err_fatal_q,
    output logic         err_fault_q,
    output logic [ 31:0] err_cnt_q,
    output logic         err_dis_any,
    output logic         err_mis_st_q,
    output logic [G-1:0] err_gsticky_q,
    output logic [G-1:0] err_first_grp_q,
    output logic [ 31:0] err_first_cyc_q
);
  // the internal mismatch pulse of the edge after a sample, its groups and count
  logic         err_mis_q;
  logic [G-1:0] err_grp_q;
  logic [ 31:0] err_cyc_q;
  logic         act_b_q;
  logic [G-1:0] mis_eff;
  logic [G-1:0] eq_eff;
  logic [G-1:0] hit_a;
  logic [G-1:0] ok_b;
  logic         any_a;
  logic         all_ok_b;
  logic         mismatch;
  logic         fault_now;
  logic         out_fault;
  always_comb begin
    mis_eff = st_eval_a_q ? ~cmp_eq_b_q : cmp_mis_a_q;
    eq_eff = st_eval_b_q ? ~cmp_mis_a_q : cmp_eq_b_q;
    hit_a = {G{err_act_q}} & regs_gmask & mis_eff;
    ok_b = ~({G{act_b_q}} & ~regs_gmask_n) | eq_eff;
    any_a = |hit_a;
    all_ok_b = &ok_b;
    mismatch = any_a | ~all_ok_b;
    err_dis_any = |cmp_dis;
    fault_now = (err_dis_any && !st_eval_a_q && !st_eval_b_q) || (any_a == all_ok_b) ||
        (regs_en == regs_en_n) || (|(regs_gmask ~^ regs_gmask_n));
    // the output pair is no code word, or the mismatch pulse disagrees with it
    out_fault = (err_p_q == err_n_q) || (err_mis_q != (err_p_q | ~err_n_q));
  end
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_act_q <= 1'b0;
      act_b_q <= 1'b0;
      err_p_q <= 1'b0;
      err_n_q <= 1'b1;
      err_fatal_q <= 1'b0;
      err_mis_q <= 1'b0;
      err_grp_q <= '0;
      err_cyc_q <= 32'd0;
      err_fault_q <= 1'b0;
      err_cnt_q <= 32'd0;
      err_mis_st_q <= 1'b0;
      err_gsticky_q <= '0;
      err_first_grp_q <= '0;
      err_first_cyc_q <= 32'd0;
    end else begin
      // sticky mismatch, group mask and first mismatch, at s + 2, cleared by the W1C pulses
      err_mis_st_q  <= (err_mis_st_q & ~regs_mis_clr) | err_mis_q;
      err_gsticky_q <= (err_gsticky_q & ~regs_gsticky_clr) | (err_mis_q ? err_grp_q : '0);
      if (err_mis_q && (!err_mis_st_q || regs_mis_clr)) begin
        err_first_grp_q <= err_grp_q;
        err_first_cyc_q <= err_cyc_q;
      end
      err_act_q <= lsc_cmp_en & regs_en;
      act_b_q <= lsc_cmp_en & ~regs_en_n;
      err_p_q <= any_a;
      err_n_q <= all_ok_b;
      err_mis_q <= mismatch;
      err_grp_q <= hit_a | ~ok_b;
      err_cyc_q <= err_cnt_q;
      err_fault_q <= fault_now | out_fault;
      if (mismatch || fault_now || out_fault) err_fatal_q <= 1'b1;
      if (err_act_q) err_cnt_q <= (err_cnt_q == 32'hFFFF_FFFF) ? err_cnt_q : err_cnt_q + 32'd1;
      else err_cnt_q <= 32'd0;
    end
  end
endmodule

// ------------------------------------------------------------------ self-test
module lsc_ref_selftest #(
    parameter integer W = 181,
    parameter integer G = 7,
    parameter logic [G*16-1:0] GROUP_END = '0
) (
    input  logic           clk,
    input  logic           rst_n,
    input  logic           regs_st_start,
    input  logic [8*G-1:0] regs_st_bit,
    input  logic [  G-1:0] cmp_mis_a_q,
    input  logic [  G-1:0] cmp_eq_b_q,
    input  logic [  G-1:0] cmp_dis,
    input  logic           err_dis_any,
    output logic [  W-1:0] st_flip_a,
    output logic [  W-1:0] st_flip_b,
    output logic           st_eval_a_q,
    output logic           st_eval_b_q,
    output logic           st_busy_q,
    output logic           st_done_q,
    output logic [  G-1:0] st_fail_q
);
  logic [  3:0] seq_q;  // step w + 1 .. w + 4
  logic [G-1:0] pass_a_q;
  logic [W-1:0] sel;
  always_comb begin
    integer g;
    integer first;
    sel   = '0;
    first = 0;
    for (g = 0; g < G; g = g + 1) begin
      sel[first+int'(regs_st_bit[8*g+:8])] = 1'b1;
      first = int'(GROUP_END[16*g+:16]) + 1;
    end
  end
  assign st_flip_a   = seq_q[0] ? sel : '0;
  assign st_flip_b   = seq_q[1] ? sel : '0;
  assign st_eval_a_q = seq_q[1];
  assign st_eval_b_q = seq_q[2];
  assign st_done_q   = seq_q[3];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q <= 4'd0;
      pass_a_q <= '0;
      st_fail_q <= '0;
      st_busy_q <= 1'b0;
    end else begin
      seq_q <= {seq_q[2:0], regs_st_start};
      if (regs_st_start) st_busy_q <= 1'b1;
      else if (seq_q[2]) st_busy_q <= 1'b0;
      if (seq_q[1]) pass_a_q <= cmp_mis_a_q & cmp_dis & {G{err_dis_any}};
      if (seq_q[2]) st_fail_q <= ~(pass_a_q & ~cmp_eq_b_q & cmp_dis &{G{err_dis_any}});
    end
  end
endmodule

// ------------------------------------------------------------------ register bank
module lsc_ref_regs #(
    parameter integer W = 181,
    parameter integer G = 7,
    parameter integer DELAY = 2,
    parameter logic [G*16-1:0] GROUP_END = '0
) (
    input  logic           clk,
    input  logic           rst_n,
    input  logic           psel,
    input  logic           penable,
    input  logic           pwrite,
    input  logic [   11:0] paddr,
    input  logic [   31:0] pwdata,
    input  logic [    3:0] pstrb,
    output logic [   31:0] prdata,
    output logic           pready,
    output logic           pslverr,
    input  logic           err_act_q,
    input  logic           err_p_q,
    input  logic           err_n_q,
    input  logic           err_fatal_q,
    input  logic           err_fault_q,
    input  logic [   31:0] err_cnt_q,
    input  logic           err_mis_st_q,
    input  logic [  G-1:0] err_gsticky_q,
    input  logic [  G-1:0] err_first_grp_q,
    input  logic [   31:0] err_first_cyc_q,
    input  logic           st_busy_q,
    input  logic           st_done_q,
    input  logic [  G-1:0] st_fail_q,
    output logic           regs_irq_q,
    output logic           regs_en,
    output logic           regs_en_n,
    output logic [  G-1:0] regs_gmask,
    output logic [  G-1:0] regs_gmask_n,
    output logic           regs_st_start,
    output logic [8*G-1:0] regs_st_bit,
    output logic           regs_mis_clr,
    output logic [  G-1:0] regs_gsticky_clr
);
  `include "lsc_defs.vh"

  logic [3:1] status_q;  // FAULT, ST_DONE, ST_FAIL; MISMATCH is lsc_err's err_mis_st_q
  logic [3:0] status;
  logic [3:0] irq_en_q;
  logic acc_wr;  // a write in its access phase, not refused
  logic [31:0] ones;  // the strobed ones of that write
  logic [31:0] prdata_q;
  logic pslverr_q;
  logic pend_err_q;  // the transfer in its access phase was refused in its setup phase
  logic busy;  // ST_CTRL.BUSY

  assign busy = regs_st_start | st_busy_q;
  assign status = {status_q, err_mis_st_q};
  assign acc_wr = psel && penable && pwrite && !pend_err_q;
  assign ones = pwdata & strb_mask(pstrb);
  // the write-one-to-clear pulses of the state held in lsc_err, at the write's edge
  assign regs_mis_clr = acc_wr && paddr == LSC_A_STATUS && ones[LSC_F_MISMATCH];
  assign regs_gsticky_clr = (acc_wr && paddr == LSC_A_GSTICKY) ? ones[G-1:0] : '0;

  function automatic integer grp_size(input integer g);
    grp_size = int'(GROUP_END[16*g+:16]) + 1 - ((g == 0) ? 0 : int'(GROUP_END[16*(g-1)+:16]) + 1);
  endfunction

  function automatic logic addr_valid(input logic [11:0] addr);
    addr_valid = (addr[1:0] == 2'b00) &&
        ((addr <= LSC_A_STATE) || (addr >= LSC_A_ST_BIT0 && addr <= LSC_A_ST_BIT0 + 12'h1C));
  endfunction

  function automatic logic addr_ro(input logic [11:0] addr);
    addr_ro = (addr == LSC_A_ID) || (addr == LSC_A_PARAM) || (addr == LSC_A_ST_RESULT) ||
        (addr == LSC_A_FIRST_GRP) || (addr == LSC_A_FIRST_CYC) || (addr == LSC_A_CYCLE) ||
        (addr == LSC_A_STATE);
  endfunction

  function automatic integer st_reg(input logic [11:0] addr);
    st_reg = int'(addr[4:2]);  // ST_BITj at 0x040 + 4j
  endfunction

  function automatic logic [31:0] reg_value(input logic [11:0] addr);
    integer k;
    reg_value = 32'd0;
    if (addr >= LSC_A_ST_BIT0) begin
      for (k = 0; k < 4; k = k + 1)
      if (4 * st_reg(addr) + k < G) reg_value[8*k+:8] = regs_st_bit[8*(4*st_reg(addr)+k)+:8];
    end else begin
      case (addr)
        LSC_A_ID: reg_value = LSC_ID_VALUE;
        LSC_A_PARAM: reg_value = {5'd0, 3'(DELAY), 2'd0, 6'(G), 16'(W)};
        LSC_A_CTRL: reg_value = {31'd0, regs_en};
        LSC_A_GMASK: reg_value = 32'(regs_gmask);
        LSC_A_ST_CTRL: reg_value = {23'd0, busy, 8'd0};
        LSC_A_ST_RESULT: reg_value = 32'(st_fail_q);
        LSC_A_STATUS: reg_value = {28'd0, status};
        LSC_A_IRQ_EN: reg_value = {28'd0, irq_en_q};
        LSC_A_GSTICKY: reg_value = 32'(err_gsticky_q);
        LSC_A_FIRST_GRP: reg_value = 32'(err_first_grp_q);
        LSC_A_FIRST_CYC: reg_value = err_first_cyc_q;
        LSC_A_CYCLE: reg_value = err_cnt_q;
        LSC_A_STATE: reg_value = {27'd0, err_n_q, err_p_q, busy, err_act_q, err_fatal_q};
        default: reg_value = 32'd0;
      endcase
    end
  endfunction

  function automatic logic [31:0] strb_mask(input logic [3:0] strb);
    strb_mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // PSLVERR of a transfer, decided in its setup cycle
  function automatic logic xfer_err(input logic is_write, input logic [11:0] addr,
                                    input logic [31:0] wdata, input logic [3:0] strb);
    logic [31:0] merged;
    integer k;
    xfer_err = 1'b0;
    if (!addr_valid(addr)) xfer_err = 1'b1;
    else if (is_write && addr_ro(addr)) xfer_err = 1'b1;
    else if (is_write && addr >= LSC_A_ST_BIT0) begin
      if (busy) xfer_err = 1'b1;
      merged = (reg_value(addr) & ~strb_mask(strb)) | (wdata & strb_mask(strb));
      for (k = 0; k < 4; k = k + 1)
      if (4 * st_reg(addr) + k < G && int'(merged[8*k+:8]) >= grp_size(4 * st_reg(addr) + k))
        xfer_err = 1'b1;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    integer k;
    logic [31:0] merged;
    logic [3:0] st_clr;
    logic [3:0] st_set;
    if (!rst_n) begin
      regs_en <= 1'b0;
      regs_en_n <= 1'b1;
      regs_gmask <= '1;
      regs_gmask_n <= '0;
      regs_st_start <= 1'b0;
      regs_st_bit <= '0;
      status_q <= 3'd0;
      irq_en_q <= 4'd0;
      regs_irq_q <= 1'b0;
      prdata_q <= 32'd0;
      pslverr_q <= 1'b0;
      pend_err_q <= 1'b0;
    end else begin
      merged = 32'd0;
      if (psel && !penable) begin
        pend_err_q <= xfer_err(pwrite, paddr, pwdata, pstrb);
        pslverr_q  <= xfer_err(pwrite, paddr, pwdata, pstrb);
        prdata_q   <= (pwrite || xfer_err(pwrite, paddr, pwdata, pstrb)) ? 32'd0 : reg_value(paddr);
      end else begin
        // the answer of a setup phase is shown for the next cycle only (section 8.1)
        pslverr_q <= 1'b0;
        prdata_q  <= 32'd0;
        if (psel && penable) begin
          merged = (reg_value(paddr) & ~strb_mask(pstrb)) | (pwdata & strb_mask(pstrb));
        end
      end
      regs_st_start <= acc_wr && paddr == LSC_A_ST_CTRL && merged[LSC_F_ST_START] && !busy;
      if (acc_wr) begin
        if (paddr == LSC_A_CTRL) begin
          regs_en   <= merged[LSC_F_CTRL_EN];
          regs_en_n <= ~merged[LSC_F_CTRL_EN];
        end
        if (paddr == LSC_A_GMASK) begin
          regs_gmask   <= merged[G-1:0];
          regs_gmask_n <= ~merged[G-1:0];
        end
        if (paddr == LSC_A_IRQ_EN) irq_en_q <= merged[3:0];
        if (paddr >= LSC_A_ST_BIT0)
          for (k = 0; k < 4; k = k + 1)
          if (4 * st_reg(paddr) + k < G) regs_st_bit[8*(4*st_reg(paddr)+k)+:8] <= merged[8*k+:8];
      end
      st_clr = (acc_wr && paddr == LSC_A_STATUS) ? ones[3:0] : 4'd0;
      st_set = {st_done_q && (|st_fail_q), st_done_q, err_fault_q, 1'b0};
      status_q   <= (status_q & ~st_clr[3:1]) | st_set[3:1];
      regs_irq_q <= |(status & irq_en_q);
    end
  end

  assign prdata  = prdata_q;
  assign pready  = 1'b1;
  assign pslverr = pslverr_q;
endmodule
