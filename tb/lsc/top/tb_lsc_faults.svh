// Comparator-internal fault injection of the lsc_top bench (included inside tb_lsc_top): the
// lines of the fault table of the lockstep comparator specification, section 6, each stuck at
// 0, stuck at 1 or flipped for one cycle from the bench (force and release on nets, a deposit
// on flops), never by a switch in the RTL. Line ids, paths and stages: the LSC_FL_* lines below;
// the test plan lists them with the detection each must show.

// ------------------------------------------------------------ fault commands
integer fl_line;  // line id
integer fl_idx;  // bit or group index on the line
integer fl_kind;  // FK_*
logic   fl_cmd;  // toggled to apply the command
localparam integer FK_RELEASE = 0;
localparam integer FK_STUCK0 = 1;
localparam integer FK_STUCK1 = 2;
localparam integer FK_FLIP = 3;
initial begin
  fl_line = -1;
  fl_idx  = -1;
  fl_kind = FK_RELEASE;
  fl_cmd  = 1'b0;
end

// a net: forced and released; a flip forces the inverted value for one cycle
`define LSC_FL_NET(ID, PATH, N) \
  for (genvar fi = 0; fi < N; fi++) begin : g_fl_``ID \
    logic fl_v; \
    always @(fl_cmd) if (fl_line == ID && fl_idx == fi) begin \
      case (fl_kind) \
        FK_STUCK0: force PATH[fi] = 1'b0; \
        FK_STUCK1: force PATH[fi] = 1'b1; \
        FK_FLIP: begin \
          fl_v = ~PATH[fi]; \
          force PATH[fi] = fl_v; \
        end \
        default: release PATH[fi]; \
      endcase \
    end \
  end
// a flop: stuck by force; a flip is a deposit of the inverted value (held until the next edge)
`define LSC_FL_REG(ID, PATH, N) \
  for (genvar fi = 0; fi < N; fi++) begin : g_fl_``ID \
    always @(fl_cmd) if (fl_line == ID && fl_idx == fi) begin \
      case (fl_kind) \
        FK_STUCK0: force PATH[fi] = 1'b0; \
        FK_STUCK1: force PATH[fi] = 1'b1; \
        FK_FLIP: PATH[fi] = ~PATH[fi]; \
        default: release PATH[fi]; \
      endcase \
    end \
  end
`define LSC_FL_NET1(ID, PATH) \
  always @(fl_cmd) if (fl_line == ID) begin : g_fl_``ID \
    logic fl_v; \
    case (fl_kind) \
      FK_STUCK0: force PATH = 1'b0; \
      FK_STUCK1: force PATH = 1'b1; \
      FK_FLIP: begin \
        fl_v = ~PATH; \
        force PATH = fl_v; \
      end \
      default: release PATH; \
    endcase \
  end
`define LSC_FL_REG1(ID, PATH) \
  always @(fl_cmd) if (fl_line == ID) begin \
    case (fl_kind) \
      FK_STUCK0: force PATH = 1'b0; \
      FK_STUCK1: force PATH = 1'b1; \
      FK_FLIP: PATH = ~PATH; \
      default: release PATH; \
    endcase \
  end

// operand lines (per bit)
`LSC_FL_NET(0, lsc_main, W)  // the pins: the bench's own drivers
`LSC_FL_NET(1, lsc_shadow, W)
`LSC_FL_NET(2, u_dut.dly_main, W)
`LSC_FL_NET(3, u_dut.st_flip_a, W)
`LSC_FL_NET(4, u_dut.st_flip_b, W)
`LSC_FL_NET(5, u_dut.u_cmp.u_tree_xor.txor_diff, W)
`LSC_FL_NET(6, u_dut.u_cmp.u_tree_eq.teq_same, W)
// group lines
`LSC_FL_NET(7, u_dut.u_cmp.u_tree_xor.txor_mis, G)
`LSC_FL_NET(8, u_dut.u_cmp.u_tree_eq.teq_eq, G)
`LSC_FL_REG(9, u_dut.u_cmp.u_tree_xor.txor_mis_q, G)
`LSC_FL_REG(10, u_dut.u_cmp.u_tree_eq.teq_eq_q, G)
`LSC_FL_NET(11, u_dut.cmp_dis, G)
`LSC_FL_NET(12, u_dut.u_err.err_en_a, G)
`LSC_FL_NET(13, u_dut.u_err.err_en_b, G)
`LSC_FL_NET(14, u_dut.u_err.err_hit_a, G)
`LSC_FL_NET(15, u_dut.u_err.err_ok_b, G)
`LSC_FL_REG(16, u_dut.u_regs.regs_gmask, G)
`LSC_FL_REG(17, u_dut.u_regs.regs_gmask_n, G)
// single lines
`LSC_FL_NET1(18, u_dut.u_err.err_any_a)
`LSC_FL_NET1(19, u_dut.u_err.err_all_ok_b)
`LSC_FL_REG1(20, u_dut.u_err.err_act_q)
`LSC_FL_REG1(21, u_dut.u_err.err_act_b_q)
`LSC_FL_REG1(22, u_dut.u_err.err_p_q)
`LSC_FL_REG1(23, u_dut.u_err.err_n_q)
`LSC_FL_REG1(24, u_dut.u_regs.regs_en)
`LSC_FL_REG1(25, u_dut.u_regs.regs_en_n)
`LSC_FL_NET1(26, u_dut.err_dis_any)
// self-test sequence flops, mismatch pulse, chosen-bit decoder
`LSC_FL_REG(27, u_dut.u_selftest.st_seq_q, 4)
`LSC_FL_REG1(28, u_dut.u_err.err_mis_q)
`LSC_FL_NET(29, u_dut.u_selftest.st_sel, W)
localparam integer FL_LINES = 30;

// Per line: width (W, G, 1 or 4), stage of the sample's result it carries (cycle ending at
// shadow sample edge s + stage; -9 for the main pin, whose value is sampled DELAY earlier),
// whether a one-cycle flip in a quiet sample must show (it carries the "no error" value
// there and a flip turns it into an error or a code violation) and whether a flip in the
// cycle that carries a real mismatch must show (it carries the mismatch there).
function automatic integer fl_width(input integer line);
  if (line <= 6 || line == 29) fl_width = W;
  else if (line <= 17) fl_width = G;
  else if (line == 27) fl_width = 4;
  else fl_width = 1;
endfunction

function automatic integer fl_stage(input integer line);
  case (line)
    0: fl_stage = -9;
    1, 2, 3, 4, 5, 6, 7, 8: fl_stage = 0;
    22, 23, 28: fl_stage = 2;
    default: fl_stage = 1;
  endcase
endfunction

function automatic logic fl_quiet_shows(input integer line);
  fl_quiet_shows = !(line == 12 || line == 13 || line == 20 || line == 21 || line == 29);
endfunction

function automatic logic fl_mis_shows(input integer line);
  fl_mis_shows = !(line <= 2 || line == 27 || line == 29);
endfunction

// the decoder's lines stuck at 1 flip a second bit of the group: harmless, not detected
// (lockstep comparator specification, section 6)
function automatic logic fl_stuck_shows(input integer line, input integer kind);
  fl_stuck_shows = !(line == 29 && kind == FK_STUCK1);
endfunction

function automatic string fl_name(input integer line);
  case (line)
    0: fl_name = "lsc_main";
    1: fl_name = "lsc_shadow";
    2: fl_name = "dly_main";
    3: fl_name = "st_flip_a";
    4: fl_name = "st_flip_b";
    5: fl_name = "txor_diff";
    6: fl_name = "teq_same";
    7: fl_name = "txor_mis";
    8: fl_name = "teq_eq";
    9: fl_name = "txor_mis_q";
    10: fl_name = "teq_eq_q";
    11: fl_name = "cmp_dis";
    12: fl_name = "err_en_a";
    13: fl_name = "err_en_b";
    14: fl_name = "err_hit_a";
    15: fl_name = "err_ok_b";
    16: fl_name = "regs_gmask";
    17: fl_name = "regs_gmask_n";
    18: fl_name = "err_any_a";
    19: fl_name = "err_all_ok_b";
    20: fl_name = "err_act_a_q";
    21: fl_name = "err_act_b_q";
    22: fl_name = "err_p_q";
    23: fl_name = "err_n_q";
    24: fl_name = "regs_en";
    25: fl_name = "regs_en_n";
    26: fl_name = "err_dis_any";
    27: fl_name = "st_seq_q";
    28: fl_name = "err_mis_q";
    default: fl_name = "st_sel";
  endcase
endfunction

task automatic fl_apply(input integer line, input integer idx, input integer kind);
  fl_line = line;
  fl_idx  = idx;
  fl_kind = kind;
  fl_cmd  = ~fl_cmd;
  #0;
endtask

// the group of bit or group index idx on line
function automatic integer fl_group(input integer line, input integer idx);
  integer g;
  fl_group = 0;
  if (fl_width(line) == W) begin
    for (g = 0; g < G; g = g + 1) if (idx >= grp_start(g) && idx <= grp_end(g)) fl_group = g;
  end else if (fl_width(line) == G) fl_group = idx;
  else fl_group = rand_range(0, G - 1);
endfunction

// ------------------------------------------------------------ evidence
// Watches the pins while a fault is in: a code violation, or a mismatch while the bench
// injects none (quiet), sets the evidence flags; STATUS and ST_RESULT are read after.
logic fl_watch;
logic fl_quiet;
logic fl_seen_code;  // (0,0) or (1,1) on the pair
logic fl_seen_mis;  // (1,0) in a quiet window
logic fl_seen_pair_mis;  // (1,0) at any time
always @(negedge clk) begin
  if (fl_watch) begin
    if (lsc_err_p == lsc_err_n) fl_seen_code = 1'b1;
    if (lsc_err_p && !lsc_err_n) begin
      fl_seen_pair_mis = 1'b1;
      if (fl_quiet) fl_seen_mis = 1'b1;
    end
  end
end

// One injection. mode 0: stuck-at (quiet window, a real mismatch on the line's bit or
// group, a self-test aimed at that bit); mode 1: a one-cycle flip in a quiet sample;
// mode 2: a one-cycle flip in the cycle that carries a real mismatch of the line's bit.
// Returns whether the fault showed (mismatch without an injected one, code violation,
// FAULT, an unexpected STATUS bit, self-test FAIL or a missing ST_DONE).
task automatic fl_one(input integer line, input integer idx, input integer kind, input integer mode,
                      output logic shown);
  integer g;
  integer bit_idx;
  integer s_edge;
  integer stage;
  logic [31:0] status;
  logic [31:0] pre_status;
  logic [31:0] result;
  logic [W-1:0] mask;
  pre_status = 32'd0;
  g = fl_group(line, idx);
  bit_idx = (fl_width(line) == W) ? idx : grp_start(g) + rand_range(0, grp_size(g) - 1);
  do_reset(2);
  wr_ok(LSC_A_CTRL, 32'd1);
  wr_ok(12'(LSC_A_ST_BIT0 + 4 * (g / 4)), 32'(bit_idx - grp_start(g)) << (8 * (g % 4)));
  cycles(DELAY + 3);
  fl_seen_code = 1'b0;
  fl_seen_mis = 1'b0;
  fl_seen_pair_mis = 1'b0;
  fl_quiet = 1'b1;
  fl_watch = 1'b1;
  mask = '0;
  mask[bit_idx] = 1'b1;
  stage = fl_stage(line);
  if (mode == 0) begin
    @(negedge clk);
    #1 fl_apply(line, idx, kind);
    cycles(24);
    // a real mismatch on the line's bit with its group masked, then with comparison off:
    // neither may show (a (1,0) there is evidence too)
    wr_ok(LSC_A_GMASK, ~(32'd1 << g));
    @(negedge clk);
    #1 shadow_mask = mask;
    cycles(DELAY + 6);
    wr_ok(LSC_A_GMASK, 32'hFFFF_FFFF);
    wr_ok(LSC_A_CTRL, 32'd0);
    @(negedge clk);
    #1 shadow_mask = mask;
    cycles(DELAY + 6);
    wr_ok(LSC_A_CTRL, 32'd1);
    cycles(3);
    rd(LSC_A_STATUS, status);
    pre_status = status;
    // a real mismatch on the line's bit, then a self-test on it
    @(negedge clk);
    #1 fl_quiet = 1'b0;
    shadow_mask = mask;
    cycles(DELAY + 6);
    wr(LSC_A_ST_CTRL, 32'(1 << LSC_F_ST_START));
    cycles(10);
  end else if (mode == 1) begin
    @(negedge clk);
    #1 fl_apply(line, idx, FK_FLIP);
    @(posedge clk);
    #1 fl_apply(line, idx, FK_RELEASE);
    cycles(DELAY + 6);
  end else begin
    // real mismatch sampled at edge s (shadow side; main side for the main pin), the flip
    // in the cycle ending at s + stage
    @(negedge clk);
    #1 fl_quiet = 1'b0;
    if (stage == -9) main_mask = mask;
    else shadow_mask = mask;
    s_edge = edge_n + 2;
    if (stage == -9) stage = 0;
    while (edge_n < s_edge + stage - 1) begin
      @(posedge clk);
      #1;
    end
    // the tree inputs carry the sample from the falling edge on (the source drives it there)
    if (stage == 0) begin
      @(negedge clk);
      #1;
    end
    fl_apply(line, idx, FK_FLIP);
    @(posedge clk);
    #1 fl_apply(line, idx, FK_RELEASE);
    cycles(DELAY + 6);
  end
  fl_apply(line, idx, FK_RELEASE);
  cycles(2);
  fl_watch = 1'b0;
  rd(LSC_A_STATUS, status);
  rd(LSC_A_ST_RESULT, result);
  shown = fl_seen_code || fl_seen_mis || status[LSC_F_FAULT] || result != 0 || pre_status != 0;
  if (mode == 0) shown = shown || !status[LSC_F_ST_DONE];
  else shown = shown || status[LSC_F_ST_DONE];
  if (mode == 1) shown = shown || status[LSC_F_MISMATCH];
endtask

integer fl_total;
integer fl_shown;
integer fl_silent;

task automatic scen_faults();
  integer line;
  integer idx;
  integer kind;
  integer mode;
  logic   shown;
  integer only_line;
  integer skip_line;
  if (!$value$plusargs("fault_line=%d", only_line)) only_line = -1;
  if (!$value$plusargs("fault_skip=%d", skip_line)) skip_line = -1;
  compare_on = 1'b0;  // the model is fault-free; the pins are judged by the evidence rules
  vec_pct = 100;
`ifdef LSC_TB_SVA
  tb_lsc_top.u_dut.u_err_chk.faults_injected = 1'b1;
`endif
  fl_total  = 0;
  fl_shown  = 0;
  fl_silent = 0;
  fl_watch  = 1'b0;
  for (line = 0; line < FL_LINES; line = line + 1) begin
    if ((only_line >= 0 && line != only_line) || line == skip_line) continue;
    for (idx = 0; idx < fl_width(line); idx = idx + 1) begin
      for (mode = 0; mode < 3; mode = mode + 1) begin
        for (kind = FK_STUCK0; kind <= ((mode == 0) ? FK_STUCK1 : FK_STUCK0); kind = kind + 1) begin
          if ((mode == 1 && !fl_quiet_shows(
                  line
              )) || (mode == 2 && !fl_mis_shows(
                  line
              )) || (mode == 0 && !fl_stuck_shows(
                  line, kind
              )))
            continue;
          fl_one(line, idx, kind, mode, shown);
          fl_total = fl_total + 1;
          if (shown) fl_shown = fl_shown + 1;
          else begin
            fl_silent = fl_silent + 1;
            $display(
                "tb_lsc_top: SILENT fault: %s[%0d] %s", fl_name(line), idx,
                mode == 0 ? (kind == FK_STUCK0 ? "stuck at 0" : "stuck at 1") : (mode == 1 ? "flip in a quiet sample" : "flip with a mismatch"));
          end
        end
      end
    end
  end
  $display("tb_lsc_top: %0d comparator faults injected, %0d detected, %0d silent", fl_total,
           fl_shown, fl_silent);
  check(fl_total > 0 && fl_silent == 0, "comparator faults not detected");
`ifdef LSC_TB_SVA
  tb_lsc_top.u_dut.u_err_chk.faults_injected = 1'b0;
`endif
endtask
