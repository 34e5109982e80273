// Random-stimulus run of the sdf_regs formal-property twins (sdf_regs_formal_sva, bound): an
// APB4 master with legal and illegal transfers (unmapped, misaligned, read-only, locked,
// out-of-range fields, partial strobes, both channel blocks, staged live writes), back to back
// or with gaps, status sources toggling at random, drop pulses, decode-error events, samples of
// eight channels, boundaries and sync edges, reset in the middle of transfers.
module tb_sdf_formal_sva_regs;
  `include "sdf_defs.vh"

  localparam integer RUN_TRANSFERS = 30000;
  localparam integer WATCHDOG_CYCLES = 400000;

  logic         clk;
  logic         rst_n;
  logic         PSEL;
  logic         PENABLE;
  logic         PWRITE;
  logic [ 11:0] PADDR;
  logic [ 31:0] PWDATA;
  logic [  3:0] PSTRB;
  logic [  2:0] PPROT;
  logic [ 31:0] PRDATA;
  logic         PREADY;
  logic         PSLVERR;
  logic         sync_pin_q;
  logic [  7:0] evf_hi;
  logic [  7:0] evf_lo;
  logic [  7:0] sup_loss_q;
  logic [  7:0] sup_stuck_q;
  logic [  7:0] sup_mderr_q;
  logic [  7:0] fifo_drop_q;
  logic [  4:0] fifo_level_q;
  logic [  7:0] comb_valid_q;
  logic [127:0] comb_data_q;
  logic [  7:0] comb_sat_q;
  logic [  7:0] integ_bound_q;
  logic [  7:0] cmp_bound_q;
  logic         regs_irq_q;
  logic         regs_mclk_en;
  logic [  5:0] regs_mclk_div;
  logic [  7:0] regs_ch_en;
  logic [  7:0] regs_df_run;
  logic [  7:0] regs_cmp_run;
  logic [  7:0] regs_sync_en;
  logic         regs_sync_pulse;
  logic [ 15:0] regs_mode;
  logic [  7:0] regs_ckpol;
  logic [ 55:0] regs_sdly;
  logic [ 63:0] regs_mper;
  logic [ 23:0] regs_df_ord;
  logic [ 63:0] regs_df_ratio_m1;
  logic [ 39:0] regs_df_shift;
  logic [255:0] regs_df_ofs;
  logic [ 15:0] regs_cmp_ord;
  logic [ 39:0] regs_cmp_ratio_m1;
  logic [127:0] regs_cmp_hyst;
  logic [127:0] regs_thr_hi;
  logic [127:0] regs_thr_lo;
  logic [  7:0] regs_evf_hi_en;
  logic [ 39:0] regs_evf_hi_w_m1;
  logic [ 39:0] regs_evf_hi_t_m1;
  logic [  7:0] regs_evf_lo_en;
  logic [ 39:0] regs_evf_lo_w_m1;
  logic [ 39:0] regs_evf_lo_t_m1;
  logic [127:0] regs_timeout;
  logic [ 63:0] regs_stuck_n;

  sdf_regs dut (.*);

  bind sdf_regs sdf_regs_formal_sva u_formal_sva (.*);

  int unsigned seed;
  int unsigned cycle;
  int unsigned resets_done;
  int unsigned irq_cycles;
  int unsigned sync_pulses;
  int unsigned gap_pct;  // chance of an idle cycle between transfers, percent
  int unsigned live_pm;  // chance per flag and cycle that a live flag toggles, per mille

  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: test hung");
    if (regs_irq_q) irq_cycles <= irq_cycles + 1;
    if (regs_sync_pulse) sync_pulses <= sync_pulses + 1;
  end

  // ------------------------------------------------------------ status sources
  // Right after each edge: live flags toggle now and then, drop pulses, a level walking
  // 0..16, samples of random channels, a sync pin with slow edges.
  always @(posedge clk) begin
    #1;
    for (int c = 0; c < 8; c++) begin
      if ($urandom_range(999) < live_pm) evf_hi[c] <= !evf_hi[c];
      if ($urandom_range(999) < live_pm) evf_lo[c] <= !evf_lo[c];
      sup_mderr_q[c]   <= ($urandom_range(199) == 0);
      integ_bound_q[c] <= ($urandom_range(19) == 0);
      cmp_bound_q[c]   <= ($urandom_range(19) == 0);
      comb_valid_q[c]  <= ($urandom_range(15) == 0);
      if ($urandom_range(999) < live_pm) sup_loss_q[c] <= !sup_loss_q[c];
      if ($urandom_range(999) < live_pm) sup_stuck_q[c] <= !sup_stuck_q[c];
    end
    fifo_drop_q <= ($urandom_range(99) < 3) ? 8'(1 << $urandom_range(7)) : 8'd0;
    if ($urandom_range(1) == 1) begin
      if ((fifo_level_q < 5'd16) && ($urandom_range(1) == 1)) fifo_level_q <= fifo_level_q + 5'd1;
      else if (fifo_level_q > 5'd0) fifo_level_q <= fifo_level_q - 5'd1;
    end
    comb_data_q <= {4{$urandom}};
    comb_sat_q  <= 8'($urandom);
    if ($urandom_range(99) < 2) sync_pin_q <= !sync_pin_q;
  end

  task automatic sources_reset();
    evf_hi = 8'd0;
    evf_lo = 8'd0;
    sup_loss_q = 8'd0;
    sup_stuck_q = 8'd0;
    sup_mderr_q = 8'd0;
    fifo_drop_q = 8'd0;
    fifo_level_q = 5'd0;
    comb_valid_q = 8'd0;
    comb_data_q = 128'd0;
    comb_sat_q = 8'd0;
    integ_bound_q = 8'd0;
    cmp_bound_q = 8'd0;
    sync_pin_q = 1'b0;
  endtask

  // ------------------------------------------------------------ APB4 master
  task automatic bus_idle();
    PSEL = 1'b0;
    PENABLE = 1'b0;
    PWRITE = 1'b0;
    PADDR = 12'($urandom);
    PWDATA = $urandom;
    PSTRB = 4'($urandom);
    PPROT = 3'($urandom);
  endtask

  localparam int NGLOBAL = 12;
  localparam logic [11:0] GLOBALS[NGLOBAL] = '{
      SDF_A_ID,
      SDF_A_GCTRL,
      SDF_A_SYNC_CMD,
      SDF_A_FIFO_CTRL,
      SDF_A_FIFO_STAT,
      SDF_A_IRQ_SUM,
      SDF_A_STATUS,
      SDF_A_STATUS2,
      SDF_A_IRQ_EN,
      SDF_A_IRQ_EN2,
      SDF_A_LIVE,
      SDF_A_STATUS
  };

  function automatic logic [11:0] pick_addr();
    int unsigned kind;
    kind = $urandom_range(99);
    if (kind < 40)
      return SDF_A_CH_BASE + 12'(SDF_A_CH_STRIDE * $urandom_range(7)) + 12'(4 * $urandom_range(7));
    if (kind < 55)
      return SDF_A_CH2_BASE + 12'(SDF_A_CH_STRIDE * $urandom_range(7)) + 12'(4 * $urandom_range(7));
    if (kind < 85) return GLOBALS[$urandom_range(NGLOBAL-1)];
    if (kind < 93) begin
      // outside the map: 0x018, 0x01C, 0x034 .. 0x0FC, 0x200 .. 0xFFC
      case ($urandom_range(
          2
      ))
        0: return ($urandom_range(1) == 1) ? 12'h018 : 12'h01C;
        1: return 12'(4 * $urandom_range(63, 13));
        default: return 12'(4 * $urandom_range(1023, 192));
      endcase
    end
    // misaligned, in and outside the map
    return 12'(4 * $urandom_range(150)) | 12'($urandom_range(3, 1));
  endfunction

  // Data that is mostly legal for the register at addr, sometimes out of range.
  function automatic logic [31:0] pick_data(input logic [11:0] addr);
    logic [31:0] data;
    data = $urandom;
    if ((addr >= SDF_A_CH_BASE) && (addr < SDF_A_CH_END)) begin
      case (addr[4:0])
        SDF_O_CTRL: data[3:0] = 4'($urandom);
        SDF_O_DF: begin
          if ($urandom_range(9) < 4) begin  // structure as in force: a live write
            data[15:0] = {regs_df_ratio_m1[8*addr[7:5]+:8], 5'd0, regs_df_ord[3*addr[7:5]+:3]};
          end else if ($urandom_range(9) < 7) begin
            data[2:0]  = 3'($urandom_range(4, 1));
            data[15:8] = 8'($urandom_range(255, 3));
          end
        end
        SDF_O_CMP: begin
          if ($urandom_range(9) < 4) begin
            data[15:0] = {
              3'd0, regs_cmp_ratio_m1[5*addr[7:5]+:5], 6'd0, regs_cmp_ord[2*addr[7:5]+:2]
            };
          end else if ($urandom_range(9) < 8) data[1:0] = 2'($urandom_range(3, 1));
        end
        SDF_O_CLK: if ($urandom_range(1) == 1) data[2] = 1'b0;
        default: ;
      endcase
    end
    return data;
  endfunction

  int unsigned transfers;
  task automatic transfer(input logic [11:0] addr, input logic write, input logic [31:0] data,
                          input logic [3:0] strb);
    PSEL = 1'b1;
    PENABLE = 1'b0;
    PWRITE = write;
    PADDR = addr;
    PWDATA = data;
    PSTRB = strb;
    PPROT = 3'($urandom);
    @(posedge clk);
    #1;
    PENABLE = 1'b1;
    @(posedge clk);
    #1;
    transfers++;
    if ($urandom_range(99) < gap_pct) begin
      bus_idle();
      repeat ($urandom_range(
          3
      ) + 1) begin
        @(posedge clk);
        #1;
      end
    end
  endtask

  task automatic random_transfer();
    logic [11:0] addr;
    logic        write;
    logic [ 3:0] strb;
    addr  = pick_addr();
    write = ($urandom_range(99) < 55);
    strb  = ($urandom_range(9) < 7) ? 4'hF : 4'($urandom);
    transfer(addr, write, pick_data(addr), write ? strb : 4'h0);
  endtask

  task automatic reset_pulse();
    rst_n = 1'b0;
    bus_idle();
    sources_reset();
    repeat ($urandom_range(3) + 1) @(posedge clk);
    #1;
    rst_n = 1'b1;
    resets_done++;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    resets_done = 0;
    transfers = 0;
    irq_cycles = 0;
    sync_pulses = 0;
    rst_n = 1'b0;
    bus_idle();
    sources_reset();
    repeat (3) @(posedge clk);
    #1;
    rst_n   = 1'b1;
    // directed: enable every interrupt, then clear status while flags keep rising
    gap_pct = 0;
    live_pm = 20;
    transfer(SDF_A_IRQ_EN, 1'b1, 32'hFFFF_FFFF, 4'hF);
    transfer(SDF_A_IRQ_EN2, 1'b1, 32'h00FF_01FF, 4'hF);
    transfer(SDF_A_FIFO_CTRL, 1'b1, 32'd8, 4'hF);
    repeat (200) begin
      transfer(SDF_A_STATUS, 1'b1, $urandom, 4'($urandom));
      transfer(SDF_A_STATUS2, 1'b1, $urandom, 4'hF);
      transfer(SDF_A_STATUS, 1'b0, 32'd0, 4'h0);
    end
    // directed: a running channel refuses settings writes; a stopped one takes them
    for (int c = 0; c < 8; c++) begin
      transfer(SDF_A_CH_BASE + 12'(SDF_A_CH_STRIDE * c) + 12'(SDF_O_CTRL), 1'b1, 32'h7, 4'hF);
      for (int off = 4; off < 32; off += 4) begin
        transfer(SDF_A_CH_BASE + 12'(SDF_A_CH_STRIDE * c) + 12'(off), 1'b1, $urandom, 4'hF);
      end
      transfer(SDF_A_CH_BASE + 12'(SDF_A_CH_STRIDE * c) + 12'(SDF_O_CTRL), 1'b1, 32'h0, 4'hF);
      for (int off = 4; off < 32; off += 4) begin
        transfer(SDF_A_CH_BASE + 12'(SDF_A_CH_STRIDE * c) + 12'(off), 1'b1, pick_data(
                 SDF_A_CH_BASE + 12'(SDF_A_CH_STRIDE * c) + 12'(off)), 4'hF);
        transfer(SDF_A_CH_BASE + 12'(SDF_A_CH_STRIDE * c) + 12'(off), 1'b0, 32'd0, 4'h0);
      end
    end
    // seeded random: back to back and with gaps, resets in the middle of transfers
    for (int n = 0; n < RUN_TRANSFERS; n++) begin
      if ((n % 1000) == 0) begin
        gap_pct = $urandom_range(60);
        live_pm = $urandom_range(50);
      end
      if ($urandom_range(999) < 2) reset_pulse();
      random_transfer();
    end
    if (dut.u_formal_sva.fsva_errors == 0) $fatal(1, "no transfer with PSLVERR");
    if (dut.u_formal_sva.fsva_clears == 0) $fatal(1, "no status bit cleared");
    if (resets_done == 0) $fatal(1, "no reset in the middle of operation");
    if (irq_cycles == 0) $fatal(1, "sdf_irq never rose");
    $display(
        "TEST PASSED: sdf formal_sva_regs checks=%0d transfers=%0d writes=%0d reads=%0d errors=%0d clears=%0d irq_cycles=%0d syncs=%0d resets=%0d",
        dut.u_formal_sva.fsva_hits, transfers, dut.u_formal_sva.fsva_writes,
        dut.u_formal_sva.fsva_reads, dut.u_formal_sva.fsva_errors, dut.u_formal_sva.fsva_clears,
        irq_cycles, sync_pulses, resets_done);
    $finish;
  end

endmodule
