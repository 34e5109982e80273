// AXI4 write-channel driver of the bea benches: plays both the engine's write master and the
// memory slave on AW, W and B, so that the passive tap has a bus to watch. Master side as the
// engine (engine specification, AXI4 master rules): 16-beat INCR bursts, one burst outstanding,
// W after AWVALID; slave side: random ready, B latency and error responses. Bad-input items:
// other AW fields, beat counts, WLAST and WSTRB faults, B before WLAST, a second AW while one
// burst is outstanding (overlap, AW only, before the B or in the cycle of the B handshake), a B
// with no burst (stray), and a burst cut as by a reset of the engine and its memory: some W
// beats, or an AWVALID dropped before AWREADY, and then nothing, no further beat and no B.
`timescale 1ns / 1ps
module bea_tb_axiw #(
    parameter integer MAX_BURSTS = 2048
) (
    input  logic        clk,
    input  logic        rst_n,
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
  localparam integer K_BURST = 0;
  localparam integer K_OVERLAP = 1;  // AW only, raised while the previous burst is outstanding
  localparam integer K_STRAY = 2;  // B only
  localparam integer K_CUT = 3;  // AW, the first `beats` W beats, no B (b_after: see push)
  localparam integer K_AT_B = 4;  // AW only, opening in the cycle of the previous burst's B

  // ------------------------------------------------------------ items queued by the test
  integer q_kind[0:MAX_BURSTS-1];
  logic [31:0] q_addr[0:MAX_BURSTS-1];
  logic [15:0] q_attr[0:MAX_BURSTS-1];  // {awid, awburst, awsize, awlen[7:0]} minus 1 bit
  integer q_beats[0:MAX_BURSTS-1];  // W beats sent
  integer q_wlast[0:MAX_BURSTS-1];  // beat carrying WLAST (-1: none)
  integer q_strb_at[0:MAX_BURSTS-1];  // beat with WSTRB 0111 (-1: none)
  integer q_b_after[0:MAX_BURSTS-1];  // B after this many beats (the rest not sent)
  logic [1:0] q_resp[0:MAX_BURSTS-1];
  logic [3:0] q_bid[0:MAX_BURSTS-1];
  logic [511:0] q_data[0:MAX_BURSTS-1];  // beat i in bits 32i+31:32i (beats 0..15)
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
  integer cuts_done;
  integer beats;

  // ------------------------------------------------------------ state
  logic active;  // an item is between its start and its B handshake
  logic aw_done;
  integer cur;
  integer beat;
  integer gap_left;
  integer lag_left;
  integer b_left;
  logic b_sched;
  logic ov_on;  // the overlap AW of item cur + 1 is raised or done
  logic ov_b;  // its B is due after the current one
  integer aw_cut_left;  // cut item: cycles of AWVALID left before it drops without AWREADY
  // AWVALID dropped before AWREADY breaks the AW hold rule, as a master's reset does: the tap
  // checker's bus rules are off from the raise until two cycles after the drop
  logic aw_rule_off;
  integer aw_rule_left;

  // xorshift32: the same sequence in every simulator, so that records compare
  logic [31:0] rng_q;
  function automatic logic [31:0] rnd();
    rng_q = rng_q ^ (rng_q << 13);
    rng_q = rng_q ^ (rng_q >> 17);
    rng_q = rng_q ^ (rng_q << 5);
    rnd   = rng_q;
  endfunction

  function automatic integer rand_range(input integer lo, input integer hi);
    if (hi <= lo) rand_range = lo;
    else rand_range = lo + (rnd() % (hi - lo + 1));
  endfunction

  function automatic logic rand_pct(input integer pct);
    rand_pct = (rnd() % 100) < pct;
  endfunction

  // Queues one item: kind, address, AW fields, beats, WLAST beat, short-strobe beat, beats
  // before B, B response and BID, data. A cut item sends `nbeats` beats after its AW handshake
  // and stops; with b_after > 0 it holds AWVALID b_after cycles without AWREADY instead, drops
  // it and sends nothing (nbeats must be 0).
  task automatic push(input integer kind, input logic [31:0] addr, input logic [7:0] len,
                      input logic [2:0] size, input logic [1:0] burst, input logic [3:0] id,
                      input integer nbeats, input integer wlast_at, input integer strb_at,
                      input integer b_after, input logic [1:0] resp, input logic [3:0] b_id,
                      input logic [511:0] data);
    if (q_count >= MAX_BURSTS) $fatal(1, "bea_tb_axiw: queue full");
    q_kind[q_count] = kind;
    q_addr[q_count] = addr;
    q_attr[q_count] = {id[2:0], burst, size, len};
    if (id[3]) $fatal(1, "bea_tb_axiw: AWID over 7 not supported by the queue");
    if (kind == K_CUT && b_after > 0 && nbeats != 0)
      $fatal(1, "bea_tb_axiw: a burst cut before its AW handshake sends no beat");
    q_beats[q_count] = nbeats;
    q_wlast[q_count] = wlast_at;
    q_strb_at[q_count] = strb_at;
    q_b_after[q_count] = b_after;
    q_resp[q_count] = resp;
    q_bid[q_count] = b_id;
    q_data[q_count] = data;
    q_count = q_count + 1;
  endtask

  // An engine burst: 16 beats, WLAST on 15, B after the last beat.
  task automatic push_engine(input logic [31:0] addr, input logic [511:0] data,
                             input logic [1:0] resp);
    push(K_BURST, addr, 8'd15, 3'd2, 2'd1, 4'd0, 16, 15, -1, 16, resp, 4'd0, data);
  endtask

  // Drops every item not yet started.
  task automatic flush();
    q_count = active ? cur + (ov_on ? 2 : 1) : q_next;
  endtask

  function automatic logic idle();
    idle = !active && q_next >= q_count;
  endfunction

  task automatic set_fast();
    aw_gap_max  = 0;
    w_lag_max   = 1;
    w_gap_pct   = 0;
    awready_pct = 100;
    wready_pct  = 100;
    bready_pct  = 100;
    b_lat_max   = 0;
    w_early     = 1'b0;
  endtask

  initial begin
    integer seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    seed  = seed + 211;
    rng_q = 32'h7A3C_91E1 ^ seed;
    if (rng_q == 0) rng_q = 32'h1;
    q_count = 0;
    q_next = 0;
    bursts_done = 0;
    cuts_done = 0;
    beats = 0;
    active = 1'b0;
    aw_cut_left = 0;
    aw_rule_left = 0;
    aw_rule_off = 1'b0;
    set_fast();
  end

  task automatic present_beat();
    wvalid <= 1'b1;
    wdata  <= (beat < 16) ? q_data[cur][32*beat+:32] : {beat[15:0], beat[15:0]};
    wstrb  <= (beat == q_strb_at[cur]) ? 4'h7 : 4'hF;
    wlast  <= (beat == q_wlast[cur]);
  endtask

  task automatic raise_aw(input integer item);
    awaddr  <= q_addr[item];
    awlen   <= q_attr[item][7:0];
    awsize  <= q_attr[item][10:8];
    awburst <= q_attr[item][12:11];
    awid    <= {1'b0, q_attr[item][15:13]};
    awvalid <= 1'b1;
  endtask

  always @(posedge clk or negedge rst_n) begin : drive
    logic aw_hs;
    logic w_hs;
    logic b_hs;
    logic awready_draw;
    logic bready_draw;
    logic b_next;  // BVALID is high in the next cycle
    logic early;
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
      // an item cut by reset is dropped (with its overlap partner)
      if (active) q_next = cur + (ov_on ? 2 : 1);
      active       = 1'b0;
      aw_done      = 1'b0;
      b_sched      = 1'b0;
      ov_on        = 1'b0;
      ov_b         = 1'b0;
      gap_left     = 0;
      aw_cut_left  = 0;
      aw_rule_left = 0;
      aw_rule_off  = 1'b0;
    end else begin
      aw_hs = awvalid && awready;
      w_hs  = wvalid && wready;
      b_hs  = bvalid && bready;
      if (aw_hs) begin
        awvalid <= 1'b0;
        if (!aw_done) aw_done = 1'b1;
      end
      if (w_hs) begin
        beats = beats + 1;
        beat  = beat + 1;
        wvalid <= 1'b0;
        gap_left = (rand_pct(w_gap_pct)) ? rand_range(1, 3) : 0;
      end
      if (b_hs) begin
        bvalid <= 1'b0;
        b_sched = 1'b0;
        if (ov_b) begin
          ov_b = 1'b0;
        end else if (ov_on) begin
          ov_b = 1'b1;  // the overlap's B follows
          b_sched = 1'b1;
          b_left = rand_range(0, b_lat_max);
        end
        if (!ov_b) begin
          active = 1'b0;
          bursts_done = bursts_done + 1;
          q_next = cur + (ov_on ? 2 : 1);
          ov_on = 1'b0;
          gap_left = rand_range(0, aw_gap_max);
        end
      end
      // a cut item ends after its last beat, or when its AWVALID drops: no B follows, and the
      // next AW comes one or more cycles later
      if (active && q_kind[cur] == K_CUT) begin
        if (aw_cut_left > 0) begin
          aw_cut_left = aw_cut_left - 1;
          if (aw_cut_left == 0) awvalid <= 1'b0;
        end
        if (aw_cut_left == 0 && (aw_done || q_b_after[cur] > 0) && beat >= q_beats[cur] &&
            !(wvalid && !w_hs)) begin
          active = 1'b0;
          cuts_done = cuts_done + 1;
          q_next = cur + 1;
          gap_left = 1 + rand_range(0, aw_gap_max);
        end
      end
      // master: the next item after the previous B (one outstanding)
      if (!active && q_next < q_count) begin
        if (gap_left > 0) begin
          gap_left = gap_left - 1;
        end else begin
          active  = 1'b1;
          aw_done = 1'b0;
          cur     = q_next;
          beat    = 0;
          b_sched = 1'b0;
          ov_on   = 1'b0;
          ov_b    = 1'b0;
          if (q_kind[cur] == K_AT_B) $fatal(1, "bea_tb_axiw: an at-B item must follow a burst");
          if (q_kind[cur] == K_STRAY) begin
            aw_done = 1'b1;
            beat = 0;
            b_sched = 1'b1;
            b_left = rand_range(0, b_lat_max);
          end else begin
            raise_aw(cur);
            if (q_kind[cur] == K_CUT && q_b_after[cur] > 0) begin
              aw_cut_left  = q_b_after[cur];
              aw_rule_left = q_b_after[cur] + 3;
            end
            // the first W beat one or more cycles after AWVALID (w_early: possibly with it)
            lag_left = rand_range(0, w_lag_max - 1);
            gap_left = 0;
            early = w_early && lag_left == 0 && rand_pct(50);
            if (early && (q_kind[cur] != K_CUT || q_beats[cur] > 0)) present_beat();
          end
        end
      end else if (active && (q_kind[cur] == K_BURST || q_kind[cur] == K_CUT)) begin
        // overlap: a second AW once the first is through, before its B
        if (q_kind[cur] == K_BURST && aw_done && !aw_hs && !ov_on && cur + 1 < q_count &&
            q_kind[cur+1] == K_OVERLAP && !b_hs) begin
          ov_on = 1'b1;
          raise_aw(cur + 1);
        end
        // master: next W beat; the payload holds until WREADY
        if ((q_kind[cur] == K_CUT || beat < q_b_after[cur]) && beat < q_beats[cur] &&
            (!wvalid || w_hs) && !ov_b) begin
          if (lag_left > 0) lag_left = lag_left - 1;
          else if (gap_left > 0) gap_left = gap_left - 1;
          else present_beat();
        end
      end
      // slave: B after the AW (and the overlap's AW) and the burst's beats
      if (active && !b_sched && !ov_b && aw_done && q_kind[cur] == K_BURST &&
          (beat >= q_b_after[cur] || beat >= q_beats[cur]) && !(wvalid && !w_hs) &&
          (!ov_on || (!awvalid || aw_hs))) begin
        b_sched = 1'b1;
        b_left  = rand_range(0, b_lat_max);
      end
      b_next = bvalid && !b_hs;
      if (b_sched && !bvalid && !b_hs) begin
        if (b_left > 0) begin
          b_left = b_left - 1;
        end else begin
          b_next = 1'b1;
          bvalid <= 1'b1;
          bresp  <= ov_b ? 2'd0 : q_resp[cur];
          bid    <= ov_b ? 4'd0 : q_bid[cur];
        end
      end
      awready_draw = rand_pct(awready_pct);
      awready <= awready_draw && aw_cut_left == 0;
      wready  <= rand_pct(wready_pct);
      bready_draw = rand_pct(bready_pct);
      bready <= bready_draw;
      // an at-B item: its AW is raised when the current burst's B handshake is certain in the
      // next cycle, so it opens (and, AWREADY high, is taken) in the cycle of that B
      if (active && q_kind[cur] == K_BURST && !ov_on && !ov_b && cur + 1 < q_count &&
          q_kind[cur+1] == K_AT_B && b_next && bready_draw) begin
        ov_on = 1'b1;
        raise_aw(cur + 1);
        awready <= 1'b1;
      end
      if (aw_rule_left > 0) aw_rule_left = aw_rule_left - 1;
      aw_rule_off = aw_rule_left > 0;
    end
  end
endmodule
