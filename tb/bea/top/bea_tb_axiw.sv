// AXI4 write-channel driver of the bea benches: plays both the engine's write master and the
// memory slave on AW, W and B, so that the passive tap has a bus to watch. Master side as the
// engine (engine specification, AXI4 master rules): 16-beat INCR bursts to out_base + c*stride,
// one burst outstanding, W after AWVALID; slave side: random ready, B latency and error responses.
`timescale 1ns / 1ps
module bea_tb_axiw #(
    parameter integer MAX_BURSTS = 4096
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [31:0] tb_cycle,
    input  logic [31:0] rec_fd,
    output logic [31:0] awaddr,
    output logic [ 7:0] awlen,
    output logic [ 2:0] awsize,
    output logic [ 1:0] awburst,
    output logic [ 3:0] awid,
    output logic        awvalid,
    output logic        awready,
    output logic [31:0] wdata,
    output logic [ 3:0] wstrb,
    output logic        wlast,
    output logic        wvalid,
    output logic        wready,
    output logic [ 1:0] bresp,
    output logic [ 3:0] bid,
    output logic        bvalid,
    output logic        bready
);
  // ------------------------------------------------------------ bursts queued by the test
  logic [31:0] q_addr[0:MAX_BURSTS-1];
  logic [511:0] q_data[0:MAX_BURSTS-1];  // beat i in bits 32i+31:32i
  logic [1:0] q_resp[0:MAX_BURSTS-1];
  logic [3:0] q_bid[0:MAX_BURSTS-1];
  integer q_count;
  integer q_next;

  // ------------------------------------------------------------ timing knobs
  integer aw_gap_max;  // idle cycles before an AWVALID (after the previous B)
  integer w_lag_max;  // cycles from AWVALID to the first WVALID, at least 1
  integer w_gap_pct;  // master: chance of an idle cycle between W beats
  integer awready_pct;
  integer wready_pct;
  integer bready_pct;
  integer b_lat_max;  // slave: cycles from the last W beat (and AW) to BVALID
  logic w_early;  // W may be valid in the AWVALID cycle (legal AXI, not the engine)

  // ------------------------------------------------------------ figures
  integer bursts_done;
  integer beats;
  integer w_first_cycle;  // first and last W handshake of the run
  integer w_last_cycle;

  // ------------------------------------------------------------ state
  logic active;  // a burst is between AWVALID and its B handshake
  logic aw_done;
  integer cur;
  integer beat;
  integer gap_left;
  integer lag_left;
  integer b_left;
  logic b_sched;

  function automatic integer rand_range(input integer lo, input integer hi);
    if (hi <= lo) rand_range = lo;
    else rand_range = lo + ($urandom % (hi - lo + 1));
  endfunction

  function automatic logic rand_pct(input integer pct);
    rand_pct = ($urandom % 100) < pct;
  endfunction

  // Queues one burst: 16 words, its B response and BID.
  task automatic push(input logic [31:0] addr, input logic [511:0] data, input logic [1:0] resp,
                      input logic [3:0] id);
    if (q_count >= MAX_BURSTS) $fatal(1, "bea_tb_axiw: burst queue full");
    q_addr[q_count] = addr;
    q_data[q_count] = data;
    q_resp[q_count] = resp;
    q_bid[q_count]  = id;
    q_count         = q_count + 1;
  endtask

  // All queued bursts have completed (B handshaken).
  function automatic logic idle();
    idle = !active && q_next >= q_count;
  endfunction

  task automatic flush();
    q_count = q_next;
  endtask

  // Fastest engine-like timing: every ready high, no gaps, B in the cycle after the last beat.
  task automatic set_fast();
    aw_gap_max  = 0;
    w_lag_max   = 1;
    w_gap_pct   = 0;
    awready_pct = 100;
    wready_pct  = 100;
    bready_pct  = 100;
    b_lat_max   = 0;
  endtask

  initial begin
    integer seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed + 211));
    q_count = 0;
    q_next = 0;
    bursts_done = 0;
    beats = 0;
    w_first_cycle = -1;
    w_last_cycle = -1;
    w_early = 1'b0;
    set_fast();
  end

  task automatic present_beat();
    wvalid <= 1'b1;
    wdata  <= q_data[cur][32*beat+:32];
    wstrb  <= 4'hF;
    wlast  <= (beat == 15);
  endtask

  always @(posedge clk or negedge rst_n) begin : drive
    logic aw_hs;
    logic w_hs;
    logic b_hs;
    if (!rst_n) begin
      awaddr  <= 32'd0;
      awlen   <= 8'd0;
      awsize  <= 3'd0;
      awburst <= 2'd0;
      awid    <= 4'd0;
      awvalid <= 1'b0;
      awready <= 1'b0;
      wdata   <= 32'd0;
      wstrb   <= 4'd0;
      wlast   <= 1'b0;
      wvalid  <= 1'b0;
      wready  <= 1'b0;
      bresp   <= 2'd0;
      bid     <= 4'd0;
      bvalid  <= 1'b0;
      bready  <= 1'b0;
      // a burst cut by reset is dropped: the next one starts clean
      if (active) q_next = cur + 1;
      active   = 1'b0;
      aw_done  = 1'b0;
      b_sched  = 1'b0;
      gap_left = 0;
    end else begin
      aw_hs = awvalid && awready;
      w_hs  = wvalid && wready;
      b_hs  = bvalid && bready;
      if (aw_hs) begin
        aw_done = 1'b1;
        awvalid <= 1'b0;
        if (rec_fd != 0) $fdisplay(rec_fd, "AW %0d %08h", tb_cycle, awaddr);
      end
      if (w_hs) begin
        if (rec_fd != 0) $fdisplay(rec_fd, "WB %0d %0d %08h %0d", tb_cycle, beat, wdata, wlast);
        beats = beats + 1;
        if (w_first_cycle < 0) w_first_cycle = tb_cycle;
        w_last_cycle = tb_cycle;
        beat = beat + 1;
        wvalid <= 1'b0;
        if (beat < 16) gap_left = rand_pct(w_gap_pct) ? rand_range(1, 3) : 0;
      end
      if (b_hs) begin
        if (rec_fd != 0) $fdisplay(rec_fd, "B %0d %0d %0d", tb_cycle, bresp, bid);
        bvalid <= 1'b0;
        active = 1'b0;
        b_sched = 1'b0;
        bursts_done = bursts_done + 1;
        q_next = cur + 1;
        gap_left = rand_range(0, aw_gap_max);
      end
      // master: the next burst after the previous B (one outstanding)
      if (!active && q_next < q_count) begin
        if (gap_left > 0) begin
          gap_left = gap_left - 1;
        end else begin
          active  = 1'b1;
          aw_done = 1'b0;
          cur     = q_next;
          beat    = 0;
          b_sched = 1'b0;
          awaddr  <= q_addr[cur];
          awlen   <= 8'd15;
          awsize  <= 3'd2;
          awburst <= 2'd1;
          awid    <= 4'd0;
          awvalid <= 1'b1;
          // the first W beat one or more cycles after AWVALID (w_early: possibly with it)
          lag_left = rand_range(0, w_lag_max - 1);
          gap_left = 0;
          if (w_early && lag_left == 0 && rand_pct(50)) present_beat();
        end
      end else if (active && beat < 16 && (!wvalid || w_hs)) begin
        // master: next W beat; the payload holds until WREADY
        if (lag_left > 0) begin
          lag_left = lag_left - 1;
        end else if (gap_left > 0) begin
          gap_left = gap_left - 1;
        end else begin
          present_beat();
        end
      end
      // slave: B after the last beat and the AW
      if (active && beat == 16 && aw_done && !b_sched) begin
        b_sched = 1'b1;
        b_left  = rand_range(0, b_lat_max);
      end
      if (b_sched && !bvalid && !b_hs) begin
        if (b_left > 0) begin
          b_left = b_left - 1;
        end else begin
          bvalid <= 1'b1;
          bresp  <= q_resp[cur];
          bid    <= q_bid[cur];
        end
      end
      awready <= rand_pct(awready_pct);
      wready  <= rand_pct(wready_pct);
      bready  <= rand_pct(bready_pct);
    end
  end
endmodule
