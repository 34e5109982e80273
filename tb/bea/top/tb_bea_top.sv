// Top-level bench of bea_top: plays a case's operation list (build/bea/cases/<case>/ops.txt,
// written by model/bea/bea_cases.py) through the bin source, the AXI write-channel driver and
// the APB master, with background register reads while it waits, and records every input
// handshake and output change for the scoreboard (model/bea/bea_check.py). +case=DIR,
// +record=FILE, +seed=N; the plain modules run in Verilator and Icarus alike.
`timescale 1ns / 1ps
module tb_bea_top;
  localparam integer MAX_READS = 256;

  logic clk;
  logic rst_n;
  logic [31:0] tb_cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) tb_cycle <= tb_cycle + 32'd1;

  // ------------------------------------------------------------ pins
  logic bea_in_valid;
  logic bea_in_ready;
  logic [15:0] bea_in_bin;
  logic [4:0] bea_in_index;
  logic [2:0] bea_in_chan;
  logic bea_in_last;
  logic bea_in_bad;
  logic [31:0] tap_awaddr;
  logic [7:0] tap_awlen;
  logic [2:0] tap_awsize;
  logic [1:0] tap_awburst;
  logic [3:0] tap_awid;
  logic tap_awvalid;
  logic tap_awready;
  logic [31:0] tap_wdata;
  logic [3:0] tap_wstrb;
  logic tap_wlast;
  logic tap_wvalid;
  logic tap_wready;
  logic [1:0] tap_bresp;
  logic [3:0] tap_bid;
  logic tap_bvalid;
  logic tap_bready;
  logic PSEL;
  logic PENABLE;
  logic PWRITE;
  logic [11:0] PADDR;
  logic [31:0] PWDATA;
  logic [3:0] PSTRB;
  logic [2:0] PPROT;
  logic [31:0] PRDATA;
  logic PREADY;
  logic PSLVERR;
  logic [7:0] bea_warn;
  logic [7:0] bea_alarm;
  logic bea_dec_valid;
  logic [2:0] bea_dec_chan;
  logic bea_dec_bad;
  logic bea_irq;

  logic [31:0] rec_fd;

  bea_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .bea_in_valid (bea_in_valid),
      .bea_in_ready (bea_in_ready),
      .bea_in_bin   (bea_in_bin),
      .bea_in_index (bea_in_index),
      .bea_in_chan  (bea_in_chan),
      .bea_in_last  (bea_in_last),
      .bea_in_bad   (bea_in_bad),
      .tap_awaddr   (tap_awaddr),
      .tap_awlen    (tap_awlen),
      .tap_awsize   (tap_awsize),
      .tap_awburst  (tap_awburst),
      .tap_awid     (tap_awid),
      .tap_awvalid  (tap_awvalid),
      .tap_awready  (tap_awready),
      .tap_wdata    (tap_wdata),
      .tap_wstrb    (tap_wstrb),
      .tap_wlast    (tap_wlast),
      .tap_wvalid   (tap_wvalid),
      .tap_wready   (tap_wready),
      .tap_bresp    (tap_bresp),
      .tap_bid      (tap_bid),
      .tap_bvalid   (tap_bvalid),
      .tap_bready   (tap_bready),
      .PSEL         (PSEL),
      .PENABLE      (PENABLE),
      .PWRITE       (PWRITE),
      .PADDR        (PADDR),
      .PWDATA       (PWDATA),
      .PSTRB        (PSTRB),
      .PPROT        (PPROT),
      .PRDATA       (PRDATA),
      .PREADY       (PREADY),
      .PSLVERR      (PSLVERR),
      .bea_warn     (bea_warn),
      .bea_alarm    (bea_alarm),
      .bea_dec_valid(bea_dec_valid),
      .bea_dec_chan (bea_dec_chan),
      .bea_dec_bad  (bea_dec_bad),
      .bea_irq      (bea_irq)
  );

  // ------------------------------------------------------------ environment
  bea_tb_src u_src (
      .clk      (clk),
      .rst_n    (rst_n),
      .tb_cycle (tb_cycle),
      .rec_fd   (rec_fd),
      .valid    (bea_in_valid),
      .ready    (bea_in_ready),
      .bin_value(bea_in_bin),
      .index    (bea_in_index),
      .chan     (bea_in_chan),
      .last     (bea_in_last),
      .bad      (bea_in_bad)
  );

  bea_tb_axiw u_axi (
      .clk    (clk),
      .rst_n  (rst_n),
      .awaddr (tap_awaddr),
      .awlen  (tap_awlen),
      .awsize (tap_awsize),
      .awburst(tap_awburst),
      .awid   (tap_awid),
      .awvalid(tap_awvalid),
      .awready(tap_awready),
      .wdata  (tap_wdata),
      .wstrb  (tap_wstrb),
      .wlast  (tap_wlast),
      .wvalid (tap_wvalid),
      .wready (tap_wready),
      .bresp  (tap_bresp),
      .bid    (tap_bid),
      .bvalid (tap_bvalid),
      .bready (tap_bready)
  );

`ifdef BEA_TB_SVA
  // A cut item may drop AWVALID before AWREADY, as the engine's reset does: the tap checker's
  // bus rules are off around that drop.
  always @* tb_bea_top.u_dut.u_axitap.u_tap_chk.bus_rules = !u_axi.aw_rule_off;
`endif

  bea_tb_axmon u_axmon (
      .clk     (clk),
      .rst_n   (rst_n),
      .tb_cycle(tb_cycle),
      .rec_fd  (rec_fd),
      .awaddr  (tap_awaddr),
      .awlen   (tap_awlen),
      .awsize  (tap_awsize),
      .awburst (tap_awburst),
      .awid    (tap_awid),
      .awvalid (tap_awvalid),
      .awready (tap_awready),
      .wdata   (tap_wdata),
      .wstrb   (tap_wstrb),
      .wlast   (tap_wlast),
      .wvalid  (tap_wvalid),
      .wready  (tap_wready),
      .bresp   (tap_bresp),
      .bid     (tap_bid),
      .bvalid  (tap_bvalid),
      .bready  (tap_bready)
  );

  bea_tb_apb u_apb (
      .clk     (clk),
      .rst_n   (rst_n),
      .tb_cycle(tb_cycle),
      .rec_fd  (rec_fd),
      .psel    (PSEL),
      .penable (PENABLE),
      .pwrite  (PWRITE),
      .paddr   (PADDR),
      .pwdata  (PWDATA),
      .pstrb   (PSTRB),
      .pprot   (PPROT),
      .prdata  (PRDATA),
      .pready  (PREADY),
      .pslverr (PSLVERR)
  );

  bea_tb_wdog u_wdog (
      .clk     (clk),
      .tb_cycle(tb_cycle)
  );

  // ------------------------------------------------------------ output record
  // Sampled at each rising edge: the values after the previous edge (e = tb_cycle - 1). The
  // record starts from the reset value: the power-up state before the first edge is not taken
  // as a change (a flop whose random initial value already equals its reset value sees no reset
  // edge and only resets at the first clock edge).
  logic [17:0] out_prev;
  integer decisions;
  integer checks;
  always @(posedge clk) begin : outputs
    logic [17:0] now;
    now = {bea_warn, bea_alarm, bea_irq, bea_in_ready};
    if (^now === 1'bx || bea_dec_valid === 1'bx) begin
      if (tb_cycle > 2) $fatal(1, "tb_bea_top: output unknown at edge %0d", tb_cycle - 1);
    end else if (rec_fd != 0 && tb_cycle != 0) begin
      if (now != out_prev)
        $fdisplay(
            rec_fd,
            "O %0d %02h %02h %0d %0d",
            tb_cycle - 1,
            bea_warn,
            bea_alarm,
            bea_irq,
            bea_in_ready
        );
      if (bea_dec_valid) begin
        $fdisplay(rec_fd, "DV %0d %0d %0d", tb_cycle - 1, bea_dec_chan, bea_dec_bad);
        decisions = decisions + 1;
      end
    end
    if (tb_cycle != 0) out_prev <= now;
  end

  // ------------------------------------------------------------ operations
  logic   [31:0] read_set                                                        [0:MAX_READS-1];
  integer        read_count;
  integer        bg_pct;  // chance of a background read per idle cycle of a wait

  // xorshift32: the same sequence in every simulator, so that records compare
  logic   [31:0] rng_q;
  function automatic logic [31:0] rnd();
    rng_q = rng_q ^ (rng_q << 13);
    rng_q = rng_q ^ (rng_q >> 17);
    rng_q = rng_q ^ (rng_q << 5);
    rnd   = rng_q;
  endfunction

  task automatic cycles_bg(input integer count);
    integer left;
    logic [31:0] data;
    logic err;
    left = count;
    while (left > 0) begin
      if (read_count > 0 && (rnd() % 100) < bg_pct) begin
        u_apb.read(read_set[rnd()%read_count][11:0], data, err);
        left = left - 3;
      end else begin
        @(posedge clk);
        left = left - 1;
      end
    end
  endtask

  task automatic sync_idle(input integer extra);
    integer waited;
    waited = 0;
    while (!(u_src.idle() && u_axi.idle())) begin
      cycles_bg(1);
      waited = waited + 1;
      if (waited > 200000) $fatal(1, "tb_bea_top: source or driver not idle");
    end
    cycles_bg(extra);
  endtask

  // Reset asserted between clock edges for `hold` cycles, released between edges; the block
  // runs again (record Y) three edges after the release (two-flop reset synchronizer).
  task automatic do_reset(input integer hold);
    #2;
    rst_n = 1'b0;
    if (rec_fd != 0) $fdisplay(rec_fd, "X %0d", tb_cycle - 1);
    repeat (hold) begin
      @(posedge clk);
      #1;
      if ({bea_warn, bea_alarm, bea_irq, bea_in_ready, bea_dec_valid, PRDATA, PSLVERR} != 0)
        $fatal(1, "tb_bea_top: output not 0 in reset");
      checks = checks + 1;
    end
    #2;
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    if (rec_fd != 0) $fdisplay(rec_fd, "Y %0d", tb_cycle);
  endtask

  task automatic set_knob(input string key, input integer value);
    if (key == "src_gap_pct") u_src.gap_pct = value;
    else if (key == "src_gap_max") u_src.gap_max = value;
    else if (key == "src_frame_gap") u_src.frame_gap_max = value;
    else if (key == "ax_aw_gap") u_axi.aw_gap_max = value;
    else if (key == "ax_w_lag") u_axi.w_lag_max = value;
    else if (key == "ax_w_gap_pct") u_axi.w_gap_pct = value;
    else if (key == "ax_awready") u_axi.awready_pct = value;
    else if (key == "ax_wready") u_axi.wready_pct = value;
    else if (key == "ax_bready") u_axi.bready_pct = value;
    else if (key == "ax_b_lat") u_axi.b_lat_max = value;
    else if (key == "ax_w_early") u_axi.w_early = (value != 0);
    else if (key == "apb_idle") u_apb.idle_max = value;
    else if (key == "bg_pct") bg_pct = value;
    else $fatal(1, "tb_bea_top: unknown knob %s", key);
  endtask

  task automatic play(input string path);
    integer fd;
    integer n;
    integer line_no;
    string line;
    string op;
    string key;
    integer a0;
    integer a1;
    integer a2;
    integer a3;
    integer a4;
    integer a5;
    integer a6;
    integer a7;
    integer a8;
    integer a9;
    integer a10;
    logic [31:0] addr;
    logic [31:0] data;
    logic [319:0] order;
    logic [511:0] payload;
    logic err;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "tb_bea_top: cannot open %s", path);
    line_no = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      line_no = line_no + 1;
      if (line.len() < 2 || line.substr(0, 0) == "#") continue;
      n = $sscanf(line, "%s", op);
      if (op == "W") begin
        n = $sscanf(line, "W %h %h %h", addr, data, a0);
        if (n != 3) $fatal(1, "tb_bea_top: %s:%0d: bad W", path, line_no);
        u_apb.write(addr[11:0], data, a0[3:0]);
      end else if (op == "R") begin
        n = $sscanf(line, "R %h", addr);
        u_apb.read(addr[11:0], data, err);
      end else if (op == "A") begin
        n = $sscanf(line, "A %h", addr);
        if (read_count >= MAX_READS) $fatal(1, "tb_bea_top: read set full");
        read_set[read_count] = addr;
        read_count = read_count + 1;
      end else if (op == "F") begin
        n = $sscanf(line, "F %d %d %h", a0, a1, payload);
        if (n != 3) $fatal(1, "tb_bea_top: %s:%0d: bad F", path, line_no);
        u_src.push(a0[2:0], payload, a1[0]);
      end else if (op == "FC") begin
        n = $sscanf(line, "FC %d %d %d %d %h", a0, a1, a2, a3, payload);
        if (n != 5) $fatal(1, "tb_bea_top: %s:%0d: bad FC", path, line_no);
        u_src.push(a0[2:0], payload, a3[0]);
        u_src.switch_chan(a1[2:0], a2[5:0]);
      end else if (op == "FX") begin
        n = $sscanf(line, "FX %d %d %d %h %h", a0, a1, a2, order, payload);
        if (n != 5) $fatal(1, "tb_bea_top: %s:%0d: bad FX", path, line_no);
        u_src.push_ordered(a0[2:0], payload, a1[0], order, a2[5:0]);
      end else if (op == "T") begin
        // T kind addr len size burst id beats wlast_at strb_at b_after resp bid data
        n = $sscanf(
            line,
            "T %d %h %d %d %d %d %d %d %d %d %d %d %h",
            a0,
            addr,
            a1,
            a2,
            a3,
            a4,
            a5,
            a6,
            a7,
            a8,
            a9,
            a10,
            payload
        );
        if (n != 13) $fatal(1, "tb_bea_top: %s:%0d: bad T (%0d fields)", path, line_no, n);
        u_axi.push(a0, addr, a1[7:0], a2[2:0], a3[1:0], a4[3:0], a5, a6, a7, a8, a9[1:0], a10[3:0],
                   payload);
      end else if (op == "S") begin
        n = $sscanf(line, "S %d", a0);
        sync_idle(a0);
      end else if (op == "C") begin
        n = $sscanf(line, "C %d", a0);
        cycles_bg(a0);
      end else if (op == "P") begin
        n = $sscanf(line, "P %d", a0);
        u_src.paused = (a0 != 0);
      end else if (op == "RST") begin
        n = $sscanf(line, "RST %d", a0);
        do_reset(a0);
      end else if (op == "K") begin
        n = $sscanf(line, "K %s %d", key, a0);
        if (n != 2) $fatal(1, "tb_bea_top: %s:%0d: bad K", path, line_no);
        set_knob(key, a0);
      end else if (op == "END") begin
        break;
      end else begin
        $fatal(1, "tb_bea_top: %s:%0d: unknown operation %s", path, line_no, op);
      end
    end
    $fclose(fd);
  endtask

  // ------------------------------------------------------------ main
  initial begin
    string  case_dir;
    string  rec_path;
    integer seed;
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    tb_cycle = 32'd0;
    rec_fd = 0;
    read_count = 0;
    bg_pct = 0;
    decisions = 0;
    checks = 0;
    out_prev = 18'd0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_q = 32'h5DEE_CE66 ^ seed;
    if (rng_q == 0) rng_q = 32'h1;
    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "tb_bea_top: +case=DIR missing");
    if (!$value$plusargs("record=%s", rec_path)) $fatal(1, "tb_bea_top: +record=FILE missing");
    rec_fd = $fopen(rec_path, "w");
    if (rec_fd == 0) $fatal(1, "tb_bea_top: cannot write %s", rec_path);
    // power-up: reset from the random initial state, then released between edges
    $fdisplay(rec_fd, "X 0");
    @(posedge clk);
    #1;
`ifdef BEA_TB_SVA
    $asserton(0, tb_bea_top.u_dut);
`endif
    repeat (2) @(posedge clk);
    #1;
    if ({bea_warn, bea_alarm, bea_irq, bea_in_ready, bea_dec_valid, PRDATA, PSLVERR} != 0)
      $fatal(1, "tb_bea_top: output not 0 in reset");
    #2;
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    $fdisplay(rec_fd, "Y %0d", tb_cycle);
    play({case_dir, "/ops.txt"});
    sync_idle(30);
    $fdisplay(rec_fd, "E %0d", tb_cycle);
    $fclose(rec_fd);
    rec_fd = 0;
    $display("tb_bea_top: %0d bins, %0d stream spectra, %0d bursts, %0d cut bursts, %0d W beats",
             u_src.bins_sent, u_src.frames_sent, u_axi.bursts_done, u_axi.cuts_done,
             u_axmon.w_beats);
    $display("tb_bea_top: longest run of W beats %0d", u_axmon.w_run_max);
    $display("tb_bea_top: %0d APB reads, %0d writes, %0d PSLVERR, %0d decisions", u_apb.reads,
             u_apb.writes, u_apb.slverrs, decisions);
    $display("SIM DONE checks=%0d", checks + u_apb.checks);
    $finish;
  end
endmodule
