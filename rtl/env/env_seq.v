// Envelope demodulator sequencer (envelope demodulator specification, sections 6 and 8.2):
// takes one sample at a time from the input FIFO, keeps the per-channel sample counters and
// restarts, and issues the sample's microsequence of MAC ops, memory addresses and strobes.
module env_seq (
    input  wire        clk,
    input  wire        rst_n,
    // input FIFO head
    input  wire        in_valid_q,
    input  wire [15:0] in_data_q,
    input  wire [ 2:0] in_chan_q,
    input  wire [ 2:0] in_flags_q,
    output wire        seq_pop,
    // settings
    input  wire [ 7:0] regs_en,
    input  wire [ 7:0] regs_start,
    input  wire [15:0] regs_mode,
    input  wire [15:0] regs_prof,
    input  wire [23:0] regs_nbp,
    input  wire [15:0] regs_nlp,
    input  wire [47:0] regs_dm1,
    input  wire [39:0] regs_shift,
    // results and saturation events
    input  wire [19:0] mac_res_q,
    input  wire        mac_res_valid_q,
    input  wire        mac_sat_q,
    input  wire [19:0] dem_d,
    input  wire        dem_sat,
    input  wire        cor_sat_q,
    input  wire        cor_valid_q,
    // MAC op
    output reg         seq_op_valid_q,
    output reg         seq_op_first_q,
    output reg         seq_op_last_q,
    output reg         seq_op_neg_q,
    output reg  [ 1:0] seq_op_csel_q,
    output reg  [ 2:0] seq_op_dsel_q,
    output reg         seq_op_dzero_q,
    output reg         seq_op_wr_q,
    output reg  [ 6:0] seq_op_waddr_q,
    output reg  [ 6:0] seq_cmem_addr_q,
    output reg  [ 6:0] seq_smem_raddr_q,
    output wire        seq_smem_wr_en,
    output wire [ 6:0] seq_smem_waddr,
    // Hilbert branch
    output reg         seq_hil_rd_q,
    output reg  [ 2:0] seq_hil_idx_q,
    output reg         seq_hil_i_rd_q,
    output reg  [ 2:0] seq_chan_q,
    output reg  [ 4:0] seq_wp_q,
    output reg  [ 4:0] seq_cnt_q,
    output reg         seq_dl_wr_q,
    // demodulator
    output reg  [ 1:0] seq_mode_q,
    output wire        seq_u_src_q,
    output reg         seq_dem_ld_q,
    output reg         seq_cor_go_q,
    output reg  [15:0] seq_x_q,
    // final value to the decimator
    output reg         seq_fin_valid_q,
    output reg  [ 2:0] seq_fin_chan_q,
    output reg  [19:0] seq_fin_data_q,
    output reg         seq_fin_sat_q,
    output reg         seq_fin_gap_q,
    output reg         seq_fin_restart_q,
    output reg  [ 5:0] seq_fin_dm1_q,
    output reg  [ 4:0] seq_fin_shift_q,
    // coefficient lock
    output reg         seq_busy_q,
    output reg  [ 1:0] seq_prof_q
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "env_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer SEQ_CW = ENV_CYC_W;
  localparam [1:0] SEQ_IDLE = 2'd0;  // waiting for a sample
  localparam [1:0] SEQ_SETUP = 2'd1;  // sample taken, cycle 0 decoded
  localparam [1:0] SEQ_RUN = 2'd2;  // cycles 0 .. E
  localparam [SEQ_CW-1:0] SEQ_HIL_OPS = ENV_HIL_NOPS[SEQ_CW-1:0];
  localparam [SEQ_CW-1:0] SEQ_SECT_OPS = ENV_SECT_OPS[SEQ_CW-1:0];
  localparam [SEQ_CW-1:0] SEQ_MAC_TAIL = ENV_MAC_LAT[SEQ_CW-1:0] - 1'b1;  // slot 4 to result, minus 1
  localparam [SEQ_CW-1:0] SEQ_I_CYC = ENV_HIL_I_CYC[SEQ_CW-1:0];
  localparam [SEQ_CW-1:0] SEQ_Q_CYC = ENV_HIL_Q_CYC[SEQ_CW-1:0];
  localparam [SEQ_CW-1:0] SEQ_DL_MIN = ENV_DL_WR_MIN[SEQ_CW-1:0];
  localparam [SEQ_CW-1:0] SEQ_AMAG_DD = ENV_AMAG_DD[SEQ_CW-1:0];
  localparam [SEQ_CW-1:0] SEQ_LP_LEAD = 6'd4;  // state ops of a section before its slot 4
  localparam [ENV_CNT_W-1:0] SEQ_CNT_MAX = 5'd31;
  localparam [ENV_CNT_W-1:0] SEQ_WP_LAST = ENV_HIL_LEN[ENV_CNT_W-1:0] - 1'b1;
  localparam [2:0] SEQ_SIG_S0 = ENV_SIG_S0[2:0];
  localparam [2:0] SEQ_SIG_D = ENV_SIG_D[2:0];

  // ---------------------------------------------------------------- sample registers
  reg  [                  1:0] seq_state_q;
  reg  [           SEQ_CW-1:0] seq_cyc_q;
  reg  [        ENV_NBP_W-1:0] seq_nbp_q;
  reg  [        ENV_NLP_W-1:0] seq_nlp_q;
  reg  [        ENV_DM1_W-1:0] seq_dm1_q;
  reg  [      ENV_SHIFT_W-1:0] seq_shift_q;
  reg  [      ENV_CMEM_AW-1:0] seq_cbase_q;  // 30 x profile
  reg                          seq_par_q;  // n mod 2: slot of this sample's values
  reg                          seq_gap_q;
  reg                          seq_restart_q;
  reg                          seq_sat_acc_q;
  reg  [           ENV_DW-1:0] seq_fhold_q;
  reg                          seq_pa_wr_q;
  reg                          seq_pa_wr_e1_q;  // port A write, the cycle after slot 4
  reg  [      ENV_SMEM_AW-1:0] seq_pa_waddr_e1_q;
  reg  [      ENV_SMEM_AW-1:0] seq_pa_waddr_q;

  // per-channel counters
  reg  [ENV_NCH*ENV_CNT_W-1:0] seq_cnt_arr_q;
  reg  [ENV_NCH*ENV_CNT_W-1:0] seq_wp_arr_q;
  reg  [          ENV_NCH-1:0] seq_par_arr_q;
  reg  [          ENV_NCH-1:0] seq_pend_q;  // restart pending

  // ---------------------------------------------------------------- schedule of the sample (6.2)
  wire                         seq_abs;
  wire                         seq_sqr;
  wire                         seq_amag;
  wire                         seq_has_bp;
  wire                         seq_has_lp;
  wire [           SEQ_CW-1:0] seq_h;
  wire [           SEQ_CW-1:0] seq_bpe;
  wire [           SEQ_CW-1:0] seq_u;
  wire [           SEQ_CW-1:0] seq_dd;
  wire [           SEQ_CW-1:0] seq_dd_m4;
  wire [           SEQ_CW-1:0] seq_wv;
  wire [           SEQ_CW-1:0] seq_lastp1;
  wire [           SEQ_CW-1:0] seq_s1;
  wire [           SEQ_CW-1:0] seq_lpe;
  wire [           SEQ_CW-1:0] seq_yf;
  wire [           SEQ_CW-1:0] seq_e_a;
  wire [           SEQ_CW-1:0] seq_e_b;
  wire [           SEQ_CW-1:0] seq_e;

  function automatic [SEQ_CW-1:0] seq_max;
    input [SEQ_CW-1:0] lhs;
    input [SEQ_CW-1:0] rhs;
    begin
      seq_max = (lhs > rhs) ? lhs : rhs;
    end
  endfunction

  function automatic [SEQ_CW-1:0] seq_times5;
    input [2:0] count;
    begin
      seq_times5 = {1'b0, count, 2'b00} + {3'b000, count};
    end
  endfunction

  assign seq_abs = (seq_mode_q == ENV_MODE_ABS);
  assign seq_sqr = (seq_mode_q == ENV_MODE_SQR);
  assign seq_amag = (seq_mode_q == ENV_MODE_AMAG);
  assign seq_has_bp = (seq_nbp_q != {ENV_NBP_W{1'b0}});
  assign seq_has_lp = (seq_nlp_q != {ENV_NLP_W{1'b0}});
  assign seq_h = seq_amag ? SEQ_HIL_OPS : {SEQ_CW{1'b0}};
  assign seq_bpe = seq_h + seq_times5(seq_nbp_q);
  assign seq_u = seq_has_bp ? (seq_bpe + SEQ_MAC_TAIL) : {SEQ_CW{1'b0}};
  assign seq_dd = seq_abs ? (seq_u + 1'b1) : (seq_sqr ? (seq_u + SEQ_MAC_TAIL + 1'b1) :
                                              SEQ_AMAG_DD);
  assign seq_dd_m4 = (seq_dd > SEQ_LP_LEAD) ? (seq_dd - SEQ_LP_LEAD) : {SEQ_CW{1'b0}};
  assign seq_wv = seq_max(seq_u, SEQ_DL_MIN);
  assign seq_lastp1 = seq_sqr ? (seq_u + 1'b1) : seq_bpe;
  assign seq_s1 = seq_max(seq_lastp1, seq_dd_m4);
  assign seq_lpe = seq_s1 + seq_times5({1'b0, seq_nlp_q});
  assign seq_yf = seq_has_lp ? (seq_lpe + SEQ_MAC_TAIL) : seq_dd;
  assign seq_e_a = seq_has_bp ? seq_max(seq_yf, seq_u) : seq_yf;
  assign seq_e_b = seq_amag ? seq_max(seq_e_a, seq_wv) : seq_e_a;
  assign seq_e = seq_e_b;

  // ---------------------------------------------------------------- take a sample
  wire                  seq_last;
  wire                  seq_take;
  wire                  seq_take_run;
  wire                  seq_restart_now;
  wire [ ENV_CNT_W-1:0] seq_cnt_in;
  wire [ ENV_CNT_W-1:0] seq_wp_in;
  wire                  seq_par_in;
  wire [ENV_PROF_W-1:0] seq_prof_in;

  assign seq_last = (seq_state_q == SEQ_RUN) && (seq_cyc_q == seq_e);
  // The next sample is taken only in the cycle of the previous one's last state write.
  assign seq_pop = in_valid_q && ((seq_state_q == SEQ_IDLE) || seq_last);
  assign seq_take = seq_pop;
  assign seq_take_run = seq_take && regs_en[in_chan_q];
  assign seq_restart_now = seq_pend_q[in_chan_q] || regs_start[in_chan_q];
  assign seq_cnt_in = seq_restart_now ? {ENV_CNT_W{1'b0}} :
      seq_cnt_arr_q[in_chan_q*ENV_CNT_W+:ENV_CNT_W];
  assign seq_wp_in = seq_restart_now ? {ENV_CNT_W{1'b0}} :
      seq_wp_arr_q[in_chan_q*ENV_CNT_W+:ENV_CNT_W];
  assign seq_par_in = seq_restart_now ? 1'b0 : seq_par_arr_q[in_chan_q];
  assign seq_prof_in = regs_prof[in_chan_q*ENV_PROF_W+:ENV_PROF_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state_q   <= SEQ_IDLE;
      seq_cyc_q     <= {SEQ_CW{1'b0}};
      seq_busy_q    <= 1'b0;
      seq_chan_q    <= {ENV_CH_W{1'b0}};
      seq_x_q       <= {ENV_X_W{1'b0}};
      seq_gap_q     <= 1'b0;
      seq_mode_q    <= ENV_MODE_ABS;
      seq_prof_q    <= {ENV_PROF_W{1'b0}};
      seq_nbp_q     <= {ENV_NBP_W{1'b0}};
      seq_nlp_q     <= {ENV_NLP_W{1'b0}};
      seq_dm1_q     <= {ENV_DM1_W{1'b0}};
      seq_shift_q   <= {ENV_SHIFT_W{1'b0}};
      seq_cbase_q   <= {ENV_CMEM_AW{1'b0}};
      seq_restart_q <= 1'b0;
      seq_cnt_q     <= {ENV_CNT_W{1'b0}};
      seq_wp_q      <= {ENV_CNT_W{1'b0}};
      seq_par_q     <= 1'b0;
    end else begin
      if (seq_take_run) begin
        seq_state_q   <= SEQ_SETUP;
        seq_busy_q    <= 1'b1;
        seq_chan_q    <= in_chan_q;
        seq_x_q       <= in_data_q;
        seq_gap_q     <= in_flags_q[ENV_FLAG_GAP];
        seq_mode_q    <= regs_mode[in_chan_q*ENV_MODE_W+:ENV_MODE_W];
        seq_prof_q    <= seq_prof_in;
        seq_nbp_q     <= regs_nbp[in_chan_q*ENV_NBP_W+:ENV_NBP_W];
        seq_nlp_q     <= regs_nlp[in_chan_q*ENV_NLP_W+:ENV_NLP_W];
        seq_dm1_q     <= regs_dm1[in_chan_q*ENV_DM1_W+:ENV_DM1_W];
        seq_shift_q   <= regs_shift[in_chan_q*ENV_SHIFT_W+:ENV_SHIFT_W];
        seq_cbase_q   <= {seq_prof_in, 5'd0} - {4'd0, seq_prof_in, 1'b0};
        seq_restart_q <= seq_restart_now;
        seq_cnt_q     <= seq_cnt_in;
        seq_wp_q      <= seq_wp_in;
        seq_par_q     <= seq_par_in;
      end else if (seq_state_q == SEQ_SETUP) begin
        seq_state_q <= SEQ_RUN;
        seq_cyc_q   <= {SEQ_CW{1'b0}};
      end else if (seq_last || (seq_state_q != SEQ_RUN)) begin
        // done, or a sample of a stopped channel dropped
        seq_state_q <= SEQ_IDLE;
        seq_busy_q  <= 1'b0;
      end else begin
        seq_cyc_q <= seq_cyc_q + 1'b1;
      end
    end
  end

  // Per-channel counters advance when a sample is taken; the sample uses the values before.
  genvar ch;
  generate
    for (ch = 0; ch < ENV_NCH; ch = ch + 1) begin : g_ch
      wire seq_take_ch;
      assign seq_take_ch = seq_take_run && (in_chan_q == ch);
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          seq_cnt_arr_q[ch*ENV_CNT_W+:ENV_CNT_W] <= {ENV_CNT_W{1'b0}};
          seq_wp_arr_q[ch*ENV_CNT_W+:ENV_CNT_W]  <= {ENV_CNT_W{1'b0}};
          seq_par_arr_q[ch]                      <= 1'b0;
          seq_pend_q[ch]                         <= 1'b0;
        end else begin
          if (seq_take_ch) begin
            seq_cnt_arr_q[ch*ENV_CNT_W+:ENV_CNT_W] <= (seq_cnt_in == SEQ_CNT_MAX) ? SEQ_CNT_MAX :
                (seq_cnt_in + 1'b1);
            seq_wp_arr_q[ch*ENV_CNT_W+:ENV_CNT_W] <= (seq_wp_in == SEQ_WP_LAST) ?
                {ENV_CNT_W{1'b0}} : (seq_wp_in + 1'b1);
            seq_par_arr_q[ch] <= !seq_par_in;
            seq_pend_q[ch] <= 1'b0;
          end else if (regs_start[ch]) begin
            seq_pend_q[ch] <= 1'b1;
          end
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------- op decode for the next cycle
  wire [SEQ_CW-1:0] seq_nk;
  wire              seq_nk_live;
  wire              seq_hil_op;
  wire              seq_bp_op;
  wire              seq_sq_op;
  wire              seq_lp_op;
  wire [SEQ_CW-1:0] seq_bp_v;
  wire [SEQ_CW-1:0] seq_lp_v;
  reg  [       2:0] seq_sect;  // section within its cascade
  reg  [       2:0] seq_slot;
  reg               seq_is_lp;
  reg  [       2:0] seq_sig_in;
  reg  [       2:0] seq_sig_out;
  reg  [       2:0] seq_k;
  reg  [       2:0] seq_csect;

  // Cycle 0 is decoded in the set-up cycle; no op after the last cycle.
  assign seq_nk = (seq_state_q == SEQ_SETUP) ? {SEQ_CW{1'b0}} : (seq_cyc_q + 1'b1);
  assign seq_nk_live = (seq_state_q == SEQ_SETUP) || ((seq_state_q == SEQ_RUN) && !seq_last);
  assign seq_hil_op = seq_nk_live && seq_amag && (seq_nk < SEQ_HIL_OPS);
  assign seq_bp_op = seq_nk_live && (seq_nk >= seq_h) && (seq_nk < seq_bpe);
  assign seq_sq_op = seq_nk_live && seq_sqr && (seq_nk == seq_u);
  assign seq_lp_op = seq_nk_live && seq_has_lp && (seq_nk >= seq_s1) && (seq_nk < seq_lpe);
  assign seq_bp_v = seq_nk - seq_h;
  assign seq_lp_v = seq_nk - seq_s1;

  // Section and slot by division by 5 of the op index inside the cascade (at most 19).
  always @(*) begin
    seq_is_lp = !seq_bp_op;
    if (seq_bp_op) begin
      if (seq_bp_v >= 6'd15) begin
        seq_sect = 3'd3;
        seq_slot = seq_bp_v[2:0] - 3'd7;  // 15..19, modulo 8
      end else if (seq_bp_v >= 6'd10) begin
        seq_sect = 3'd2;
        seq_slot = seq_bp_v[2:0] - 3'd2;  // 10..14
      end else if (seq_bp_v >= 6'd5) begin
        seq_sect = 3'd1;
        seq_slot = seq_bp_v[2:0] - 3'd5;  // 5..9
      end else begin
        seq_sect = 3'd0;
        seq_slot = seq_bp_v[2:0];
      end
    end else if (seq_lp_v >= 6'd5) begin
      seq_sect = 3'd1;
      seq_slot = seq_lp_v[2:0] - 3'd5;
    end else begin
      seq_sect = 3'd0;
      seq_slot = seq_lp_v[2:0];
    end
    // Signals: band-pass section j reads s_j, writes s_(j+1); low-pass t reads s_(5+t).
    seq_sig_in  = seq_is_lp ? (SEQ_SIG_D + seq_sect) : seq_sect;
    seq_sig_out = seq_sig_in + 3'd1;
    seq_csect   = seq_is_lp ? (ENV_LP_SECT0[2:0] + seq_sect) : seq_sect;
    // slot 0 b1, 1 b2, 2 a1, 3 a2, 4 b0
    case (seq_slot)
      3'd0: seq_k = ENV_K_B1[2:0];
      3'd1: seq_k = ENV_K_B2[2:0];
      3'd2: seq_k = ENV_K_A1[2:0];
      3'd3: seq_k = ENV_K_A2[2:0];
      default: seq_k = ENV_K_B0[2:0];
    endcase
  end

  wire seq_sect_op;
  wire seq_slot4;
  wire seq_lag2;  // slots 1 and 3 read the value of n - 2, slots 0 and 2 that of n - 1
  wire seq_first_sect;

  assign seq_sect_op = seq_bp_op || seq_lp_op;
  assign seq_slot4 = (seq_slot == 3'd4);
  assign seq_lag2 = seq_slot[0];
  assign seq_first_sect = (seq_sect == 3'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_op_valid_q   <= 1'b0;
      seq_op_first_q   <= 1'b0;
      seq_op_last_q    <= 1'b0;
      seq_op_neg_q     <= 1'b0;
      seq_op_csel_q    <= ENV_CSEL_MEM;
      seq_op_dsel_q    <= ENV_DSEL_STATE;
      seq_op_dzero_q   <= 1'b0;
      seq_op_wr_q      <= 1'b0;
      seq_op_waddr_q   <= {ENV_SMEM_AW{1'b0}};
      seq_cmem_addr_q  <= {ENV_CMEM_AW{1'b0}};
      seq_smem_raddr_q <= {ENV_SMEM_AW{1'b0}};
      seq_pa_wr_q      <= 1'b0;
      seq_pa_waddr_q   <= {ENV_SMEM_AW{1'b0}};
      seq_hil_rd_q     <= 1'b0;
      seq_hil_idx_q    <= 3'd0;
    end else begin
      seq_op_valid_q <= seq_hil_op || seq_sect_op || seq_sq_op;
      seq_hil_rd_q <= seq_hil_op;
      seq_hil_idx_q <= seq_nk[2:0];
      seq_cmem_addr_q <= seq_cbase_q + {1'b0, seq_times5(seq_csect)} + {4'd0, seq_k};
      if (seq_hil_op) begin
        seq_op_first_q <= (seq_nk == {SEQ_CW{1'b0}});
        seq_op_last_q  <= (seq_nk == SEQ_HIL_OPS - 1'b1);
        seq_op_neg_q   <= 1'b0;
        seq_op_csel_q  <= ENV_CSEL_HIL;
        seq_op_dsel_q  <= ENV_DSEL_HIL;
        seq_op_dzero_q <= 1'b0;
        seq_op_wr_q    <= 1'b0;
        seq_pa_wr_q    <= 1'b0;
      end else if (seq_sq_op) begin
        seq_op_first_q <= 1'b1;
        seq_op_last_q  <= 1'b1;
        seq_op_neg_q   <= 1'b0;
        seq_op_csel_q  <= ENV_CSEL_SQR;
        seq_op_dsel_q  <= seq_has_bp ? ENV_DSEL_FWD : ENV_DSEL_S0;
        seq_op_dzero_q <= 1'b0;
        seq_op_wr_q    <= 1'b0;
        seq_pa_wr_q    <= 1'b0;
      end else begin
        seq_op_first_q <= (seq_slot == 3'd0);
        seq_op_last_q  <= seq_slot4;
        seq_op_neg_q   <= (seq_slot == 3'd2) || (seq_slot == 3'd3);
        seq_op_csel_q  <= ENV_CSEL_MEM;
        if (!seq_slot4) begin
          seq_op_dsel_q <= ENV_DSEL_STATE;
        end else if (!seq_first_sect) begin
          seq_op_dsel_q <= ENV_DSEL_FWD;
        end else if (!seq_is_lp) begin
          seq_op_dsel_q <= ENV_DSEL_S0;
        end else begin
          seq_op_dsel_q <= seq_sqr ? ENV_DSEL_FWD : ENV_DSEL_DEM;
        end
        // A word older than the run reads as zero (8.1).
        seq_op_dzero_q <= !seq_slot4 && (seq_lag2 ? (seq_cnt_q < 5'd2) : (seq_cnt_q < 5'd1));
        seq_op_wr_q <= seq_sect_op && seq_slot4;
        // The first section of a cascade also stores its input (s0 or d), port A.
        seq_pa_wr_q <= seq_sect_op && seq_slot4 && seq_first_sect;
      end
      // State words: slots 0, 1 the input signal, 2, 3 the output signal; n - 1 in slot
      // (n - 1) mod 2, n - 2 in slot n mod 2.
      seq_smem_raddr_q <= {
        seq_chan_q, (seq_slot[1] ? seq_sig_out : seq_sig_in), (seq_lag2 ? seq_par_q : !seq_par_q)
      };
      seq_op_waddr_q <= {seq_chan_q, seq_sig_out, seq_par_q};
      seq_pa_waddr_q <= {seq_chan_q, (seq_is_lp ? SEQ_SIG_D : SEQ_SIG_S0), seq_par_q};
    end
  end

  // Port A writes the registered data operand of slot 4 one cycle later, after the reads of
  // the signal by its own section (8.1).
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_pa_wr_e1_q    <= 1'b0;
      seq_pa_waddr_e1_q <= {ENV_SMEM_AW{1'b0}};
    end else begin
      seq_pa_wr_e1_q    <= seq_pa_wr_q && seq_op_valid_q;
      seq_pa_waddr_e1_q <= seq_pa_waddr_q;
    end
  end

  assign seq_smem_wr_en = seq_pa_wr_e1_q;
  assign seq_smem_waddr = seq_pa_waddr_e1_q;
  assign seq_u_src_q = !seq_has_bp;

  // ---------------------------------------------------------------- strobes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_hil_i_rd_q <= 1'b0;
      seq_dl_wr_q    <= 1'b0;
      seq_dem_ld_q   <= 1'b0;
      seq_cor_go_q   <= 1'b0;
    end else begin
      seq_hil_i_rd_q <= seq_nk_live && seq_amag && (seq_nk == SEQ_I_CYC);
      seq_dl_wr_q    <= seq_nk_live && seq_amag && (seq_nk == seq_wv);
      seq_dem_ld_q   <= seq_nk_live && seq_abs && (seq_nk == seq_u);
      seq_cor_go_q   <= seq_nk_live && seq_amag && (seq_nk == SEQ_Q_CYC);
    end
  end

  // ---------------------------------------------------------------- final value
  wire [ENV_DW-1:0] seq_fsrc;
  wire              seq_events;

  assign seq_fsrc   = (seq_has_lp || seq_sqr) ? mac_res_q : dem_d;
  assign seq_events = (mac_res_valid_q && mac_sat_q) || dem_sat || (cor_valid_q && cor_sat_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_sat_acc_q     <= 1'b0;
      seq_fhold_q       <= {ENV_DW{1'b0}};
      seq_fin_valid_q   <= 1'b0;
      seq_fin_chan_q    <= {ENV_CH_W{1'b0}};
      seq_fin_data_q    <= {ENV_DW{1'b0}};
      seq_fin_sat_q     <= 1'b0;
      seq_fin_gap_q     <= 1'b0;
      seq_fin_restart_q <= 1'b0;
      seq_fin_dm1_q     <= {ENV_DM1_W{1'b0}};
      seq_fin_shift_q   <= {ENV_SHIFT_W{1'b0}};
    end else begin
      if (seq_state_q == SEQ_SETUP) begin
        seq_sat_acc_q <= 1'b0;
      end else if (seq_state_q == SEQ_RUN) begin
        seq_sat_acc_q <= seq_sat_acc_q || seq_events;
      end
      if ((seq_state_q == SEQ_RUN) && (seq_cyc_q == seq_yf)) begin
        seq_fhold_q <= seq_fsrc;
      end
      seq_fin_valid_q <= seq_last;
      if (seq_last) begin
        seq_fin_chan_q    <= seq_chan_q;
        seq_fin_data_q    <= (seq_yf == seq_e) ? seq_fsrc : seq_fhold_q;
        seq_fin_sat_q     <= seq_sat_acc_q || seq_events;
        seq_fin_gap_q     <= seq_gap_q;
        seq_fin_restart_q <= seq_restart_q;
        seq_fin_dm1_q     <= seq_dm1_q;
        seq_fin_shift_q   <= seq_shift_q;
      end
    end
  end

endmodule
