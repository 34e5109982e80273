// Unit test of sdf_regs (sigma-delta front end specification, sections 9 and 10.11) against a
// register model typed from the tables: reset values, RW, RW* locks, staged live settings (next
// sets, PEND, commit at a boundary or a stop), RO, W1C, W, reserved bits, PSTRB, every PSLVERR
// case, PRDATA and PSLVERR timing, sticky status with MDERR, MDEC counts, DATA of eight channels,
// sync pulse, IRQ_SUM, sdf_irq and every regs_* output. Directed cases, random legal and illegal
// traffic with idle-bus noise, random hardware inputs and boundaries, reset in operation (also
// mid-transfer).
module tb_sdf_regs;
  `include "sdf_defs.vh"

  localparam integer RANDOM_TRANSFERS = 60000;
  localparam integer WATCHDOG_CYCLES = 1000000;
  localparam integer NCH = SDF_NCH;

  // register kinds of the address decoder
  typedef enum int {
    K_NONE,
    K_ID,
    K_GCTRL,
    K_SYNC,
    K_FIFO_CTRL,
    K_FIFO_STAT,
    K_IRQ_SUM,
    K_STATUS,
    K_STATUS2,
    K_IRQ_EN,
    K_IRQ_EN2,
    K_LIVE,
    K_CTRL,
    K_CLK,
    K_DF,
    K_DF_OFS,
    K_CMP,
    K_CMP_THR,
    K_SUP,
    K_DATA,
    K_PEND,
    K_EVF,
    K_DF_NXT,
    K_OFS_NXT,
    K_CMP_NXT,
    K_THR_NXT,
    K_MDEC
  } kind_t;

  // Reset values and writable bits, typed in from the register tables of section 9.
  localparam logic [31:0] ID_VALUE = 32'h5344_4602;
  localparam logic [31:0] RESET_DF = 32'h0003_3F03;
  localparam logic [31:0] RESET_CMP = 32'h0000_0F03;
  localparam logic [31:0] RESET_CMP_THR = 32'h7FFF_8000;
  localparam logic [31:0] MASK_GCTRL = 32'h0000_3F01;
  localparam logic [31:0] MASK_FIFO_CTRL = 32'h0000_001F;
  localparam logic [31:0] MASK_STATUS2 = 32'h00FF_00FF;
  localparam logic [31:0] MASK_IRQ_EN2 = 32'h00FF_01FF;
  localparam logic [31:0] MASK_CTRL = 32'h0000_000F;
  localparam logic [31:0] MASK_CLK = 32'h00FF_7F07;
  localparam logic [31:0] MASK_EVF = 32'h9F1F_9F1F;
  localparam logic [31:0] MASK_DF = 32'h001F_FF07;
  localparam logic [31:0] MASK_CMP = 32'hFFFF_1F03;
  localparam logic [31:0] MASK_SUP = 32'h00FF_FFFF;

  logic clk;
  logic rst_n;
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
  logic sync_pin_q;
  logic [NCH-1:0] cmp_hi_q;  // the live comparator flags (the event filters' outputs)
  logic [NCH-1:0] cmp_lo_q;
  logic [NCH-1:0] sup_loss_q;
  logic [NCH-1:0] sup_stuck_q;
  logic [NCH-1:0] sup_mderr_q;
  logic [NCH-1:0] fifo_drop_q;
  logic [SDF_FIFO_LVL_W-1:0] fifo_level_q;
  logic [NCH-1:0] comb_valid_q;
  logic [NCH*SDF_DATA_W-1:0] comb_data_q;
  logic [NCH-1:0] comb_sat_q;
  logic [NCH-1:0] integ_bound_q;
  logic [NCH-1:0] cmp_bound_q;
  logic regs_irq_q;
  logic regs_mclk_en;
  logic [5:0] regs_mclk_div;
  logic [NCH-1:0] regs_ch_en;
  logic [NCH-1:0] regs_df_run;
  logic [NCH-1:0] regs_cmp_run;
  logic [NCH-1:0] regs_sync_en;
  logic regs_sync_pulse;
  logic [NCH*2-1:0] regs_mode;
  logic [NCH-1:0] regs_ckpol;
  logic [NCH*7-1:0] regs_sdly;
  logic [NCH*8-1:0] regs_mper;
  logic [NCH-1:0] regs_evf_hi_en;
  logic [NCH*5-1:0] regs_evf_hi_w_m1;
  logic [NCH*5-1:0] regs_evf_hi_t_m1;
  logic [NCH-1:0] regs_evf_lo_en;
  logic [NCH*5-1:0] regs_evf_lo_w_m1;
  logic [NCH*5-1:0] regs_evf_lo_t_m1;
  logic [NCH*3-1:0] regs_df_ord;
  logic [NCH*8-1:0] regs_df_ratio_m1;
  logic [NCH*5-1:0] regs_df_shift;
  logic [NCH*32-1:0] regs_df_ofs;
  logic [NCH*2-1:0] regs_cmp_ord;
  logic [NCH*5-1:0] regs_cmp_ratio_m1;
  logic [NCH*16-1:0] regs_cmp_hyst;
  logic [NCH*16-1:0] regs_thr_hi;
  logic [NCH*16-1:0] regs_thr_lo;
  logic [NCH*16-1:0] regs_timeout;
  logic [NCH*8-1:0] regs_stuck_n;

  int unsigned seed;
  int unsigned check_count;
  int unsigned cycle_count;
  int unsigned read_count;
  int unsigned write_count;
  int unsigned error_count;
  int unsigned lock_error_count;
  int unsigned range_error_count;
  int unsigned sticky_set_count;
  int unsigned sync_pulse_count;
  int unsigned irq_rise_count;
  int unsigned staged_count;
  int unsigned commit_count;
  int unsigned mderr_count;

  // Register model: the state after the last modelled edge.
  longint edge_no;
  logic [31:0] m_gctrl;
  logic [31:0] m_fifo_ctrl;
  logic [31:0] m_status;
  logic [31:0] m_status2;
  logic [31:0] m_irq_en;
  logic [31:0] m_irq_en2;
  logic [31:0] m_ctrl[NCH];
  logic [31:0] m_clk[NCH];
  logic [31:0] m_df[NCH];
  logic [31:0] m_df_ofs[NCH];
  logic [31:0] m_cmp[NCH];
  logic [31:0] m_cmp_thr[NCH];
  logic [31:0] m_sup[NCH];
  logic [31:0] m_data[NCH];
  // release 1.1: next sets (words as written), PEND, EVF, decode-error counts; m_df, m_df_ofs,
  // m_cmp and m_cmp_thr hold the sets in force
  logic [31:0] n_df[NCH];
  logic [31:0] n_df_ofs[NCH];
  logic [31:0] n_cmp[NCH];
  logic [31:0] n_cmp_thr[NCH];
  bit m_df_pend[NCH];
  bit m_cmp_pend[NCH];
  logic [31:0] m_evf[NCH];
  logic [15:0] m_mdec[NCH];
  logic [31:0] m_live_prev;
  logic m_sync_prev;
  logic m_irq;
  logic [31:0] m_prdata;
  logic m_pslverr;
  logic m_sync_pulse;
  // the decision of the transfer in its access phase
  bit tr_error;
  // Hardware inputs are held at 0 for a few edges after reset (the edge detectors' history).
  int quiet_edges;
  bit started;  // the model runs from the first reset on
  bit hw_random;  // the random driver of the hardware inputs is on

  sdf_regs u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .PSEL             (PSEL),
      .PENABLE          (PENABLE),
      .PWRITE           (PWRITE),
      .PADDR            (PADDR),
      .PWDATA           (PWDATA),
      .PSTRB            (PSTRB),
      .PPROT            (PPROT),
      .PRDATA           (PRDATA),
      .PREADY           (PREADY),
      .PSLVERR          (PSLVERR),
      .sync_pin_q       (sync_pin_q),
      .evf_hi           (cmp_hi_q),
      .evf_lo           (cmp_lo_q),
      .sup_loss_q       (sup_loss_q),
      .sup_stuck_q      (sup_stuck_q),
      .sup_mderr_q      (sup_mderr_q),
      .fifo_drop_q      (fifo_drop_q),
      .fifo_level_q     (fifo_level_q),
      .comb_valid_q     (comb_valid_q),
      .comb_data_q      (comb_data_q),
      .comb_sat_q       (comb_sat_q),
      .integ_bound_q    (integ_bound_q),
      .cmp_bound_q      (cmp_bound_q),
      .regs_irq_q       (regs_irq_q),
      .regs_mclk_en     (regs_mclk_en),
      .regs_mclk_div    (regs_mclk_div),
      .regs_ch_en       (regs_ch_en),
      .regs_df_run      (regs_df_run),
      .regs_cmp_run     (regs_cmp_run),
      .regs_sync_en     (regs_sync_en),
      .regs_sync_pulse  (regs_sync_pulse),
      .regs_mode        (regs_mode),
      .regs_ckpol       (regs_ckpol),
      .regs_sdly        (regs_sdly),
      .regs_mper        (regs_mper),
      .regs_df_ord      (regs_df_ord),
      .regs_df_ratio_m1 (regs_df_ratio_m1),
      .regs_df_shift    (regs_df_shift),
      .regs_df_ofs      (regs_df_ofs),
      .regs_cmp_ord     (regs_cmp_ord),
      .regs_cmp_ratio_m1(regs_cmp_ratio_m1),
      .regs_cmp_hyst    (regs_cmp_hyst),
      .regs_thr_hi      (regs_thr_hi),
      .regs_thr_lo      (regs_thr_lo),
      .regs_evf_hi_en   (regs_evf_hi_en),
      .regs_evf_hi_w_m1 (regs_evf_hi_w_m1),
      .regs_evf_hi_t_m1 (regs_evf_hi_t_m1),
      .regs_evf_lo_en   (regs_evf_lo_en),
      .regs_evf_lo_w_m1 (regs_evf_lo_w_m1),
      .regs_evf_lo_t_m1 (regs_evf_lo_t_m1),
      .regs_timeout     (regs_timeout),
      .regs_stuck_n     (regs_stuck_n)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > WATCHDOG_CYCLES) $fatal(1, "watchdog: test hung");
  end

  function automatic int unsigned rand_range(input int unsigned lo, input int unsigned hi);
    rand_range = lo + ($urandom % (hi - lo + 1));
  endfunction

  // ------------------------------------------------------------------ register model

  function automatic kind_t decode(input logic [11:0] addr, output int channel);
    channel = 0;
    decode  = K_NONE;
    if (addr[1:0] != 2'b00) return K_NONE;
    if (addr >= 12'h200 && addr < 12'h300) begin
      channel = int'((addr - 12'h200) >> 5);
      case (addr[4:0])
        5'h00:   decode = K_PEND;
        5'h04:   decode = K_EVF;
        5'h08:   decode = K_DF_NXT;
        5'h0C:   decode = K_OFS_NXT;
        5'h10:   decode = K_CMP_NXT;
        5'h14:   decode = K_THR_NXT;
        5'h18:   decode = K_MDEC;
        default: decode = K_NONE;
      endcase
      return decode;
    end
    if (addr >= 12'h100 && addr < 12'h200) begin
      channel = int'((addr - 12'h100) >> 5);
      case (addr[4:0])
        5'h00:   decode = K_CTRL;
        5'h04:   decode = K_CLK;
        5'h08:   decode = K_DF;
        5'h0C:   decode = K_DF_OFS;
        5'h10:   decode = K_CMP;
        5'h14:   decode = K_CMP_THR;
        5'h18:   decode = K_SUP;
        default: decode = K_DATA;
      endcase
      return decode;
    end
    case (addr)
      12'h000: decode = K_ID;
      12'h004: decode = K_GCTRL;
      12'h008: decode = K_SYNC;
      12'h00C: decode = K_FIFO_CTRL;
      12'h010: decode = K_FIFO_STAT;
      12'h014: decode = K_IRQ_SUM;
      12'h020: decode = K_STATUS;
      12'h024: decode = K_STATUS2;
      12'h028: decode = K_IRQ_EN;
      12'h02C: decode = K_IRQ_EN2;
      12'h030: decode = K_LIVE;
      default: decode = K_NONE;
    endcase
  endfunction

  function automatic logic [31:0] live_word;
    live_word = {sup_stuck_q, sup_loss_q, cmp_lo_q, cmp_hi_q};
  endfunction

  function automatic bit fifo_irq_cond;
    fifo_irq_cond = m_irq_en2[8] && m_fifo_ctrl[4:0] != 0 && fifo_level_q >= m_fifo_ctrl[4:0];
  endfunction

  function automatic logic [31:0] irq_sum;
    logic [31:0] enabled;
    enabled = m_status & m_irq_en;
    irq_sum = '0;
    for (int c = 0; c < NCH; c++)
      irq_sum[c] = enabled[c] | enabled[8+c] | enabled[16+c] | enabled[24+c] |
          (m_status2[c] & m_irq_en2[c]) | (m_status2[16+c] & m_irq_en2[16+c]);
    irq_sum[8] = fifo_irq_cond();
  endfunction

  // Read value of a register in the current state (inputs as sampled by the coming edge).
  function automatic logic [31:0] read_value(input kind_t kind, input int channel);
    case (kind)
      K_ID: read_value = ID_VALUE;
      K_GCTRL: read_value = m_gctrl;
      K_SYNC: read_value = 32'd0;
      K_FIFO_CTRL: read_value = m_fifo_ctrl;
      K_FIFO_STAT: read_value = {27'd0, fifo_level_q};
      K_IRQ_SUM: read_value = irq_sum();
      K_STATUS: read_value = m_status;
      K_STATUS2: read_value = m_status2;
      K_IRQ_EN: read_value = m_irq_en;
      K_IRQ_EN2: read_value = m_irq_en2;
      K_LIVE: read_value = live_word();
      K_CTRL: read_value = m_ctrl[channel];
      K_CLK: read_value = m_clk[channel];
      K_DF: read_value = m_df[channel];
      K_DF_OFS: read_value = m_df_ofs[channel];
      K_CMP: read_value = m_cmp[channel];
      K_CMP_THR: read_value = m_cmp_thr[channel];
      K_SUP: read_value = m_sup[channel];
      K_DATA: read_value = m_data[channel];
      K_PEND: read_value = {30'd0, m_cmp_pend[channel], m_df_pend[channel]};
      K_EVF: read_value = m_evf[channel];
      K_DF_NXT: read_value = n_df[channel];
      K_OFS_NXT: read_value = n_df_ofs[channel];
      K_CMP_NXT: read_value = n_cmp[channel];
      K_THR_NXT: read_value = n_cmp_thr[channel];
      K_MDEC: read_value = {16'd0, m_mdec[channel]};
      default: read_value = 32'd0;
    endcase
  endfunction

  function automatic logic [31:0] strobe_mask(input logic [3:0] strobe);
    for (int b = 0; b < 4; b++) strobe_mask[8*b+:8] = {8{strobe[b]}};
  endfunction

  // locked as a whole while EN = 1; DF and CMP: their structural fields only
  function automatic bit is_locked_kind(input kind_t kind);
    is_locked_kind = kind inside {K_CLK, K_SUP, K_EVF};
  endfunction

  function automatic bit is_read_only(input kind_t kind);
    is_read_only = kind inside {K_ID, K_FIFO_STAT, K_IRQ_SUM, K_LIVE, K_DATA, K_PEND, K_DF_NXT,
                                K_OFS_NXT, K_CMP_NXT, K_THR_NXT};
  endfunction

  // the word a write merges into: the next set of a staged register
  function automatic logic [31:0] write_base(input kind_t kind, input int channel);
    case (kind)
      K_DF: write_base = n_df[channel];
      K_DF_OFS: write_base = n_df_ofs[channel];
      K_CMP: write_base = n_cmp[channel];
      K_CMP_THR: write_base = n_cmp_thr[channel];
      default: write_base = read_value(kind, channel);
    endcase
  endfunction

  // PSLVERR of a transfer, from the state when its setup phase ends.
  function automatic bit transfer_error(input logic [11:0] addr, input bit write,
                                        input logic [31:0] wdata, input logic [3:0] strobe,
                                        output int why);
    int           channel;
    kind_t        kind;
    logic  [31:0] merged;
    why = 0;
    kind = decode(addr, channel);
    transfer_error = 1'b0;
    if (kind == K_NONE) begin
      why = 1;
      return 1'b1;
    end
    if (!write) return 1'b0;
    if (is_read_only(kind)) begin
      why = 2;
      return 1'b1;
    end
    if (is_locked_kind(kind) && m_ctrl[channel][0]) begin
      why = 3;
      return 1'b1;
    end
    merged = (write_base(kind, channel) & ~strobe_mask(strobe)) | (wdata & strobe_mask(strobe));
    if (kind == K_DF && m_ctrl[channel][0] &&
        (merged[2:0] != m_df[channel][2:0] || merged[15:8] != m_df[channel][15:8])) begin
      why = 3;
      return 1'b1;
    end
    if (kind == K_CMP && m_ctrl[channel][0] &&
        (merged[1:0] != m_cmp[channel][1:0] || merged[12:8] != m_cmp[channel][12:8])) begin
      why = 3;
      return 1'b1;
    end
    if (kind == K_DF && (merged[2:0] < 3'd1 || merged[2:0] > 3'd4 || merged[15:8] < 8'd3)) begin
      why = 4;
      return 1'b1;
    end
    if (kind == K_CMP && merged[1:0] == 2'd0) begin
      why = 4;
      return 1'b1;
    end
    if (kind == K_CLK && merged[2] && (merged[0] || merged[23:16] < 8'd8)) begin
      why = 4;
      return 1'b1;
    end
    if (kind == K_EVF && (merged[12:8] > merged[4:0] || merged[28:24] > merged[20:16])) begin
      why = 4;
      return 1'b1;
    end
  endfunction

  task automatic model_reset;
    m_gctrl = '0;
    m_fifo_ctrl = '0;
    m_status = '0;
    m_status2 = '0;
    m_irq_en = '0;
    m_irq_en2 = '0;
    for (int c = 0; c < NCH; c++) begin
      m_ctrl[c] = '0;
      m_clk[c] = '0;
      m_df[c] = RESET_DF;
      m_df_ofs[c] = '0;
      m_cmp[c] = RESET_CMP;
      m_cmp_thr[c] = RESET_CMP_THR;
      m_sup[c] = '0;
      m_data[c] = '0;
      n_df[c] = RESET_DF;
      n_df_ofs[c] = '0;
      n_cmp[c] = RESET_CMP;
      n_cmp_thr[c] = RESET_CMP_THR;
      m_df_pend[c] = 1'b0;
      m_cmp_pend[c] = 1'b0;
      m_evf[c] = '0;
      m_mdec[c] = '0;
    end
    m_live_prev = '0;
    m_sync_prev = 1'b0;
    m_irq = 1'b0;
    m_prdata = '0;
    m_pslverr = 1'b0;
    m_sync_pulse = 1'b0;
    tr_error = 1'b0;
  endtask

  // One edge with the inputs as they are now.
  task automatic model_edge;
    bit           setup_end;
    bit           access_end;
    int           channel;
    int           why;
    kind_t        kind;
    logic  [31:0] smask;
    logic  [31:0] merged;
    logic  [31:0] w1c_clear;
    logic  [31:0] w1c2_clear;
    logic  [31:0] live;
    logic  [31:0] rises;
    logic  [31:0] next_prdata;
    bit           next_pslverr;
    bit           next_irq;
    bit           sw_sync;
    edge_no++;
    if (!rst_n) begin
      model_reset();
      return;
    end
    setup_end = PSEL && !PENABLE;
    access_end = PSEL && PENABLE;
    kind = decode(PADDR, channel);
    smask = strobe_mask(PSTRB);
    // outputs loaded at this edge, from the state before it
    next_prdata = '0;
    next_pslverr = 1'b0;
    if (setup_end) begin
      tr_error = transfer_error(PADDR, PWRITE, PWDATA, PSTRB, why);
      next_pslverr = tr_error;
      if (!PWRITE && !tr_error) next_prdata = read_value(kind, channel);
      if (tr_error) begin
        error_count++;
        if (why == 3) lock_error_count++;
        if (why == 4) range_error_count++;
      end
    end
    next_irq = |(m_status & m_irq_en) || |(m_status2[7:0] & m_irq_en2[7:0]) ||
        |(m_status2[23:16] & m_irq_en2[23:16]) || fifo_irq_cond();
    // commits of pending sets, with the state before the edge: a boundary or a stopped filter
    for (int c = 0; c < NCH; c++) begin
      if (m_df_pend[c] && (integ_bound_q[c] || !(m_ctrl[c][0] && m_ctrl[c][1]))) begin
        m_df[c] = n_df[c];
        m_df_ofs[c] = n_df_ofs[c];
        m_df_pend[c] = 1'b0;
        commit_count++;
      end
      if (m_cmp_pend[c] && (cmp_bound_q[c] || !(m_ctrl[c][0] && m_ctrl[c][2]))) begin
        m_cmp[c] = n_cmp[c];
        m_cmp_thr[c] = n_cmp_thr[c];
        m_cmp_pend[c] = 1'b0;
        commit_count++;
      end
    end
    // hardware events
    live = live_word();
    rises = live & ~m_live_prev;
    m_live_prev = live;
    sw_sync = 1'b0;
    w1c_clear = '0;
    w1c2_clear = '0;
    if (access_end && PWRITE && !tr_error) begin
      merged = (write_base(kind, channel) & ~smask) | (PWDATA & smask);
      write_count++;
      case (kind)
        K_GCTRL: m_gctrl = merged & MASK_GCTRL;
        K_SYNC: sw_sync = merged[0];
        K_FIFO_CTRL: m_fifo_ctrl = merged & MASK_FIFO_CTRL;
        K_STATUS: w1c_clear = PWDATA & smask;
        K_STATUS2: w1c2_clear = PWDATA & smask & MASK_STATUS2;
        K_IRQ_EN: m_irq_en = merged;
        K_IRQ_EN2: m_irq_en2 = merged & MASK_IRQ_EN2;
        K_CTRL: m_ctrl[channel] = merged & MASK_CTRL;
        K_CLK: m_clk[channel] = merged & MASK_CLK;
        K_DF, K_DF_OFS: begin
          if (kind == K_DF) n_df[channel] = merged & MASK_DF;
          else n_df_ofs[channel] = merged;
          if (m_ctrl[channel][0] && m_ctrl[channel][1]) begin
            m_df_pend[channel] = 1'b1;
            staged_count++;
          end else begin
            m_df[channel] = n_df[channel];
            m_df_ofs[channel] = n_df_ofs[channel];
          end
        end
        K_CMP, K_CMP_THR: begin
          if (kind == K_CMP) n_cmp[channel] = merged & MASK_CMP;
          else n_cmp_thr[channel] = merged;
          if (m_ctrl[channel][0] && m_ctrl[channel][2]) begin
            m_cmp_pend[channel] = 1'b1;
            staged_count++;
          end else begin
            m_cmp[channel] = n_cmp[channel];
            m_cmp_thr[channel] = n_cmp_thr[channel];
          end
        end
        K_SUP: m_sup[channel] = merged & MASK_SUP;
        K_EVF: m_evf[channel] = merged & MASK_EVF;
        K_MDEC: m_mdec[channel] = '0;
        default: $fatal(1, "bench: write to kind %0d without error", kind);
      endcase
    end
    if (access_end && !PWRITE) read_count++;
    m_status  = (m_status & ~w1c_clear) | rises;
    m_status2 = (m_status2 & ~w1c2_clear) | {8'd0, sup_mderr_q, 8'd0, fifo_drop_q};
    sticky_set_count += $countones(rises) + $countones(fifo_drop_q) + $countones(sup_mderr_q);
    for (int c = 0; c < NCH; c++) begin
      if (comb_valid_q[c]) m_data[c] = {15'd0, comb_sat_q[c], comb_data_q[16*c+:16]};
      if (sup_mderr_q[c]) begin
        if (m_mdec[c] != 16'hFFFF) m_mdec[c]++;
        mderr_count++;
      end
    end
    m_sync_pulse = sw_sync || (sync_pin_q && !m_sync_prev);
    m_sync_prev  = sync_pin_q;
    if (m_sync_pulse) sync_pulse_count++;
    if (next_irq && !m_irq) irq_rise_count++;
    m_irq = next_irq;
    m_prdata = next_prdata;
    m_pslverr = next_pslverr;
  endtask

  task automatic check_field(input string name, input logic [255:0] got,
                             input logic [255:0] expected);
    if (got !== expected)
      $fatal(1, "edge %0d: %s is %h, expected %h", edge_no, name, got, expected);
  endtask

  task automatic check_outputs;
    if (PREADY !== 1'b1) $fatal(1, "edge %0d: PREADY is not 1", edge_no);
    if (PRDATA !== m_prdata || PSLVERR !== m_pslverr)
      $fatal(
          1,
          "edge %0d: PRDATA %h PSLVERR %b, expected %h %b (PADDR %h PWRITE %b)",
          edge_no,
          PRDATA,
          PSLVERR,
          m_prdata,
          m_pslverr,
          PADDR,
          PWRITE
      );
    if (regs_irq_q !== m_irq)
      $fatal(1, "edge %0d: regs_irq_q %b, expected %b", edge_no, regs_irq_q, m_irq);
    if (regs_sync_pulse !== m_sync_pulse)
      $fatal(
          1, "edge %0d: regs_sync_pulse %b, expected %b", edge_no, regs_sync_pulse, m_sync_pulse
      );
    check_field("regs_mclk_en", 256'(regs_mclk_en), 256'(m_gctrl[0]));
    check_field("regs_mclk_div", 256'(regs_mclk_div), 256'(m_gctrl[13:8]));
    for (int c = 0; c < NCH; c++) begin
      check_field("regs_ch_en", 256'(regs_ch_en[c]), 256'(m_ctrl[c][0]));
      check_field("regs_df_run", 256'(regs_df_run[c]), 256'(m_ctrl[c][0] & m_ctrl[c][1]));
      check_field("regs_cmp_run", 256'(regs_cmp_run[c]), 256'(m_ctrl[c][0] & m_ctrl[c][2]));
      check_field("regs_sync_en", 256'(regs_sync_en[c]), 256'(m_ctrl[c][3]));
      check_field("regs_mode", 256'(regs_mode[2*c+:2]), 256'({m_clk[c][2], m_clk[c][0]}));
      check_field("regs_ckpol", 256'(regs_ckpol[c]), 256'(m_clk[c][1]));
      check_field("regs_sdly", 256'(regs_sdly[7*c+:7]), 256'(m_clk[c][14:8]));
      check_field("regs_mper", 256'(regs_mper[8*c+:8]), 256'(m_clk[c][23:16]));
      check_field("regs_evf_hi", 256'({
                  regs_evf_hi_en[c], regs_evf_hi_t_m1[5*c+:5], regs_evf_hi_w_m1[5*c+:5]}), 256'({
                  m_evf[c][15], m_evf[c][12:8], m_evf[c][4:0]}));
      check_field("regs_evf_lo", 256'({
                  regs_evf_lo_en[c], regs_evf_lo_t_m1[5*c+:5], regs_evf_lo_w_m1[5*c+:5]}), 256'({
                  m_evf[c][31], m_evf[c][28:24], m_evf[c][20:16]}));
      check_field("regs_df_ord", 256'(regs_df_ord[3*c+:3]), 256'(m_df[c][2:0]));
      check_field("regs_df_ratio_m1", 256'(regs_df_ratio_m1[8*c+:8]), 256'(m_df[c][15:8]));
      check_field("regs_df_shift", 256'(regs_df_shift[5*c+:5]), 256'(m_df[c][20:16]));
      check_field("regs_df_ofs", 256'(regs_df_ofs[32*c+:32]), 256'(m_df_ofs[c]));
      check_field("regs_cmp_ord", 256'(regs_cmp_ord[2*c+:2]), 256'(m_cmp[c][1:0]));
      check_field("regs_cmp_ratio_m1", 256'(regs_cmp_ratio_m1[5*c+:5]), 256'(m_cmp[c][12:8]));
      check_field("regs_cmp_hyst", 256'(regs_cmp_hyst[16*c+:16]), 256'(m_cmp[c][31:16]));
      check_field("regs_thr_hi", 256'(regs_thr_hi[16*c+:16]), 256'(m_cmp_thr[c][31:16]));
      check_field("regs_thr_lo", 256'(regs_thr_lo[16*c+:16]), 256'(m_cmp_thr[c][15:0]));
      check_field("regs_timeout", 256'(regs_timeout[16*c+:16]), 256'(m_sup[c][15:0]));
      check_field("regs_stuck_n", 256'(regs_stuck_n[8*c+:8]), 256'(m_sup[c][23:16]));
    end
    check_count++;
  endtask

  // ------------------------------------------------------------------ stimulus

  int live_toggle_pct;  // per-mille chance per flag and cycle
  int drop_pct;
  int valid_pct;
  int sync_toggle_pct;

  task automatic drive_hardware;
    if (!rst_n || quiet_edges > 0) begin
      cmp_hi_q = '0;
      cmp_lo_q = '0;
      sup_loss_q = '0;
      sup_stuck_q = '0;
      sup_mderr_q = '0;
      sync_pin_q = 1'b0;
      fifo_drop_q = '0;
      comb_valid_q = '0;
      integ_bound_q = '0;
      cmp_bound_q = '0;
      if (quiet_edges > 0) quiet_edges--;
      return;
    end
    for (int c = 0; c < NCH; c++) begin
      sup_mderr_q[c]   = rand_range(1, 1000) <= drop_pct / 2;
      integ_bound_q[c] = rand_range(1, 1000) <= 40;
      cmp_bound_q[c]   = rand_range(1, 1000) <= 40;
    end
    for (int c = 0; c < NCH; c++) begin
      if (rand_range(1, 1000) <= live_toggle_pct) cmp_hi_q[c] = ~cmp_hi_q[c];
      if (rand_range(1, 1000) <= live_toggle_pct) cmp_lo_q[c] = ~cmp_lo_q[c];
      if (rand_range(1, 1000) <= live_toggle_pct) sup_loss_q[c] = ~sup_loss_q[c];
      if (rand_range(1, 1000) <= live_toggle_pct) sup_stuck_q[c] = ~sup_stuck_q[c];
    end
    fifo_drop_q = '0;
    if (rand_range(1, 1000) <= drop_pct) fifo_drop_q[rand_range(0, NCH-1)] = 1'b1;
    if (rand_range(1, 1000) <= sync_toggle_pct) sync_pin_q = ~sync_pin_q;
    for (int c = 0; c < NCH; c++) comb_valid_q[c] = rand_range(1, 1000) <= valid_pct / 4;
    comb_data_q = {4{$urandom}};
    comb_sat_q  = 8'($urandom);
    if (rand_range(0, 15) == 0) begin
      if (rand_range(0, 1) && fifo_level_q < 16) fifo_level_q++;
      else if (fifo_level_q > 0) fifo_level_q--;
    end
  endtask

  // The model follows every edge and the outputs are checked after it, in their own processes
  // (one copy of the model and checks, whatever the number of call sites of step).
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) model_reset();
    else if (started) model_edge();
  end

  always @(negedge clk) begin
    #1;
    if (started) check_outputs();
  end

  // The hardware inputs of the coming edge, random unless a directed test drives them by hand.
  always @(negedge clk) if (started && hw_random) drive_hardware();

  task automatic step;
    @(negedge clk);
  endtask

  task automatic steps(input int count);
    repeat (count) step();
  endtask

  // Idle bus: PSEL low; PENABLE, PWRITE, address and data may move (no transfer).
  task automatic idle(input int cycles, input bit noise);
    repeat (cycles) begin
      PSEL = 1'b0;
      PENABLE = noise ? 1'($urandom) : 1'b0;
      if (noise) begin
        PWRITE = 1'($urandom);
        PADDR  = 12'($urandom);
        PWDATA = $urandom;
        PSTRB  = 4'($urandom);
        PPROT  = 3'($urandom);
      end
      step();
    end
  endtask

  // One APB transfer: setup, then access; returns PRDATA and PSLVERR of the access phase.
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strobe, output logic [31:0] rdata, output bit slverr);
    PSEL = 1'b1;
    PENABLE = 1'b0;
    PWRITE = write;
    PADDR = addr;
    PWDATA = write ? wdata : 32'($urandom);
    PSTRB = strobe;
    PPROT = 3'($urandom);
    step();
    PENABLE = 1'b1;
    rdata   = PRDATA;
    slverr  = PSLVERR;
    step();
    if (PRDATA !== 32'd0 || PSLVERR !== 1'b0)
      $fatal(1, "PRDATA or PSLVERR not 0 after the access phase");
    PSEL = 1'b0;
    PENABLE = 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] wdata,
                           input bit expect_error);
    logic [31:0] rdata;
    bit          slverr;
    apb(1'b1, addr, wdata, 4'hF, rdata, slverr);
    if (slverr !== expect_error)
      $fatal(1, "write %h to %h: PSLVERR %b, expected %b", wdata, addr, slverr, expect_error);
    check_count++;
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] rdata);
    bit slverr;
    apb(1'b0, addr, 32'd0, 4'h0, rdata, slverr);
  endtask

  task automatic apb_read_expect(input logic [11:0] addr, input logic [31:0] expected,
                                 input bit expect_error);
    logic [31:0] rdata;
    bit          slverr;
    apb(1'b0, addr, 32'd0, 4'h0, rdata, slverr);
    if (rdata !== expected || slverr !== expect_error)
      $fatal(
          1,
          "read %h: PRDATA %h PSLVERR %b, expected %h %b",
          addr,
          rdata,
          slverr,
          expected,
          expect_error
      );
    check_count++;
  endtask

  task automatic do_reset(input int cycles);
    rst_n = 1'b0;
    PSEL = 1'b0;
    PENABLE = 1'b0;
    fifo_level_q = '0;
    steps(cycles);
    rst_n = 1'b1;
    quiet_edges = 3;
  endtask

  function automatic logic [11:0] ch_addr(input int channel, input logic [4:0] offset);
    ch_addr = 12'h100 + 12'(channel) * 12'h020 + {7'd0, offset};
  endfunction

  function automatic logic [11:0] ch2_addr(input int channel, input logic [4:0] offset);
    ch2_addr = 12'h200 + 12'(channel) * 12'h020 + {7'd0, offset};
  endfunction

  // Every register's reset value, read back with literals from the tables.
  task automatic check_reset_values;
    apb_read_expect(12'h000, 32'h5344_4602, 1'b0);
    apb_read_expect(12'h004, 32'h0, 1'b0);
    apb_read_expect(12'h008, 32'h0, 1'b0);
    apb_read_expect(12'h00C, 32'h0, 1'b0);
    apb_read_expect(12'h010, 32'h0, 1'b0);
    apb_read_expect(12'h014, 32'h0, 1'b0);
    apb_read_expect(12'h020, 32'h0, 1'b0);
    apb_read_expect(12'h024, 32'h0, 1'b0);
    apb_read_expect(12'h028, 32'h0, 1'b0);
    apb_read_expect(12'h02C, 32'h0, 1'b0);
    apb_read_expect(12'h030, 32'h0, 1'b0);
    for (int c = 0; c < NCH; c++) begin
      apb_read_expect(ch_addr(c, 5'h00), 32'h0, 1'b0);
      apb_read_expect(ch_addr(c, 5'h04), 32'h0, 1'b0);
      apb_read_expect(ch_addr(c, 5'h08), 32'h0003_3F03, 1'b0);
      apb_read_expect(ch_addr(c, 5'h0C), 32'h0, 1'b0);
      apb_read_expect(ch_addr(c, 5'h10), 32'h0000_0F03, 1'b0);
      apb_read_expect(ch_addr(c, 5'h14), 32'h7FFF_8000, 1'b0);
      apb_read_expect(ch_addr(c, 5'h18), 32'h0, 1'b0);
      apb_read_expect(ch_addr(c, 5'h1C), 32'h0, 1'b0);
      apb_read_expect(ch2_addr(c, 5'h00), 32'h0, 1'b0);
      apb_read_expect(ch2_addr(c, 5'h04), 32'h0, 1'b0);
      apb_read_expect(ch2_addr(c, 5'h08), 32'h0003_3F03, 1'b0);
      apb_read_expect(ch2_addr(c, 5'h0C), 32'h0, 1'b0);
      apb_read_expect(ch2_addr(c, 5'h10), 32'h0000_0F03, 1'b0);
      apb_read_expect(ch2_addr(c, 5'h14), 32'h7FFF_8000, 1'b0);
      apb_read_expect(ch2_addr(c, 5'h18), 32'h0, 1'b0);
      apb_read_expect(ch2_addr(c, 5'h1C), 32'h0, 1'b1);
    end
    // outside the map and misaligned: PSLVERR, PRDATA 0
    apb_read_expect(12'h018, 32'h0, 1'b1);
    apb_read_expect(12'h01C, 32'h0, 1'b1);
    apb_read_expect(12'h034, 32'h0, 1'b1);
    apb_read_expect(12'h0FC, 32'h0, 1'b1);
    apb_read_expect(12'h300, 32'h0, 1'b1);
    apb_read_expect(12'hFFC, 32'h0, 1'b1);
    apb_read_expect(12'h001, 32'h0, 1'b1);
    apb_read_expect(12'h10A, 32'h0, 1'b1);
    apb_read_expect(12'h1FF, 32'h0, 1'b1);
  endtask

  // Access rules of 9.1, directed.
  task automatic directed_access;
    logic [31:0] rdata;
    bit          slverr;
    // RO registers
    hw_random = 1'b0;
    apb_write(ch2_addr(3, 5'h18), 32'h0, 1'b0);  // MDEC: any write clears
    hw_random = 1'b1;
    apb_write(12'h000, 32'hFFFF_FFFF, 1'b1);
    apb_write(12'h010, 32'hFFFF_FFFF, 1'b1);
    apb_write(12'h014, 32'hFFFF_FFFF, 1'b1);
    apb_write(12'h030, 32'hFFFF_FFFF, 1'b1);
    apb_write(ch_addr(5, 5'h1C), 32'hFFFF_FFFF, 1'b1);
    apb_write(12'h018, 32'h1, 1'b1);
    apb_write(12'h200, 32'h1, 1'b1);  // PEND, read-only
    apb_write(12'h208, 32'h1, 1'b1);  // DF_NXT, read-only
    apb_write(12'h21C, 32'h1, 1'b1);  // outside the map
    apb_write(12'h300, 32'h1, 1'b1);
    apb_write(12'h006, 32'h1, 1'b1);
    // reserved bits read 0
    apb_write(12'h004, 32'hFFFF_FFFF, 1'b0);
    apb_read_expect(12'h004, 32'h0000_3F01, 1'b0);
    apb_write(12'h004, 32'h0, 1'b0);
    apb_write(12'h00C, 32'hFFFF_FFFF, 1'b0);
    apb_read_expect(12'h00C, 32'h0000_001F, 1'b0);
    apb_write(12'h02C, 32'hFFFF_FFFF, 1'b0);
    apb_read_expect(12'h02C, 32'h00FF_01FF, 1'b0);
    apb_write(ch_addr(2, 5'h04), 32'hFFFF_FFFF, 1'b1);  // MAN with MODE: refused
    apb_write(ch_addr(2, 5'h04), 32'hFFFF_FFFE, 1'b0);
    apb_read_expect(ch_addr(2, 5'h04), 32'h00FF_7F06, 1'b0);
    apb_write(ch_addr(2, 5'h04), 32'h0007_0004, 1'b1);  // MAN with MPER 7: refused
    apb_write(ch_addr(2, 5'h04), 32'h0007_0000, 1'b0);  // MPER 7 without MAN: legal
    apb_write(ch_addr(2, 5'h04), 32'hFFFF_7F03, 1'b0);
    apb_read_expect(ch_addr(2, 5'h04), 32'h00FF_7F03, 1'b0);
    apb_write(ch2_addr(2, 5'h04), 32'hFFFF_FFFF, 1'b0);
    apb_read_expect(ch2_addr(2, 5'h04), 32'h9F1F_9F1F, 1'b0);
    apb_write(ch2_addr(2, 5'h04), 32'h0000_0100, 1'b1);  // T 2 > W 1: refused
    apb_write(ch2_addr(2, 5'h04), 32'h0100_0000, 1'b1);
    apb_write(ch2_addr(2, 5'h04), 32'h8000_8000, 1'b0);
    apb_write(ch_addr(2, 5'h08), 32'hFFFF_FF04, 1'b0);
    apb_read_expect(ch_addr(2, 5'h08), 32'h001F_FF04, 1'b0);
    apb_write(ch_addr(2, 5'h10), 32'hFFFF_FFFF, 1'b0);
    apb_read_expect(ch_addr(2, 5'h10), 32'hFFFF_1F03, 1'b0);
    apb_write(ch_addr(2, 5'h18), 32'hFFFF_FFFF, 1'b0);
    apb_read_expect(ch_addr(2, 5'h18), 32'h00FF_FFFF, 1'b0);
    apb_write(ch_addr(2, 5'h00), 32'hFFFF_FFFF, 1'b0);
    apb_read_expect(ch_addr(2, 5'h00), 32'h0000_000F, 1'b0);
    apb_read_expect(12'h008, 32'h0, 1'b0);
    // locked while EN = 1: CLK, SUP, EVF, the structural fields of DF and CMP; the live ones
    // are staged (the filters run): the next set reads back at once, the set in force after
    // the boundary; CTRL itself stays writable
    apb_write(ch_addr(2, 5'h04), 32'h0001_0101, 1'b1);
    apb_write(ch_addr(2, 5'h18), 32'h0001_0101, 1'b1);
    apb_write(ch2_addr(2, 5'h04), 32'h0000_0000, 1'b1);
    apb_write(ch_addr(2, 5'h08), 32'h0001_0101, 1'b1);
    apb_write(ch_addr(2, 5'h10), 32'h0001_0101, 1'b1);
    hw_random = 1'b0;
    integ_bound_q = '0;
    cmp_bound_q = '0;
    apb_write(ch_addr(2, 5'h08), 32'h0005_FF04, 1'b0);  // SHIFT 5, structure as in force
    apb_write(ch_addr(2, 5'h0C), 32'h0000_1234, 1'b0);
    apb_read_expect(ch_addr(2, 5'h08), 32'h001F_FF04, 1'b0);
    apb_read_expect(ch2_addr(2, 5'h08), 32'h0005_FF04, 1'b0);
    apb_read_expect(ch2_addr(2, 5'h0C), 32'h0000_1234, 1'b0);
    apb_read_expect(ch2_addr(2, 5'h00), 32'h0000_0001, 1'b0);
    integ_bound_q[2] = 1'b1;  // the boundary commits the whole set
    step();
    integ_bound_q[2] = 1'b0;
    apb_read_expect(ch_addr(2, 5'h08), 32'h0005_FF04, 1'b0);
    apb_read_expect(ch_addr(2, 5'h0C), 32'h0000_1234, 1'b0);
    apb_read_expect(ch2_addr(2, 5'h00), 32'h0000_0000, 1'b0);
    apb_write(ch_addr(2, 5'h14), 32'h0010_FFF0, 1'b0);  // staged; the stop commits it
    apb_read_expect(ch2_addr(2, 5'h00), 32'h0000_0002, 1'b0);
    hw_random = 1'b1;
    apb_write(ch_addr(2, 5'h00), 32'h0000_000E, 1'b0);
    apb_write(ch_addr(2, 5'h08), 32'h0000_0301, 1'b0);
    apb_read_expect(ch_addr(2, 5'h08), 32'h0000_0301, 1'b0);
    apb_read_expect(ch_addr(2, 5'h14), 32'h0010_FFF0, 1'b0);
    // range: DF.ORD 0, 5, 6, 7; RATIO_M1 0, 1, 2; CMP.ORD 0; the limits themselves are legal
    apb_write(ch_addr(4, 5'h08), 32'h0000_3F00, 1'b1);
    apb_write(ch_addr(4, 5'h08), 32'h0000_3F05, 1'b1);
    apb_write(ch_addr(4, 5'h08), 32'h0000_3F06, 1'b1);
    apb_write(ch_addr(4, 5'h08), 32'h0000_3F07, 1'b1);
    apb_write(ch_addr(4, 5'h08), 32'h0000_0001, 1'b1);
    apb_write(ch_addr(4, 5'h08), 32'h0000_0101, 1'b1);
    apb_write(ch_addr(4, 5'h08), 32'h0000_0204, 1'b1);
    apb_write(ch_addr(4, 5'h08), 32'h001F_0301, 1'b0);
    apb_write(ch_addr(4, 5'h08), 32'h0000_FF04, 1'b0);
    apb_write(ch_addr(4, 5'h10), 32'hFFFF_1F00, 1'b1);
    apb_write(ch_addr(4, 5'h10), 32'h0000_0001, 1'b0);
    // merged word: a lane with PSTRB 0 keeps its bits, and the range check sees the merge
    apb(1'b1, ch_addr(4, 5'h08), 32'hAAAA_0200, 4'b0010, rdata, slverr);
    if (!slverr) $fatal(1, "DF RATIO_M1 2 through byte lane 1 accepted");
    apb(1'b1, ch_addr(4, 5'h08), 32'hAAAA_0700, 4'b0001, rdata, slverr);
    if (!slverr) $fatal(1, "DF ORD 0 through byte lane 0 accepted");
    apb(1'b1, ch_addr(4, 5'h08), 32'h0012_0000, 4'b0100, rdata, slverr);
    if (slverr) $fatal(1, "DF SHIFT through byte lane 2 rejected");
    apb_read_expect(ch_addr(4, 5'h08), 32'h0012_FF04, 1'b0);
    apb(1'b1, ch_addr(4, 5'h14), 32'h1234_5678, 4'b1001, rdata, slverr);
    apb_read_expect(ch_addr(4, 5'h14), 32'h12FF_8078, 1'b0);
    apb(1'b1, ch_addr(4, 5'h08), 32'h0000_0000, 4'b0000, rdata, slverr);
    if (slverr) $fatal(1, "DF write with no strobe (merged word legal) rejected");
    apb_read_expect(ch_addr(4, 5'h08), 32'h0012_FF04, 1'b0);
    // SW_SYNC: the pulse is in the cycle after the write edge; lane 0 off: no pulse
    apb(1'b1, 12'h008, 32'h1, 4'b1110, rdata, slverr);
    if (sync_pulse_count != 0) $fatal(1, "SW_SYNC with PSTRB[0] 0 pulsed");
    apb(1'b1, 12'h008, 32'h1, 4'b0001, rdata, slverr);
    if (regs_sync_pulse !== 1'b1) $fatal(1, "no sync pulse after the SW_SYNC write edge");
    step();
    if (regs_sync_pulse !== 1'b0) $fatal(1, "sync pulse longer than one cycle");
    apb_write(ch_addr(2, 5'h00), 32'h0, 1'b0);
    apb_write(ch_addr(4, 5'h00), 32'h0, 1'b0);
    check_count += 8;
  endtask

  // Sticky status and interrupt, directed: rise sets (c_k + 8 after the flag at c_k + 7),
  // W1C clears, a flag held high does not set it again, a set at the W1C edge stays set.
  task automatic directed_sticky;
    logic [31:0] rdata;
    bit          slverr;
    hw_random = 1'b0;
    apb_write(12'h028, 32'h0000_0001, 1'b0);
    cmp_hi_q[0] = 1'b1;
    step();
    if (regs_irq_q !== 1'b0) $fatal(1, "irq before the sticky bit");
    step();
    if (regs_irq_q !== 1'b1) $fatal(1, "irq not one edge after the sticky bit");
    apb_read_expect(12'h020, 32'h0000_0001, 1'b0);
    apb_write(12'h020, 32'h0000_0001, 1'b0);
    steps(4);
    apb_read_expect(12'h020, 32'h0000_0000, 1'b0);
    if (regs_irq_q !== 1'b0) $fatal(1, "irq after the status was cleared");
    // clear in the same edge as a new rise: stays set
    cmp_hi_q[0] = 1'b0;
    step();
    PSEL = 1'b1;
    PENABLE = 1'b0;
    PWRITE = 1'b1;
    PADDR = 12'h020;
    PWDATA = 32'h0000_0001;
    PSTRB = 4'hF;
    step();
    PENABLE = 1'b1;
    cmp_hi_q[0] = 1'b1;
    step();
    PSEL = 1'b0;
    PENABLE = 1'b0;
    step();
    apb_read_expect(12'h020, 32'h0000_0001, 1'b0);
    apb_write(12'h020, 32'hFFFF_FFFF, 1'b0);
    cmp_hi_q[0] = 1'b0;
    // FIFO level interrupt: THR 5, enable, level crossing
    apb_write(12'h00C, 32'd5, 1'b0);
    apb_write(12'h02C, 32'h0000_0100, 1'b0);
    fifo_level_q = 5'd4;
    steps(2);
    if (regs_irq_q !== 1'b0) $fatal(1, "FIFO irq below THR");
    fifo_level_q = 5'd5;
    step();
    if (regs_irq_q !== 1'b1) $fatal(1, "FIFO irq at level = THR, one edge behind");
    apb_read_expect(12'h014, 32'h0000_0100, 1'b0);
    apb_write(12'h00C, 32'd0, 1'b0);
    step();
    if (regs_irq_q !== 1'b0) $fatal(1, "FIFO irq with THR 0");
    fifo_level_q = 5'd0;
    apb_write(12'h02C, 32'd0, 1'b0);
    apb_write(12'h028, 32'd0, 1'b0);
    // OVF from a drop pulse, sticky one edge after it
    fifo_drop_q = 8'h40;
    step();
    fifo_drop_q = 8'h00;
    apb_read_expect(12'h024, 32'h0000_0040, 1'b0);
    apb_write(12'h024, 32'h0000_0040, 1'b0);
    apb_read_expect(12'h024, 32'h0000_0000, 1'b0);
    // the pin's sync: pulse after edge g + 2 when sync_pin_q rose at g + 1
    sync_pin_q = 1'b1;
    step();
    if (regs_sync_pulse !== 1'b1) $fatal(1, "no sync pulse on the pin's rise");
    step();
    if (regs_sync_pulse !== 1'b0) $fatal(1, "pin sync pulse longer than one cycle");
    sync_pin_q = 1'b0;
    steps(2);
    hw_random = 1'b1;
    check_count += 10;
  endtask

  // Random transfers: legal and illegal, back to back or with idle noise.
  task automatic random_transfer;
    logic [11:0] addr;
    logic [31:0] wdata;
    logic [ 3:0] strobe;
    logic [31:0] rdata;
    bit          write;
    bit          slverr;
    int          channel;
    int          pick;
    channel = rand_range(0, NCH - 1);
    pick = rand_range(0, 99);
    write = rand_range(0, 1);
    wdata = $urandom;
    if (pick < 12) addr = ch_addr(channel, 5'h00);
    else if (pick < 30) addr = ch_addr(channel, 5'(4 * rand_range(0, 7)));
    else if (pick < 42) addr = ch2_addr(channel, 5'(4 * rand_range(0, 7)));
    else if (pick < 62) addr = 12'(4 * rand_range(0, 12));
    else if (pick < 72) begin
      // clear status, so that the sticky bits and the interrupt keep moving
      addr  = rand_range(0, 1) ? 12'h020 : 12'h024;
      write = 1'b1;
      wdata = rand_range(0, 1) ? 32'hFFFF_FFFF : $urandom;
    end else if (pick < 77) begin
      addr  = rand_range(0, 1) ? 12'h028 : 12'h02C;
      write = 1'b1;
    end else if (pick < 85) begin
      // DF or CMP with an out-of-range field
      addr  = ch_addr(channel, rand_range(0, 1) ? 5'h08 : 5'h10);
      write = 1'b1;
      if (addr[4:0] == 5'h08)
        wdata[15:0] = rand_range(
            0, 1
        ) ? {8'(rand_range(
            0, 2
        )), 5'd0, 3'(rand_range(
            1, 4
        ))} : {8'(rand_range(
            3, 255
        )), 5'd0, rand_range(
            0, 1
        ) ? 3'd0 : 3'(rand_range(
            5, 7
        ))};
      else wdata[1:0] = 2'd0;
    end else if (pick < 95)
      addr = rand_range(0, 1) ? 12'(4 * rand_range(13, 63)) : 12'(4 * rand_range(192, 1023));
    else addr = 12'($urandom) | 12'(rand_range(1, 3));
    // half the other DF and CMP writes legal; CTRL writes mostly with EN 0
    // DF and CMP: often with the structure in force (a live write), else random legal fields
    if (pick < 42 && addr[8] && addr[4:0] == 5'h08) begin
      if (rand_range(0, 1)) wdata = {wdata[31:16], m_df[channel][15:0]};
      else if (rand_range(0, 1))
        wdata = {wdata[31:16], 8'(rand_range(3, 255)), 5'd0, 3'(rand_range(1, 4))};
    end
    if (pick < 42 && addr[8] && addr[4:0] == 5'h10) begin
      if (rand_range(0, 1)) wdata = {wdata[31:16], m_cmp[channel][15:0]};
      else if (rand_range(0, 1)) wdata[1:0] = 2'(rand_range(1, 3));
    end
    if (pick < 42 && addr[8] && addr[4:0] == 5'h04 && rand_range(0, 1)) wdata[2] = 1'b0;
    if (pick < 42 && addr[9] && addr[4:0] == 5'h04 && rand_range(0, 1))
      wdata = {3'd0, wdata[28:16] & 13'h1F1F, 3'd0, 3'd0, wdata[4:0], wdata[4:0]} & 32'hFF1F_FF1F;
    if (pick < 42 && addr[8] && addr[4:0] == 5'h00 && rand_range(0, 2) != 0)
      wdata[0] = rand_range(0, 2) == 0;
    strobe = rand_range(0, 1) ? 4'hF : 4'($urandom);
    // a read's strobes are 0 in APB4, and ignored here when they are not
    if (!write) strobe = rand_range(0, 4) == 0 ? 4'($urandom) : 4'h0;
    if (pick >= 62 && pick < 85) strobe = 4'hF;
    apb(write, addr, wdata, strobe, rdata, slverr);
    if (rand_range(0, 1)) idle(rand_range(1, 4), rand_range(0, 1));
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    check_count = 0;
    cycle_count = 0;
    read_count = 0;
    write_count = 0;
    error_count = 0;
    lock_error_count = 0;
    range_error_count = 0;
    sticky_set_count = 0;
    sync_pulse_count = 0;
    irq_rise_count = 0;
    edge_no = 0;
    quiet_edges = 0;
    live_toggle_pct = 0;
    drop_pct = 0;
    valid_pct = 0;
    sync_toggle_pct = 0;
    model_reset();
    PSEL = 1'b0;
    PENABLE = 1'b0;
    PWRITE = 1'b0;
    PADDR = '0;
    PWDATA = '0;
    PSTRB = '0;
    PPROT = '0;
    sync_pin_q = 1'b0;
    cmp_hi_q = '0;
    cmp_lo_q = '0;
    sup_loss_q = '0;
    sup_stuck_q = '0;
    sup_mderr_q = '0;
    fifo_drop_q = '0;
    fifo_level_q = '0;
    comb_valid_q = '0;
    comb_data_q = '0;
    comb_sat_q = '0;
    integ_bound_q = '0;
    cmp_bound_q = '0;
    staged_count = 0;
    commit_count = 0;
    mderr_count = 0;
    rst_n = 1'b1;
    started = 1'b0;
    hw_random = 1'b1;
    @(negedge clk);
    started = 1'b1;
    do_reset(3);
    if (PREADY !== 1'b1) $fatal(1, "PREADY not 1 in reset");
    idle(4, 1'b0);

    check_reset_values();
    directed_access();
    directed_sticky();

    // Random traffic with the hardware inputs moving, reset in operation (also mid-transfer).
    live_toggle_pct = 20;
    drop_pct = 20;
    valid_pct = 100;
    sync_toggle_pct = 30;
    for (int transfer = 0; transfer < RANDOM_TRANSFERS; transfer++) begin
      if (transfer % 5000 == 0) begin
        live_toggle_pct = rand_range(0, 1) ? rand_range(0, 10) : rand_range(10, 300);
        apb_write(12'h028, $urandom, 1'b0);
        apb_write(12'h02C, $urandom, 1'b0);
        apb_write(12'h00C, $urandom, 1'b0);
      end
      if (rand_range(0, 2999) == 0) begin
        PSEL = 1'b1;
        PENABLE = rand_range(0, 1);
        PWRITE = 1'b1;
        PADDR = ch_addr(rand_range(0, NCH - 1), 5'h00);
        PWDATA = 32'hF;
        do_reset(rand_range(1, 3));
        idle(1, 1'b0);
      end
      random_transfer();
    end
    hw_random = 1'b0;
    do_reset(2);
    quiet_edges = 0;
    cmp_hi_q = '0;
    cmp_lo_q = '0;
    sup_loss_q = '0;
    sup_stuck_q = '0;
    sup_mderr_q = '0;
    fifo_drop_q = '0;
    comb_valid_q = '0;
    integ_bound_q = '0;
    cmp_bound_q = '0;
    sync_pin_q = 1'b0;
    idle(3, 1'b1);
    check_reset_values();

    if (staged_count < 300 || commit_count < 300 || mderr_count < 200)
      $fatal(
          1,
          "too little 1.1 activity: staged %0d commits %0d decode errors %0d",
          staged_count,
          commit_count,
          mderr_count
      );
    if (lock_error_count < 500 || range_error_count < 500 || sync_pulse_count < 500 ||
        irq_rise_count < 200 || sticky_set_count < 5000)
      $fatal(
          1,
          "too little activity: lock %0d range %0d sync %0d irq %0d sticky %0d",
          lock_error_count,
          range_error_count,
          sync_pulse_count,
          irq_rise_count,
          sticky_set_count
      );
    $display("sdf_regs: locked=%0d range=%0d sticky_sets=%0d sync_pulses=%0d irq_rises=%0d",
             lock_error_count, range_error_count, sticky_set_count, sync_pulse_count,
             irq_rise_count);
    $display(
        "TEST PASSED: sdf_regs checks=%0d reads=%0d writes=%0d errors=%0d staged=%0d commits=%0d",
        check_count, read_count, write_count, error_count, staged_count, commit_count);
    $finish;
  end

endmodule
