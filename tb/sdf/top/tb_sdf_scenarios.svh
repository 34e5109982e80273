// Scenarios of tb_sdf_top (included in its module body): directed tests and the random test.
// Every scenario leaves the channels stopped and the stream drained; the model checks the record.

localparam logic [31:0] THR_NEVER = 32'h7FFF_8000;  // reset thresholds: never trip

task automatic mclk_on(input integer div);
  wr(SDF_A_GCTRL, (div << SDF_F_MCLK_DIV_LSB) | 1);
endtask

// ---------------------------------------------------------------- throughput worst case
// All eight channels at clk/4 with R = 4 and N = 4 (0.5 samples a cycle): four on the block's
// clock with SDLY 0..3, four on their own 50 ns clocks (one 2 ps slower, drifting); the sink
// ready 3 cycles in 4, then always, then 97 %.
task automatic scen_thru8();
  integer ch;
  mclk_on(0);
  src_internal(0, 3000, 1000);
  src_internal(1, 6000, 2000);
  src_internal(2, 14000, 3000);
  src_internal(3, 24000, 4000);
  src_external(4, 1'b0, 50000, 25000, 2000);
  src_external(5, 1'b1, 50000, 20000, 3000);
  src_external(6, 1'b0, 50002, 30000, 2000);
  src_external(7, 1'b1, 50000, 25000, 4000);
  for (ch = 0; ch < 8; ch = ch + 1)
    ch_setup(ch, clk_word(ch >= 4, ch == 5 || ch == 7, ch < 4 ? ch : 0), df_word(4, 4, 0), 0,
             SDF_R_CMP, THR_NEVER, 0);
  wr(SDF_A_IRQ_EN2, 32'h0000_01FF);
  wr(SDF_A_FIFO_CTRL, 32'd14);
  ready_mode = RDY_3IN4;
  for (ch = 0; ch < 8; ch = ch + 1) ctrl(ch, C_DF);
  run_for(arg_int("cycles", 12000));
  ready_mode = RDY_ALWAYS;
  run_for(6000);
  ready_mode = RDY_RANDOM;
  ready_pct  = 97;
  run_for(4000);
  drain();
endtask

// ---------------------------------------------------------------- ratio 256, order 4
// Full-scale streams: all +1 (raw = +2^32) with shift 17 (saturates) and 18 (2^14), all -1,
// 0101.., iid bits with offset -2^31, offsets and shifts up to 31; comparator at +-2^15.
// Then orders 1 to 3 at ratios 256 and 4 on the same streams.
task automatic scen_r256();
  integer ch;
  mclk_on(0);
  src_internal(0, 4000, 1000);
  src_internal(1, 4000, 1000);
  src_internal(2, 9000, 2000);
  src_internal(3, 2000, 1000);
  src_external(4, 1'b0, 62500, 25000, 2000);
  src_external(5, 1'b1, 75000, 40000, 3000);
  src_external(6, 1'b0, 50000, 25000, 2000);
  src_external(7, 1'b0, 56250, 25000, 5000);
  ch_setup(0, clk_word(0, 0, 1), df_word(4, 256, 17), 0, cmp_word(3, 32, 0), thr_word(32767, -32767
           ), 0);
  ch_setup(1, clk_word(0, 0, 1), df_word(4, 256, 17), 0, cmp_word(3, 32, 0), thr_word(32767, -32767
           ), 0);
  ch_setup(2, clk_word(0, 0, 2), df_word(4, 256, 17), 0, SDF_R_CMP, THR_NEVER, 0);
  ch_setup(3, clk_word(0, 0, 1), df_word(4, 256, 0), 12345, SDF_R_CMP, THR_NEVER, 0);
  ch_setup(4, clk_word(1, 0, 0), df_word(4, 256, 10), 32'h8000_0000, SDF_R_CMP, THR_NEVER, 0);
  ch_setup(5, clk_word(1, 1, 0), df_word(4, 256, 17), 32'h7FFF_FFFF, SDF_R_CMP, THR_NEVER, 0);
  ch_setup(6, clk_word(1, 0, 0), df_word(4, 256, 18), 0, cmp_word(3, 32, 100), thr_word(
           32767, -32768), 0);
  ch_setup(7, clk_word(1, 0, 0), df_word(4, 256, 16), 32'hFFFF_FF00, SDF_R_CMP, THR_NEVER, 0);
  wr(SDF_A_IRQ_EN, 32'h0000_FFFF);
  for (ch = 0; ch < 8; ch = ch + 1) ctrl(ch, C_ALL);
  run_for(arg_int("cycles", 24000));
  for (ch = 0; ch < 8; ch = ch + 1) ctrl(ch, 4'd0);
  ch_setup(0, clk_word(0, 0, 1), df_word(1, 256, 0), 0, cmp_word(1, 32, 0), thr_word(32, -32), 0);
  ch_setup(1, clk_word(0, 0, 1), df_word(2, 256, 0), 0, cmp_word(2, 1, 0), thr_word(1, -1), 0);
  ch_setup(2, clk_word(0, 0, 2), df_word(1, 4, 0), 0, SDF_R_CMP, THR_NEVER, 0);
  ch_setup(3, clk_word(0, 0, 1), df_word(2, 4, 0), -3, SDF_R_CMP, THR_NEVER, 0);
  ch_setup(4, clk_word(1, 0, 0), df_word(3, 4, 0), 0, SDF_R_CMP, THR_NEVER, 0);
  ch_setup(5, clk_word(1, 1, 0), df_word(4, 4, 1), 7, SDF_R_CMP, THR_NEVER, 0);
  ch_setup(6, clk_word(1, 0, 0), df_word(3, 256, 9), 0, SDF_R_CMP, THR_NEVER, 0);
  ch_setup(7, clk_word(1, 0, 0), df_word(3, 255, 31), 32'h8000_0001, SDF_R_CMP, THR_NEVER, 0);
  ready_mode = RDY_RANDOM;
  ready_pct  = 80;
  for (ch = 0; ch < 8; ch = ch + 1) ctrl(ch, C_ALL);
  run_for(8000);
  drain();
endtask

// ---------------------------------------------------------------- sync alignment
// Channels waiting for sync (SYNC_EN at the start), others free-running; pin and software
// sync events, SYNC_EN set while running, a SYNC_CMD write without lane 0 (no event), a burst of
// syncs faster than the decimation (no output completes), then free running again.
task automatic scen_sync();
  integer ch;
  integer burst;
  logic [31:0] rdata;
  logic err;
  mclk_on(1);
  for (ch = 0; ch < 6; ch = ch + 1) src_internal(ch, 2000 + 3000 * ch, 1000);
  src_external(6, 1'b0, 75000, 37500, 2000);
  src_external(7, 1'b1, 91250, 40000, 3000);
  for (ch = 0; ch < 8; ch = ch + 1)
    ch_setup(ch, clk_word(ch >= 6, ch == 7, ch < 6 ? 1 + ch % 5 : 0), ch == 2 ? df_word(2, 32, 0
             ) : df_word(3, 16, 0), 0, SDF_R_CMP, THR_NEVER, 0);
  ctrl(0, C_SYNC);
  ctrl(1, C_SYNC);
  ctrl(2, C_SYNC);
  ctrl(3, C_SYNC);
  ctrl(4, C_DF);
  ctrl(5, C_SYNC);
  ctrl(6, C_SYNC);
  ctrl(7, C_DF);
  run_for(1500);
  sync_pulse(3);
  run_for(3000);
  wr(SDF_A_SYNC_CMD, 32'h1);
  run_for(2000);
  ctrl(4, C_SYNC);
  run_for(500);
  sync_pulse(2);
  run_for(2000);
  apb_xfer(1'b1, SDF_A_SYNC_CMD, 32'hFFFF_FFFF, 4'b1110, rdata, err);
  check(!err, "SYNC_CMD write refused");
  run_for(1000);
  for (burst = 0; burst < 6; burst = burst + 1) begin
    sync_pulse(1 + burst % 3);
    repeat (30 + 7 * burst) @(negedge clk);
  end
  run_for(6000);
  sync_pulse(4);
  wr(SDF_A_SYNC_CMD, 32'h1);  // pin and software events close together
  run_for(7000);
  drain();
endtask

// ---------------------------------------------------------------- comparator hysteresis
task automatic scen_cmp_hyst();
  integer ch;
  integer round;
  mclk_on(0);
  src_internal(0, 4000, 1000);
  src_internal(1, 8000, 2000);
  src_internal(2, 12000, 2000);
  src_internal(3, 20000, 4000);
  src_external(4, 1'b0, 50000, 25000, 2000);
  src_external(5, 1'b1, 62500, 25000, 3000);
  src_external(6, 1'b0, 87500, 43750, 2000);
  src_external(7, 1'b1, 100000, 50000, 4000);
  // thresholds in filter units: full scale is Rc^Nc
  ch_setup(0, clk_word(0, 0, 1), SDF_R_DF, 0, cmp_word(3, 16, 410), thr_word(2250, -2460), 0);
  ch_setup(1, clk_word(0, 0, 1), SDF_R_DF, 0, cmp_word(2, 32, 50), thr_word(700, -700), 0);
  ch_setup(2, clk_word(0, 0, 2), SDF_R_DF, 0, cmp_word(1, 32, 4), thr_word(20, -20), 0);
  ch_setup(3, clk_word(0, 0, 2), SDF_R_DF, 0, cmp_word(2, 8, 8), thr_word(40, 0), 0);
  ch_setup(4, clk_word(1, 0, 0), SDF_R_DF, 0, cmp_word(3, 32, 650), thr_word(12124, 9500), 0);
  ch_setup(5, clk_word(1, 1, 0), SDF_R_DF, 0, cmp_word(3, 1, 0), thr_word(1, -1), 0);
  ch_setup(6, clk_word(1, 0, 0), SDF_R_DF, 0, cmp_word(2, 4, 2), thr_word(6, -6), 0);
  ch_setup(7, clk_word(1, 1, 0), SDF_R_DF, 0, cmp_word(3, 32, 1000), thr_word(20000, -20000), 0);
  wr(SDF_A_IRQ_EN, 32'h0000_FFFF);
  for (ch = 0; ch < 8; ch = ch + 1) ctrl(ch, C_ALL);
  for (round = 0; round < arg_int("rounds", 12); round = round + 1) begin
    run_for(4000);
    wr(SDF_A_STATUS, 32'hFFFF_FFFF);
  end
  // clears back to back while channel 5 trips at every bit: some set in the edge of their clear
  for (round = 0; round < 24; round = round + 1) begin
    u_apb.b2b = 1'b1;
    wr(SDF_A_STATUS, 32'h0000_2020);
  end
  // the 16-bit threshold limits: HI at -32768 and LO at 32767 trip on the first compared output
  for (ch = 0; ch < 8; ch = ch + 2) ctrl(ch, 4'd0);
  for (ch = 0; ch < 8; ch = ch + 2) wr(ch_addr(ch, SDF_O_CMP_THR), thr_word(-32768, 32767));
  wr(ch_addr(0, SDF_O_CMP), cmp_word(3, 32, 65535));
  for (ch = 0; ch < 8; ch = ch + 2) ctrl(ch, C_ALL);
  run_for(3000);
  drain();
endtask

// ---------------------------------------------------------------- clock loss
task automatic scen_clk_loss();
  integer ch;
  mclk_on(0);
  src_internal(0, 4000, 1000);
  src_internal(1, 6000, 2000);
  src_internal(2, 12000, 2000);
  src_internal(3, 4000, 1000);
  src_external(4, 1'b0, 50000, 25000, 2000);
  src_external(5, 1'b0, 96250, 40000, 3000);
  src_external(6, 1'b1, 125000, 62500, 2000);
  src_external(7, 1'b0, 62500, 31250, 2000);
  ch_setup(0, clk_word(0, 0, 1), df_word(3, 8, 0), 0, SDF_R_CMP, THR_NEVER, sup_word(20, 0));
  ch_setup(1, clk_word(0, 0, 2), df_word(3, 8, 0), 0, SDF_R_CMP, THR_NEVER, sup_word(9, 0));
  ch_setup(2, clk_word(0, 0, 3), df_word(3, 8, 0), 0, SDF_R_CMP, THR_NEVER, sup_word(5, 0));
  // SDLY 5 >= 2H: never captures while H = 2
  ch_setup(3, clk_word(0, 0, 5), df_word(3, 8, 0), 0, SDF_R_CMP, THR_NEVER, sup_word(50, 0));
  ch_setup(4, clk_word(1, 0, 0), df_word(3, 8, 0), 0, SDF_R_CMP, THR_NEVER, sup_word(12, 0));
  ch_setup(5, clk_word(1, 0, 0), df_word(3, 8, 0), 0, SDF_R_CMP, THR_NEVER, sup_word(30, 0));
  ch_setup(6, clk_word(1, 1, 0), df_word(3, 8, 0), 0, SDF_R_CMP, THR_NEVER, sup_word(41, 0));
  ch_setup(7, clk_word(1, 0, 0), df_word(3, 8, 0), 0, SDF_R_CMP, THR_NEVER, sup_word(0, 0));
  wr(SDF_A_IRQ_EN, 32'h00FF_0000);
  for (ch = 0; ch < 8; ch = ch + 1) ctrl(ch, C_DF);
  run_for(2000);
  src_clk_hold[4] = 1'b1;
  run_for(300);
  src_clk_hold[4] = 1'b0;
  run_for(1000);
  wr(SDF_A_STATUS, 32'h00FF_0000);
  src_clk_hold[5] = 1'b1;
  src_clk_hold[6] = 1'b1;
  src_clk_hold[7] = 1'b1;
  run_for(200);
  src_clk_hold[5] = 1'b0;
  src_clk_hold[6] = 1'b0;
  src_clk_hold[7] = 1'b0;
  run_for(1000);
  // sdf_mclk_out stopped: internal channels lose their captures
  wr(SDF_A_GCTRL, 32'h0);
  run_for(100);
  mclk_on(0);
  run_for(1000);
  // stopped and restarted within a period: runs on seamlessly
  u_apb.b2b = 1'b1;
  wr(SDF_A_GCTRL, 32'h0);
  u_apb.b2b = 1'b1;
  mclk_on(0);
  run_for(1000);
  // a slower clock from the next period: H = 5, channel 3 now captures, channel 2 times out
  mclk_on(3);
  run_for(1500);
  // the slowest clock, ratio 130: every SDLY captures; the timeouts trip in each period
  mclk_on(63);
  run_for(2000);
  mclk_on(0);
  run_for(1000);
  wr(SDF_A_STATUS, 32'hFFFF_FFFF);
  run_for(500);
  drain();
endtask

// ---------------------------------------------------------------- stuck data
task automatic stuck_for(input integer ch, input logic value, input integer cycles);
  src_stuck_val[ch] = value;
  src_stuck_en[ch]  = 1'b1;
  run_for(cycles);
  src_stuck_en[ch] = 1'b0;
endtask

task automatic scen_stuck();
  integer ch;
  mclk_on(0);
  for (ch = 0; ch < 4; ch = ch + 1) src_internal(ch, 3000 + 2000 * ch, 1000);
  src_external(4, 1'b0, 50000, 25000, 2000);
  src_external(5, 1'b1, 62500, 30000, 3000);
  src_external(6, 1'b0, 75000, 37500, 2000);
  src_external(7, 1'b0, 53750, 25000, 2000);
  ch_setup(0, clk_word(0, 0, 1), SDF_R_DF, 0, SDF_R_CMP, THR_NEVER, sup_word(0, 40));
  ch_setup(1, clk_word(0, 0, 2), SDF_R_DF, 0, SDF_R_CMP, THR_NEVER, sup_word(0, 100));
  ch_setup(2, clk_word(0, 0, 2), SDF_R_DF, 0, SDF_R_CMP, THR_NEVER, sup_word(0, 255));
  ch_setup(3, clk_word(0, 0, 3), SDF_R_DF, 0, SDF_R_CMP, THR_NEVER, sup_word(0, 1));
  ch_setup(4, clk_word(1, 0, 0), SDF_R_DF, 0, SDF_R_CMP, THR_NEVER, sup_word(0, 2));
  ch_setup(5, clk_word(1, 1, 0), SDF_R_DF, 0, SDF_R_CMP, THR_NEVER, sup_word(0, 60));
  ch_setup(6, clk_word(1, 0, 0), SDF_R_DF, 0, SDF_R_CMP, THR_NEVER, sup_word(0, 0));
  ch_setup(7, clk_word(1, 0, 0), SDF_R_DF, 0, SDF_R_CMP, THR_NEVER, sup_word(0, 30));
  wr(SDF_A_IRQ_EN, 32'hFF00_0000);
  for (ch = 0; ch < 8; ch = ch + 1) ctrl(ch, C_DF);
  run_for(2000);
  stuck_for(0, 1'b1, 400);
  run_for(300);
  stuck_for(1, 1'b0, 600);
  run_for(300);
  wr(SDF_A_STATUS, 32'hFF00_0000);
  stuck_for(2, 1'b1, 1300);  // 325 bits: the run counter saturates at 255
  run_for(300);
  stuck_for(5, 1'b0, 80 * 5);
  stuck_for(7, 1'b1, 29 * 4);
  run_for(300);
  stuck_for(6, 1'b1, 800);
  stuck_for(4, 1'b0, 100);
  run_for(1000);
  drain();
endtask

// ---------------------------------------------------------------- FIFO overflow
// The throughput worst case with the sink stalled: drops, GAP on the next sample of each
// channel, sticky OVF, the FIFO level interrupt; W1C of OVF while still dropping.
task automatic scen_fifo_ovf();
  integer ch;
  integer round;
  logic [31:0] level;
  mclk_on(0);
  for (ch = 0; ch < 4; ch = ch + 1) src_internal(ch, 3000 + 5000 * ch, 1000);
  src_external(4, 1'b0, 50000, 25000, 2000);
  src_external(5, 1'b1, 50000, 20000, 3000);
  src_external(6, 1'b0, 50004, 30000, 2000);
  src_external(7, 1'b1, 52500, 25000, 4000);
  for (ch = 0; ch < 8; ch = ch + 1)
    ch_setup(ch, clk_word(ch >= 4, ch == 5 || ch == 7, ch < 4 ? ch : 0), df_word(4, 4, 0), 0,
             SDF_R_CMP, THR_NEVER, 0);
  wr(SDF_A_IRQ_EN2, 32'h0000_01FF);
  wr(SDF_A_FIFO_CTRL, 32'd8);
  for (ch = 0; ch < 8; ch = ch + 1) ctrl(ch, C_DF);
  run_for(1000);
  ready_mode = RDY_STALL;
  run_for(100);
  // clears back to back while drops set OVF, some in the edge of their clear, each followed by
  // reads of STATUS2 and IRQ_SUM; the level interrupt off, so that sdf_irq shows OVF alone
  wr(SDF_A_FIFO_CTRL, 32'd0);
  for (round = 0; round < 24; round = round + 1) begin
    u_apb.b2b = 1'b1;
    wr(SDF_A_STATUS2, 32'h0000_00FF);
    u_apb.b2b = 1'b1;
    rd(SDF_A_STATUS2, level);
    u_apb.b2b = 1'b1;
    rd(SDF_A_IRQ_SUM, level);
    u_apb.b2b = 1'b1;
    rd(ch_addr(round % 8, SDF_O_DATA), level);  // DATA takes dropped samples too
  end
  wr(SDF_A_FIFO_CTRL, 32'd8);
  run_for(60);
  ready_mode = RDY_ALWAYS;
  run_for(1000);
  wr(SDF_A_STATUS2, 32'h0000_00FF);
  ready_mode = RDY_STALL;
  run_for(40);
  ready_mode = RDY_ALWAYS;
  run_for(500);
  ready_mode = RDY_RANDOM;
  ready_pct  = 55;
  run_for(2000);
  ready_mode = RDY_3IN4;
  wr(SDF_A_STATUS2, 32'h0000_00FF);
  run_for(2000);
  ready_mode = RDY_STALL;
  wr(SDF_A_FIFO_CTRL, 32'd16);
  run_for(50);
  wr(SDF_A_FIFO_CTRL, 32'd0);
  ready_mode = RDY_ALWAYS;
  run_for(300);
  drain();
endtask

// ---------------------------------------------------------------- APB access rules
task automatic scen_apb_illegal();
  integer ch;
  integer addr;
  integer i;
  logic [31:0] rdata;
  logic err;
  mclk_on(0);
  for (ch = 0; ch < 8; ch = ch + 1) src_internal(ch, 2000 + 1000 * ch, 1000);
  for (ch = 0; ch < 4; ch = ch + 1) ctrl(ch, C_ALL);
  // every aligned address, and misaligned ones, read
  for (addr = 0; addr < 4096; addr = addr + 4) apb_xfer(1'b0, addr, 0, 0, rdata, err);
  for (addr = 1; addr < 4096; addr = addr + 61) apb_xfer(1'b0, addr, 0, 0, rdata, err);
  // writes outside the map, misaligned writes to mapped registers
  for (addr = 12'h018; addr < 12'h100; addr = addr + 4)
    if (addr < 12'h020 || addr > 12'h030) apb_xfer(1'b1, addr, rnd(), 4'hF, rdata, err);
  for (addr = 12'h200; addr < 4096; addr = addr + 12'h24)
    apb_xfer(1'b1, addr, rnd(), rnd(), rdata, err);
  for (addr = 0; addr < 12'h200; addr = addr + 4) begin
    apb_xfer(1'b1, addr + 1 + (rnd() % 3), 32'hFFFF_FFFF, 4'hF, rdata, err);
  end
  // read-only registers, every strobe pattern
  for (i = 0; i < 16; i = i + 1) begin
    apb_xfer(1'b1, SDF_A_ID, rnd(), i, rdata, err);
    apb_xfer(1'b1, SDF_A_FIFO_STAT, rnd(), i, rdata, err);
    apb_xfer(1'b1, SDF_A_IRQ_SUM, rnd(), i, rdata, err);
    apb_xfer(1'b1, SDF_A_LIVE, rnd(), i, rdata, err);
    apb_xfer(1'b1, ch_addr(i % 8, SDF_O_DATA), rnd(), i, rdata, err);
  end
  // locked settings of running channels
  for (ch = 0; ch < 4; ch = ch + 1)
    for (i = 1; i < 7; i = i + 1) apb_xfer(1'b1, ch_addr(ch, i * 4), rnd(), rnd(), rdata, err);
  // fields out of range on stopped channels, whole and through partial strobes
  for (i = 0; i < 8; i = i + 1)
    apb_xfer(1'b1, ch_addr(4, SDF_O_DF), df_word(1, 64, 3) & ~32'h7 | i, 4'hF, rdata, err);
  for (i = 1; i < 4; i = i + 1)
    apb_xfer(1'b1, ch_addr(5, SDF_O_DF), df_word(2, i, 0), 4'hF, rdata, err);
  apb_xfer(1'b1, ch_addr(5, SDF_O_DF), 32'h0000_0200, 4'b0010, rdata, err);  // RATIO_M1 2
  apb_xfer(1'b1, ch_addr(6, SDF_O_DF), 32'h0000_0000, 4'b0001, rdata, err);  // ORD 0
  apb_xfer(1'b1, ch_addr(6, SDF_O_CMP), 32'hFFFF_FF00, 4'b0001, rdata, err);  // ORD 0
  apb_xfer(1'b1, ch_addr(7, SDF_O_CMP), 32'h0000_1F00, 4'hF, rdata, err);
  // legal partial writes and PSTRB 0
  apb_xfer(1'b1, ch_addr(4, SDF_O_DF), 32'h001A_0000, 4'b0100, rdata, err);
  apb_xfer(1'b1, ch_addr(5, SDF_O_CMP), 32'hAB00_0000, 4'b1000, rdata, err);
  apb_xfer(1'b1, ch_addr(6, SDF_O_CLK), 32'hFFFF_7FFF, 4'b0010, rdata, err);
  apb_xfer(1'b1, ch_addr(7, SDF_O_DF_OFS), 32'h1234_5678, 4'b0101, rdata, err);
  apb_xfer(1'b1, ch_addr(7, SDF_O_CMP_THR), 32'h8765_4321, 4'b1010, rdata, err);
  apb_xfer(1'b1, ch_addr(7, SDF_O_SUP), 32'hFFFF_FFFF, 4'b0100, rdata, err);
  apb_xfer(1'b1, SDF_A_GCTRL, 32'hFFFF_FFFF, 4'b0000, rdata, err);
  apb_xfer(1'b1, SDF_A_IRQ_EN2, 32'hFFFF_FFFF, 4'b0010, rdata, err);
  apb_xfer(1'b1, SDF_A_FIFO_CTRL, 32'hFFFF_FFFF, 4'b0001, rdata, err);
  apb_xfer(1'b1, SDF_A_SYNC_CMD + 1, 32'hFFFF_FFFF, 4'hF, rdata, err);
  // everything reads back as the register model says
  for (addr = 0; addr < 12'h200; addr = addr + 4) apb_xfer(1'b0, addr, 0, 0, rdata, err);
  for (i = 0; i < arg_int("accesses", 4000); i = i + 1) apb_random();
  for (addr = 0; addr < 12'h200; addr = addr + 4) apb_xfer(1'b0, addr, 0, 0, rdata, err);
  check(
      u_apb.err_kinds[1] > 1000 && u_apb.err_kinds[2] >= 80 && u_apb.err_kinds[3] >= 24 &&
        u_apb.err_kinds[4] >= 14,
      "not every PSLVERR cause exercised");
  drain();
endtask

// ---------------------------------------------------------------- reset in operation
task automatic scen_reset_mid();
  integer ch;
  integer addr;
  logic [31:0] rdata;
  logic err;
  mclk_on(0);
  for (ch = 0; ch < 4; ch = ch + 1) src_internal(ch, 3000 + 3000 * ch, 1000);
  for (ch = 4; ch < 8; ch = ch + 1) src_external(ch, ch % 2, 50000 + 6250 * ch, 25000, 2000);
  for (ch = 0; ch < 8; ch = ch + 1)
    ch_setup(ch, clk_word(ch >= 4, ch % 2 && ch >= 4, ch < 4 ? 1 + ch % 3 : 0), df_word(3, 8, 0), 0,
             cmp_word(2, 4, 2), thr_word(10, -10), sup_word(40, 6));
  wr(SDF_A_IRQ_EN, 32'hFFFF_FFFF);
  wr(SDF_A_IRQ_EN2, 32'h0000_01FF);
  wr(SDF_A_FIFO_CTRL, 32'd4);
  for (ch = 0; ch < 8; ch = ch + 1) ctrl(ch, C_ALL);
  run_for(3000);
  ready_mode = RDY_STALL;
  run_for(80);
  do_reset(3);  // FIFO full, flags and interrupt set
  ready_mode = RDY_ALWAYS;
  for (addr = 0; addr < 12'h200; addr = addr + 4) apb_xfer(1'b0, addr, 0, 0, rdata, err);
  // second run: all external, reset while streaming and with bus traffic
  for (ch = 0; ch < 8; ch = ch + 1) src_external(ch, ch % 2, 50000 + 12500 * (ch % 3), 25000, 2000);
  mclk_on(1);
  for (ch = 0; ch < 8; ch = ch + 1)
    ch_setup(ch, clk_word(1, ch % 2, 0), df_word(1 + ch % 4, 4 + 3 * ch, 0), 0, cmp_word(1, 8, 0),
             thr_word(4, -4), sup_word(60, 9));
  wr(SDF_A_IRQ_EN, 32'h00FF_00FF);
  for (ch = 0; ch < 8; ch = ch + 1) ctrl(ch, C_ALL);
  ready_mode = RDY_RANDOM;
  ready_pct  = 70;
  run_for(2000 + rnd() % 500);
  do_reset(7);
  // third run: back to internal clocks, drained at the end
  for (ch = 0; ch < 8; ch = ch + 1) src_internal(ch, 2000 + 2000 * ch, 1000);
  mclk_on(0);
  for (ch = 0; ch < 8; ch = ch + 1)
    ch_setup(ch, clk_word(0, 0, ch % 4), df_word(2, 16, 0), 100 * ch, SDF_R_CMP, THR_NEVER, 0);
  for (ch = 0; ch < 8; ch = ch + 1) ctrl(ch, C_DF);
  run_for(3000);
  drain();
endtask

// ---------------------------------------------------------------- reset during an APB transfer
// Resets asserted in the setup phase, in the access phase and just after a transfer, of random
// accesses (writes of settings, CTRL, W1C, enables, reads) while channels stream: the cut
// transfer has no effect, PRDATA and PSLVERR are 0 in reset, the whole map reads back its reset
// values afterwards, and the channels restart and stream again.
task automatic reset_in_xfer(input integer phase, input integer hold);
  fork
    apb_random();
    begin
      repeat (phase) @(negedge clk);
      do_reset(hold);
    end
  join
endtask

task automatic readback_map();
  integer addr;
  logic [31:0] rdata;
  logic err;
  for (addr = 0; addr < 12'h200; addr = addr + 4) apb_xfer(1'b0, addr, 0, 0, rdata, err);
endtask

task automatic start_apb_reset_run();
  integer ch;
  mclk_on(rnd() % 3);
  for (ch = 0; ch < 4; ch = ch + 1) src_internal(ch, 2000 + 2500 * ch, 1000);
  for (ch = 4; ch < 8; ch = ch + 1) src_external(ch, ch % 2, 50000 + 12500 * (ch % 3), 25000, 2000);
  for (ch = 0; ch < 8; ch = ch + 1)
    ch_setup(ch, clk_word(ch >= 4, ch % 2 && ch >= 4, ch < 4 ? ch % 3 : 0), df_word(
             1 + ch % 4, 8 + 4 * ch, 2), 0, cmp_word(2, 4, 2), thr_word(10, -10), sup_word(60, 12));
  wr(SDF_A_IRQ_EN, 32'hFFFF_FFFF);
  wr(SDF_A_IRQ_EN2, 32'h0000_01FF);
  wr(SDF_A_FIFO_CTRL, 32'd6);
  for (ch = 0; ch < 8; ch = ch + 1) ctrl(ch, C_ALL);
endtask

task automatic scen_apb_reset();
  integer round;
  ready_mode = RDY_RANDOM;
  ready_pct  = 80;
  start_apb_reset_run();
  for (round = 0; round < arg_int("rounds", 12); round = round + 1) begin
    run_for(300 + rnd() % 400);
    reset_in_xfer(round % 3, 1 + rnd() % 4);
    readback_map();
    start_apb_reset_run();
  end
  run_for(800);
  check(u_apb.abort_setup > 0 && u_apb.aborts > u_apb.abort_setup,
        "resets did not cut transfers in both phases");
  $display("tb_sdf_top: %0d transfers cut by reset, %0d of them in the setup phase", u_apb.aborts,
           u_apb.abort_setup);
  drain();
endtask

// ---------------------------------------------------------------- release 1.1
// Live settings (5.5, 6.5): every channel runs both filters; new offsets, shifts, thresholds and
// hysteresis are written at random times (the model's boundary rule decides which output uses
// which set), with read-back of the next sets and PEND after them; back-to-back writes that merge
// into one pending set; a write followed at once by a stop (commit at the stop); writes to
// stopped channels (both sets at once).
task automatic scen_live_upd();
  integer ch;
  integer round;
  integer i;
  logic [31:0] rdata;
  mclk_on(0);
  src_internal(0, 4000, 1000);
  src_internal(1, 8000, 2000);
  src_internal(2, 12000, 2000);
  src_internal(3, 20000, 4000);
  src_external(4, 1'b0, 50000, 25000, 2000);
  src_external(5, 1'b1, 62500, 25000, 3000);
  src_external(6, 1'b0, 87500, 43750, 2000);
  src_external(7, 1'b1, 100000, 50000, 4000);
  ch_setup(0, clk_word(0, 0, 1), df_word(3, 16, 0), 0, cmp_word(3, 16, 410), thr_word(2250, -2460),
           0);
  ch_setup(1, clk_word(0, 0, 1), df_word(2, 32, 0), 100, cmp_word(2, 32, 50), thr_word(700, -700),
           0);
  ch_setup(2, clk_word(0, 0, 2), df_word(1, 4, 0), 0, cmp_word(1, 32, 4), thr_word(20, -20), 0);
  ch_setup(3, clk_word(0, 0, 2), df_word(4, 8, 0), -5, cmp_word(2, 8, 8), thr_word(40, 0), 0);
  ch_setup(4, clk_word(1, 0, 0), df_word(3, 64, 3), 0, cmp_word(3, 32, 650), thr_word(12124, 9500),
           0);
  ch_setup(5, clk_word(1, 1, 0), df_word(2, 5, 0), 0, cmp_word(3, 1, 0), thr_word(1, -1), 0);
  ch_setup(6, clk_word(1, 0, 0), df_word(1, 200, 0), 0, cmp_word(2, 4, 2), thr_word(6, -6), 0);
  ch_setup(7, clk_word(1, 1, 0), df_word(4, 16, 1), 0, cmp_word(3, 32, 1000), thr_word(20000, -20000
           ), 0);
  wr(SDF_A_IRQ_EN, 32'h0000_FFFF);
  for (ch = 0; ch < 8; ch = ch + 1) ctrl(ch, C_ALL);
  u_apb.live_writes = 1'b1;
  traffic_pct = 30;
  for (round = 0; round < arg_int("rounds", 10); round = round + 1) begin
    run_for(1500);
    // merged pending writes, read back at once (the next set) and PEND
    ch = rnd() % 8;
    u_apb.b2b = 1'b1;
    wr(ch_addr(ch, SDF_O_DF_OFS), rnd() % 1000);
    u_apb.b2b = 1'b1;
    wr(ch_addr(ch, SDF_O_DF),
       (u_apb.df_q[ch] & ~32'h001F_0000) | ((rnd() % 4) << SDF_F_DF_SHIFT_LSB));
    u_apb.b2b = 1'b1;
    rd(ch2_addr(ch, SDF_O2_PEND), rdata);
    u_apb.b2b = 1'b1;
    rd(ch2_addr(ch, SDF_O2_DF_OFS_NXT), rdata);
    u_apb.b2b = 1'b1;
    rd(ch_addr(ch, SDF_O_DF_OFS), rdata);
    for (i = 0; i < 3; i = i + 1) begin
      u_apb.b2b = 1'b1;
      wr(ch_addr(ch, SDF_O_CMP_THR), {
         u_apb.thr_q[ch][31:16] + 16'(rnd() % 9) - 16'd4, u_apb.thr_q[ch][15:0]});
    end
    u_apb.b2b = 1'b1;
    rd(ch2_addr(ch, SDF_O2_PEND), rdata);
    u_apb.b2b = 1'b1;
    rd(ch_addr(ch, SDF_O_CMP_THR), rdata);
    if (round % 3 == 2) begin
      // staged, then stopped at once: in force at the stop edge + 1
      u_apb.b2b = 1'b1;
      wr(ch_addr(ch, SDF_O_CMP), (u_apb.cmp_q[ch] & 32'h0000_FFFF) | ((rnd() % 32) << 16));
      u_apb.b2b = 1'b1;
      ctrl(ch, 4'd0);
      u_apb.b2b = 1'b1;
      rd(ch2_addr(ch, SDF_O2_PEND), rdata);
      u_apb.b2b = 1'b1;
      rd(ch_addr(ch, SDF_O_CMP), rdata);
      // stopped: both sets at once
      wr(ch_addr(ch, SDF_O_DF_OFS), rnd() % 500);
      rd(ch2_addr(ch, SDF_O2_PEND), rdata);
      ctrl(ch, C_ALL);
    end
  end
  u_apb.live_writes = 1'b0;
  check(u_apb.live_count > 100, "too few live writes while running");
  $display("tb_sdf_top: %0d live writes while the filters ran", u_apb.live_count);
  drain();
endtask

// Event filters (6.3, 6.4): glitchy comparator streams (tests/cases/sdf_evf.txt) against votes
// of every shape: bypass, W = T = 1, T of W with 2T <= W (setting wins) and T near W, W = 32
// with T = 1 and T = 32; then clean steps (data held at -1, then +1, then -1) against
// full-scale thresholds, so that every trip lands exactly at the bound of 6.4.
task automatic scen_evf();
  integer ch;
  integer round;
  integer full;
  mclk_on(0);
  for (ch = 0; ch < 4; ch = ch + 1) src_internal(ch, 3000 + 4000 * ch, 1000);
  for (ch = 4; ch < 8; ch = ch + 1) src_external(ch, ch % 2, 50000 + 12500 * (ch % 3), 25000, 2000);
  ch_setup(0, clk_word(0, 0, 1), SDF_R_DF, 0, cmp_word(2, 8, 4), thr_word(20, -60), 0);
  ch_setup(1, clk_word(0, 0, 1), SDF_R_DF, 0, cmp_word(3, 4, 2), thr_word(30, -64), 0);
  ch_setup(2, clk_word(0, 0, 2), SDF_R_DF, 0, cmp_word(1, 8, 0), thr_word(8, -4), 0);
  ch_setup(3, clk_word(0, 0, 2), SDF_R_DF, 0, cmp_word(2, 16, 30), thr_word(150, -256), 0);
  ch_setup(4, clk_word(1, 0, 0), SDF_R_DF, 0, cmp_word(1, 4, 0), thr_word(4, -4), 0);
  ch_setup(5, clk_word(1, 1, 0), SDF_R_DF, 0, cmp_word(2, 4, 1), thr_word(16, -10), 0);
  ch_setup(6, clk_word(1, 0, 0), SDF_R_DF, 0, cmp_word(3, 8, 0), thr_word(512, -512), 0);
  ch_setup(7, clk_word(1, 1, 0), SDF_R_DF, 0, cmp_word(2, 32, 0), thr_word(1024, -1024), 0);
  wr(ch2_addr(0, SDF_O2_EVF), evf_word(1, 5, 3, 1, 5, 3));
  wr(ch2_addr(1, SDF_O2_EVF), evf_word(1, 1, 1, 0, 7, 2));
  wr(ch2_addr(2, SDF_O2_EVF), evf_word(1, 8, 2, 1, 32, 32));
  wr(ch2_addr(3, SDF_O2_EVF), evf_word(1, 32, 1, 1, 3, 3));
  wr(ch2_addr(4, SDF_O2_EVF), evf_word(1, 9, 4, 0, 1, 1));
  wr(ch2_addr(5, SDF_O2_EVF), evf_word(1, 16, 16, 1, 4, 2));
  wr(ch2_addr(6, SDF_O2_EVF), evf_word(1, 4, 3, 1, 6, 5));
  wr(ch2_addr(7, SDF_O2_EVF), evf_word(0, 1, 1, 1, 2, 2));
  wr(SDF_A_IRQ_EN, 32'h0000_FFFF);
  for (ch = 0; ch < 8; ch = ch + 1) ctrl(ch, C_ALL);
  for (round = 0; round < 6; round = round + 1) begin
    run_for(4000);
    wr(SDF_A_STATUS, 32'hFFFF_FFFF);
  end
  // clean steps on every channel: full-scale thresholds, one vote shape per channel
  for (ch = 0; ch < 8; ch = ch + 1) ctrl(ch, 4'd0);
  for (ch = 0; ch < 8; ch = ch + 1) begin
    full = 1;
    repeat (1 + ch % 3) full = full * (ch < 4 ? 4 : 2 + ch);
    wr(ch_addr(ch, SDF_O_CMP), cmp_word(1 + ch % 3, ch < 4 ? 4 : 2 + ch, 0));
    wr(ch_addr(ch, SDF_O_CMP_THR), thr_word(full, -full));
    wr(ch2_addr(ch, SDF_O2_EVF), evf_word(
       ch != 0, 1 + 3 * ch, 1 + 2 * ch, ch != 1, 2 + 4 * ch, 2 + 3 * ch));
  end
  for (ch = 0; ch < 8; ch = ch + 1) ctrl(ch, C_ALL);
  for (round = 0; round < 4; round = round + 1) begin
    for (ch = 0; ch < 8; ch = ch + 1) begin
      src_stuck_val[ch] = 1'b0;
      src_stuck_en[ch]  = 1'b1;
    end
    run_for(1200);
    for (ch = 0; ch < 8; ch = ch + 1) src_stuck_val[ch] = 1'b1;
    run_for(1200);
  end
  for (ch = 0; ch < 8; ch = ch + 1) src_stuck_en[ch] = 1'b0;
  run_for(500);
  drain();
endtask

// Manchester mode (4.3): all eight channels at the highest bit rate, P = 8 (clk/8, 10 Mbit/s),
// four in each coding convention, modulators at exactly 8 clk cycles a bit (two drifting by
// 2 ps a bit), data filters of every order and comparators on; no decode error may occur. The
// scoreboard's man_kbps_min is the decoded bit rate of the slowest channel.
task automatic scen_man8();
  integer ch;
  mclk_on(0);
  for (ch = 0; ch < 8; ch = ch + 1) begin
    src_manchester(ch, ch == 3 ? 100002 : (ch == 6 ? 99998 : 100000), ch % 2 == 0);
    ch_setup(ch, man_word(ch % 2, 8), df_word(1 + ch % 4, 4 + 4 * ch, 0), 0, cmp_word(2, 8, 2),
             thr_word(30, -30), sup_word(40, 0));
  end
  wr(SDF_A_IRQ_EN2, 32'h00FF_0000);
  wr(SDF_A_IRQ_EN, 32'h00FF_0000);
  for (ch = 0; ch < 8; ch = ch + 1) ctrl(ch, C_ALL);
  run_for(arg_int("cycles", 30000));
  drain();
endtask

// Manchester decoding at its limits: bit periods P = 8 .. 255 with modulators inside the
// tolerance of 4.3 (7.6 and 8.4 cycles at P = 8, +-15 % above), both conventions, mid-bit
// transitions left out (decode errors: sticky MDERR, MDEC counts, sdf_irq), the line held
// (missing clock), MDEC cleared by writes, stop and restart (the decoder relocks).
task automatic scen_man_err();
  integer ch;
  integer round;
  logic [31:0] rdata;
  mclk_on(1);
  src_manchester(0, 95000, 1'b1);
  src_manchester(1, 105000, 1'b0);
  src_manchester(2, 16 * 12500 * 115 / 100, 1'b1);
  src_manchester(3, 33 * 12500 * 87 / 100, 1'b0);
  src_manchester(4, 100 * 12500, 1'b1);
  src_manchester(5, 255 * 12500, 1'b1);
  src_manchester(6, 12 * 12500, 1'b0);
  src_manchester(7, 9 * 12500, 1'b1);
  ch_setup(0, man_word(0, 8), df_word(2, 8, 0), 0, cmp_word(1, 4, 0), thr_word(4, -4), sup_word(
           30, 40));
  ch_setup(1, man_word(1, 8), df_word(3, 4, 0), 0, SDF_R_CMP, THR_NEVER, sup_word(30, 0));
  ch_setup(2, man_word(0, 16), df_word(1, 16, 0), 0, SDF_R_CMP, THR_NEVER, sup_word(60, 0));
  ch_setup(3, man_word(1, 33), df_word(2, 4, 0), 0, SDF_R_CMP, THR_NEVER, sup_word(100, 0));
  ch_setup(4, man_word(0, 100), df_word(1, 4, 0), 0, SDF_R_CMP, THR_NEVER, sup_word(300, 0));
  ch_setup(5, man_word(0, 255), df_word(1, 4, 0), 0, SDF_R_CMP, THR_NEVER, sup_word(0, 0));
  ch_setup(6, man_word(1, 12), df_word(4, 4, 0), 0, SDF_R_CMP, THR_NEVER, sup_word(50, 0));
  ch_setup(7, man_word(0, 9), df_word(1, 8, 0), 0, SDF_R_CMP, THR_NEVER, sup_word(40, 20));
  wr(SDF_A_IRQ_EN2, 32'h00FF_0000);
  wr(SDF_A_IRQ_EN, 32'h00FF_0000);
  for (ch = 0; ch < 8; ch = ch + 1) ctrl(ch, C_ALL);
  for (round = 0; round < 8; round = round + 1) begin
    run_for(2500);
    ch = round % 8;
    manch_error(ch);
    manch_error((ch + 3) % 8);
    run_for(800);
    manch_error((ch + 5) % 8);
    rd(ch2_addr(ch, SDF_O2_MDEC), rdata);
    rd(SDF_A_STATUS2, rdata);
    if (round % 2) begin
      wr(ch2_addr(ch, SDF_O2_MDEC), 32'd0);
      wr(SDF_A_STATUS2, 32'h00FF_0000);
    end
    if (round == 3) begin  // line held: missing clock, then the decoder relocks
      src_clk_hold[1] = 1'b1;
      src_clk_hold[6] = 1'b1;
      run_for(400);
      src_clk_hold[1] = 1'b0;
      src_clk_hold[6] = 1'b0;
    end
    if (round == 5) begin  // stop and restart
      ctrl(2, 4'd0);
      ctrl(7, 4'd0);
      run_for(50);
      ctrl(2, C_ALL);
      ctrl(7, C_DF);
    end
  end
  for (ch = 0; ch < 8; ch = ch + 1) rd(ch2_addr(ch, SDF_O2_MDEC), rdata);
  run_for(500);
  drain();
endtask

// Clock settings changed with the channel stopped (4.5): SDLY, CKPOL, MODE, MAN and MPER
// changed between short stops (the next enable back to back with the CLK write), a level
// already active at the enable, MCLK_DIV changed while running.
task automatic scen_clk_change();
  integer ch;
  integer round;
  mclk_on(0);
  for (ch = 0; ch < 8; ch = ch + 1) begin
    if (ch < 4) src_internal(ch, 3000 + 3000 * ch, 1000);
    else src_external(ch, ch % 2, 50000 + 12500 * (ch % 3), 25000, 2000);
    ch_setup(ch, clk_word(ch >= 4, ch % 2 && ch >= 4, ch < 4 ? ch : 0), df_word(2, 8, 0), 0,
             cmp_word(1, 4, 0), thr_word(2, -2), sup_word(50, 30));
  end
  for (ch = 0; ch < 8; ch = ch + 1) ctrl(ch, C_ALL);
  for (round = 0; round < arg_int("rounds", 40); round = round + 1) begin
    run_for(200 + rnd() % 400);
    ch = rnd() % 8;
    u_apb.b2b = 1'b1;
    ctrl(ch, 4'd0);
    if (ch < 4) begin
      if (round % 7 == 3) begin  // to Manchester and back later
        src_manchester(ch, 8 * CLK_PS + 2 * CLK_PS * (rnd() % 4), 1'b1);
        u_apb.b2b = 1'b1;
        wr(ch_addr(ch, SDF_O_CLK), man_word(0, 8 + 2 * (rnd() % 4)));
      end else begin
        src_internal(ch, 3000 + 3000 * ch, 1000);
        u_apb.b2b = 1'b1;
        wr(ch_addr(ch, SDF_O_CLK), clk_word(0, 0, rnd() % (2 * half_period())));
      end
    end else begin
      src_external(ch, rnd() % 2, 50000 + 12500 * (rnd() % 3), 25000, 2000);
      u_apb.b2b = 1'b1;
      wr(ch_addr(ch, SDF_O_CLK), clk_word(1, src_fall[ch], 0));
    end
    u_apb.b2b = 1'b1;
    ctrl(ch, C_ALL);
    if (round % 10 == 9) mclk_on(rnd() % 3);
  end
  run_for(500);
  drain();
endtask

// Reset release (3.1): flags, status and interrupt set, sdf_sync_in high across the reset and
// its release; right after the release every register reads its reset value (LIVE, STATUS,
// STATUS2, PEND, MDEC 0); a channel that waits for sync is enabled after the release and must
// not start on the release's own sync event, only on the next pin edge.
task automatic scen_reset_rel();
  integer ch;
  integer round;
  mclk_on(0);
  for (round = 0; round < 3; round = round + 1) begin
    for (ch = 0; ch < 8; ch = ch + 1) src_internal(ch, 2000 + 2000 * ch, 1000);
    for (ch = 0; ch < 8; ch = ch + 1)
    ch_setup(ch, clk_word(0, 0, ch % 4), df_word(2, 8, 0), 0, cmp_word(1, 4, 0), thr_word(2, -2),
             sup_word(20, 3));
    wr(SDF_A_IRQ_EN, 32'hFFFF_FFFF);
    for (ch = 0; ch < 8; ch = ch + 1) ctrl(ch, C_ALL);
    run_for(1500);
    sdf_sync_in = 1'b1;
    u_apb.b2b   = 1'b1;
    do_reset(2 + round);
    readback_map();
    mclk_on(0);
    // two SDLY values: four channels decimate on the same edges (four FIFO writes at one edge)
    for (ch = 0; ch < 8; ch = ch + 1)
    ch_setup(ch, clk_word(0, 0, ch % 2), df_word(2, 8, 0), 0, SDF_R_CMP, THR_NEVER, 0);
    for (ch = 0; ch < 8; ch = ch + 1) ctrl(ch, C_SYNC);
    run_for(600);  // waiting: no samples
    sdf_sync_in = 1'b0;
    run_for(50);
    sync_pulse(3);
    run_for(1000);
    for (ch = 0; ch < 8; ch = ch + 1) ctrl(ch, 4'd0);
  end
  drain();
endtask

// ---------------------------------------------------------------- random
// Channel settings drawn at random: clock mode, rate, polarity, SDLY (sometimes >= 2H), order,
// ratio, shift, offset, comparator, supervision.
task automatic random_channel(input integer ch);
  integer half;
  integer period;
  integer high;
  integer iso;
  integer order;
  integer ratio;
  integer shift;
  integer bits;
  integer cmp_ord;
  integer cmp_ratio;
  integer full;
  integer thr_hi;
  integer thr_lo;
  logic ext;
  logic ckpol;
  integer sdly;
  logic [31:0] ofs;
  logic man;
  integer mper;
  integer w_hi;
  integer w_lo;
  logic [31:0] clk_w;
  half  = half_period();
  ext   = rnd() % 2;
  ckpol = rnd() % 2;
  if (ext) begin
    period = 4 * CLK_PS + 2 * (rnd() % (4 * CLK_PS));
    high   = 3 * CLK_PS / 2 + 2 * (rnd() % ((period - 3 * CLK_PS) / 2 + 1));
    src_external(ch, ckpol, period, high, 1000 + 2 * (rnd() % 2000));
    sdly = rnd() % 128;
  end else begin
    period = 2 * half * CLK_PS;
    iso = rnd() % (period - 7000);
    src_internal(ch, iso, 1000 + rnd() % 3000);
    sdly  = (rnd() % 10 == 0) ? 2 * half + rnd() % 4 : rnd() % (2 * half);
    ckpol = 1'b0;
  end
  clk_w = clk_word(ext, ckpol, sdly);
  // one channel in five Manchester-coded (4.3): P 8..40, the modulator within the tolerance
  man   = (rnd() % 5 == 0);
  if (man) begin
    mper = 8 + rnd() % 33;
    period = mper * CLK_PS + ((mper < 16) ? (rnd() % 12501) - 6250 : (int'(rnd() % 11) - 5) * mper *
                              CLK_PS / 100);
    src_manchester(ch, period & ~32'd1, !ckpol);
    clk_w = man_word(ckpol, mper);
  end
  order = 1 + rnd() % 4;
  case (rnd() % 6)
    0: ratio = 4;
    1: ratio = 256;
    2: ratio = 4 + rnd() % 12;
    3: ratio = 16 + rnd() % 48;
    default: ratio = 4 + rnd() % 253;
  endcase
  // shift near the one that maps full scale R^N to Q15
  bits = 0;
  while ((1 << bits) < ratio) bits = bits + 1;
  shift = bits * order - 15 + (rnd() % 5) - 2;
  if (shift < 0) shift = 0;
  if (shift > 31) shift = 31;
  ofs = (rnd() % 4 == 0) ? rnd() : 0;
  cmp_ord = 1 + rnd() % 3;
  cmp_ratio = 1 + rnd() % 32;
  full = 1;
  repeat (cmp_ord) full = full * cmp_ratio;
  thr_hi = full * (rnd() % 200) / 200;
  thr_lo = -full * (rnd() % 200) / 200;
  if (thr_hi > 32767) thr_hi = 32767;
  if (thr_lo < -32768) thr_lo = -32768;
  ch_setup(ch, clk_w, df_word(order, ratio, shift), ofs, cmp_word(
           cmp_ord, cmp_ratio, full * (rnd() % 20) / 100), thr_word(thr_hi, thr_lo), sup_word(
           (rnd() % 3 == 0) ? 0 : 8 + rnd() % 120 + (man ? 2 * mper : 0),
           (rnd() % 3 == 0) ? 0 : 2 + rnd() % 60
           ));
  // event filters: bypass or a random vote
  w_hi = 1 + rnd() % 32;
  w_lo = 1 + rnd() % 32;
  wr(ch2_addr(ch, SDF_O2_EVF), evf_word(
     rnd() % 2, w_hi, 1 + rnd() % w_hi, rnd() % 2, w_lo, 1 + rnd() % w_lo));
endtask

function automatic logic [3:0] random_ctrl();
  random_ctrl = {rnd() % 4 == 0, rnd() % 3 != 0, rnd() % 10 != 0, 1'b1};
endfunction

task automatic random_ready();
  case (rnd() % 5)
    0: ready_mode = RDY_ALWAYS;
    1: ready_mode = RDY_3IN4;
    default: begin
      ready_mode = RDY_RANDOM;
      ready_pct  = 40 + rnd() % 61;
    end
  endcase
endtask

task automatic scen_random();
  integer epoch;
  integer ch;
  integer end_edge;
  integer event_kind;
  integer resets_left;
  resets_left = arg_int("resets", 1);
  u_apb.live_writes = 1'b1;
  for (epoch = 0; epoch < arg_int("epochs", 4); epoch = epoch + 1) begin
    for (ch = 0; ch < 8; ch = ch + 1) if (u_apb.ctrl_q[ch] != 0) ctrl(ch, 4'd0);
    mclk_on(rnd() % 4);
    for (ch = 0; ch < 8; ch = ch + 1) random_channel(ch);
    wr(SDF_A_IRQ_EN, rnd());
    wr(SDF_A_IRQ_EN2, rnd());
    wr(SDF_A_FIFO_CTRL, rnd() % 17);
    random_ready();
    traffic_pct = 5 + rnd() % 30;
    for (ch = 0; ch < 8; ch = ch + 1) ctrl(ch, random_ctrl());
    end_edge = tb_edge + arg_int("epoch_cycles", 8000);
    while (tb_edge < end_edge) begin
      run_for(100 + rnd() % 900);
      event_kind = rnd() % 12;
      ch = rnd() % 8;
      case (event_kind)
        0: sync_pulse(1 + rnd() % 4);
        1: wr(SDF_A_SYNC_CMD, 32'h1);
        2: stuck_for(ch, rnd() % 2, 50 + rnd() % 800);
        3: begin
          src_clk_hold[ch] = 1'b1;
          run_for(20 + rnd() % 300);
          src_clk_hold[ch] = 1'b0;
        end
        10: if (src_manch[ch]) manch_error(ch);
        4: begin  // channel restarted with new settings
          ctrl(ch, 4'd0);
          if (rnd() % 2) random_channel(ch);
          ctrl(ch, random_ctrl());
        end
        5: ctrl(ch, random_ctrl());  // run bits changed while running
        6: random_ready();
        7: begin  // modulator clock stopped for a while
          wr(SDF_A_GCTRL, u_apb.gctrl_q & ~32'h1);
          run_for(rnd() % 100);
          wr(SDF_A_GCTRL, u_apb.gctrl_q | 32'h1);
        end
        8: begin
          ready_mode = RDY_STALL;
          run_for(20 + rnd() % 100);
          random_ready();
        end
        9:
        if (resets_left > 0 && rnd() % 2) begin
          resets_left = resets_left - 1;
          if (rnd() % 2) reset_in_xfer(rnd() % 2, 1 + rnd() % 6);
          else do_reset(1 + rnd() % 6);
          mclk_on(rnd() % 4);
          for (ch = 0; ch < 8; ch = ch + 1) random_channel(ch);
          for (ch = 0; ch < 8; ch = ch + 1) ctrl(ch, random_ctrl());
        end
        default: ;
      endcase
    end
  end
  drain();
endtask

task automatic run_scenario();
  if (scen_name == "thru8") scen_thru8();
  else if (scen_name == "r256") scen_r256();
  else if (scen_name == "sync") scen_sync();
  else if (scen_name == "cmp_hyst") scen_cmp_hyst();
  else if (scen_name == "clk_loss") scen_clk_loss();
  else if (scen_name == "stuck") scen_stuck();
  else if (scen_name == "fifo_ovf") scen_fifo_ovf();
  else if (scen_name == "apb_illegal") scen_apb_illegal();
  else if (scen_name == "reset_mid") scen_reset_mid();
  else if (scen_name == "apb_reset") scen_apb_reset();
  else if (scen_name == "live_upd") scen_live_upd();
  else if (scen_name == "evf") scen_evf();
  else if (scen_name == "man8") scen_man8();
  else if (scen_name == "man_err") scen_man_err();
  else if (scen_name == "clk_change") scen_clk_change();
  else if (scen_name == "reset_rel") scen_reset_rel();
  else if (scen_name.len() >= 4 && scen_name.substr(0, 3) == "rand") scen_random();
  else $fatal(1, "tb_sdf_top: unknown scenario %s", scen_name);
endtask
