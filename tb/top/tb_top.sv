// Top-level testbench of usp_top: runs the shipped programs end to end against the reference
// model's case files (build/cases/<case>/) over an AXI4 memory model, a sensor model and a tick
// generator. +test=NAME selects the scenario, +case=DIR the case, +seed=N the random timing;
// +dump=FILE records every spectrum and interval for the trimmed/full comparison.
module tb_top;
  `include "usp_defs.vh"

  localparam integer MAX_IMAGE = 16384;
  localparam integer MAX_FRAME_WORDS = 8 * 64 * 16;
  localparam logic [31:0] DEF_PROG_BASE = 32'h0000_3F34;  // image crosses a 4 KB boundary
  localparam logic [31:0] DEF_IN_BASE = 32'h0001_0000;
  localparam logic [31:0] DEF_OUT_BASE = 32'h0002_0000;

  // ------------------------------------------------------------ clock, reset, cycle count
  logic clk;
  logic rst_n;
  logic [31:0] tb_cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // posedge index: every posedge block reads the same value
  always @(posedge clk) tb_cycle <= tb_cycle + 32'd1;

  // ------------------------------------------------------------ pins
  logic enable;
  logic frame_tick;
  logic tick_gen;  // the tick generator's schedule
  logic tick_force;  // a tick a scenario raises from a pin it sees (dct_arm_tick)
  logic [31:0] cfg_prog_base;
  logic [31:0] cfg_in_base;
  logic [31:0] cfg_out_base;
  logic [31:0] cfg_frame_stride;
  logic [3:0] cfg_channels;
  logic result_valid;
  logic result_frame_bad;
  logic [2:0] result_channel;
  logic result_sat;
  logic status_ready;
  logic status_busy;
  logic [3:0] status_err_code;
  logic [8:0] status_err_index;
  logic status_overrun;
  logic status_sat;
  logic status_wr_err;
  logic status_rd_fault;
  logic [31:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arid;
  logic m_axi_arlock;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [31:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic [3:0] m_axi_rid;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic [31:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awid;
  logic m_axi_awlock;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [31:0] m_axi_wdata;
  logic [3:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [1:0] m_axi_bresp;
  logic [3:0] m_axi_bid;
  logic m_axi_bvalid;
  logic m_axi_bready;

  // model interconnect
  logic bd_wr_en;
  logic [31:0] bd_wr_addr;
  logic [511:0] bd_wr_data;
  logic acc_tick_valid;
  logic [31:0] acc_tick_cycle;
  logic rd_burst_done;
  logic rd_burst_is_fetch;
  logic [31:0] rd_burst_addr;
  logic rd_burst_err;
  logic [31:0] rd_burst_ar_cycle;
  logic [31:0] rd_burst_last_cycle;
  logic rd_stray_hs;
  logic wr_burst_done;
  logic [31:0] wr_burst_addr;
  logic [511:0] wr_burst_data;
  logic b_err_hs;

  // ------------------------------------------------------------ design under test
  usp_top u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (enable),
      .frame_tick      (frame_tick),
      .cfg_prog_base   (cfg_prog_base),
      .cfg_in_base     (cfg_in_base),
      .cfg_out_base    (cfg_out_base),
      .cfg_frame_stride(cfg_frame_stride),
      .cfg_channels    (cfg_channels),
      .result_valid    (result_valid),
      .result_frame_bad(result_frame_bad),
      .result_channel  (result_channel),
      .result_sat      (result_sat),
      .status_ready    (status_ready),
      .status_busy     (status_busy),
      .status_err_code (status_err_code),
      .status_err_index(status_err_index),
      .status_overrun  (status_overrun),
      .status_sat      (status_sat),
      .status_wr_err   (status_wr_err),
      .status_rd_fault (status_rd_fault),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (m_axi_arsize),
      .m_axi_arburst   (m_axi_arburst),
      .m_axi_arid      (m_axi_arid),
      .m_axi_arlock    (m_axi_arlock),
      .m_axi_arcache   (m_axi_arcache),
      .m_axi_arprot    (m_axi_arprot),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rid       (m_axi_rid),
      .m_axi_rlast     (m_axi_rlast),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awlock    (m_axi_awlock),
      .m_axi_awcache   (m_axi_awcache),
      .m_axi_awprot    (m_axi_awprot),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready)
  );

  // ------------------------------------------------------------ environment
  usp_axi_mem u_mem (
      .clk                (clk),
      .rst_n              (rst_n),
      .tb_cycle           (tb_cycle),
      .m_axi_araddr       (m_axi_araddr),
      .m_axi_arlen        (m_axi_arlen),
      .m_axi_arsize       (m_axi_arsize),
      .m_axi_arburst      (m_axi_arburst),
      .m_axi_arid         (m_axi_arid),
      .m_axi_arlock       (m_axi_arlock),
      .m_axi_arcache      (m_axi_arcache),
      .m_axi_arprot       (m_axi_arprot),
      .m_axi_arvalid      (m_axi_arvalid),
      .m_axi_arready      (m_axi_arready),
      .m_axi_rdata        (m_axi_rdata),
      .m_axi_rresp        (m_axi_rresp),
      .m_axi_rid          (m_axi_rid),
      .m_axi_rlast        (m_axi_rlast),
      .m_axi_rvalid       (m_axi_rvalid),
      .m_axi_rready       (m_axi_rready),
      .m_axi_awaddr       (m_axi_awaddr),
      .m_axi_awlen        (m_axi_awlen),
      .m_axi_awsize       (m_axi_awsize),
      .m_axi_awburst      (m_axi_awburst),
      .m_axi_awid         (m_axi_awid),
      .m_axi_awlock       (m_axi_awlock),
      .m_axi_awcache      (m_axi_awcache),
      .m_axi_awprot       (m_axi_awprot),
      .m_axi_awvalid      (m_axi_awvalid),
      .m_axi_awready      (m_axi_awready),
      .m_axi_wdata        (m_axi_wdata),
      .m_axi_wstrb        (m_axi_wstrb),
      .m_axi_wlast        (m_axi_wlast),
      .m_axi_wvalid       (m_axi_wvalid),
      .m_axi_wready       (m_axi_wready),
      .m_axi_bresp        (m_axi_bresp),
      .m_axi_bid          (m_axi_bid),
      .m_axi_bvalid       (m_axi_bvalid),
      .m_axi_bready       (m_axi_bready),
      .bd_wr_en           (bd_wr_en),
      .bd_wr_addr         (bd_wr_addr),
      .bd_wr_data         (bd_wr_data),
      .acc_tick_valid     (acc_tick_valid),
      .acc_tick_cycle     (acc_tick_cycle),
      .rd_burst_done      (rd_burst_done),
      .rd_burst_is_fetch  (rd_burst_is_fetch),
      .rd_burst_addr      (rd_burst_addr),
      .rd_burst_err       (rd_burst_err),
      .rd_burst_ar_cycle  (rd_burst_ar_cycle),
      .rd_burst_last_cycle(rd_burst_last_cycle),
      .rd_stray_hs        (rd_stray_hs),
      .wr_burst_done      (wr_burst_done),
      .wr_burst_addr      (wr_burst_addr),
      .wr_burst_data      (wr_burst_data),
      .b_err_hs           (b_err_hs)
  );

  usp_sensor u_sensor (
      .clk              (clk),
      .rst_n            (rst_n),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (m_axi_arready),
      .m_axi_araddr     (m_axi_araddr),
      .rd_burst_done    (rd_burst_done),
      .rd_burst_is_fetch(rd_burst_is_fetch),
      .rd_burst_addr    (rd_burst_addr),
      .bd_wr_en         (bd_wr_en),
      .bd_wr_addr       (bd_wr_addr),
      .bd_wr_data       (bd_wr_data)
  );

  usp_tick_gen u_tick (
      .clk       (clk),
      .tb_cycle  (tb_cycle),
      .frame_tick(tick_gen)
  );

  assign frame_tick = tick_gen || tick_force;

  usp_interval_mon u_imon (
      .clk           (clk),
      .rst_n         (rst_n),
      .tb_cycle      (tb_cycle),
      .frame_tick    (frame_tick),
      .result_valid  (result_valid),
      .status_ready  (status_ready),
      .status_busy   (status_busy),
      .status_overrun(status_overrun),
      .acc_tick_valid(acc_tick_valid),
      .acc_tick_cycle(acc_tick_cycle)
  );

  usp_scoreboard u_sb (
      .clk                (clk),
      .rst_n              (rst_n),
      .tb_cycle           (tb_cycle),
      .result_valid       (result_valid),
      .result_frame_bad   (result_frame_bad),
      .result_channel     (result_channel),
      .result_sat         (result_sat),
      .status_sat         (status_sat),
      .status_wr_err      (status_wr_err),
      .status_rd_fault    (status_rd_fault),
      .rd_burst_done      (rd_burst_done),
      .rd_burst_is_fetch  (rd_burst_is_fetch),
      .rd_burst_err       (rd_burst_err),
      .rd_burst_ar_cycle  (rd_burst_ar_cycle),
      .rd_burst_last_cycle(rd_burst_last_cycle),
      .acc_tick_valid     (acc_tick_valid),
      .acc_tick_cycle     (acc_tick_cycle),
      .wr_burst_done      (wr_burst_done),
      .wr_burst_addr      (wr_burst_addr),
      .wr_burst_data      (wr_burst_data),
      .b_err_hs           (b_err_hs),
      .w_hs               (m_axi_wvalid && m_axi_wready),
      .b_hs               (m_axi_bvalid && m_axi_bready),
      .rd_stray_hs        (rd_stray_hs)
  );

  // ------------------------------------------------------------ test parameters
  string test_name;
  string case_dir;
  string dump_path;
  string mask_name;
  string case_program;
  integer seed;
  integer case_channels;
  integer case_frames;
  integer case_latency;
  integer case_err_code;
  integer case_err_index;
  integer img_words;
  integer prog_count;
  logic [31:0] img[0:MAX_IMAGE-1];
  logic [31:0] hex_buf[0:MAX_IMAGE-1];
  integer checks;
  integer max_cycles;
  integer dump_fd;
  integer ticks;
  integer period_extra;
  logic [31:0] prog_base;
  logic [31:0] in_base;
  logic [31:0] out_base;
  logic [31:0] stride;
  // dct_arm_tick: the first ARMED cycle T and the cycle of the frame-1 AR handshake
  logic arm_watch;
  integer arm_t;
  integer arm_ar1;

  // watchdog: a hung test fails
  always @(posedge clk) begin
    if (tb_cycle > max_cycles) $fatal(1, "tb_top: watchdog, %0d cycles", tb_cycle);
  end

  // dct_arm_tick: frame-read ARs up to the frame-1 AR. At a negedge the pins and tb_cycle are
  // those of the next posedge, so this runs before the models sample the handshake.
  always @(negedge clk) begin
    if (arm_watch && arm_ar1 < 0) begin
      if (m_axi_arvalid && m_axi_arready &&
          !(m_axi_araddr >= u_mem.img_lo && m_axi_araddr < u_mem.img_hi)) begin
        if (arm_t < 0)
          $fatal(
              1,
              "tb_top: frame read at 0x%08h in cycle %0d, before the engine armed",
              m_axi_araddr,
              tb_cycle
          );
        if (m_axi_araddr == in_base)
          $fatal(
              1,
              "tb_top: AR for channel 0's slot 0x%08h in T+%0d, before the frame-1 AR: the frame-0 fetch closed by the tick in its start cycle T = %0d was not cancelled (specification 6.8)",
              m_axi_araddr,
              tb_cycle - arm_t,
              arm_t
          );
        if (m_axi_araddr != in_base + stride)
          $fatal(
              1,
              "tb_top: first frame read after T at 0x%08h, channel 1's slot is 0x%08h",
              m_axi_araddr,
              in_base + stride
          );
        arm_ar1 = tb_cycle;
      end else if (arm_t >= 0 && tb_cycle > arm_t + 4) begin
        $fatal(1, "tb_top: no frame-1 AR by T+4 (T = %0d)", arm_t);
      end
    end
  end

  function automatic integer rand_range(input integer lo, input integer hi);
    if (hi <= lo) rand_range = lo;
    else rand_range = lo + ($urandom % (hi - lo + 1));
  endfunction

  function automatic integer arg_int(input string name, input integer def);
    integer value;
    if (!$value$plusargs({name, "=%d"}, value)) value = def;
    arg_int = value;
  endfunction

  function automatic logic [31:0] arg_hex(input string name, input logic [31:0] def);
    logic [31:0] value;
    if (!$value$plusargs({name, "=%h"}, value)) value = def;
    arg_hex = value;
  endfunction

  task automatic check(input logic ok, input string what);
    if (!ok) $fatal(1, "tb_top: %s", what);
    checks = checks + 1;
  endtask

  // ------------------------------------------------------------ case files
  // Reads a $readmemh-style file of 32-bit words (one per line) into hex_buf.
  task automatic read_hex(input string path, output integer count);
    integer fd;
    integer status;
    logic [31:0] word;
    count = 0;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "tb_top: cannot open %s", path);
    while (!$feof(
        fd
    )) begin
      status = $fscanf(fd, "%h\n", word);
      if (status == 1) begin
        if (count >= MAX_IMAGE) $fatal(1, "tb_top: %s too long", path);
        hex_buf[count] = word;
        count = count + 1;
      end else if (status != -1) begin
        $fatal(1, "tb_top: bad line in %s", path);
      end
    end
    $fclose(fd);
  endtask

  task automatic read_case();
    integer fd;
    integer status;
    integer count;
    integer value;
    integer i;
    string  key;
    string  text;
    fd = $fopen({case_dir, "/case.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_top: cannot open %s/case.txt", case_dir);
    case_channels = -1;
    case_frames = -1;
    case_latency = -1;
    case_err_code = -1;
    case_err_index = -1;
    case_program = "";
    while (!$feof(
        fd
    )) begin
      status = $fscanf(fd, "%s %s\n", key, text);
      if (status == 2) begin
        void'($sscanf(text, "%d", value));
        if (key == "program") case_program = text;
        else if (key == "channels") case_channels = value;
        else if (key == "frames") case_frames = value;
        else if (key == "L") case_latency = value;
        else if (key == {"err_code.", mask_name}) case_err_code = value;
        else if (key == {"err_index.", mask_name}) case_err_index = value;
      end
    end
    $fclose(fd);
    if (case_channels < 1 || case_channels > 8 || case_frames < 1 || case_latency < 0 ||
        case_err_code < 0 || case_err_index < 0 || case_program == "")
      $fatal(1, "tb_top: incomplete %s/case.txt", case_dir);
    if (case_channels * case_frames * 16 > MAX_FRAME_WORDS)
      $fatal(1, "tb_top: case too large for the models");
    read_hex({case_dir, "/image.hex"}, img_words);
    for (i = 0; i < img_words; i = i + 1) img[i] = hex_buf[i];
    prog_count = (img_words > 2) ? img[2] : 0;
    read_hex({case_dir, "/frames.hex"}, count);
    if (count != case_channels * case_frames * 16)
      $fatal(1, "tb_top: frames.hex has %0d words", count);
    for (i = 0; i < count; i = i + 1) u_sensor.frame_words[i] = hex_buf[i];
    read_hex({case_dir, "/expect.hex"}, count);
    if (count != case_channels * case_frames * 16)
      $fatal(1, "tb_top: expect.hex has %0d words", count);
    for (i = 0; i < count; i = i + 1) u_sb.expect_words[i] = hex_buf[i];
    read_hex({case_dir, "/flags.hex"}, count);
    if (count != case_channels * case_frames) $fatal(1, "tb_top: flags.hex has %0d lines", count);
    for (i = 0; i < count; i = i + 1) u_sb.flags[i] = hex_buf[i][0];
    $display(
        "tb_top: case %s: %s, %0d channels x %0d frames, L %0d, %0d image words, %s error %0d at %0d",
        case_dir, case_program, case_channels, case_frames, case_latency, img_words, mask_name,
        case_err_code, case_err_index);
  endtask

  // ------------------------------------------------------------ configuration
  task automatic place_image();
    integer i;
    u_mem.fill_pattern(seed);
    for (i = 0; i < img_words; i = i + 1) u_mem.mem[{2'b00, prog_base[31:2]}+i] = img[i];
    u_mem.img_lo = prog_base;
    u_mem.img_hi = prog_base + 4 * img_words;
    u_sensor.img_lo = prog_base;
    u_sensor.img_hi = prog_base + 4 * img_words;
  endtask

  // Pins and models for a channel count and the current bases. The interval monitor and the
  // bound checkers take the N and L of the case read last, the image the next enable rise loads
  // (the checkers hold them from the controller leaving IDLE to its return).
  task automatic apply_cfg(input integer channels);
    cfg_prog_base <= prog_base;
    cfg_in_base <= in_base;
    cfg_out_base <= out_base;
    cfg_frame_stride <= stride;
    cfg_channels <= channels[3:0];
    u_sensor.in_base = in_base;
    u_sensor.stride = stride;
    u_sensor.channels = case_channels;
    u_sensor.frames = case_frames;
    u_sb.out_base = out_base;
    u_sb.stride = stride;
    u_sb.channels = case_channels;
    u_sb.frames = case_frames;
    u_imon.latency = case_latency;
`ifdef USP_TB_SVA
    u_dut.u_top_inv_chk.prog_count = prog_count;
    u_dut.u_top_inv_chk.exp_latency = case_latency;
    u_dut.u_ctrl.u_latency_chk.exp_latency = case_latency;
`endif
  endtask

  task automatic set_bus_timing();
    u_mem.first_lat_min = arg_int("lat_min", 0);
    u_mem.first_lat_max = arg_int("lat_max", 16);
    u_mem.beat_wait_min = arg_int("wait_min", 0);
    u_mem.beat_wait_max = arg_int("wait_max", 8);
    u_mem.ar_ready_pct = arg_int("ready_pct", 60);
    u_mem.aw_ready_pct = arg_int("ready_pct", 60);
    u_mem.w_ready_pct = arg_int("ready_pct", 60);
    u_mem.b_lat_min = 0;
    u_mem.b_lat_max = arg_int("b_lat_max", 12);
  endtask

  task automatic cycles(input integer count);
    repeat (count) @(posedge clk);
  endtask

  // ------------------------------------------------------------ engine control
  // New run: every model starts again, then enable rises and the engine enters CONFIG
  // (status_busy), which clears the previous run's error code and sticky flags.
  task automatic enable_on();
    integer waited;
    u_sensor.restart();
    @(posedge clk);
    while (u_sensor.busy()) @(posedge clk);
    u_mem.restart();
    u_sb.restart();
    u_imon.restart();
    enable <= 1'b1;
    waited = 0;
    @(posedge clk);
    while (!status_busy) begin
      if (waited > 20) $fatal(1, "tb_top: engine did not leave IDLE on enable");
      waited = waited + 1;
      @(posedge clk);
    end
  endtask

  task automatic wait_ready();
    integer waited;
    waited = 0;
    @(posedge clk);
    while (!status_ready) begin
      if (status_err_code != USP_ERR_NONE)
        $fatal(1, "tb_top: load failed, code %0d index %0d", status_err_code, status_err_index);
      if (waited > 400000) $fatal(1, "tb_top: engine not ready after %0d cycles", waited);
      waited = waited + 1;
      @(posedge clk);
    end
    check(status_err_code == USP_ERR_NONE && status_err_index == 0, "error code while ready");
    // the loader read the whole image in order, exactly once
    check(u_mem.load_next_addr == prog_base + 4 * img_words, "image not read to its end");
  endtask

  task automatic wait_error(output integer waited);
    waited = 0;
    @(posedge clk);
    while (status_err_code == USP_ERR_NONE) begin
      if (status_ready) $fatal(1, "tb_top: engine armed, expected an error");
      if (waited > 400000) $fatal(1, "tb_top: no error after %0d cycles", waited);
      waited = waited + 1;
      @(posedge clk);
    end
  endtask

  // Every spectrum queued so far is written.
  task automatic wait_drained();
    integer waited;
    waited = 0;
    while (u_imon.running || u_sb.pend_count != 0) begin
      if (waited > 20000) $fatal(1, "tb_top: spectra not written after %0d cycles", waited);
      waited = waited + 1;
      @(posedge clk);
    end
  endtask

  // Ticks on a grid of periods in [L, L + period_extra], the first first_delay cycles ahead.
  task automatic run_ticks(input integer count, input integer first_delay);
    integer waited;
    u_tick.period_min = case_latency;
    u_tick.period_max = case_latency + period_extra;
    u_tick.start(tb_cycle + first_delay, count);
    waited = 0;
    @(posedge clk);
    while (!u_tick.done()) begin
      if (waited > count * (case_latency + period_extra + 10) + first_delay + 100)
        $fatal(1, "tb_top: tick schedule did not finish");
      waited = waited + 1;
      @(posedge clk);
    end
    wait_drained();
  endtask

  // enable low: the engine finishes, writes its last spectrum and goes idle.
  task automatic stop_engine();
    integer waited;
    enable <= 1'b0;
    waited = 0;
    cycles(2);
    while (status_busy || status_ready) begin
      if (waited > 20000) $fatal(1, "tb_top: engine not idle after enable fell");
      waited = waited + 1;
      @(posedge clk);
    end
    cycles(4);
    check(u_mem.idle(), "bus not idle after the engine stopped");
    check(!m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid, "AXI valid high while idle");
    check(u_sb.pend_count == 0 && !u_imon.running, "a frame not finished when idle");
  endtask

  // Every output pin is 0 while reset is asserted.
  task automatic check_outputs_zero();
    check(
        {result_valid, result_frame_bad, result_channel, result_sat, status_ready,
           status_busy, status_err_code, status_err_index, status_overrun, status_sat,
           status_wr_err, status_rd_fault} == 0,
        "status or result pin not 0 in reset");
    check(
        {m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arid, m_axi_arlock,
           m_axi_arcache, m_axi_arprot, m_axi_arvalid, m_axi_rready} == 0,
        "AR pin not 0 in reset");
    check(
        {m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awid, m_axi_awlock,
           m_axi_awcache, m_axi_awprot, m_axi_awvalid, m_axi_wdata, m_axi_wstrb, m_axi_wlast,
           m_axi_wvalid, m_axi_bready} == 0,
        "AW/W/B pin not 0 in reset");
  endtask

  // Reset asserted between clock edges, held a few cycles, released between edges.
  task automatic async_reset(input logic keep_enable);
    integer hold;
    #3;
    rst_n = 1'b0;
    u_tick.stop();
    #1;
    check_outputs_zero();
    if (!keep_enable) enable = 1'b0;
    hold = rand_range(2, 9);
    repeat (hold) begin
      @(posedge clk);
      #1;
      check_outputs_zero();
    end
    #2;
    rst_n = 1'b1;
    @(posedge clk);
  endtask

  task automatic finish_pass();
    integer total;
    if (dump_fd != 0) begin
      u_imon.write_dump(dump_fd);
      $fclose(dump_fd);
    end
    total = checks + u_mem.checks + u_sensor.checks + u_imon.checks + u_sb.checks;
    $display("tb_top: %0d results (%0d good, %0d bad, %0d saturated, %0d undecided), %0d spectra",
             u_sb.good_results + u_sb.bad_results, u_sb.good_results, u_sb.bad_results,
             u_sb.sat_results, u_sb.undecided, u_sb.spectra);
    $display(
        "tb_top: ticks %0d accepted, %0d dropped, %0d ignored; interval min %0d max %0d (L %0d)",
        u_imon.interval_count, u_imon.dropped, u_imon.ignored, u_imon.int_min, u_imon.int_max,
        case_latency);
    $display(
        "tb_top: drains %0d late, %0d dropped (later-frame samples %0d, leading old beats up to %0d); %0d stray R beats, %0d cut read bursts",
        u_sb.late_drains, u_sb.dropped_drains, u_sb.late_new_halves, u_sb.late_prefix_max,
        u_mem.strays_sent, u_mem.cut_bursts);
    if (total <= 0) $fatal(1, "tb_top: no checks ran");
    $display("TEST PASSED: %s checks=%0d", test_name, total);
    $finish;
  endtask

  // ------------------------------------------------------------ scenarios
  // Frames flow: load, an ignored tick while loading, ticks, stop.
  task automatic scen_frames();
    enable_on();
    cycles(3);
    u_tick.pulse(2);
    cycles(6);
    check(!status_ready, "engine ready right after enable");
    wait_ready();
    run_ticks(ticks, rand_range(300, 400));
    stop_engine();
    check(u_imon.ignored >= 1, "tick during the load not seen");
    check(u_sb.bad_results == 0 && u_sb.good_results == u_imon.interval_count,
          "a frame went bad with a clean bus");
    if (case_program == "dct") check(u_imon.int_max <= 600, "DCT latency over 600 cycles");
    if (case_program == "fir") check(u_sb.sat_results > 0, "no saturating FIR frame ran");
  endtask

  // Early, extra and missing ticks: dropped with status_overrun, schedule unchanged.
  task automatic scen_ticks();
    u_tick.clear_mods();
    u_tick.early_by[3] = 1;  // one cycle early: T + L - 1
    u_tick.early_by[6] = case_latency / 2;
    u_tick.early_by[9] = 2;
    u_tick.extra_ofs[11] = case_latency / 3;  // a second edge inside frame 11
    u_tick.missing[13] = 1'b1;
    u_tick.missing[14] = 1'b1;
    u_tick.early_by[17] = 1;
    u_tick.extra_ofs[19] = 2;  // an edge right behind an accepted tick
    period_extra = 0;  // period exactly L: the tick in T + L is accepted
    enable_on();
    wait_ready();
    if (ticks < 22) $fatal(1, "tb_top: dct_ticks needs +ticks=22 or more");
    run_ticks(ticks, rand_range(300, 400));
    stop_engine();
    u_tick.clear_mods();
    check(status_overrun, "status_overrun not held after the engine stopped");
    check(u_imon.dropped == 6, $sformatf("%0d ticks dropped, 6 scheduled", u_imon.dropped));
    check(u_imon.interval_count == ticks - 6, "accepted tick count");
    check(u_sb.bad_results == 0, "a frame went bad around early ticks");
  endtask

  // Read budget edge: the last beat exactly at T + 256 is good, at T + 257 bad.
  task automatic scen_budget();
    u_mem.fetch_late_ofs[2] = USP_READ_BUDGET;
    u_mem.fetch_late_ofs[4] = USP_READ_BUDGET + 1;
    u_mem.fetch_late_ofs[7] = USP_READ_BUDGET;
    u_mem.fetch_late_ofs[8] = USP_READ_BUDGET + 1;
    enable_on();
    wait_ready();
    run_ticks(ticks, rand_range(300, 400));
    stop_engine();
    check(u_mem.late_placed == 4, "placed fetches not all run");
    check(u_sb.bad_results == 2, "budget edge gave the wrong number of bad frames");
  endtask

  // Error responses on frame fetches: that frame bad and zero, the next one good.
  task automatic scen_rd_err();
    u_mem.fetch_err_kind[2]  = 1;  // SLVERR
    u_mem.fetch_err_beat[2]  = rand_range(0, 15);
    u_mem.fetch_err_kind[4]  = 2;  // DECERR
    u_mem.fetch_err_beat[4]  = rand_range(0, 15);
    u_mem.fetch_err_kind[6]  = 3;  // EXOKAY
    u_mem.fetch_err_beat[6]  = rand_range(0, 15);
    u_mem.fetch_err_kind[8]  = 4;  // RID not 0
    u_mem.fetch_err_beat[8]  = rand_range(0, 15);
    u_mem.fetch_err_kind[10] = 5;  // RLAST early
    u_mem.fetch_err_beat[10] = rand_range(0, 14);
    u_mem.fetch_err_kind[12] = 6;  // RLAST missing
    u_mem.fetch_err_kind[13] = 1;  // two bad frames in a row
    u_mem.fetch_err_beat[13] = 15;
    enable_on();
    wait_ready();
    run_ticks(ticks, rand_range(300, 400));
    stop_engine();
    check(u_sb.bad_results == 7, "read errors gave the wrong number of bad frames");
  endtask

  // Error responses on spectrum writes: status_wr_err sticky, schedule and data unchanged.
  task automatic scen_wr_err();
    u_mem.write_err_kind[3] = 1;  // SLVERR
    u_mem.write_err_kind[6] = 2;  // DECERR
    u_mem.write_err_kind[8] = 4;  // BID not 0
    enable_on();
    wait_ready();
    run_ticks(ticks, rand_range(300, 400));
    stop_engine();
    check(u_sb.model_wr_err && status_wr_err, "status_wr_err not set by a B error");
    check(u_sb.bad_results == 0, "a frame went bad on write errors");
  endtask

  // Bus errors while loading: LOAD_BUS, then a clean load runs.
  task automatic scen_load_err();
    integer waited;
    integer bad_burst;
    integer attempt;
    for (attempt = 0; attempt < 2; attempt = attempt + 1) begin
      u_mem.clear_injections();
      bad_burst = (attempt == 0) ? rand_range(1, img_words / 16 - 1) : 0;
      u_mem.load_err_kind[bad_burst] = (attempt == 0) ? 1 : 2;
      enable_on();
      wait_error(waited);
      cycles(30);
      check(status_err_code == USP_ERR_LOAD_BUS && status_err_index == 0, $sformatf(
            "load bus error gave code %0d index %0d", status_err_code, status_err_index));
      check(!status_ready && !status_busy, "engine not idle in ERROR");
      check(u_mem.load_count <= bad_burst + 2, "loader went on reading after a bus error");
      check(u_mem.fetch_count == 0, "frame fetched after a failed load");
      enable <= 1'b0;
      cycles(10);
      check(status_err_code == USP_ERR_LOAD_BUS, "error code not held after enable fell");
    end
    u_mem.clear_injections();
    enable_on();
    cycles(12);
    check(status_err_code == USP_ERR_NONE, "error code not cleared by enable");
    wait_ready();
    run_ticks(ticks, rand_range(300, 400));
    stop_engine();
  endtask

  // Reset mid-load, mid-frame in a fetch burst and mid-frame in a write burst; full restarts.
  task automatic scen_reset();
    // mid load burst
    enable_on();
    while (!(u_mem.rd_active && !u_mem.rd_fetch && u_mem.load_count >= 3 &&
             u_mem.rd_beat >= 2 && u_mem.rd_beat + 2 <= u_mem.rd_len))
      @(posedge clk);
    async_reset(1'b0);
    u_sb.clear_run();
    enable_on();
    wait_ready();
    // mid frame, inside a frame fetch burst
    u_tick.period_min = case_latency;
    u_tick.period_max = case_latency + period_extra;
    u_tick.start(tb_cycle + 300, 8);
    while (!(u_imon.accepted >= 3 && u_imon.running && u_mem.rd_active && u_mem.rd_fetch &&
             u_mem.rd_beat >= 3 && u_mem.rd_beat <= 12))
      @(posedge clk);
    async_reset(1'b0);
    u_sb.clear_run();
    check(u_sb.spectra >= 1, "no spectrum before the second reset");
    enable_on();
    wait_ready();
    // mid frame, inside a spectrum write burst, enable held high through reset
    u_tick.start(tb_cycle + 300, 8);
    while (!(u_imon.accepted >= 3 && u_imon.running && u_mem.w_count >= 2 && u_mem.w_count <= 13))
      @(posedge clk);
    async_reset(1'b1);
    u_mem.restart();
    u_sensor.restart();
    u_sb.clear_run();
    u_imon.restart();
    // IDLE with enable high enters CONFIG again and reloads
    wait_ready();
    run_ticks(ticks, rand_range(300, 400));
    stop_engine();
    check(u_sb.bad_results == 0, "a frame went bad after reset");
  endtask

  // enable falls mid-frame (the frame finishes and is written), in ARMED and in LOAD.
  task automatic scen_enable();
    integer fall_at;
    u_tick.clear_mods();
    u_tick.early_by[2] = 1;  // an overrun to see the sticky flag clear at the next enable
    enable_on();
    wait_ready();
    u_tick.period_min = case_latency;
    u_tick.period_max = case_latency;
    u_tick.start(tb_cycle + 300, 6);
    while (!u_tick.done()) @(posedge clk);
    while (!u_imon.running) @(posedge clk);
    fall_at = u_imon.run_tick + case_latency / 2;
    while (tb_cycle < fall_at) @(posedge clk);
    stop_engine();
    check(u_imon.interval_count >= 5, "frame running at enable fall did not finish");
    check(status_overrun, "status_overrun not held in IDLE");
    u_tick.clear_mods();
    u_tick.pulse(3);  // ignored in IDLE
    cycles(20);
    // re-rise: reload, flags cleared, frames from channel 0 frame 0 again
    enable_on();
    wait_ready();
    check(!status_overrun, "status_overrun not cleared by enable");
    run_ticks(ticks, rand_range(300, 400));
    // fall in ARMED
    cycles(rand_range(10, 200));
    stop_engine();
    // fall during LOAD: the loader aborts
    enable_on();
    while (u_mem.load_count < 5) @(posedge clk);
    stop_engine();
    check(u_mem.fetch_count == 0, "frame fetched after a load abort");
    enable_on();
    wait_ready();
    run_ticks(4, rand_range(300, 400));
    stop_engine();
  endtask

  // Programs of different L in one simulation (sections 4.8 and 9: every enable rise loads the
  // image at cfg_prog_base, and L belongs to the program loaded): the case's load 0, enable low
  // to IDLE, load 1 (its case in <case>/load1, its image at +prog_base2, in memory beside the
  // first from the start) with its own channel count, then load 0 again. Each load's spectra
  // against its own case files and each interval equal to its own program's L, checkers on.
  task automatic scen_reload();
    string reload_dir;
    string key;
    string text;
    integer fd;
    integer loads;
    integer words1;
    integer i;
    integer load;
    integer from;
    integer runs;
    integer sat_from;
    integer lat[0:2];
    logic [31:0] base[0:2];
    reload_dir = case_dir;
    // the case holds two loads (its case.txt says how many the generator wrote)
    loads = 0;
    fd = $fopen({reload_dir, "/case.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_top: cannot open %s/case.txt", reload_dir);
    while (!$feof(
        fd
    )) begin
      if ($fscanf(fd, "%s %s\n", key, text) == 2 && key == "loads")
        void'($sscanf(text, "%d", loads));
    end
    $fclose(fd);
    check(loads == 2, $sformatf("case %s has %0d loads, the scenario runs 2", reload_dir, loads));
    base[0] = prog_base;
    base[1] = arg_hex("prog_base2", 32'h0000_8F80);  // crosses a 4 KB boundary too
    base[2] = prog_base;
    read_hex({reload_dir, "/load1/image.hex"}, words1);
    check(base[1] >= prog_base + 4 * img_words || base[1] + 4 * words1 <= prog_base,
          "the two images overlap");
    check(base[1] + 4 * words1 <= in_base && base[1][1:0] == 2'b00,
          "the second image is not below the frame slots and word aligned");
    for (i = 0; i < words1; i = i + 1) u_mem.mem[{2'b00, base[1][31:2]}+i] = hex_buf[i];
    for (load = 0; load < 3; load = load + 1) begin
      if (load > 0) begin
        // if/else, not ?: (Icarus 13 does not take strings through ?:)
        if (load == 1) case_dir = {reload_dir, "/load1"};
        else case_dir = reload_dir;
        read_case();
        prog_base = base[load];
        u_mem.img_lo = prog_base;
        u_mem.img_hi = prog_base + 4 * img_words;
        u_sensor.img_lo = prog_base;
        u_sensor.img_hi = prog_base + 4 * img_words;
        apply_cfg(case_channels);
      end
      lat[load] = case_latency;
      runs = (load == 2) ? 4 : ticks;
      from = u_imon.interval_count;
      sat_from = u_sb.sat_results;
      enable_on();
      wait_ready();
      run_ticks(runs, rand_range(300, 400));
      stop_engine();
      u_sb.final_check();
      check(u_imon.interval_count - from == runs, $sformatf(
            "load %0d: %0d frames for %0d ticks", load, u_imon.interval_count - from, runs));
      for (i = from; i < u_imon.interval_count; i = i + 1) begin
        check(u_imon.intervals[i] == case_latency, $sformatf(
              "load %0d (%s): frame %0d interval %0d, the program's L %0d",
              load,
              case_program,
              i - from,
              u_imon.intervals[i],
              case_latency
              ));
      end
      if (case_program == "fir") check(u_sb.sat_results > sat_from, "no saturating FIR frame ran");
      $display("tb_top: load %0d: %s at 0x%08h, %0d channels, %0d frames, every interval %0d",
               load, case_program, prog_base, case_channels, runs, case_latency);
    end
    check(lat[0] != lat[1] && lat[2] == lat[0], "the loads do not alternate between two L");
    check(u_sb.bad_results == 0 && u_sb.good_results == u_imon.interval_count,
          "a frame went bad with a clean bus");
    check_slots();
  endtask

  // Bad configuration pins: CFG, no bus traffic; then a good configuration runs.
  task automatic scen_cfg_err();
    integer variant;
    integer channels;
    integer waited;
    integer ar_before;
    for (variant = 0; variant < 8; variant = variant + 1) begin
      prog_base = DEF_PROG_BASE;
      in_base = DEF_IN_BASE;
      out_base = DEF_OUT_BASE;
      stride = 32'h40;
      channels = case_channels;
      case (variant)
        0: channels = 0;
        1: channels = 9;
        2: channels = 15;
        3: in_base = DEF_IN_BASE + 32'h20;
        4: out_base = DEF_OUT_BASE + 32'h4;
        5: stride = 32'h50;
        6: prog_base = DEF_PROG_BASE + 32'h2;
        default: prog_base = DEF_PROG_BASE + 32'h1;
      endcase
      apply_cfg(channels);
      ar_before = u_mem.total_ar;
      enable_on();
      wait_error(waited);
      check(waited < 20, "CFG error took too long");
      cycles(4);
      check(status_err_code == USP_ERR_CFG && status_err_index == 0, $sformatf(
            "configuration %0d gave code %0d index %0d", variant, status_err_code, status_err_index
            ));
      check(!status_ready && !status_busy, "engine not idle after a CFG error");
      u_tick.pulse(2);
      cycles(8);
      enable <= 1'b0;
      cycles(6);
      check(status_err_code == USP_ERR_CFG, "CFG code not held after enable fell");
      check(u_mem.total_ar == ar_before, "bus read after a CFG error");
    end
    prog_base = DEF_PROG_BASE;
    in_base = DEF_IN_BASE;
    out_base = DEF_OUT_BASE;
    stride = arg_hex("stride", 32'h40);
    place_image();
    apply_cfg(case_channels);
    enable_on();
    wait_ready();
    run_ticks(ticks, rand_range(300, 400));
    stop_engine();
  endtask

  // An image the validator rejects: ERROR with the model's code and index, ticks ignored.
  task automatic scen_bad_image();
    integer attempt;
    integer waited;
    integer ar_at_error;
    // An illegal rotation field in the last word: ROT at index N-1 on either mask.
    if (test_name == "bad_rot_last")
      check(case_err_code == int'(USP_ERR_ROT) && case_err_index == prog_count - 1, $sformatf(
            "bad_rot_last case gives code %0d index %0d, expected ROT at %0d",
            case_err_code,
            case_err_index,
            prog_count - 1
            ));
    for (attempt = 0; attempt < 2; attempt = attempt + 1) begin
      enable_on();
      wait_error(waited);
      cycles(30);
      check(status_err_code == case_err_code[3:0] && status_err_index == case_err_index[8:0],
            $sformatf(
            "load gave code %0d index %0d, model says %0d index %0d",
            status_err_code,
            status_err_index,
            case_err_code,
            case_err_index
            ));
      check(!status_ready && !status_busy, "engine not idle in ERROR");
      ar_at_error = u_mem.total_ar;
      u_tick.pulse(2);
      cycles(40);
      u_tick.pulse(5);
      cycles(40);
      check(u_mem.total_ar == ar_at_error && u_mem.fetch_count == 0, "bus read in ERROR");
      check(u_imon.interval_count == 0, "a frame ran in ERROR");
      enable <= 1'b0;
      cycles(10);
      check(status_err_code == case_err_code[3:0], "error code not held after enable fell");
      check(!status_ready && !status_busy, "engine not idle after enable fell in ERROR");
    end
  endtask

  // Every spectrum slot holds the last burst that landed there, or the fill pattern.
  task automatic check_slots();
    integer ch;
    integer i;
    integer word;
    logic [31:0] want;
    for (ch = 0; ch < case_channels; ch = ch + 1) begin
      for (i = 0; i < 16; i = i + 1) begin
        word = {2'b00, out_base[31:2]} + ch * stride[31:2] + i;
        want = u_sb.slot_known[ch] ? u_sb.slot_data[ch][32*i+:32] :
            {16'hBAD0 ^ seed[15:0], word[15:0]};
        check(u_mem.mem[word] == want, $sformatf(
              "spectrum slot of channel %0d word %0d holds 0x%08h, expected 0x%08h",
              ch,
              i,
              u_mem.mem[word],
              want
              ));
      end
    end
  endtask

  // Early RLAST on a frame fetch, after which the slave sends no more beats of that burst: that
  // frame is bad and on time, the next good. The same on the frame-0 fetch with enable falling
  // at once: STOPPING ends (the burst is over at its RLAST). A new enable loads and runs.
  task automatic scen_rlast_enable();
    integer waited;
    u_mem.clear_injections();
    u_mem.fetch_err_kind[3] = 7;
    u_mem.fetch_err_beat[3] = rand_range(0, 14);
    enable_on();
    wait_ready();
    run_ticks(ticks, rand_range(300, 400));
    stop_engine();
    check(u_sb.bad_results == 1, $sformatf("%0d bad frames, 1 expected", u_sb.bad_results));
    check(u_mem.cut_bursts == 1, "the fetch was not cut");
    // the frame-0 fetch cut while enable falls in ARMED: its first beat 40 cycles after the AR,
    // so that the cut comes while the controller is STOPPING
    u_mem.clear_injections();
    u_mem.fetch_err_kind[0] = 7;
    u_mem.fetch_err_beat[0] = rand_range(2, 14);
    u_mem.first_lat_min = 40;
    u_mem.first_lat_max = 40;
    enable_on();
    wait_ready();
    enable <= 1'b0;
    waited = 0;
    while (u_mem.fetch_count == 0) begin
      if (waited > 200) $fatal(1, "tb_top: frame-0 fetch not issued");
      waited = waited + 1;
      @(posedge clk);
    end
    cycles(3);
    check(u_mem.rd_active && status_busy && !status_ready,
          "frame-0 fetch not outstanding while STOPPING");
    stop_engine();
    set_bus_timing();
    check(u_mem.cut_bursts == 2, "the frame-0 fetch was not cut");
    check(u_imon.accepted == 0, "a frame ran after enable fell in ARMED");
    // a new enable loads and runs good frames
    u_mem.clear_injections();
    enable_on();
    wait_ready();
    run_ticks(ticks, rand_range(300, 400));
    stop_engine();
    check(u_sb.bad_results == 1, "a frame went bad after the restart");
    check_slots();
  endtask

  // Stray R beats while no read burst is outstanding, in frames and in IDLE: status_rd_fault
  // set and held, frames bit-exact; cleared when the next enable leaves IDLE.
  task automatic scen_stray_beat();
    integer waited;
    integer frame;
    integer sent;
    enable_on();
    wait_ready();
    u_tick.period_min = case_latency;
    u_tick.period_max = case_latency + period_extra;
    u_tick.start(tb_cycle + rand_range(300, 400), ticks);
    sent = 0;
    for (frame = 1; frame < ticks; frame = frame + 3) begin
      // inside frame `frame`, well after its prefetch and before the next tick
      while (!(u_imon.running && u_imon.accepted == frame + 1)) @(posedge clk);
      while (tb_cycle < u_imon.run_tick + 300 + (frame % 4) * 40) @(posedge clk);
      check(!u_mem.rd_active && !m_axi_arvalid, "read traffic where a stray beat goes");
      u_mem.stray_pending = 1 + frame % 3;
      sent = sent + 1 + frame % 3;
      waited = 0;
      while (u_mem.stray_pending != 0) begin
        if (waited > 50) $fatal(1, "tb_top: stray beat not taken");
        waited = waited + 1;
        @(posedge clk);
      end
      cycles(6);
      check(status_rd_fault, "status_rd_fault not set by a stray beat");
    end
    waited = 0;
    while (!u_tick.done()) begin
      if (waited > ticks * (case_latency + period_extra + 10) + 500)
        $fatal(1, "tb_top: tick schedule did not finish");
      waited = waited + 1;
      @(posedge clk);
    end
    wait_drained();
    stop_engine();
    check(status_rd_fault, "status_rd_fault not held in IDLE");
    check(u_sb.bad_results == 0, "a frame went bad around stray beats");
    u_sb.final_check();
    // a stray beat in IDLE, then enable clears the flag
    enable <= 1'b0;
    cycles(20);
    u_mem.stray_pending = 2;
    sent = sent + 2;
    cycles(40);
    check(u_mem.stray_pending == 0, "stray beats not taken in IDLE");
    check(status_rd_fault, "status_rd_fault not set by a stray beat in IDLE");
    enable_on();
    cycles(10);
    check(!status_rd_fault, "status_rd_fault not cleared on leaving IDLE");
    wait_ready();
    run_ticks(4, rand_range(300, 400));
    stop_engine();
    check(!status_rd_fault, "status_rd_fault set without a stray beat");
    check(u_mem.strays_sent == sent, $sformatf(
          "%0d stray beats sent, %0d placed", u_mem.strays_sent, sent));
    check_slots();
  endtask

  // A drain stalled on W (and its B delayed) past the tick that gives its bank to frame n + 2:
  // late, status_wr_err set; each sample written is frame n's or frame n + 2's; the queued drain
  // behind it still lands and nothing is dropped.
  task automatic scen_late_drain();
    u_mem.clear_injections();
    u_mem.w_stall_burst = 2;
    u_mem.w_stall_tick = 4;
    u_mem.w_stall_ofs = 2;  // released before frame 4's first store (section 12: T + 36)
    u_mem.b_delay_burst = 2;
    u_mem.b_delay_cycles = 60;
    u_sb.late_prefix = 1'b1;
    enable_on();
    wait_ready();
    run_ticks(ticks, rand_range(300, 400));
    stop_engine();
    u_mem.clear_injections();
    u_sb.late_prefix = 1'b0;
    check(u_mem.w_stall_cycles > 0, "the W stall did not happen");
    check(u_sb.late_drains == 1 && u_sb.dropped_drains == 0, $sformatf(
          "%0d late and %0d dropped drains, expected 1 and 0", u_sb.late_drains, u_sb.dropped_drains
          ));
    check(u_sb.late_new_halves == 0 && u_sb.late_prefix_max == 16,
          "the late drain wrote samples of the later frame");
    check(status_wr_err, "status_wr_err not set by the late drain");
    check(u_sb.bad_results == 0, "a frame went bad around the late drain");
    check_slots();
  endtask

  // A drain stalled on W through the whole of frame n + 2: late at its tick, and frame n + 2's
  // request finds one drain active and one queued and is dropped. The stalled drain writes its
  // beats read before the stall (frame n) and then frame n + 2's; frame n + 2's own slot keeps
  // what it held. The tick after is missing so that the queue drains before the next frame.
  task automatic scen_drain_queue();
    u_mem.clear_injections();
    u_mem.w_stall_burst = 2;
    u_mem.w_stall_tick = 4;
    u_mem.w_stall_ofs = case_latency + 100;
    u_mem.b_delay_burst = 2;
    u_mem.b_delay_cycles = 40;
    u_sb.late_prefix = 1'b1;
    u_tick.clear_mods();
    u_tick.missing[5] = 1'b1;
    enable_on();
    wait_ready();
    run_ticks(ticks, rand_range(300, 400));
    stop_engine();
    u_mem.clear_injections();
    u_tick.clear_mods();
    u_sb.late_prefix = 1'b0;
    check(u_mem.w_stall_cycles > case_latency, "the W stall did not span the later frame");
    check(u_sb.late_drains == 1 && u_sb.dropped_drains == 1, $sformatf(
          "%0d late and %0d dropped drains, expected 1 and 1", u_sb.late_drains, u_sb.dropped_drains
          ));
    check(u_sb.late_new_halves > 0, "the stalled drain wrote nothing of the later frame");
    check(status_wr_err, "status_wr_err not set by the late and dropped drains");
    check(u_sb.spectra == u_imon.interval_count - 1, $sformatf(
          "%0d spectra written for %0d frames, one dropped", u_sb.spectra, u_imon.interval_count));
    check(u_sb.bad_results == 0, "a frame went bad around the drain queue");
    check_slots();
  endtask

  // A tick in the first ARMED cycle T (status_ready first 1, frame_tick low in T-1) under the
  // slowest slave the read budget covers (16 cycles before the first beat, 8 waits before each
  // beat, ARREADY at once). Specification section 9: frame 0 is bad, and its fetch, closed in
  // its start cycle, issues no AR (6.8); the frame-1 AR follows at once (by T+4) and its last
  // beat lands inside T+256: frame 1 and every later frame good, interval L throughout.
  task automatic scen_arm_tick();
    integer waited;
    integer width;
    if (ticks < 2 * case_channels + 1) $fatal(1, "tb_top: dct_arm_tick needs 2 C + 1 ticks");
    if (u_mem.first_lat_min != 16 || u_mem.first_lat_max != 16 || u_mem.beat_wait_min != 8 ||
        u_mem.beat_wait_max != 8 || u_mem.ar_ready_pct != 100)
      $fatal(1, "tb_top: dct_arm_tick needs +lat_min/max=16 +wait_min/max=8 +ready_pct=100");
    // fetch 0 is cancelled: fetch and result numbers start at frame 1
    u_sensor.fetch_first = 1;
    u_sb.fetch_first = 1;
    arm_t = -1;
    arm_ar1 = -1;
    arm_watch = 1'b1;
    enable_on();
    waited = 0;
    @(negedge clk);
    while (!status_ready) begin
      if (status_err_code != USP_ERR_NONE)
        $fatal(1, "tb_top: load failed, code %0d index %0d", status_err_code, status_err_index);
      if (waited > 400000) $fatal(1, "tb_top: engine not ready after %0d cycles", waited);
      check(!frame_tick, "frame_tick high before the engine armed");
      waited = waited + 1;
      @(negedge clk);
    end
    // the next posedge samples status_ready 1 for the first time: cycle T
    arm_t = tb_cycle;
    tick_force = 1'b1;
    width = rand_range(1, u_tick.width_max);
    repeat (width) @(negedge clk);
    tick_force = 1'b0;
    check(u_mem.load_next_addr == prog_base + 4 * img_words, "image not read to its end");
    // frame 1 from T+L exactly (a tick in T+L is accepted), then periods L .. L+period_extra
    run_ticks(ticks - 1, arm_t + case_latency - tb_cycle);
    stop_engine();
    arm_watch = 1'b0;
    u_sensor.fetch_first = 0;
    u_sb.fetch_first = 0;
    $display("tb_top: T %0d; frame-1 AR in T+%0d, its last beat in T+%0d (budget T+%0d)", arm_t,
             arm_ar1 - arm_t, u_sb.f_last[1] - arm_t, USP_READ_BUDGET);
    check(u_sb.tick_n >= 1 && u_sb.tick_at[0] == arm_t, "the tick in T was not accepted");
    check(arm_ar1 > arm_t && arm_ar1 <= arm_t + 4, "frame-1 AR not within T+1 .. T+4");
    check(u_sb.fetch_done_n == ticks + 1, $sformatf(
          "%0d frame reads for %0d ticks and the prefetch after the last",
          u_sb.fetch_done_n - 1,
          ticks
          ));
    check(u_sb.f_last[1] <= arm_t + USP_READ_BUDGET && !u_sb.f_err[1], $sformatf(
          "frame-1 read ends in T+%0d, budget T+%0d", u_sb.f_last[1] - arm_t, USP_READ_BUDGET));
    check(
        u_imon.interval_count == ticks && u_imon.dropped == 0, $sformatf(
        "%0d frames ran, %0d dropped, %0d ticks sent", u_imon.interval_count, u_imon.dropped, ticks
        ));
    check(u_imon.int_min == case_latency && u_imon.int_max == case_latency, $sformatf(
          "interval %0d .. %0d, L %0d", u_imon.int_min, u_imon.int_max, case_latency));
    // result 0 is checked bad and zero by the scoreboard; every other frame must be good
    check(u_sb.bad_results == 1 && u_sb.good_results == ticks - 1, $sformatf(
          "%0d bad and %0d good frames, expected frame 0 bad and %0d good",
          u_sb.bad_results,
          u_sb.good_results,
          ticks - 1
          ));
    check(u_sb.spectra == ticks, "not every frame's spectrum written");
  endtask

  // ------------------------------------------------------------ main
  initial begin
    // Random power-up state: flops behind the reset synchronizer see no reset edge when the
    // synchronizer powers up low, so they reset at the first clock edge; the bound checkers
    // sample that edge before it and start after it.
`ifdef USP_TB_SVA
    $assertoff(0, tb_top.u_dut);
`endif
    tick_force = 1'b0;
    arm_watch = 1'b0;
    arm_t = -1;
    arm_ar1 = -1;
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    tb_cycle = 32'd0;
    enable = 1'b0;
    cfg_prog_base = 32'd0;
    cfg_in_base = 32'd0;
    cfg_out_base = 32'd0;
    cfg_frame_stride = 32'd0;
    cfg_channels = 4'd0;
    checks = 0;
    dump_fd = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", test_name)) test_name = "dct_main";
    if (!$value$plusargs("case=%s", case_dir)) case_dir = {"build/cases/", test_name};
`ifdef USP_TB_FULL
    mask_name = "full";
`else
    mask_name = "trimmed";
`endif
    max_cycles = arg_int("max_cycles", 3000000);
    ticks = arg_int("ticks", 16);
    period_extra = arg_int("period_extra", 40);
    if ($value$plusargs("dump=%s", dump_path)) begin
      dump_fd = $fopen(dump_path, "w");
      if (dump_fd == 0) $fatal(1, "tb_top: cannot write %s", dump_path);
      u_sb.dump_fd = dump_fd;
    end
    read_case();
    prog_base = arg_hex("prog_base", DEF_PROG_BASE);
    in_base = arg_hex("in_base", DEF_IN_BASE);
    out_base = arg_hex("out_base", DEF_OUT_BASE);
    stride = arg_hex("stride", 32'h40);
    u_tick.width_min = 1;
    u_tick.width_max = arg_int("width_max", 4);
    place_image();
    apply_cfg(case_channels);
    set_bus_timing();
`ifdef USP_TB_SVA
    // stray R beats are sent on purpose (also the rest of a burst after an early RLAST)
    u_dut.u_axi_chk.stray_ok = (test_name == "stray_beat" || test_name == "dct_rd_err");
    // stores meet a drain still open in the late-drain tests
    u_dut.u_top_inv_chk.late_drain_ok = (test_name == "late_drain" || test_name == "drain_queue");
`endif
    $display("tb_top: test %s, %s mask, seed %0d, prog 0x%08h in 0x%08h out 0x%08h stride 0x%0h",
             test_name, mask_name, seed, prog_base, in_base, out_base, stride);
    cycles(1);
    #1;
`ifdef USP_TB_SVA
    $asserton(0, tb_top.u_dut);
`endif
    check_outputs_zero();
    cycles(2);
    #2;
    rst_n = 1'b1;
    cycles(5);
    if (case_err_code != 0) scen_bad_image();
    else if (test_name == "dct_ticks") scen_ticks();
    else if (test_name == "dct_budget") scen_budget();
    else if (test_name == "dct_rd_err") scen_rd_err();
    else if (test_name == "dct_wr_err") scen_wr_err();
    else if (test_name == "dct_load_err") scen_load_err();
    else if (test_name == "dct_reset") scen_reset();
    else if (test_name == "dct_enable") scen_enable();
    else if (test_name == "dct_fir_reload") scen_reload();
    else if (test_name == "cfg_err") scen_cfg_err();
    else if (test_name == "rlast_enable") scen_rlast_enable();
    else if (test_name == "stray_beat") scen_stray_beat();
    else if (test_name == "late_drain") scen_late_drain();
    else if (test_name == "drain_queue") scen_drain_queue();
    else if (test_name == "dct_arm_tick") scen_arm_tick();
    else scen_frames();
    u_sb.final_check();
    finish_pass();
  end

endmodule

`ifdef USP_TB_SVA
`include "tb_top_sva.sv"
`endif
