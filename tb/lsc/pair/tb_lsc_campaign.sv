// Fault-injection campaign of the engine pair: runs of a shipped program (case files of the
// reference model), each from reset, with at most one single-bit flip written from the bench
// into a state register of the main or the shadow engine at a random cycle. The bench compares
// every output of the two engines at full width (main delayed by DELAY against shadow) and
// classifies each flip: detected (comparator error, with its latency), masked (no output ever
// differed) or undetected. +flips=N +first=M +seed=S +case=DIR; one line per flip and a summary.
`timescale 1ns / 1ps
module tb_lsc_campaign #(
    parameter integer DELAY = 2
);
  `include "lsc_defs.vh"
  `include "lsc_tb_pair_hier.svh"
  `define LSC_MAIN tb_lsc_campaign.u_pair.u_main
  `define LSC_SHADOW tb_lsc_campaign.u_pair.u_shadow

  localparam integer MAX_IMAGE = 16384;
  localparam integer MAX_FRAME_WORDS = 8 * 64 * 16;
  localparam integer OUT_W = 181;
  localparam integer NUM_TARGETS = 68;
  localparam integer NUM_CLASSES = 5;
  localparam integer MAX_LAT = 64;
  localparam logic [31:0] PROG_BASE = 32'h0000_3F34;
  localparam logic [31:0] IN_BASE = 32'h0001_0000;
  localparam logic [31:0] OUT_BASE = 32'h0002_0000;
  localparam logic [31:0] STRIDE = 32'h0000_0040;

  // ------------------------------------------------------------ clock and pins
  logic   clk;
  logic   rst_n;
  integer rel_cycle;  // cycles since the reset release of the current run

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic enable;
  logic frame_tick;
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
  logic [31:0] cfg_prog_base;
  logic [31:0] cfg_in_base;
  logic [31:0] cfg_out_base;
  logic [31:0] cfg_frame_stride;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic lsc_err_p;
  logic lsc_err_n;
  logic lsc_fatal;
  logic lsc_irq;
  logic lsc_detect;  // what the comparator shows: fatal, or the pair not (0, 1)

  assign cfg_prog_base = PROG_BASE;
  assign cfg_in_base = IN_BASE;
  assign cfg_out_base = OUT_BASE;
  assign cfg_frame_stride = STRIDE;
  assign lsc_detect = lsc_fatal || lsc_err_p || !lsc_err_n;

  lsc_usp_pair #(
      .DELAY(DELAY)
  ) u_pair (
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
      .m_axi_bready    (m_axi_bready),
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
      .lsc_err_p       (lsc_err_p),
      .lsc_err_n       (lsc_err_n),
      .lsc_fatal       (lsc_fatal),
      .lsc_irq         (lsc_irq)
  );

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

  lsc_tb_mem u_mem (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready)
  );

  // ------------------------------------------------------------ bench-side comparison
  // Every output pin of each engine, in usp_top's port order.
  wire [OUT_W-1:0] main_out = `LSC_ENGINE_OUT(`LSC_MAIN);
  wire [OUT_W-1:0] shadow_out = `LSC_ENGINE_OUT(`LSC_SHADOW);
  logic [OUT_W-1:0] main_hist[0:4];
  logic [OUT_W-1:0] main_late;
  integer first_diff;  // rel_cycle of the first differing compare, -1 if none
  integer diff_cycles;
  integer fatal_at;  // rel_cycle at which the comparator's detection output rose, -1 if none
  logic watch_on;

  assign main_late = (DELAY == 0) ? main_out : main_hist[(DELAY==0)?0 : DELAY-1];

  always @(posedge clk) begin
    integer k;
    main_hist[0] <= main_out;
    for (k = 1; k < 5; k = k + 1) main_hist[k] <= main_hist[k-1];
    if (watch_on) begin
      if (main_late !== shadow_out) begin
        if (first_diff < 0) first_diff <= rel_cycle;
        diff_cycles <= diff_cycles + 1;
      end
      if (lsc_detect && fatal_at < 0) fatal_at <= rel_cycle;
    end
  end

  always @(posedge clk) rel_cycle <= rel_cycle + 1;

  // ------------------------------------------------------------ flips
  // Width, class and read-back of a target, and the flip itself, from the target list.
  function automatic integer target_width(input integer idx);
    target_width = 0;
    case (idx)
      `define LSC_TARGET(IDX, CLS, PATH) IDX: target_width = $bits(`LSC_MAIN.PATH);
      `define LSC_TARGET1(IDX, CLS, PATH) IDX: target_width = 1;
      `include "lsc_flip_targets.svh"
      `undef LSC_TARGET
      `undef LSC_TARGET1
      default: target_width = 0;
    endcase
  endfunction

  function automatic integer target_class(input integer idx);
    target_class = -1;
    case (idx)
      `define LSC_TARGET(IDX, CLS, PATH) IDX: target_class = CLS;
      `define LSC_TARGET1(IDX, CLS, PATH) IDX: target_class = CLS;
      `include "lsc_flip_targets.svh"
      `undef LSC_TARGET
      `undef LSC_TARGET1
      default: target_class = -1;
    endcase
  endfunction

  function automatic logic [511:0] target_value(input integer side, input integer idx);
    target_value = '0;
    case (idx)
      `define LSC_TARGET(IDX, CLS,
                         PATH) IDX: \
      target_value = (side == 0) ? 512'($unsigned(`LSC_MAIN.PATH)) : 512'($unsigned(`LSC_SHADOW.PATH));
      `define LSC_TARGET1(IDX, CLS,
                          PATH) IDX: \
      target_value = (side == 0) ? 512'($unsigned(`LSC_MAIN.PATH)) : 512'($unsigned(`LSC_SHADOW.PATH));
      `include "lsc_flip_targets.svh"
      `undef LSC_TARGET
      `undef LSC_TARGET1
      default: target_value = '0;
    endcase
  endfunction

  task automatic flip_bit(input integer side, input integer idx, input integer bit_idx);
    case (idx)
      `define LSC_TARGET(IDX, CLS, PATH) IDX: \
      if (side == 0) `LSC_MAIN.PATH[bit_idx] = ~`LSC_MAIN.PATH[bit_idx]; \
      else `LSC_SHADOW.PATH[bit_idx] = ~`LSC_SHADOW.PATH[bit_idx];
      `define LSC_TARGET1(IDX, CLS, PATH) IDX: \
      if (side == 0) `LSC_MAIN.PATH = ~`LSC_MAIN.PATH; \
      else `LSC_SHADOW.PATH = ~`LSC_SHADOW.PATH;
      `include "lsc_flip_targets.svh"
      `undef LSC_TARGET
      `undef LSC_TARGET1
      default: $fatal(1, "tb_lsc_campaign: no target %0d", idx);
    endcase
  endtask

  string target_names[0:NUM_TARGETS-1];
  initial begin
    `define LSC_TARGET(IDX, CLS, PATH) target_names[IDX] = `"PATH`";
    `define LSC_TARGET1(IDX, CLS, PATH) target_names[IDX] = `"PATH`";
    `include "lsc_flip_targets.svh"
    `undef LSC_TARGET
    `undef LSC_TARGET1
  end

  // ------------------------------------------------------------ run parameters
  string case_dir;
  integer case_channels;
  integer case_frames;
  integer case_latency;
  integer img_words;
  logic [31:0] img[0:MAX_IMAGE-1];
  logic [31:0] frame_words[0:MAX_FRAME_WORDS-1];
  integer seed;
  integer flips;
  integer first_flip;
  integer frames_per_run;
  integer period;
  integer enable_at;
  integer first_tick;
  integer stop_at;
  integer end_at;
  integer max_cycles;
  integer total_cycles;
  logic [31:0] rng_q;

  // counts
  integer n_detected;
  integer n_masked;
  integer n_undetected;
  integer n_spurious;
  integer n_latent;
  integer n_side[0:1];
  integer n_class[0:NUM_CLASSES-1];
  integer n_class_det[0:NUM_CLASSES-1];
  integer lat_hist[0:1][0:MAX_LAT];  // per flipped side: edges from its first differing output
  integer n_side_det[0:1];
  integer n_late;  // detections not at the specification's edge
  integer lat_min;
  integer lat_max;
  // targets equal in both engines at the end of the golden run (reset control state); a masked
  // flip that leaves one of them different is counted as latent
  logic golden_equal[0:NUM_TARGETS-1];

  function automatic integer arg_int(input string name, input integer def);
    integer value;
    if (!$value$plusargs({name, "=%d"}, value)) value = def;
    arg_int = value;
  endfunction

  // xorshift32: the flip draws do not depend on the simulator's generator
  function automatic integer draw(input integer span);
    rng_q = rng_q ^ (rng_q << 13);
    rng_q = rng_q ^ (rng_q >> 17);
    rng_q = rng_q ^ (rng_q << 5);
    draw  = (span <= 0) ? 0 : int'(rng_q % span);
  endfunction

  task automatic read_hex(input string path, output integer count, input integer limit,
                          input integer is_image);
    integer fd;
    integer status;
    logic [31:0] word;
    count = 0;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "tb_lsc_campaign: cannot open %s", path);
    while (!$feof(
        fd
    )) begin
      status = $fscanf(fd, "%h\n", word);
      if (status == 1) begin
        if (count >= limit) $fatal(1, "tb_lsc_campaign: %s too long", path);
        if (is_image != 0) img[count] = word;
        else frame_words[count] = word;
        count = count + 1;
      end else if (status != -1) begin
        $fatal(1, "tb_lsc_campaign: bad line in %s", path);
      end
    end
    $fclose(fd);
  endtask

  task automatic read_case();
    integer fd;
    integer status;
    integer value;
    integer count;
    string  key;
    string  text;
    fd = $fopen({case_dir, "/case.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_lsc_campaign: cannot open %s/case.txt", case_dir);
    case_channels = -1;
    case_frames   = -1;
    case_latency  = -1;
    while (!$feof(
        fd
    )) begin
      status = $fscanf(fd, "%s %s\n", key, text);
      if (status == 2) begin
        void'($sscanf(text, "%d", value));
        if (key == "channels") case_channels = value;
        else if (key == "frames") case_frames = value;
        else if (key == "L") case_latency = value;
        else if (key == "err_code.trimmed" && value != 0)
          $fatal(1, "tb_lsc_campaign: %s does not load on the trimmed build", case_dir);
      end
    end
    $fclose(fd);
    if (case_channels < 1 || case_channels > 8 || case_frames < 1 || case_latency < 1)
      $fatal(1, "tb_lsc_campaign: incomplete %s/case.txt", case_dir);
    read_hex({case_dir, "/image.hex"}, img_words, MAX_IMAGE, 1);
    read_hex({case_dir, "/frames.hex"}, count, MAX_FRAME_WORDS, 0);
    if (count != case_channels * case_frames * 16)
      $fatal(1, "tb_lsc_campaign: frames.hex has %0d words", count);
  endtask

  // Memory of run r: the image, and frame r mod F of every channel in its input slot.
  task automatic place_memory(input integer run);
    integer i;
    integer ch;
    for (i = 0; i < (1 << 16); i = i + 1) u_mem.mem[i] = 32'hA5A5_0000 ^ i;
    for (i = 0; i < img_words; i = i + 1) u_mem.mem[PROG_BASE[17:2]+i] = img[i];
    for (ch = 0; ch < case_channels; ch = ch + 1)
      for (i = 0; i < 16; i = i + 1)
        u_mem.mem[IN_BASE[17:2]+ch*STRIDE[17:2]+i] =
            frame_words[(ch * case_frames + run % case_frames) * 16 + i];
  endtask

  task automatic cycles(input integer count);
    repeat (count) @(posedge clk);
  endtask

  // ------------------------------------------------------------ one run
  // From reset: enable at enable_at, ticks every period from first_tick, enable low at stop_at,
  // end at end_at; the flip (when flip_side >= 0) at flip_cycle, between clock edges.
  task automatic run_once(input integer run, input integer flip_side, input integer flip_idx,
                          input integer flip_bit_idx, input integer flip_cycle,
                          output integer ready_at);
    integer tick_n;
    logic apb_err;
    logic [511:0] val_pre;
    logic [511:0] val_post;
    place_memory(run);
    u_mem.restart(seed * 7919 + run);
    enable = 1'b0;
    frame_tick = 1'b0;
    watch_on = 1'b0;
    #3 rst_n = 1'b0;
    cycles(4);
    #2 rst_n = 1'b1;
    // comparison on before the engine starts
    while (!u_pair.u_lsc.rsync_rst_n) @(posedge clk);
    u_apb.write(LSC_A_CTRL, 32'd1, apb_err);
    if (apb_err) $fatal(1, "tb_lsc_campaign: CTRL write refused");
    first_diff = -1;
    diff_cycles = 0;
    fatal_at = -1;
    ready_at = -1;
    rel_cycle = 0;
    watch_on = 1'b1;
    tick_n = 0;
    while (rel_cycle < end_at) begin
      @(negedge clk);
      if (rel_cycle == flip_cycle && flip_side >= 0) begin
        val_pre = target_value(flip_side, flip_idx);
        flip_bit(flip_side, flip_idx, flip_bit_idx);
        val_post = target_value(flip_side, flip_idx);
        if ((val_pre ^ val_post) != (512'd1 << flip_bit_idx))
          $fatal(
              1,
              "tb_lsc_campaign: flip of %s bit %0d not applied",
              target_names[flip_idx],
              flip_bit_idx
          );
      end
      enable = (rel_cycle >= enable_at && rel_cycle < stop_at);
      frame_tick = (tick_n < frames_per_run) && (rel_cycle >= first_tick + tick_n * period) &&
          (rel_cycle < first_tick + tick_n * period + 2);
      if (frame_tick && rel_cycle == first_tick + tick_n * period + 1) tick_n = tick_n + 1;
      if (ready_at < 0 && `LSC_MAIN.status_ready) ready_at = rel_cycle;
    end
    @(posedge clk);
    total_cycles = total_cycles + rel_cycle;
    watch_on = 1'b0;
  endtask

  // Classifies the run just made and prints its line.
  task automatic classify(input integer flip_n, input integer side, input integer idx,
                          input integer bit_idx, input integer at);
    string  what;
    integer lat;
    integer cls;
    integer i;
    logic   residual;
    cls = target_class(idx);
    n_side[side] = n_side[side] + 1;
    n_class[cls] = n_class[cls] + 1;
    lat = -1;
    residual = 1'b0;
    for (i = 0; i < NUM_TARGETS; i = i + 1)
      if (golden_equal[i] && target_value(0, i) !== target_value(1, i)) residual = 1'b1;
    if (first_diff >= 0 && fatal_at >= 0) begin
      what = "detected";
      // The bench sees a differing sample at its sample edge s, one edge after the outputs
      // changed, and the error outputs one edge after they changed at s + LSC_DET_LAT. From
      // the flipped engine's first differing output: DELAY more for the main engine.
      lat  = fatal_at - first_diff + ((side == 0) ? DELAY : 0);
      if (fatal_at - first_diff != LSC_DET_LAT + 1) begin
        what   = "LATE";
        n_late = n_late + 1;
      end
      n_detected = n_detected + 1;
      n_side_det[side] = n_side_det[side] + 1;
      n_class_det[cls] = n_class_det[cls] + 1;
      lat_hist[side][(lat>MAX_LAT)?MAX_LAT : (lat<0?0 : lat)] += 1;
      if (lat < lat_min) lat_min = lat;
      if (lat > lat_max) lat_max = lat;
    end else if (first_diff < 0 && fatal_at < 0) begin
      what = residual ? "masked-latent" : "masked";
      n_masked = n_masked + 1;
      if (residual) n_latent = n_latent + 1;
    end else if (first_diff >= 0) begin
      what = "UNDETECTED";
      n_undetected = n_undetected + 1;
    end else begin
      what = "SPURIOUS";
      n_spurious = n_spurious + 1;
    end
    $display("FLIP %0d %s %s[%0d] class %0d at %0d: %s first_diff %0d fatal %0d latency %0d",
             flip_n, side == 0 ? "main" : "shadow", target_names[idx], bit_idx, cls, at, what,
             first_diff, fatal_at, lat);
  endtask

  // Random power-up state: checkers bound into the comparator (coverage build) start once its
  // reset has been applied.
  initial begin
    $assertoff(0, u_pair.u_lsc);
    #41 $asserton(0, u_pair.u_lsc);
  end

  // ------------------------------------------------------------ main
  initial begin
    integer f;
    integer side;
    integer cls;
    integer idx;
    integer bit_idx;
    integer at;
    integer ready_at;
    integer golden_ready;
    integer i;
    integer w;
    integer pick;
    integer class_w[0:NUM_CLASSES-1];
    rst_n = 1'b1;
    enable = 1'b0;
    frame_tick = 1'b0;
    watch_on = 1'b0;
    cfg_channels = 4'd0;
    rel_cycle = 0;
    total_cycles = 0;
    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "tb_lsc_campaign: +case= missing");
    seed = arg_int("seed", 1);
    flips = arg_int("flips", 100);
    first_flip = arg_int("first", 0);
    frames_per_run = arg_int("frames", 4);
    max_cycles = arg_int("max_cycles", 4000000);
    n_detected = 0;
    n_masked = 0;
    n_undetected = 0;
    n_spurious = 0;
    n_latent = 0;
    n_side[0] = 0;
    n_side[1] = 0;
    lat_min = 1 << 30;
    lat_max = -1;
    for (i = 0; i <= MAX_LAT; i = i + 1) begin
      lat_hist[0][i] = 0;
      lat_hist[1][i] = 0;
    end
    n_side_det[0] = 0;
    n_side_det[1] = 0;
    n_late = 0;
    for (i = 0; i < NUM_CLASSES; i = i + 1) begin
      n_class[i] = 0;
      n_class_det[i] = 0;
      class_w[i] = 0;
    end
    for (i = 0; i < NUM_TARGETS; i = i + 1) begin
      if (target_width(i) <= 0 || target_class(i) < 0)
        $fatal(1, "tb_lsc_campaign: target %0d not found", i);
      class_w[target_class(i)] += target_width(i);
    end
    read_case();
    cfg_channels = case_channels[3:0];
    // the golden run: no flip, no difference, no error; it fixes the tick schedule
    enable_at = 16;
    first_tick = 20000;
    period = case_latency + 40;
    stop_at = 3000;
    end_at = 3200;
    run_once(0, -1, 0, 0, 0, golden_ready);
    if (golden_ready < 0) $fatal(1, "tb_lsc_campaign: engine not ready in the golden run");
    first_tick = golden_ready + 40;
    stop_at = first_tick + frames_per_run * period + 400;
    end_at = stop_at + 200;
    run_once(0, -1, 0, 0, 0, ready_at);
    if (first_diff >= 0 || fatal_at >= 0)
      $fatal(
          1,
          "tb_lsc_campaign: golden run: first difference %0d, comparator error %0d",
          first_diff,
          fatal_at
      );
    for (i = 0; i < NUM_TARGETS; i = i + 1)
    golden_equal[i] = (target_value(0, i) === target_value(1, i));
    if (`LSC_MAIN.u_ctrl.ctrl_st_q != 3'd0 || u_mem.bursts_wr < frames_per_run)
      $fatal(1, "tb_lsc_campaign: golden run wrote %0d spectra", u_mem.bursts_wr);
    $display(
        "tb_lsc_campaign: %s, %0d channels, L %0d, DELAY %0d, ready at %0d, %0d frames, %0d cycles a run",
        case_dir, case_channels, case_latency, DELAY, golden_ready, frames_per_run, end_at);
    for (f = first_flip; f < first_flip + flips; f = f + 1) begin
      rng_q = 32'h2545_F491 ^ (seed * 32'd1_000_003) ^ (f * 32'd7919);
      for (i = 0; i < 4; i = i + 1) void'(draw(2));
      side = draw(2);
      cls  = draw(NUM_CLASSES);
      pick = draw(class_w[cls]);
      idx  = -1;
      for (i = 0; i < NUM_TARGETS; i = i + 1) begin
        if (idx < 0 && target_class(i) == cls) begin
          w = target_width(i);
          if (pick < w) idx = i;
          else pick = pick - w;
        end
      end
      bit_idx = draw(target_width(idx));
      // half in the load (enable to the first tick), half in the frames up to the start of
      // the last one, so that a flip has a frame after it to show in
      if (draw(2) == 0) at = enable_at + draw(first_tick - enable_at);
      else at = first_tick + draw((frames_per_run - 1) * period);
      run_once(f, side, idx, bit_idx, at, ready_at);
      classify(f, side, idx, bit_idx, at);
      if (total_cycles > max_cycles)
        $fatal(1, "tb_lsc_campaign: watchdog, %0d cycles", total_cycles);
    end
    $display("CAMPAIGN flips %0d detected %0d masked %0d undetected %0d spurious %0d latent %0d",
             flips, n_detected, n_masked, n_undetected, n_spurious, n_latent);
    $display("CAMPAIGN side main flips %0d detected %0d", n_side[0], n_side_det[0]);
    $display("CAMPAIGN side shadow flips %0d detected %0d", n_side[1], n_side_det[1]);
    for (i = 0; i < NUM_CLASSES; i = i + 1)
    $display("CAMPAIGN class %0d flips %0d detected %0d", i, n_class[i], n_class_det[i]);
    for (i = 0; i <= MAX_LAT; i = i + 1) begin
      if (lat_hist[0][i] != 0)
        $display("CAMPAIGN latency main-flip %0d count %0d", i, lat_hist[0][i]);
      if (lat_hist[1][i] != 0)
        $display("CAMPAIGN latency shadow-flip %0d count %0d", i, lat_hist[1][i]);
    end
    $display("CAMPAIGN cycles %0d, %0d detections off the specification's edge", total_cycles,
             n_late);
    if (n_undetected == 0 && n_spurious == 0 && n_late == 0 && n_detected + n_masked == flips)
      $display(
          "TEST PASSED: campaign %s flips %0d..%0d", case_dir, first_flip, first_flip + flips - 1
      );
    else
      $display(
          "tb_lsc_campaign: FAIL, %0d undetected, %0d spurious, %0d late",
          n_undetected,
          n_spurious,
          n_late
      );
    $finish;
  end

endmodule
