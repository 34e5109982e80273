// System test: the engine (usp_top, trimmed build) runs its DCT or FIR program over the engine's
// AXI4 memory, sensor and tick models, and bea_top watches the engine's write channels through
// its tap; the engine side has its own reset, so that a test can reset it alone in operation.
// The bench records the bus handshakes the tap sees and every alarm output and register read;
// model/bea/bea_check.py judges them with the bea model and the engine model's spectra.
`timescale 1ns / 1ps
module tb_sys;
  `include "usp_defs.vh"

  localparam integer MAX_IMAGE = 16384;
  localparam logic [31:0] PROG_BASE = 32'h0000_3F34;
  localparam logic [31:0] IN_BASE = 32'h0001_0000;
  localparam logic [31:0] OUT_BASE = 32'h0002_0000;

  // ------------------------------------------------------------ clock, resets, cycle count
  // rst_n resets the alarm and its APB driver and bus recorder; eng_rst_n the engine side.
  logic clk;
  logic rst_n;
  logic eng_rst_n;
  logic [31:0] tb_cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) tb_cycle <= tb_cycle + 32'd1;

  // ------------------------------------------------------------ engine pins
  logic enable;
  logic frame_tick;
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

  // ------------------------------------------------------------ the engine
  usp_top u_eng (
      .clk             (clk),
      .rst_n           (eng_rst_n),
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

  // ------------------------------------------------------------ the engine's environment
  usp_axi_mem u_mem (
      .clk                (clk),
      .rst_n              (eng_rst_n),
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
      .rst_n            (eng_rst_n),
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
      .frame_tick(frame_tick)
  );

  usp_interval_mon u_imon (
      .clk           (clk),
      .rst_n         (eng_rst_n),
      .tb_cycle      (tb_cycle),
      .frame_tick    (frame_tick),
      .result_valid  (result_valid),
      .status_ready  (status_ready),
      .status_busy   (status_busy),
      .status_overrun(status_overrun),
      .acc_tick_valid(acc_tick_valid),
      .acc_tick_cycle(acc_tick_cycle)
  );

  bea_tb_wdog u_wdog (
      .clk     (clk),
      .tb_cycle(tb_cycle)
  );

  // ------------------------------------------------------------ the alarm on the tap
  logic        bea_in_ready;
  logic        PSEL;
  logic        PENABLE;
  logic        PWRITE;
  logic [11:0] PADDR;
  logic [31:0] PWDATA;
  logic [ 3:0] PSTRB;
  logic [ 2:0] PPROT;
  logic [31:0] PRDATA;
  logic        PREADY;
  logic        PSLVERR;
  logic [ 7:0] bea_warn;
  logic [ 7:0] bea_alarm;
  logic        bea_dec_valid;
  logic [ 2:0] bea_dec_chan;
  logic        bea_dec_bad;
  logic        bea_irq;

  bea_top u_bea (
      .clk          (clk),
      .rst_n        (rst_n),
      .bea_in_valid (1'b0),
      .bea_in_ready (bea_in_ready),
      .bea_in_bin   (16'd0),
      .bea_in_index (5'd0),
      .bea_in_chan  (3'd0),
      .bea_in_last  (1'b0),
      .bea_in_bad   (1'b0),
      .tap_awaddr   (m_axi_awaddr),
      .tap_awlen    (m_axi_awlen),
      .tap_awsize   (m_axi_awsize),
      .tap_awburst  (m_axi_awburst),
      .tap_awid     (m_axi_awid),
      .tap_awvalid  (m_axi_awvalid),
      .tap_awready  (m_axi_awready),
      .tap_wdata    (m_axi_wdata),
      .tap_wstrb    (m_axi_wstrb),
      .tap_wlast    (m_axi_wlast),
      .tap_wvalid   (m_axi_wvalid),
      .tap_wready   (m_axi_wready),
      .tap_bresp    (m_axi_bresp),
      .tap_bid      (m_axi_bid),
      .tap_bvalid   (m_axi_bvalid),
      .tap_bready   (m_axi_bready),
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

  // On the alarm's reset: it records what the tap sees, and only the alarm's reset clears the
  // tap's held-AWVALID flop.
  bea_tb_axmon u_axmon (
      .clk     (clk),
      .rst_n   (rst_n),
      .tb_cycle(tb_cycle),
      .rec_fd  (rec_fd),
      .awaddr  (m_axi_awaddr),
      .awlen   (m_axi_awlen),
      .awsize  (m_axi_awsize),
      .awburst (m_axi_awburst),
      .awid    (m_axi_awid),
      .awvalid (m_axi_awvalid),
      .awready (m_axi_awready),
      .wdata   (m_axi_wdata),
      .wstrb   (m_axi_wstrb),
      .wlast   (m_axi_wlast),
      .wvalid  (m_axi_wvalid),
      .wready  (m_axi_wready),
      .bresp   (m_axi_bresp),
      .bid     (m_axi_bid),
      .bvalid  (m_axi_bvalid),
      .bready  (m_axi_bready)
  );

  // ------------------------------------------------------------ test parameters
  logic [31:0] rec_fd;
  string test_name;
  string case_dir;
  string rec_path;
  string case_program;
  integer seed;
  integer case_channels;
  integer case_frames;
  integer case_latency;
  integer img_words;
  integer ticks;
  integer checks;
  logic [31:0] stride;
  integer eng_rst_drain;  // engine-side reset after W beat eng_rst_beat of this drain (1 = first)
  integer eng_rst_beat;
  integer eng_lost;  // frames whose spectrum write the engine-side reset cut or dropped
  logic [31:0] hex_buf[0:MAX_IMAGE-1];

  function automatic integer rand_range(input integer lo, input integer hi);
    if (hi <= lo) rand_range = lo;
    else rand_range = lo + ($urandom % (hi - lo + 1));
  endfunction

  function automatic integer arg_int(input string name, input integer def);
    integer value;
    if (!$value$plusargs({name, "=%d"}, value)) value = def;
    arg_int = value;
  endfunction

  task automatic check(input logic ok, input string what);
    if (!ok) $fatal(1, "tb_sys: %s", what);
    checks = checks + 1;
  endtask

  task automatic cycles(input integer count);
    repeat (count) @(posedge clk);
  endtask

  // ------------------------------------------------------------ case files
  task automatic read_hex(input string path, output integer count);
    integer fd;
    integer status;
    logic [31:0] word;
    count = 0;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "tb_sys: cannot open %s", path);
    while (!$feof(
        fd
    )) begin
      status = $fscanf(fd, "%h\n", word);
      if (status == 1) begin
        if (count >= MAX_IMAGE) $fatal(1, "tb_sys: %s too long", path);
        hex_buf[count] = word;
        count = count + 1;
      end else if (status != -1) begin
        $fatal(1, "tb_sys: bad line in %s", path);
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
    if (fd == 0) $fatal(1, "tb_sys: cannot open %s/case.txt", case_dir);
    case_channels = -1;
    case_frames   = -1;
    case_latency  = -1;
    case_program  = "";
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
      end
    end
    $fclose(fd);
    if (case_channels < 1 || case_channels > 8 || case_frames < 1 || case_latency <= 0 ||
        case_program == "")
      $fatal(1, "tb_sys: incomplete %s/case.txt", case_dir);
    read_hex({case_dir, "/image.hex"}, img_words);
    u_mem.fill_pattern(seed);
    for (i = 0; i < img_words; i = i + 1) u_mem.mem[{2'b00, PROG_BASE[31:2]}+i] = hex_buf[i];
    u_mem.img_lo = PROG_BASE;
    u_mem.img_hi = PROG_BASE + 4 * img_words;
    u_sensor.img_lo = PROG_BASE;
    u_sensor.img_hi = PROG_BASE + 4 * img_words;
    read_hex({case_dir, "/frames.hex"}, count);
    if (count != case_channels * case_frames * 16)
      $fatal(1, "tb_sys: frames.hex has %0d words", count);
    for (i = 0; i < count; i = i + 1) u_sensor.frame_words[i] = hex_buf[i];
  endtask

  // ------------------------------------------------------------ bus record (what the tap sees)
  // The tap's bus events are recorded by u_axmon; the engine's spectrum writes (from the memory
  // model) and the alarm's outputs here. Outputs: the values after the previous edge.
  logic [17:0] out_prev;
  integer decisions;
  integer spectra_written;
  always @(posedge clk) begin : record
    logic [17:0] now;
    integer i;
    now = {bea_warn, bea_alarm, bea_irq, bea_in_ready};
    if (rec_fd != 0 && tb_cycle != 0) begin
      if (^now === 1'bx || bea_dec_valid === 1'bx)
        $fatal(1, "tb_sys: alarm output unknown at edge %0d", tb_cycle - 1);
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
      if (wr_burst_done) begin
        $fwrite(rec_fd, "EW %0d %08h", tb_cycle, wr_burst_addr);
        for (i = 0; i < 16; i = i + 1) $fwrite(rec_fd, " %08h", wr_burst_data[32*i+:32]);
        $fwrite(rec_fd, "\n");
        spectra_written = spectra_written + 1;
      end
    end
    out_prev <= now;
  end

  // ------------------------------------------------------------ alarm settings
  // cfg.txt (model/bea/bea_sys_cases.py): "W addr data strb" APB writes, "A addr" registers
  // to read while frames run, "E n" write error on spectrum write n (1 SLVERR, 2 DECERR).
  logic [31:0] read_set[0:255];
  integer read_count;
  integer wr_errs;

  task automatic play_cfg(input string path);
    integer fd;
    integer n;
    string line;
    string op;
    logic [31:0] addr;
    logic [31:0] data;
    integer strb;
    integer kind;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "tb_sys: cannot open %s", path);
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() < 2 || line.substr(0, 0) == "#") continue;
      n = $sscanf(line, "%s", op);
      if (op == "W") begin
        n = $sscanf(line, "W %h %h %h", addr, data, strb);
        if (n != 3) $fatal(1, "tb_sys: bad line %s", line);
        u_apb.write(addr[11:0], data, strb[3:0]);
      end else if (op == "A") begin
        n = $sscanf(line, "A %h", addr);
        read_set[read_count] = addr;
        read_count = read_count + 1;
      end else if (op == "E") begin
        n = $sscanf(line, "E %d %d", strb, kind);
        if (n != 2) $fatal(1, "tb_sys: bad line %s", line);
        u_mem.write_err_kind[strb] = kind;
        wr_errs = wr_errs + 1;
      end else if (op != "END") begin
        $fatal(1, "tb_sys: unknown operation %s", op);
      end
    end
    $fclose(fd);
  endtask

  task automatic start_ticks();
    u_tick.period_min = case_latency;
    u_tick.period_max = case_latency + arg_int("period_extra", 40);
    u_tick.start(tb_cycle + rand_range(300, 400), ticks);
  endtask

  // Register reads while the engine runs, one at a time, until the tick schedule is done.
  task automatic run_frames();
    integer waited;
    logic [31:0] data;
    logic err;
    waited = 0;
    while (!u_tick.done()) begin
      if (read_count > 0 && ($urandom % 100) < 10)
        u_apb.read(read_set[$urandom%read_count][11:0], data, err);
      else @(posedge clk);
      waited = waited + 1;
      if (waited > ticks * (case_latency + 100) + 1000) $fatal(1, "tb_sys: ticks did not finish");
    end
  endtask

  // Engine run: the sensor fills its slots, then enable; the engine loads its program and arms.
  task automatic start_engine();
    integer waited;
    u_sensor.restart();
    @(posedge clk);
    while (u_sensor.busy()) @(posedge clk);
    u_mem.restart();
    u_imon.restart();
    enable <= 1'b1;
    waited = 0;
    while (!status_ready) begin
      if (status_err_code != 0) $fatal(1, "tb_sys: engine load failed, code %0d", status_err_code);
      if (waited > 400000) $fatal(1, "tb_sys: engine not ready");
      waited = waited + 1;
      @(posedge clk);
    end
  endtask

  // Engine-side reset in operation: right after the handshake edge of W beat eng_rst_beat of
  // drain eng_rst_drain (as the bus recorder counts them), the engine, its memory, sensor and
  // interval monitor are reset between edges, with enable low and the ticks stopped, for 2 to 9
  // edges; the alarm is not reset. The engine drops its AXI valids (engine specification,
  // section 9), so that drain never gets its remaining W beats nor its B.
  task automatic cut_engine();
    integer hold;
    while (!(u_axmon.opens == eng_rst_drain &&
             u_axmon.w_beats == 16 * (eng_rst_drain - 1) + eng_rst_beat)) begin
      if (u_tick.done() || u_axmon.opens > eng_rst_drain)
        $fatal(1, "tb_sys: W beat %0d of drain %0d not seen", eng_rst_beat, eng_rst_drain);
      @(posedge clk);
      #1;
    end
    check(u_mem.w_count == eng_rst_beat && !u_mem.w_done, "memory not inside the drain to cut");
    #2;
`ifdef BEA_TB_SVA
    // the engine drops WVALID before WREADY: the tap checker's bus rules do not hold here
    tb_sys.u_bea.u_axitap.u_tap_chk.bus_rules = 1'b0;
`endif
    eng_rst_n = 1'b0;
    enable = 1'b0;
    u_tick.stop();
    eng_lost = u_imon.interval_count - spectra_written;
    $fdisplay(rec_fd, "XE %0d", tb_cycle - 1);
    hold = rand_range(2, 9);
    repeat (hold) begin
      @(posedge clk);
      #1;
      check({m_axi_arvalid, m_axi_rready, m_axi_awvalid, m_axi_wvalid, m_axi_bready} == 5'd0,
            "engine AXI valid or ready high in reset");
    end
    #2;
    eng_rst_n = 1'b1;
    $fdisplay(rec_fd, "YE %0d", tb_cycle);
    repeat (2) @(posedge clk);
`ifdef BEA_TB_SVA
    tb_sys.u_bea.u_axitap.u_tap_chk.bus_rules = 1'b1;
`endif
    check(eng_lost >= 1, "the engine-side reset cut no spectrum write");
  endtask

  // ------------------------------------------------------------ main
  initial begin
    string  cfg_path;
    integer waited;
`ifdef BEA_TB_SVA
    $assertoff(0, tb_sys.u_bea);
`endif
    rst_n = 1'b1;
    eng_rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    eng_rst_n = 1'b0;
    tb_cycle = 32'd0;
    enable = 1'b0;
    checks = 0;
    decisions = 0;
    spectra_written = 0;
    eng_lost = 0;
    read_count = 0;
    wr_errs = 0;
    out_prev = 18'd0;
    cfg_prog_base = PROG_BASE;
    cfg_in_base = IN_BASE;
    cfg_out_base = OUT_BASE;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", test_name)) test_name = "sys";
    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "tb_sys: +case=DIR missing");
    if (!$value$plusargs("cfg=%s", cfg_path)) $fatal(1, "tb_sys: +cfg=FILE missing");
    if (!$value$plusargs("record=%s", rec_path)) $fatal(1, "tb_sys: +record=FILE missing");
    ticks = arg_int("ticks", 24);
    stride = arg_int("stride", 64);
    eng_rst_drain = arg_int("eng_rst_drain", 0);
    eng_rst_beat = arg_int("eng_rst_beat", 5);
    if (eng_rst_drain < 0 || eng_rst_drain > ticks || eng_rst_beat < 1 || eng_rst_beat > 15)
      $fatal(1, "tb_sys: reset point drain %0d beat %0d", eng_rst_drain, eng_rst_beat);
    rec_fd = $fopen(rec_path, "w");
    if (rec_fd == 0) $fatal(1, "tb_sys: cannot write %s", rec_path);
    read_case();
    cfg_frame_stride = stride;
    cfg_channels = case_channels[3:0];
    u_sensor.in_base = IN_BASE;
    u_sensor.stride = stride;
    u_sensor.channels = case_channels;
    u_sensor.frames = case_frames;
    u_imon.latency = case_latency;
    u_mem.first_lat_min = 0;
    u_mem.first_lat_max = arg_int("lat_max", 16);
    u_mem.beat_wait_min = 0;
    u_mem.beat_wait_max = arg_int("wait_max", 4);
    u_mem.ar_ready_pct = arg_int("ready_pct", 60);
    u_mem.aw_ready_pct = arg_int("ready_pct", 60);
    u_mem.w_ready_pct = arg_int("ready_pct", 60);
    u_mem.b_lat_min = 0;
    u_mem.b_lat_max = arg_int("b_lat_max", 12);
    $fdisplay(rec_fd, "X 0");
    @(posedge clk);
    #1;
`ifdef BEA_TB_SVA
    $asserton(0, tb_sys.u_bea);
`endif
    repeat (2) @(posedge clk);
    #2;
    rst_n = 1'b1;
    eng_rst_n = 1'b1;
    repeat (3) @(posedge clk);
    $fdisplay(rec_fd, "Y %0d", tb_cycle);
    // the alarm first: its tap follows the engine's spectrum slots
    play_cfg(cfg_path);
    start_engine();
    start_ticks();
    if (eng_rst_drain > 0) begin
      // reset the engine side inside a drain, then a new run: the engine loads its program
      // again and starts over at frame 0 of channel 0 while the alarm keeps its state
      fork
        run_frames();
        cut_engine();
      join
      start_engine();
      start_ticks();
    end
    run_frames();
    // enable low: the engine finishes and writes its last spectrum
    enable <= 1'b0;
    waited = 0;
    repeat (2) @(posedge clk);
    while (status_busy || status_ready || !u_mem.idle()) begin
      if (waited > 20000) $fatal(1, "tb_sys: engine not idle after enable fell");
      waited = waited + 1;
      @(posedge clk);
    end
    repeat (40) @(posedge clk);
    check(status_wr_err == (wr_errs != 0), "status_wr_err does not follow the write errors");
    // a frame whose drain the engine-side reset cut has its result but no spectrum written
    check(spectra_written == u_imon.interval_count - eng_lost, $sformatf(
          "%0d spectra for %0d frames, %0d cut", spectra_written, u_imon.interval_count, eng_lost));
    $fdisplay(rec_fd, "E %0d", tb_cycle);
    $fclose(rec_fd);
    rec_fd = 0;
    $display(
        "tb_sys: %s, %0d frames (interval %0d..%0d, L %0d), %0d spectra, %0d cut, %0d decisions",
        case_program, u_imon.interval_count, u_imon.int_min, u_imon.int_max, case_latency,
        spectra_written, eng_lost, decisions);
    $display("SIM DONE checks=%0d", checks + u_mem.checks + u_imon.checks + u_apb.checks);
    $finish;
  end
endmodule
