// Unit bench of lsc_regs: random legal and illegal APB4 transfers (any address, misaligned,
// read-only, out-of-range and busy ST_BIT writes, random strobes, W1C clears, back to back,
// PENABLE and the others moving while PSEL is low)
// against random error and self-test pulses; every output, PRDATA in every cycle included,
// against the model, in the pair's configuration (W 181, G 7, DELAY 2).
`timescale 1ns / 1ps
module tb_lsc_regs;
  `include "lsc_unit_common.svh"
  `include "lsc_defs.vh"

  localparam integer W = 181;
  localparam integer G = 7;
  localparam logic [G*16-1:0] GEND = {16'd180, 16'd161, 16'd155, 16'd154, 16'd96, 16'd95, 16'd57};

  logic psel, penable, pwrite, pready, pslverr;
  logic [11:0] paddr;
  logic [31:0] pwdata, prdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] ref_prdata;
  logic ref_pready, ref_pslverr;
  logic err_act_q, err_p_q, err_n_q, err_fatal_q, err_mis_q, err_fault_q;
  logic [G-1:0] err_grp_q;
  logic [31:0] err_cyc_q, err_cnt_q;
  logic st_busy_q, st_done_q;
  logic [G-1:0] st_fail_q;
  logic [5+3*G+8*G-1:0] dut_out;
  logic [5+3*G+8*G-1:0] ref_out;
  // the state lsc_err keeps for the bank, emulated from random pulses and the bank's W1C pulses
  logic err_mis_st_q;
  logic [G-1:0] err_gsticky_q;
  logic [G-1:0] err_first_grp_q;
  logic [31:0] err_first_cyc_q;

  lsc_tb_apb u_apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  lsc_regs #(
      .W(W),
      .G(G),
      .DELAY(2),
      .GROUP_END(GEND)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .PSEL            (psel),
      .PENABLE         (penable),
      .PWRITE          (pwrite),
      .PADDR           (paddr),
      .PWDATA          (pwdata),
      .PSTRB           (pstrb),
      .PPROT           (pprot),
      .PRDATA          (prdata),
      .PREADY          (pready),
      .PSLVERR         (pslverr),
      .err_act_q       (err_act_q),
      .err_p_q         (err_p_q),
      .err_n_q         (err_n_q),
      .err_fatal_q     (err_fatal_q),
      .err_mis_st_q    (err_mis_st_q),
      .err_gsticky_q   (err_gsticky_q),
      .err_first_grp_q (err_first_grp_q),
      .err_first_cyc_q (err_first_cyc_q),
      .err_fault_q     (err_fault_q),
      .err_cnt_q       (err_cnt_q),
      .st_busy_q       (st_busy_q),
      .st_done_q       (st_done_q),
      .st_fail_q       (st_fail_q),
      .regs_irq_q      (dut_out[0]),
      .regs_en         (dut_out[1]),
      .regs_en_n       (dut_out[2]),
      .regs_gmask      (dut_out[3+:G]),
      .regs_gmask_n    (dut_out[3+G+:G]),
      .regs_st_start   (dut_out[3+2*G]),
      .regs_st_bit     (dut_out[4+2*G+:8*G]),
      .regs_mis_clr    (dut_out[4+2*G+8*G]),
      .regs_gsticky_clr(dut_out[5+2*G+8*G+:G])
  );
  lsc_ref_regs #(
      .W(W),
      .G(G),
      .DELAY(2),
      .GROUP_END(GEND)
  ) u_ref (
      .clk             (clk),
      .rst_n           (rst_n),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .prdata          (ref_prdata),
      .pready          (ref_pready),
      .pslverr         (ref_pslverr),
      .err_act_q       (err_act_q),
      .err_p_q         (err_p_q),
      .err_n_q         (err_n_q),
      .err_fatal_q     (err_fatal_q),
      .err_mis_st_q    (err_mis_st_q),
      .err_gsticky_q   (err_gsticky_q),
      .err_first_grp_q (err_first_grp_q),
      .err_first_cyc_q (err_first_cyc_q),
      .err_fault_q     (err_fault_q),
      .err_cnt_q       (err_cnt_q),
      .st_busy_q       (st_busy_q),
      .st_done_q       (st_done_q),
      .st_fail_q       (st_fail_q),
      .regs_irq_q      (ref_out[0]),
      .regs_en         (ref_out[1]),
      .regs_en_n       (ref_out[2]),
      .regs_gmask      (ref_out[3+:G]),
      .regs_gmask_n    (ref_out[3+G+:G]),
      .regs_st_start   (ref_out[3+2*G]),
      .regs_st_bit     (ref_out[4+2*G+:8*G]),
      .regs_mis_clr    (ref_out[4+2*G+8*G]),
      .regs_gsticky_clr(ref_out[5+2*G+8*G+:G])
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_mis_st_q <= 1'b0;
      err_gsticky_q <= '0;
      err_first_grp_q <= '0;
      err_first_cyc_q <= 32'd0;
    end else begin
      err_mis_st_q  <= (err_mis_st_q & ~dut_out[4+2*G+8*G]) | err_mis_q;
      err_gsticky_q <= (err_gsticky_q & ~dut_out[5+2*G+8*G+:G]) | (err_mis_q ? err_grp_q : '0);
      if (err_mis_q && (!err_mis_st_q || dut_out[4+2*G+8*G])) begin
        err_first_grp_q <= err_grp_q;
        err_first_cyc_q <= err_cyc_q;
      end
    end
  end

  integer pulse_pct;
  always @(negedge clk) begin
    check({prdata, pready, pslverr} === {ref_prdata, ref_pready, ref_pslverr}, $sformatf(
          "PRDATA %h PREADY %b PSLVERR %b (addr %h), model %h %b %b",
          prdata,
          pready,
          pslverr,
          paddr,
          ref_prdata,
          ref_pready,
          ref_pslverr
          ));
    check(dut_out === ref_out, $sformatf("settings %h, model %h", dut_out, ref_out));
    // as lsc_err drives them: the groups are nonzero exactly with the mismatch pulse
    if (int'($urandom % 100) < pulse_pct) begin
      err_mis_q <= 1'b1;
      err_grp_q <= (G'($urandom) == '0) ? G'(1) << rand_range(0, G - 1) : G'($urandom);
    end else begin
      err_mis_q <= 1'b0;
      err_grp_q <= '0;
    end
    err_cyc_q <= $urandom;
    err_fault_q <= int'($urandom % 200) < pulse_pct;
    err_cnt_q <= $urandom;
    err_act_q <= 1'($urandom);
    err_p_q <= 1'($urandom);
    err_n_q <= 1'($urandom);
    err_fatal_q <= 1'($urandom);
  end

  // the self-test's side as lsc_selftest drives it: busy from the edge after the start pulse
  // for three cycles, then the done pulse with a random FAIL vector
  logic [3:0] st_seq;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_seq <= 4'd0;
      st_busy_q <= 1'b0;
      st_done_q <= 1'b0;
      st_fail_q <= '0;
    end else begin
      st_seq <= {st_seq[2:0], dut_out[3+2*G]};
      if (dut_out[3+2*G]) st_busy_q <= 1'b1;
      else if (st_seq[2]) st_busy_q <= 1'b0;
      st_done_q <= st_seq[2];
      if (st_seq[2]) st_fail_q <= (($urandom % 2) == 0) ? '0 : G'($urandom);
    end
  end

  initial begin
    integer k;
    logic [11:0] addr;
    logic [31:0] data;
    logic [31:0] rdata;
    logic [3:0] strb;
    logic err;
    unit_start("tb_lsc_regs");
    u_apb.reseed(seed);
    u_apb.idle_max = 2;
    // bad input: PENABLE and the rest moving while PSEL is low must change nothing
    u_apb.idle_noise = 1'b1;
    pulse_pct = 5;
    {err_act_q, err_p_q, err_n_q, err_fatal_q, err_mis_q, err_fault_q} = 6'b001000;
    err_grp_q = '0;
    err_cyc_q = 0;
    err_cnt_q = 0;
    rst_n = 1'b0;
    cycles(3);
    @(negedge clk);
    rst_n = 1'b1;
    cycles(2);
    // directed first: ST_BIT0 written 0 to 6 cycles after a START, so that its setup and
    // access phases fall on both sides of the end of the self-test (refused: no state change)
    for (k = 0; k <= 6; k = k + 1) begin
      u_apb.idle_max = 0;
      u_apb.write(LSC_A_ST_CTRL, 32'(1 << LSC_F_ST_START), err);
      cycles(k);
      u_apb.write(LSC_A_ST_BIT0, 32'h0100_0001 + 32'(k % 2), err);
      u_apb.read(LSC_A_ST_BIT0, rdata, err);
      u_apb.idle_max = 2;
      cycles(8);
    end
    for (k = 0; k < 6000; k = k + 1) begin
      case ($urandom % 10)
        0: addr = 12'(rand_range(0, 4095));
        1: addr = 12'(4 * rand_range(0, 23)) + 12'(rand_range(1, 3));
        2: addr = 12'h034 + 12'(4 * rand_range(0, 2));
        3, 4: addr = LSC_A_ST_BIT0 + 12'(4 * rand_range(0, 7));
        default: addr = 12'(4 * rand_range(0, 12));
      endcase
      data = $urandom;
      if (addr >= LSC_A_ST_BIT0 && ($urandom % 2) == 0) data = data & 32'h3F3F_3F00;
      if (addr == LSC_A_ST_CTRL) data[0] = ($urandom % 3) != 0;
      strb = (($urandom % 3) == 0) ? 4'hF : 4'($urandom);
      if (($urandom % 3) == 0) u_apb.b2b_next = 1'b1;
      pulse_pct = ((k / 500) % 2) ? 30 : 3;
      if ($urandom % 2) u_apb.transfer(1'b1, addr, data, strb, rdata, err);
      else u_apb.transfer(1'b0, addr, 32'd0, 4'd0, rdata, err);
      if (($urandom % 500) == 0) begin
        #2 rst_n = 1'b0;
        cycles(rand_range(1, 3));
        @(negedge clk);
        rst_n = 1'b1;
      end
    end
    $display("tb_lsc_regs: %0d transfers, %0d PSLVERR", u_apb.transfers, u_apb.slverrs);
    check(u_apb.slverrs > 200 && u_apb.slverrs < u_apb.transfers - 1000, "PSLVERR mix");
    unit_pass("tb_lsc_regs");
  end
endmodule
