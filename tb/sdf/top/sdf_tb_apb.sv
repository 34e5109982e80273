// APB4 master and register model of the sdf_top bench (sigma-delta front end specification,
// section 9). Every transfer's PSLVERR is checked against the access rules, PRDATA of the
// settings registers and of the next sets against the model; registers whose value depends on
// the design's timing (FIFO_STAT, IRQ_SUM, STATUS, STATUS2, LIVE, DATA, PEND, MDEC and the live
// settings in force: DF, DF_OFS, CMP, CMP_THR) are recorded ("R s addr prdata err") for the
// scoreboard, as is every write ("W w addr wdata strb err value", value: the next set's word
// for a staged register). PRDATA and PSLVERR must be 0 outside access phases.
`timescale 1ns / 1ps
module sdf_tb_apb (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [31:0] tb_edge,
    input  logic [31:0] rec_fd,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [11:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr,
    output logic [ 7:0] cfg_mode,      // register model fields for the bit recorders
    output logic [ 7:0] cfg_man,
    output logic [ 7:0] cfg_ckpol,
    output logic [55:0] cfg_sdly,
    output logic [ 5:0] cfg_mclk_div,
    output logic [ 7:0] cfg_en
);
  `include "sdf_defs.vh"

  // register kinds
  localparam integer K_NONE = 0;
  localparam integer K_ID = 1;
  localparam integer K_GCTRL = 2;
  localparam integer K_SYNC = 3;
  localparam integer K_FIFO_CTRL = 4;
  localparam integer K_FIFO_STAT = 5;
  localparam integer K_IRQ_SUM = 6;
  localparam integer K_STATUS = 7;
  localparam integer K_STATUS2 = 8;
  localparam integer K_IRQ_EN = 9;
  localparam integer K_IRQ_EN2 = 10;
  localparam integer K_LIVE = 11;
  localparam integer K_CTRL = 12;
  localparam integer K_CLK = 13;
  localparam integer K_DF = 14;
  localparam integer K_OFS = 15;
  localparam integer K_CMP = 16;
  localparam integer K_THR = 17;
  localparam integer K_SUP = 18;
  localparam integer K_DATA = 19;
  localparam integer K_PEND = 20;
  localparam integer K_EVF = 21;
  localparam integer K_DFN = 22;
  localparam integer K_OFSN = 23;
  localparam integer K_CMPN = 24;
  localparam integer K_THRN = 25;
  localparam integer K_MDEC = 26;

  logic [31:0] gctrl_q;
  logic [31:0] fifo_ctrl_q;
  logic [31:0] irq_en_q;
  logic [31:0] irq_en2_q;
  logic [31:0] ctrl_q[0:7];
  logic [31:0] clk_q[0:7];
  logic [31:0] df_q[0:7];
  logic [31:0] ofs_q[0:7];
  logic [31:0] cmp_q[0:7];
  logic [31:0] thr_q[0:7];
  logic [31:0] sup_q[0:7];
  logic [31:0] evf_q[0:7];
  logic live_writes;  // random traffic writes new live settings (thresholds, offsets)
  integer live_count;  // of them, accepted while the filter ran
  logic [31:0] rng_q;
  integer checks;
  integer writes;
  integer reads;
  integer slverrs;
  integer err_kinds[0:7];  // PSLVERR by cause, for the test's figures
  logic b2b;  // the next transfer follows without an idle cycle
  integer resets_seen;  // rst_n assertions so far
  integer aborts;  // transfers cut by a reset
  integer abort_setup;  // of them, cut in the setup phase

  // A reset asserted during a transfer ends it: the master drops PSEL as a master in reset would.
  initial resets_seen = 0;
  always @(negedge rst_n) resets_seen = resets_seen + 1;

  genvar gc;
  generate
    for (gc = 0; gc < 8; gc = gc + 1) begin : g_cfg
      assign cfg_mode[gc] = clk_q[gc][SDF_F_MODE];
      assign cfg_man[gc] = clk_q[gc][SDF_F_MAN];
      assign cfg_ckpol[gc] = clk_q[gc][SDF_F_CKPOL];
      assign cfg_sdly[7*gc+:7] = clk_q[gc][SDF_F_SDLY_LSB+:7];
      assign cfg_en[gc] = ctrl_q[gc][SDF_F_EN];
    end
  endgenerate
  assign cfg_mclk_div = gctrl_q[SDF_F_MCLK_DIV_LSB+:6];

  task automatic reset_model();
    integer ch;
    gctrl_q = SDF_R_GCTRL;
    fifo_ctrl_q = 32'd0;
    irq_en_q = 32'd0;
    irq_en2_q = 32'd0;
    for (ch = 0; ch < 8; ch = ch + 1) begin
      ctrl_q[ch] = SDF_R_CTRL;
      clk_q[ch]  = SDF_R_CLK;
      df_q[ch]   = SDF_R_DF;
      ofs_q[ch]  = SDF_R_DF_OFS;
      cmp_q[ch]  = SDF_R_CMP;
      thr_q[ch]  = SDF_R_CMP_THR;
      sup_q[ch]  = SDF_R_SUP;
      evf_q[ch]  = SDF_R_EVF;
    end
  endtask

  initial begin : init
    integer seed;
    integer i;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_q = 32'h2545_F491 ^ seed;
    if (rng_q == 0) rng_q = 32'h1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 12'd0;
    pwdata = 32'd0;
    pstrb = 4'd0;
    pprot = 3'd0;
    checks = 0;
    writes = 0;
    reads = 0;
    slverrs = 0;
    aborts = 0;
    abort_setup = 0;
    live_writes = 1'b0;
    live_count = 0;
    b2b = 1'b0;
    for (i = 0; i < 8; i = i + 1) err_kinds[i] = 0;
    reset_model();
  end

  function automatic logic [31:0] rnd();
    rng_q = rng_q ^ (rng_q << 13);
    rng_q = rng_q ^ (rng_q >> 17);
    rng_q = rng_q ^ (rng_q << 5);
    rnd   = rng_q;
  endfunction

  function automatic logic [31:0] byte_mask(input logic [3:0] strb);
    byte_mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic integer kind_of(input logic [11:0] addr);
    integer kind;
    kind = K_NONE;
    if (addr[1:0] == 2'b00) begin
      if (addr >= SDF_A_CH2_BASE && addr < SDF_A_CH2_END) begin
        case (addr[4:0])
          SDF_O2_PEND:        kind = K_PEND;
          SDF_O2_EVF:         kind = K_EVF;
          SDF_O2_DF_NXT:      kind = K_DFN;
          SDF_O2_DF_OFS_NXT:  kind = K_OFSN;
          SDF_O2_CMP_NXT:     kind = K_CMPN;
          SDF_O2_CMP_THR_NXT: kind = K_THRN;
          SDF_O2_MDEC:        kind = K_MDEC;
          default:            kind = K_NONE;
        endcase
      end else if (addr >= SDF_A_CH_BASE && addr < SDF_A_CH_END) begin
        case (addr[4:0])
          SDF_O_CTRL:    kind = K_CTRL;
          SDF_O_CLK:     kind = K_CLK;
          SDF_O_DF:      kind = K_DF;
          SDF_O_DF_OFS:  kind = K_OFS;
          SDF_O_CMP:     kind = K_CMP;
          SDF_O_CMP_THR: kind = K_THR;
          SDF_O_SUP:     kind = K_SUP;
          SDF_O_DATA:    kind = K_DATA;
          default:       kind = K_NONE;
        endcase
      end else begin
        case (addr)
          SDF_A_ID:        kind = K_ID;
          SDF_A_GCTRL:     kind = K_GCTRL;
          SDF_A_SYNC_CMD:  kind = K_SYNC;
          SDF_A_FIFO_CTRL: kind = K_FIFO_CTRL;
          SDF_A_FIFO_STAT: kind = K_FIFO_STAT;
          SDF_A_IRQ_SUM:   kind = K_IRQ_SUM;
          SDF_A_STATUS:    kind = K_STATUS;
          SDF_A_STATUS2:   kind = K_STATUS2;
          SDF_A_IRQ_EN:    kind = K_IRQ_EN;
          SDF_A_IRQ_EN2:   kind = K_IRQ_EN2;
          SDF_A_LIVE:      kind = K_LIVE;
          default:         kind = K_NONE;
        endcase
      end
    end
    kind_of = kind;
  endfunction

  function automatic logic is_dynamic(input integer kind);
    is_dynamic = kind == K_FIFO_STAT || kind == K_IRQ_SUM || kind == K_STATUS ||
        kind == K_STATUS2 || kind == K_LIVE || kind == K_DATA || kind == K_PEND ||
        kind == K_MDEC || kind == K_DF || kind == K_OFS || kind == K_CMP || kind == K_THR;
  endfunction

  function automatic logic is_read_only(input integer kind);
    is_read_only = kind == K_ID || kind == K_FIFO_STAT || kind == K_IRQ_SUM || kind == K_LIVE ||
        kind == K_DATA || kind == K_PEND || kind == K_DFN || kind == K_OFSN || kind == K_CMPN ||
        kind == K_THRN;
  endfunction

  // Registers locked as a whole while the channel's EN is 1 (DF and CMP: their structural
  // fields only).
  function automatic logic is_locked_kind(input integer kind);
    is_locked_kind = kind == K_CLK || kind == K_SUP || kind == K_EVF;
  endfunction

  // Current value of a settings register (the model's view; the staged registers: the next
  // set, what a write merges into and the second block reads).
  function automatic logic [31:0] model_value(input integer kind, input integer ch);
    case (kind)
      K_ID:        model_value = SDF_ID_VALUE;
      K_GCTRL:     model_value = gctrl_q;
      K_SYNC:      model_value = 32'd0;
      K_FIFO_CTRL: model_value = fifo_ctrl_q;
      K_IRQ_EN:    model_value = irq_en_q;
      K_IRQ_EN2:   model_value = irq_en2_q;
      K_CTRL:      model_value = ctrl_q[ch];
      K_CLK:       model_value = clk_q[ch];
      K_DF:        model_value = df_q[ch];
      K_OFS:       model_value = ofs_q[ch];
      K_CMP:       model_value = cmp_q[ch];
      K_THR:       model_value = thr_q[ch];
      K_SUP:       model_value = sup_q[ch];
      K_EVF:       model_value = evf_q[ch];
      K_DFN:       model_value = df_q[ch];
      K_OFSN:      model_value = ofs_q[ch];
      K_CMPN:      model_value = cmp_q[ch];
      K_THRN:      model_value = thr_q[ch];
      default:     model_value = 32'd0;
    endcase
  endfunction

  function automatic logic [31:0] writable_mask(input integer kind);
    case (kind)
      K_GCTRL:     writable_mask = SDF_M_GCTRL;
      K_FIFO_CTRL: writable_mask = SDF_M_FIFO_CTRL;
      K_IRQ_EN:    writable_mask = 32'hFFFF_FFFF;
      K_IRQ_EN2:   writable_mask = SDF_M_IRQ_EN2;
      K_CTRL:      writable_mask = SDF_M_CTRL;
      K_CLK:       writable_mask = SDF_M_CLK;
      K_DF:        writable_mask = SDF_M_DF;
      K_OFS:       writable_mask = 32'hFFFF_FFFF;
      K_CMP:       writable_mask = SDF_M_CMP;
      K_THR:       writable_mask = 32'hFFFF_FFFF;
      K_SUP:       writable_mask = SDF_M_SUP;
      K_EVF:       writable_mask = SDF_M_EVF;
      default:     writable_mask = 32'd0;
    endcase
  endfunction

  // PSLVERR cause of a write (0: none): 1 outside the map or misaligned, 2 read-only,
  // 3 locked (channel running: CLK, SUP, EVF, or a structural field of DF or CMP changed),
  // 4 field out of range. Reads: 1 only.
  function automatic integer write_error(input logic [11:0] addr, input logic [31:0] merged);
    integer kind;
    integer ch;
    logic   running;
    kind = kind_of(addr);
    ch = addr[7:5];
    running = ctrl_q[ch][SDF_F_EN];
    if (kind == K_NONE) write_error = 1;
    else if (is_read_only(kind)) write_error = 2;
    else if (is_locked_kind(kind) && running) write_error = 3;
    else if (kind == K_DF && running &&
             (merged[2:0] != df_q[ch][2:0] || merged[15:8] != df_q[ch][15:8]))
      write_error = 3;
    else if (kind == K_CMP && running &&
             (merged[1:0] != cmp_q[ch][1:0] || merged[12:8] != cmp_q[ch][12:8]))
      write_error = 3;
    else if (kind == K_DF && (merged[2:0] < SDF_DF_ORD_MIN || merged[2:0] > SDF_DF_ORD_MAX ||
                              merged[15:8] < SDF_DF_RATIO_MIN - 1))
      write_error = 4;
    else if (kind == K_CMP && merged[1:0] == 2'd0) write_error = 4;
    else if (kind == K_CLK && merged[SDF_F_MAN] &&
             (merged[SDF_F_MODE] || merged[SDF_F_MPER_LSB+:8] < SDF_MPER_MIN))
      write_error = 4;
    else if (kind == K_EVF && (merged[SDF_F_EVF_HI_T_LSB+:5] > merged[SDF_F_EVF_HI_W_LSB+:5] ||
                               merged[SDF_F_EVF_LO_T_LSB+:5] > merged[SDF_F_EVF_LO_W_LSB+:5]))
      write_error = 4;
    else write_error = 0;
  endfunction

  task automatic apply_write(input integer kind, input integer ch, input logic [31:0] value);
    case (kind)
      K_GCTRL:     gctrl_q = value;
      K_FIFO_CTRL: fifo_ctrl_q = value;
      K_IRQ_EN:    irq_en_q = value;
      K_IRQ_EN2:   irq_en2_q = value;
      K_CTRL:      ctrl_q[ch] = value;
      K_CLK:       clk_q[ch] = value;
      K_DF:        df_q[ch] = value;
      K_OFS:       ofs_q[ch] = value;
      K_CMP:       cmp_q[ch] = value;
      K_THR:       thr_q[ch] = value;
      K_SUP:       sup_q[ch] = value;
      K_EVF:       evf_q[ch] = value;
      default:     ;
    endcase
  endtask

  task automatic check_idle_outputs(input string where);
    if (prdata !== 32'd0 || pslverr !== 1'b0)
      $fatal(
          1,
          "sdf_tb_apb: PRDATA %h PSLVERR %b outside the access phase (%s), edge %0d",
          prdata,
          pslverr,
          where,
          tb_edge
      );
    if (pready !== 1'b1) $fatal(1, "sdf_tb_apb: PREADY not 1");
    checks = checks + 1;
  endtask

  // A transfer cut by a reset: no record, no change to the model (the reset clears it), PRDATA
  // and PSLVERR 0 in reset.
  task automatic abort_xfer(input logic in_setup, output logic [31:0] rdata, output logic err);
    psel = 1'b0;
    penable = 1'b0;
    aborts = aborts + 1;
    if (in_setup) abort_setup = abort_setup + 1;
    #1;
    if (!rst_n && (prdata !== 32'd0 || pslverr !== 1'b0))
      $fatal(1, "sdf_tb_apb: PRDATA %h PSLVERR %b in reset", prdata, pslverr);
    rdata = 32'd0;
    err = 1'b0;
    checks = checks + 1;
  endtask

  // One transfer: setup phase after a falling clk edge, access phase ending at edge w.
  task automatic xfer(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                      input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    integer kind;
    integer ch;
    integer cause;
    integer setup_edge;
    logic [31:0] old_value;
    logic [31:0] merged;
    logic [31:0] new_value;
    integer resets_at_start;
    if (!b2b) @(negedge clk);
    b2b = 1'b0;
    resets_at_start = resets_seen;
    if (!rst_n) begin
      // no transfer starts in reset: wait for the release
      wait (rst_n);
      @(negedge clk);
      resets_at_start = resets_seen;
    end
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? wdata : rnd();
    pstrb = write ? strb : 4'd0;
    pprot = rnd();
    #1;
    check_idle_outputs("setup phase");
    kind = kind_of(addr);
    ch = addr[7:5];
    old_value = model_value(kind, ch);
    merged = (old_value & ~byte_mask(strb)) | (wdata & byte_mask(strb));
    new_value = merged & writable_mask(kind);
    cause = write ? write_error(addr, merged) : (kind == K_NONE ? 1 : 0);
    @(negedge clk);
    if (resets_seen != resets_at_start) begin
      abort_xfer(1'b1, rdata, err);
      return;
    end
    setup_edge = tb_edge;
    penable = 1'b1;
    @(posedge clk);
    if (resets_seen != resets_at_start) begin
      abort_xfer(1'b0, rdata, err);
      return;
    end
    rdata = prdata;
    err   = pslverr;
    if (pready !== 1'b1) $fatal(1, "sdf_tb_apb: PREADY not 1 in the access phase");
    if (err !== (cause != 0))
      $fatal(
          1,
          "sdf_tb_apb: %s 0x%03h data %h strb %b: PSLVERR %b, model %0d (cause %0d)",
          write ? "write" : "read",
          addr,
          wdata,
          strb,
          err,
          cause != 0,
          cause
      );
    if (err) begin
      slverrs = slverrs + 1;
      err_kinds[cause] = err_kinds[cause] + 1;
    end
    if (write) begin
      if (rdata !== 32'd0) $fatal(1, "sdf_tb_apb: PRDATA %h in a write's access phase", rdata);
      writes = writes + 1;
      $fdisplay(rec_fd, "W %0d %03h %08h %0d %0d %08h", setup_edge + 1, addr, wdata, strb, err,
                new_value);
    end else begin
      reads = reads + 1;
      $fdisplay(rec_fd, "R %0d %03h %08h %0d", setup_edge, addr, rdata, err);
      if (err && rdata !== 32'd0) $fatal(1, "sdf_tb_apb: PRDATA %h with PSLVERR", rdata);
      if (!err && !is_dynamic(kind) && rdata !== old_value)
        $fatal(1, "sdf_tb_apb: read 0x%03h: %h, model %h", addr, rdata, old_value);
    end
    checks = checks + 1;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    if (write && !err) apply_write(kind, ch, new_value);
  endtask

  function automatic logic [11:0] ch_addr(input integer ch, input logic [4:0] offset);
    ch_addr = SDF_A_CH_BASE + SDF_A_CH_STRIDE * ch + offset;
  endfunction

  function automatic logic [11:0] ch2_addr(input integer ch, input logic [4:0] offset);
    ch2_addr = SDF_A_CH2_BASE + SDF_A_CH_STRIDE * ch + offset;
  endfunction

  // A new value of a live setting (5.5, 6.5): DF_OFS, DF.SHIFT, CMP_THR or CMP.HYST, random,
  // with random strobes on DF_OFS and CMP_THR; staged when the filter runs.
  task automatic live_write(input integer ch);
    logic [31:0] data;
    logic [31:0] rdata;
    logic err;
    integer hi;
    integer lo;
    case (rnd() % 4)
      0: begin
        data = (rnd() % 3 == 0) ? rnd() : (rnd() % 4096) - 2048;
        xfer(1'b1, ch_addr(ch, SDF_O_DF_OFS), data, (rnd() % 4 == 0) ? rnd() : 4'hF, rdata, err);
      end
      1: begin
        data = df_q[ch];
        data[SDF_F_DF_SHIFT_LSB+:5] = data[SDF_F_DF_SHIFT_LSB+:5] + (rnd() % 5) - 2;
        xfer(1'b1, ch_addr(ch, SDF_O_DF), data, 4'hF, rdata, err);
      end
      2: begin
        hi = $signed(thr_q[ch][31:16]);
        lo = $signed(thr_q[ch][15:0]);
        hi = hi + (rnd() % 64) - 32;
        lo = lo + (rnd() % 64) - 32;
        if (rnd() % 8 == 0) hi = rnd() % 65536 - 32768;
        if (hi > 32767) hi = 32767;
        if (hi < -32768) hi = -32768;
        if (lo > 32767) lo = 32767;
        if (lo < -32768) lo = -32768;
        data = {hi[15:0], lo[15:0]};
        xfer(1'b1, ch_addr(ch, SDF_O_CMP_THR), data, (rnd() % 4 == 0) ? rnd() : 4'hF, rdata, err);
      end
      default: begin
        data = cmp_q[ch];
        data[SDF_F_HYST_LSB+:16] = rnd() % 64;
        xfer(1'b1, ch_addr(ch, SDF_O_CMP), data, 4'hF, rdata, err);
      end
    endcase
    if (!err && ctrl_q[ch][SDF_F_EN]) live_count = live_count + 1;
  endtask

  // A random access that keeps the test's channel settings: reads of anything, illegal
  // accesses of every kind, writes of unchanged values with random strobes, W1C clears and
  // interrupt-enable changes when allowed (irq_writes).
  task automatic random_access(input logic irq_writes);
    integer pick;
    integer ch;
    integer kind;
    logic [11:0] addr;
    logic [31:0] data;
    logic [31:0] rdata;
    logic err;
    pick = rnd() % 100;
    ch   = rnd() % 8;
    b2b  = rnd() % 3 == 0;
    if (live_writes && pick < 12) begin  // a new live setting of a running or stopped channel
      live_write(ch);
    end else if (pick < 30) begin  // read of a mapped register
      case (rnd() % 3)
        0: addr = (rnd() % 13) * 4;
        1: addr = ch_addr(ch, (rnd() % 8) * 4);
        default: addr = ch2_addr(ch, (rnd() % 7) * 4);
      endcase
      xfer(1'b0, addr, 32'd0, 4'h0, rdata, err);
    end else if (pick < 40) begin  // read anywhere, misaligned included
      xfer(1'b0, rnd(), 32'd0, 4'h0, rdata, err);
    end else if (pick < 50) begin  // write outside the map or misaligned
      addr = rnd();
      if (kind_of(addr) != K_NONE) addr[1:0] = 2'b01 + (rnd() % 3);
      xfer(1'b1, addr, rnd(), rnd(), rdata, err);
    end else if (pick < 58) begin  // write to a read-only register
      case (rnd() % 7)
        0: addr = SDF_A_ID;
        1: addr = SDF_A_FIFO_STAT;
        2: addr = SDF_A_IRQ_SUM;
        3: addr = SDF_A_LIVE;
        4: addr = ch2_addr(ch, SDF_O2_PEND);
        5: addr = ch2_addr(ch, SDF_O2_DF_NXT + (rnd() % 4) * 4);
        default: addr = ch_addr(ch, SDF_O_DATA);
      endcase
      xfer(1'b1, addr, rnd(), rnd(), rdata, err);
    end else if (pick < 72) begin  // settings register: locked, bad field or unchanged value
      kind = K_CLK + (rnd() % 7);
      addr = kind == K_DATA ? ch2_addr(ch, SDF_O2_EVF) : ch_addr(ch, (kind - K_CTRL) * 4);
      if (kind == K_DATA) kind = K_EVF;
      data = model_value(kind, ch);
      if (ctrl_q[ch][SDF_F_EN] && (kind == K_DF || kind == K_CMP)) begin
        // a structural field changed: locked (the live fields keep their values)
        data[1:0] = data[1:0] + 2'd1 + 2'(rnd() % 2);
        data[8]   = rnd() % 2;
      end else if (ctrl_q[ch][SDF_F_EN] && (kind == K_OFS || kind == K_THR)) begin
        data = data | (~writable_mask(kind) & rnd());  // accepted, unchanged
      end else if (ctrl_q[ch][SDF_F_EN]) data = rnd();
      else if (kind == K_DF && rnd() % 2) data[2:0] = (rnd() % 2) ? 3'd0 : 3'd5 + (rnd() % 3);
      else if (kind == K_DF && rnd() % 2) data[15:8] = rnd() % 3;
      else if (kind == K_CMP && rnd() % 2) data[1:0] = 2'd0;
      else if (kind == K_CLK && rnd() % 2) begin
        data[SDF_F_MAN] = 1'b1;  // Manchester with external mode or a period under 8
        if (rnd() % 2) data[SDF_F_MODE] = 1'b1;
        else data[SDF_F_MPER_LSB+:8] = rnd() % 8;
      end else if (kind == K_EVF && rnd() % 2) begin
        data[SDF_F_EVF_HI_W_LSB+:5] = rnd() % 31;  // T > W
        data[SDF_F_EVF_HI_T_LSB+:5] = data[SDF_F_EVF_HI_W_LSB+:5] + 1 + rnd() % (31 - data[4:0]);
      end else data = data | (~writable_mask(kind) & rnd());  // reserved bits ignore writes
      xfer(1'b1, addr, data, (kind == K_DF || kind == K_CMP) ? 4'hF : rnd(), rdata, err);
    end else if (pick < 80) begin  // dynamic registers
      case (rnd() % 6)
        0: addr = SDF_A_FIFO_STAT;
        1: addr = SDF_A_IRQ_SUM;
        2: addr = SDF_A_STATUS;
        3: addr = SDF_A_STATUS2;
        4: addr = SDF_A_LIVE;
        default: addr = ch_addr(ch, SDF_O_DATA);
      endcase
      xfer(1'b0, addr, 32'd0, 4'h0, rdata, err);
    end else if (pick < 88 && irq_writes) begin  // W1C
      addr = (rnd() % 2) ? SDF_A_STATUS : SDF_A_STATUS2;
      xfer(1'b1, addr, rnd() & rnd(), rnd(), rdata, err);
    end else if (pick < 94 && irq_writes) begin  // interrupt enables, FIFO threshold, MDEC
      case (rnd() % 4)
        0: addr = SDF_A_IRQ_EN;
        1: addr = SDF_A_IRQ_EN2;
        2: addr = ch2_addr(ch, SDF_O2_MDEC);
        default: addr = SDF_A_FIFO_CTRL;
      endcase
      xfer(1'b1, addr, rnd(), rnd(), rdata, err);
    end else begin  // settings rewritten unchanged: GCTRL, CTRL with partial strobes
      if (rnd() % 2) begin
        addr = SDF_A_GCTRL;
        data = gctrl_q | (~SDF_M_GCTRL & rnd());
      end else begin
        addr = ch_addr(ch, SDF_O_CTRL);
        data = ctrl_q[ch] | (~SDF_M_CTRL & rnd());
      end
      xfer(1'b1, addr, data, rnd(), rdata, err);
    end
  endtask

  // Transfer server: the bench posts a request (req_q) and waits for it to clear, so that the
  // transfer code exists once (simulators inline tasks at every call).
  logic        req_q;
  logic        req_random;  // a random access instead of the posted one
  logic        req_irq_writes;
  logic        req_write;
  logic [11:0] req_addr;
  logic [31:0] req_wdata;
  logic [ 3:0] req_strb;
  logic [31:0] rsp_rdata;
  logic        rsp_err;

  initial begin : server
    req_q = 1'b0;
    forever begin
      wait (req_q);
      if (req_random) random_access(req_irq_writes);
      else xfer(req_write, req_addr, req_wdata, req_strb, rsp_rdata, rsp_err);
      req_q = 1'b0;
    end
  end
endmodule
