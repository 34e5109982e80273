// Envelope demodulator register bank (envelope demodulator specification, section 11): APB4
// slave without wait states, channel settings locked while the channel runs, the coefficient
// window locked per profile in use, sticky status with write one to clear, the level interrupt.
module env_regs (
    input  wire        clk,
    input  wire        rst_n,
    // APB4 slave
    input  wire        PSEL,
    input  wire        PENABLE,
    input  wire        PWRITE,
    input  wire [11:0] PADDR,
    input  wire [31:0] PWDATA,
    input  wire [ 3:0] PSTRB,
    // verilator lint_off UNUSEDSIGNAL
    // no protected registers: the protection type does not change any access
    input  wire [ 2:0] PPROT,
    // verilator lint_on UNUSEDSIGNAL
    output wire [31:0] PRDATA,
    output wire        PREADY,
    output wire        PSLVERR,
    // status sources
    input  wire [ 3:0] in_level_q,
    input  wire [ 3:0] out_level_q,
    input  wire [ 7:0] dec_sat_pulse_q,
    input  wire [ 7:0] out_drop_q,
    input  wire        seq_busy_q,
    input  wire [ 1:0] seq_prof_q,
    output reg         regs_irq_q,
    // coefficient window
    input  wire [23:0] cmem_apb_data,
    output wire        regs_cmem_wr_en,
    output wire [ 6:0] regs_cmem_addr,
    output wire [23:0] regs_cmem_wr_data,
    // settings
    output reg  [ 7:0] regs_en,
    output reg  [ 7:0] regs_start,
    output reg  [15:0] regs_mode,
    output reg  [15:0] regs_prof,
    output reg  [23:0] regs_nbp,
    output reg  [15:0] regs_nlp,
    output reg  [47:0] regs_dm1,
    output reg  [39:0] regs_shift
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "env_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer REGS_DW = ENV_APB_DW;
  localparam integer REGS_STW = 2 * ENV_NCH;  // STATUS and IRQ_EN bits
  localparam [REGS_DW-1:0] REGS_ZERO = {REGS_DW{1'b0}};
  localparam [ENV_MODE_W-1:0] REGS_MODE_RSVD = 2'd3;
  localparam [ENV_NBP_W-1:0] REGS_NBP_MAX = ENV_NBP_MAX[ENV_NBP_W-1:0];
  localparam [ENV_NLP_W-1:0] REGS_NLP_MAX = ENV_NLP_MAX[ENV_NLP_W-1:0];
  localparam [ENV_SHIFT_W-1:0] REGS_SHIFT_MAX = ENV_SHIFT_MAX[ENV_SHIFT_W-1:0];
  localparam [4:0] REGS_PROF_WORDS = ENV_A_PROF_WORDS[4:0];

  // ---------------------------------------------------------------- state
  reg  [       REGS_DW-1:0] regs_prdata_q;
  reg                       regs_pslverr_q;
  reg  [      REGS_STW-1:0] regs_status_q;
  reg  [      REGS_STW-1:0] regs_irq_en_q;

  // ---------------------------------------------------------------- decode
  wire                      regs_setup;
  wire                      regs_access;
  wire [       REGS_DW-1:0] regs_wmask;
  wire                      regs_aligned;
  wire                      regs_hit_id;
  wire                      regs_hit_fifo_stat;
  wire                      regs_hit_irq_sum;
  wire                      regs_hit_status;
  wire                      regs_hit_irq_en;
  wire                      regs_hit_ch_blk;
  wire                      regs_hit_ch;
  wire                      regs_hit_coef;
  wire                      regs_mapped;
  wire [      ENV_CH_W-1:0] regs_ch_idx;
  wire [ENV_A_CH_OFS_W-1:0] regs_ch_off;
  wire                      regs_ch_settings;
  wire [    ENV_PROF_W-1:0] regs_coef_prof;
  wire [               4:0] regs_coef_word;
  wire [       ENV_NCH-1:0] regs_prof_use;
  wire                      regs_prof_busy;
  wire [       REGS_DW-1:0] regs_cfg_w;
  wire [       REGS_DW-1:0] regs_dec_w;
  // verilator lint_off UNUSEDSIGNAL
  // reserved bits of a merged word are not stored
  wire [       REGS_DW-1:0] regs_cfg_new;
  wire [       REGS_DW-1:0] regs_dec_new;
  wire [       REGS_DW-1:0] regs_coef_new;
  // verilator lint_on UNUSEDSIGNAL
  wire                      regs_err_unmapped;
  wire                      regs_err_read_only;
  wire                      regs_err_locked;
  wire                      regs_err_range;
  wire                      regs_err;
  wire                      regs_wr;
  wire [       ENV_NCH-1:0] regs_wr_ch;
  wire [       REGS_DW-1:0] regs_rd_global;
  wire [       REGS_DW-1:0] regs_rd_ch;
  wire [       REGS_DW-1:0] regs_rd_word;
  wire [       ENV_NCH-1:0] regs_ch_sum;
  wire [      REGS_STW-1:0] regs_status_set;
  wire [      REGS_STW-1:0] regs_w1c;
  wire [       REGS_DW-1:0] regs_fifo_stat_w;
  wire [       REGS_DW-1:0] regs_ctrl_w;

  // A transfer is a setup cycle followed by one access cycle (PREADY is always 1).
  assign regs_setup = PSEL && !PENABLE;
  assign regs_access = PSEL && PENABLE;
  assign regs_wmask = {{8{PSTRB[3]}}, {8{PSTRB[2]}}, {8{PSTRB[1]}}, {8{PSTRB[0]}}};

  assign regs_aligned = (PADDR[1:0] == 2'b00);
  assign regs_hit_id = (PADDR == ENV_A_ID);
  assign regs_hit_fifo_stat = (PADDR == ENV_A_FIFO_STAT);
  assign regs_hit_irq_sum = (PADDR == ENV_A_IRQ_SUM);
  assign regs_hit_status = (PADDR == ENV_A_STATUS);
  assign regs_hit_irq_en = (PADDR == ENV_A_IRQ_EN);

  // Channel blocks start at a multiple of their total size: index and offset are address bits.
  assign regs_ch_idx = PADDR[ENV_A_CH_OFS_W+:ENV_CH_W];
  assign regs_ch_off = PADDR[ENV_A_CH_OFS_W-1:0];
  assign regs_hit_ch_blk = (PADDR >= ENV_A_CH_BASE) && (PADDR < ENV_A_CH_END);
  assign regs_hit_ch = regs_hit_ch_blk && ((regs_ch_off == ENV_O_CTRL) ||
      (regs_ch_off == ENV_O_CFG) || (regs_ch_off == ENV_O_DEC));
  assign regs_ch_settings = (regs_ch_off == ENV_O_CFG) || (regs_ch_off == ENV_O_DEC);

  // Coefficient window: profile in PADDR[8:7], word 5 s + k in PADDR[6:2], words 30 and 31 unused.
  assign regs_coef_prof = PADDR[ENV_A_PROF_OFS_W+:ENV_PROF_W];
  assign regs_coef_word = PADDR[ENV_A_PROF_OFS_W-1:2];
  assign regs_hit_coef = (PADDR >= ENV_A_COEF_BASE) && (PADDR < ENV_A_COEF_END) &&
      (regs_coef_word < REGS_PROF_WORDS);
  assign regs_cmem_addr = {regs_coef_prof, 5'd0} - {4'd0, regs_coef_prof, 1'b0} +
      {2'd0, regs_coef_word};

  assign regs_mapped = regs_hit_id || regs_hit_fifo_stat || regs_hit_irq_sum || regs_hit_status
      || regs_hit_irq_en || regs_hit_ch || regs_hit_coef;

  // A profile is in use while a running channel selects it or the sequencer holds a sample of it.
  genvar ch;
  generate
    for (ch = 0; ch < ENV_NCH; ch = ch + 1) begin : g_use
      assign regs_prof_use[ch] = regs_en[ch] &&
          (regs_prof[ch*ENV_PROF_W+:ENV_PROF_W] == regs_coef_prof);
    end
  endgenerate
  assign regs_prof_busy = (|regs_prof_use) || (seq_busy_q && (seq_prof_q == regs_coef_prof));

  // Current words of the addressed channel, and the words after the write (unstrobed lanes kept).
  assign regs_cfg_w = ({{REGS_DW - ENV_MODE_W{1'b0}},
      regs_mode[regs_ch_idx*ENV_MODE_W+:ENV_MODE_W]} << ENV_F_MODE_LSB)
      | ({{REGS_DW - ENV_PROF_W{1'b0}}, regs_prof[regs_ch_idx*ENV_PROF_W+:ENV_PROF_W]}
         << ENV_F_PROF_LSB)
      | ({{REGS_DW - ENV_NBP_W{1'b0}}, regs_nbp[regs_ch_idx*ENV_NBP_W+:ENV_NBP_W]}
         << ENV_F_NBP_LSB)
      | ({{REGS_DW - ENV_NLP_W{1'b0}}, regs_nlp[regs_ch_idx*ENV_NLP_W+:ENV_NLP_W]}
         << ENV_F_NLP_LSB);
  assign regs_dec_w = ({{REGS_DW - ENV_DM1_W{1'b0}}, regs_dm1[regs_ch_idx*ENV_DM1_W+:ENV_DM1_W]}
      << ENV_F_DM1_LSB)
      | ({{REGS_DW - ENV_SHIFT_W{1'b0}}, regs_shift[regs_ch_idx*ENV_SHIFT_W+:ENV_SHIFT_W]}
         << ENV_F_SHIFT_LSB);
  assign regs_ctrl_w = {{REGS_DW - 1{1'b0}}, regs_en[regs_ch_idx]} << ENV_F_EN;
  assign regs_cfg_new = ((regs_cfg_w & ~regs_wmask) | (PWDATA & regs_wmask)) & ENV_M_CFG;
  assign regs_dec_new = ((regs_dec_w & ~regs_wmask) | (PWDATA & regs_wmask)) & ENV_M_DEC;
  assign regs_coef_new = (({{REGS_DW - ENV_CW{1'b0}}, cmem_apb_data} & ~regs_wmask) |
      (PWDATA & regs_wmask)) & ENV_M_COEF;
  assign regs_cmem_wr_data = regs_coef_new[ENV_CW-1:0];

  assign regs_err_unmapped = !regs_aligned || !regs_mapped;
  assign regs_err_read_only = PWRITE && (regs_hit_id || regs_hit_fifo_stat || regs_hit_irq_sum);
  assign regs_err_locked = PWRITE && ((regs_hit_ch && regs_ch_settings && regs_en[regs_ch_idx])
      || (regs_hit_coef && regs_prof_busy));
  assign regs_err_range = PWRITE && regs_hit_ch && (((regs_ch_off == ENV_O_CFG) && (
      (regs_cfg_new[ENV_F_MODE_LSB+:ENV_MODE_W] == REGS_MODE_RSVD)
      || (regs_cfg_new[ENV_F_NBP_LSB+:ENV_NBP_W] > REGS_NBP_MAX)
      || (regs_cfg_new[ENV_F_NLP_LSB+:ENV_NLP_W] > REGS_NLP_MAX)))
      || ((regs_ch_off == ENV_O_DEC) && (regs_dec_new[ENV_F_SHIFT_LSB+:ENV_SHIFT_W] > REGS_SHIFT_MAX)));
  assign regs_err = regs_err_unmapped || regs_err_read_only || regs_err_locked || regs_err_range;

  // The error is decided in the setup phase (PSLVERR flop) and a write acts at the end of its
  // access phase only without it, so a lock that changes in between cannot split the two.
  assign regs_wr = regs_access && PWRITE && !regs_pslverr_q;
  assign regs_cmem_wr_en = regs_wr && regs_hit_coef;

  generate
    for (ch = 0; ch < ENV_NCH; ch = ch + 1) begin : g_wr
      assign regs_wr_ch[ch] = regs_wr && regs_hit_ch && (regs_ch_idx == ch);
    end
  endgenerate

  // ---------------------------------------------------------------- read words
  generate
    for (ch = 0; ch < ENV_NCH; ch = ch + 1) begin : g_sum
      assign regs_ch_sum[ch] = (regs_status_q[ENV_F_ST_SAT_LSB+ch]
          && regs_irq_en_q[ENV_F_ST_SAT_LSB+ch]) || (regs_status_q[ENV_F_ST_OVF_LSB+ch]
          && regs_irq_en_q[ENV_F_ST_OVF_LSB+ch]);
    end
  endgenerate

  assign regs_fifo_stat_w = ({{REGS_DW - ENV_FIFO_LVL_W{1'b0}}, in_level_q} << ENV_F_IN_LEVEL_LSB)
      | ({{REGS_DW - ENV_FIFO_LVL_W{1'b0}}, out_level_q} << ENV_F_OUT_LEVEL_LSB);

  assign regs_rd_global = (regs_hit_id ? ENV_ID_VALUE : REGS_ZERO)
      | (regs_hit_fifo_stat ? regs_fifo_stat_w : REGS_ZERO)
      | (regs_hit_irq_sum ? {{REGS_DW - ENV_NCH{1'b0}}, regs_ch_sum} : REGS_ZERO)
      | (regs_hit_status ? {{REGS_DW - REGS_STW{1'b0}}, regs_status_q} : REGS_ZERO)
      | (regs_hit_irq_en ? {{REGS_DW - REGS_STW{1'b0}}, regs_irq_en_q} : REGS_ZERO);
  assign regs_rd_ch = ((regs_ch_off == ENV_O_CTRL) ? regs_ctrl_w : REGS_ZERO)
      | ((regs_ch_off == ENV_O_CFG) ? regs_cfg_w : REGS_ZERO)
      | ((regs_ch_off == ENV_O_DEC) ? regs_dec_w : REGS_ZERO);
  assign regs_rd_word = regs_hit_ch ? regs_rd_ch :
      (regs_hit_coef ? {{REGS_DW - ENV_CW{1'b0}}, cmem_apb_data} : regs_rd_global);

  // ---------------------------------------------------------------- APB response
  // PRDATA and PSLVERR are loaded at the end of the setup phase and cleared at the end of the
  // access phase; writes and errors return zero data.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_prdata_q  <= REGS_ZERO;
      regs_pslverr_q <= 1'b0;
    end else begin
      regs_prdata_q  <= (regs_setup && !PWRITE && !regs_err) ? regs_rd_word : REGS_ZERO;
      regs_pslverr_q <= regs_setup && regs_err;
    end
  end

  assign PRDATA = regs_prdata_q;
  assign PSLVERR = regs_pslverr_q;
  assign PREADY = 1'b1;

  // ---------------------------------------------------------------- status and interrupt
  // A bit that sets in the edge of its write-one-to-clear stays set.
  assign regs_status_set = {out_drop_q, dec_sat_pulse_q};
  assign regs_w1c = (regs_wr && regs_hit_status) ?
      (PWDATA[REGS_STW-1:0] & regs_wmask[REGS_STW-1:0]) : {REGS_STW{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_status_q <= {REGS_STW{1'b0}};
      regs_irq_en_q <= {REGS_STW{1'b0}};
      regs_irq_q    <= 1'b0;
    end else begin
      regs_status_q <= (regs_status_q & ~regs_w1c) | regs_status_set;
      if (regs_wr && regs_hit_irq_en) begin
        regs_irq_en_q <= (regs_irq_en_q & ~regs_wmask[REGS_STW-1:0]) |
            (PWDATA[REGS_STW-1:0] & regs_wmask[REGS_STW-1:0]);
      end
      regs_irq_q <= |(regs_status_q & regs_irq_en_q);
    end
  end

  // ---------------------------------------------------------------- channel registers
  generate
    for (ch = 0; ch < ENV_NCH; ch = ch + 1) begin : g_ch
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          regs_en[ch]    <= ENV_R_CTRL[ENV_F_EN];
          regs_start[ch] <= 1'b0;
        end else begin
          // The strobe of byte 0 carries EN; a restart is an EN rise.
          if (regs_wr_ch[ch] && (regs_ch_off == ENV_O_CTRL) && PSTRB[0]) begin
            regs_en[ch]    <= PWDATA[ENV_F_EN];
            regs_start[ch] <= PWDATA[ENV_F_EN] && !regs_en[ch];
          end else begin
            regs_start[ch] <= 1'b0;
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          regs_mode[ch*ENV_MODE_W+:ENV_MODE_W] <= ENV_R_CFG[ENV_F_MODE_LSB+:ENV_MODE_W];
          regs_prof[ch*ENV_PROF_W+:ENV_PROF_W] <= ENV_R_CFG[ENV_F_PROF_LSB+:ENV_PROF_W];
          regs_nbp[ch*ENV_NBP_W+:ENV_NBP_W]    <= ENV_R_CFG[ENV_F_NBP_LSB+:ENV_NBP_W];
          regs_nlp[ch*ENV_NLP_W+:ENV_NLP_W]    <= ENV_R_CFG[ENV_F_NLP_LSB+:ENV_NLP_W];
        end else if (regs_wr_ch[ch] && (regs_ch_off == ENV_O_CFG)) begin
          regs_mode[ch*ENV_MODE_W+:ENV_MODE_W] <= regs_cfg_new[ENV_F_MODE_LSB+:ENV_MODE_W];
          regs_prof[ch*ENV_PROF_W+:ENV_PROF_W] <= regs_cfg_new[ENV_F_PROF_LSB+:ENV_PROF_W];
          regs_nbp[ch*ENV_NBP_W+:ENV_NBP_W]    <= regs_cfg_new[ENV_F_NBP_LSB+:ENV_NBP_W];
          regs_nlp[ch*ENV_NLP_W+:ENV_NLP_W]    <= regs_cfg_new[ENV_F_NLP_LSB+:ENV_NLP_W];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          regs_dm1[ch*ENV_DM1_W+:ENV_DM1_W]       <= ENV_R_DEC[ENV_F_DM1_LSB+:ENV_DM1_W];
          regs_shift[ch*ENV_SHIFT_W+:ENV_SHIFT_W] <= ENV_R_DEC[ENV_F_SHIFT_LSB+:ENV_SHIFT_W];
        end else if (regs_wr_ch[ch] && (regs_ch_off == ENV_O_DEC)) begin
          regs_dm1[ch*ENV_DM1_W+:ENV_DM1_W]       <= regs_dec_new[ENV_F_DM1_LSB+:ENV_DM1_W];
          regs_shift[ch*ENV_SHIFT_W+:ENV_SHIFT_W] <= regs_dec_new[ENV_F_SHIFT_LSB+:ENV_SHIFT_W];
        end
      end
    end
  endgenerate

endmodule
