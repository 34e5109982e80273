// System test: the engine (usp_top, trimmed build) runs its DCT or FIR program over the engine's
// AXI4 memory, sensor and tick models, and bea_top watches the engine's write channels through
// its tap. The memory answers chosen spectrum writes with an error. The bench records the bus
// handshakes the tap sees and every alarm output and register read; model/bea/bea_check.py
// judges them against the bea model applied to the engine model's spectra (case expect.hex).
`timescale 1ns / 1ps
module tb_sys;
  `include "usp_defs.vh"

  localparam integer MAX_IMAGE = 16384;
  localparam logic [31:0] PROG_BASE = 32'h0000_3F34;
  localparam logic [31:0] IN_BASE = 32'h0001_0000;
  localparam logic [31:0] OUT_BASE = 32'h0002_0000;

  // ------------------------------------------------------------ clock, reset, cycle count
  logic clk;
  logic rst_n;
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

  // ------------------------------------------------------------ the engine's environment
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
      .frame_tick(frame_tick)
  );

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

  bea_tb_wdog u_wdog (
      .clk     (clk),
      .tb_cycle(tb_cycle)
  );

  // BEA_SYS_INSTANCE

  // ------------------------------------------------------------ test parameters
  string test_name;
  string case_dir;
  string rec_path;
  string case_program;
  integer rec_fd;
  integer seed;
  integer case_channels;
  integer case_frames;
  integer case_latency;
  integer img_words;
  integer ticks;
  integer checks;
  logic [31:0] stride;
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
  always @(posedge clk) begin
    if (rst_n && rec_fd != 0) begin
      if (m_axi_awvalid && m_axi_awready) $fdisplay(rec_fd, "AW %0d %08h", tb_cycle, m_axi_awaddr);
      if (m_axi_wvalid && m_axi_wready)
        $fdisplay(rec_fd, "WB %0d - %08h %0d", tb_cycle, m_axi_wdata, m_axi_wlast);
      if (m_axi_bvalid && m_axi_bready)
        $fdisplay(rec_fd, "B %0d %0d %0d", tb_cycle, m_axi_bresp, m_axi_bid);
      if (result_valid)
        $fdisplay(rec_fd, "RV %0d %0d %0d", tb_cycle, result_channel, result_frame_bad);
    end
  end
endmodule
