// Register model of sdf_regs from the sigma-delta front end specification, section 9 (release
// 1.1): the transfer's error rules, the register words, the staged live settings (next sets,
// PEND, commit at a boundary or a stop), write one to clear, decode-error counts, the interrupt
// and sync conditions. Shared by the formal wrapper (formal/sdf_regs_props.sv) and its
// concurrent-SVA twin (tb/checkers/sdf_regs_formal_sva.sv); outputs are for the transfer now on
// the bus.
module sdf_regs_model (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          PSEL,
    input  logic          PENABLE,
    input  logic          PWRITE,
    input  logic [  11:0] PADDR,
    input  logic [  31:0] PWDATA,
    input  logic [   3:0] PSTRB,
    input  logic          sync_pin_q,
    input  logic [   7:0] evf_hi,
    input  logic [   7:0] evf_lo,
    input  logic [   7:0] sup_loss_q,
    input  logic [   7:0] sup_stuck_q,
    input  logic [   7:0] sup_mderr_q,
    input  logic [   7:0] fifo_drop_q,
    input  logic [   4:0] fifo_level_q,
    input  logic [   7:0] comb_valid_q,
    input  logic [ 127:0] comb_data_q,
    input  logic [   7:0] comb_sat_q,
    input  logic [   7:0] integ_bound_q,
    input  logic [   7:0] cmp_bound_q,
    output logic          rm_err,            // the transfer gets PSLVERR (section 9.1)
    output logic          rm_wr_ok,          // a write that acts at this edge
    output logic [  31:0] rm_rd_word,        // what a read of PADDR returns now
    output logic [1374:0] rm_settings,       // settings outputs, order of the sdf_regs port list
    output logic [  31:0] rm_status,
    output logic [  15:0] rm_status2,        // MDERR 15:8, OVF 7:0
    output logic [  31:0] rm_live_rise,      // live flags rising at this edge
    output logic          rm_irq_next,       // sdf_irq after this edge
    output logic          rm_sync_next,      // regs_sync_pulse after this edge
    output logic [   7:0] rm_df_en,          // state the outputs do not show
    output logic [   7:0] rm_cmp_en,
    output logic [ 127:0] rm_data,
    output logic [   7:0] rm_sat,
    output logic [  31:0] rm_irq_en,
    output logic [   8:0] rm_irq_en2,
    output logic [   7:0] rm_irq_en2_mderr,
    output logic [   4:0] rm_fifo_thr,
    output logic [  31:0] rm_live_prev,
    output logic          rm_pin_prev,
    output logic [   7:0] rm_df_pend,
    output logic [   7:0] rm_cmp_pend,
    output logic [ 295:0] rm_df_nxt,         // per channel {DF_OFS, SHIFT} of the next set, 37 bits
    output logic [ 383:0] rm_cmp_nxt,        // per channel {THR_HI, THR_LO, HYST}, 48 bits
    output logic [ 127:0] rm_mdec,           // per channel MDEC.COUNT
    output logic          rm_clean           // no reserved bit set in a model word
);
  `include "sdf_defs.vh"

  // A channel register is held as its word with reserved bits zero; byte lanes with PSTRB 0
  // keep their bits.
  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] wdata,
                                        input logic [3:0] strb);
    for (int lane = 0; lane < 4; lane++) begin
      merge[lane*8+:8] = strb[lane] ? wdata[lane*8+:8] : old[lane*8+:8];
    end
  endfunction

  logic [7:0][31:0] m_ctrl_q;
  logic [7:0][31:0] m_clk_q;
  logic [7:0][31:0] m_df_q;  // in force
  logic [7:0][31:0] m_ofs_q;
  logic [7:0][31:0] m_cmp_q;
  logic [7:0][31:0] m_thr_q;
  logic [7:0][31:0] n_df_q;  // next sets, words as written
  logic [7:0][31:0] n_ofs_q;
  logic [7:0][31:0] n_cmp_q;
  logic [7:0][31:0] n_thr_q;
  logic [7:0] m_df_pend_q;
  logic [7:0] m_cmp_pend_q;
  logic [7:0][31:0] m_sup_q;
  logic [7:0][31:0] m_evf_q;
  logic [7:0][15:0] m_mdec_q;
  logic [7:0][16:0] m_data_q;  // SAT, sample
  logic [31:0] m_gctrl_q;
  logic [31:0] m_fifo_ctrl_q;
  logic [31:0] m_status_q;
  logic [7:0] m_ovf_q;
  logic [7:0] m_mderr_q;
  logic [31:0] m_irq_en_q;
  logic [8:0] m_irq_en2_q;
  logic [7:0] m_irq_en2_mderr_q;
  logic [31:0] m_live_prev_q;
  logic m_pin_prev_q;

  // decode of the transfer on the bus
  logic access;
  logic in_ch;
  logic in_ch2;
  logic [2:0] ch;
  logic [4:0] off;
  logic glob_map;
  logic unmapped;
  logic read_only;
  logic locked;
  logic bad_range;
  logic err;
  logic wr_ok;
  logic [31:0] clear_bits;
  logic [31:0] live;
  logic [4:0] fifo_thr;
  logic fifo_cond;
  logic [7:0] ch_sum;
  logic [31:0] rd_word;
  logic irq_next;
  logic sync_next;
  logic [31:0] df_merged;
  logic [31:0] cmp_merged;
  logic [31:0] clk_merged;
  logic [31:0] evf_merged;

  assign access = PSEL && PENABLE;
  assign in_ch = (PADDR >= SDF_A_CH_BASE) && (PADDR < SDF_A_CH_END);
  assign in_ch2 = (PADDR >= SDF_A_CH2_BASE) && (PADDR < SDF_A_CH2_END);
  assign ch = PADDR[7:5];
  assign off = PADDR[4:0];
  assign glob_map = (PADDR == SDF_A_ID) || (PADDR == SDF_A_GCTRL) || (PADDR == SDF_A_SYNC_CMD) ||
      (PADDR == SDF_A_FIFO_CTRL) || (PADDR == SDF_A_FIFO_STAT) || (PADDR == SDF_A_IRQ_SUM) ||
      (PADDR == SDF_A_STATUS) || (PADDR == SDF_A_STATUS2) || (PADDR == SDF_A_IRQ_EN) ||
      (PADDR == SDF_A_IRQ_EN2) || (PADDR == SDF_A_LIVE);
  assign unmapped = (PADDR[1:0] != 2'b00) || !(glob_map || in_ch || (in_ch2 && off != 5'h1C));
  assign read_only = PWRITE && ((PADDR == SDF_A_ID) || (PADDR == SDF_A_FIFO_STAT) ||
                                (PADDR == SDF_A_IRQ_SUM) || (PADDR == SDF_A_LIVE) ||
                                (in_ch && (off == SDF_O_DATA)) ||
                                (in_ch2 && (off != SDF_O2_EVF) && (off != SDF_O2_MDEC)));
  assign df_merged = merge(n_df_q[ch], PWDATA, PSTRB);
  assign cmp_merged = merge(n_cmp_q[ch], PWDATA, PSTRB);
  assign clk_merged = merge(m_clk_q[ch], PWDATA, PSTRB);
  assign evf_merged = merge(m_evf_q[ch], PWDATA, PSTRB);
  // while EN = 1: CLK, SUP and EVF, and a structural field of DF or CMP changed
  assign locked = PWRITE && m_ctrl_q[ch][SDF_F_EN] &&
      ((in_ch && ((off == SDF_O_CLK) || (off == SDF_O_SUP))) || (in_ch2 && (off == SDF_O2_EVF)) ||
       (in_ch && (off == SDF_O_DF) &&
        ((df_merged[SDF_F_DF_ORD_LSB+:3] != m_df_q[ch][SDF_F_DF_ORD_LSB+:3]) ||
         (df_merged[SDF_F_DF_RATIO_LSB+:8] != m_df_q[ch][SDF_F_DF_RATIO_LSB+:8]))) ||
       (in_ch && (off == SDF_O_CMP) &&
        ((cmp_merged[SDF_F_CMP_ORD_LSB+:2] != m_cmp_q[ch][SDF_F_CMP_ORD_LSB+:2]) ||
         (cmp_merged[SDF_F_CMP_RATIO_LSB+:5] != m_cmp_q[ch][SDF_F_CMP_RATIO_LSB+:5]))));
  // range checks on the merged word
  always_comb begin
    logic [2:0] df_ord;
    logic [7:0] df_ratio_m1;
    df_ord = df_merged[SDF_F_DF_ORD_LSB+:3];
    df_ratio_m1 = df_merged[SDF_F_DF_RATIO_LSB+:8];
    bad_range = PWRITE && (
        (in_ch && (off == SDF_O_DF) && ((df_ord < 3'(SDF_DF_ORD_MIN)) ||
                                        (df_ord > 3'(SDF_DF_ORD_MAX)) ||
                                        (df_ratio_m1 < 8'(SDF_DF_RATIO_MIN - 1)))) ||
        (in_ch && (off == SDF_O_CMP) && (cmp_merged[SDF_F_CMP_ORD_LSB+:2] == 2'd0)) ||
        (in_ch && (off == SDF_O_CLK) && clk_merged[SDF_F_MAN] &&
         (clk_merged[SDF_F_MODE] || (clk_merged[SDF_F_MPER_LSB+:8] < 8'(SDF_MPER_MIN)))) ||
        (in_ch2 && (off == SDF_O2_EVF) &&
         ((evf_merged[SDF_F_EVF_HI_T_LSB+:5] > evf_merged[SDF_F_EVF_HI_W_LSB+:5]) ||
          (evf_merged[SDF_F_EVF_LO_T_LSB+:5] > evf_merged[SDF_F_EVF_LO_W_LSB+:5]))));
  end
  assign err = unmapped || read_only || locked || bad_range;
  assign wr_ok = access && PWRITE && !err;
  assign clear_bits = merge(32'd0, PWDATA, PSTRB);

  assign live = {sup_stuck_q, sup_loss_q, evf_lo, evf_hi};
  assign fifo_thr = m_fifo_ctrl_q[SDF_F_FIFO_THR_LSB+:5];
  assign fifo_cond = m_irq_en2_q[SDF_F_IE2_FIFO] && (fifo_thr != 5'd0) && (fifo_level_q >= fifo_thr);
  always_comb begin
    for (int c = 0; c < 8; c++) begin
      ch_sum[c] = (m_status_q[c] && m_irq_en_q[c]) || (m_status_q[8+c] && m_irq_en_q[8+c]) ||
          (m_status_q[16+c] && m_irq_en_q[16+c]) || (m_status_q[24+c] && m_irq_en_q[24+c]) ||
          (m_ovf_q[c] && m_irq_en2_q[c]) || (m_mderr_q[c] && m_irq_en2_mderr_q[c]);
    end
  end
  assign irq_next = (|ch_sum) || fifo_cond;
  assign sync_next = (sync_pin_q && !m_pin_prev_q) ||
      (wr_ok && (PADDR == SDF_A_SYNC_CMD) && PSTRB[0] && PWDATA[SDF_F_SW_SYNC]);

  // the word a read of PADDR returns (errors return zero)
  always_comb begin
    rd_word = 32'd0;
    if (!unmapped) begin
      if (in_ch) begin
        case (off)
          SDF_O_CTRL: rd_word = m_ctrl_q[ch];
          SDF_O_CLK: rd_word = m_clk_q[ch];
          SDF_O_DF: rd_word = m_df_q[ch];
          SDF_O_DF_OFS: rd_word = m_ofs_q[ch];
          SDF_O_CMP: rd_word = m_cmp_q[ch];
          SDF_O_CMP_THR: rd_word = m_thr_q[ch];
          SDF_O_SUP: rd_word = m_sup_q[ch];
          default: rd_word = {15'd0, m_data_q[ch]};
        endcase
      end else if (in_ch2) begin
        case (off)
          SDF_O2_PEND: rd_word = {30'd0, m_cmp_pend_q[ch], m_df_pend_q[ch]};
          SDF_O2_EVF: rd_word = m_evf_q[ch];
          SDF_O2_DF_NXT: rd_word = n_df_q[ch];
          SDF_O2_DF_OFS_NXT: rd_word = n_ofs_q[ch];
          SDF_O2_CMP_NXT: rd_word = n_cmp_q[ch];
          SDF_O2_CMP_THR_NXT: rd_word = n_thr_q[ch];
          default: rd_word = {16'd0, m_mdec_q[ch]};
        endcase
      end else begin
        case (PADDR)
          SDF_A_ID: rd_word = SDF_ID_VALUE;
          SDF_A_GCTRL: rd_word = m_gctrl_q;
          SDF_A_FIFO_CTRL: rd_word = m_fifo_ctrl_q;
          SDF_A_FIFO_STAT: rd_word = {27'd0, fifo_level_q};
          SDF_A_IRQ_SUM: rd_word = {23'd0, fifo_cond, ch_sum};
          SDF_A_STATUS: rd_word = m_status_q;
          SDF_A_STATUS2: rd_word = {8'd0, m_mderr_q, 8'd0, m_ovf_q};
          SDF_A_IRQ_EN: rd_word = m_irq_en_q;
          SDF_A_IRQ_EN2: rd_word = {8'd0, m_irq_en2_mderr_q, 7'd0, m_irq_en2_q};
          SDF_A_LIVE: rd_word = live;
          default: rd_word = 32'd0;  // SYNC_CMD reads 0
        endcase
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < 8; c++) begin
        m_ctrl_q[c] <= SDF_R_CTRL;
        m_clk_q[c]  <= SDF_R_CLK;
        m_df_q[c]   <= SDF_R_DF;
        m_ofs_q[c]  <= SDF_R_DF_OFS;
        m_cmp_q[c]  <= SDF_R_CMP;
        m_thr_q[c]  <= SDF_R_CMP_THR;
        n_df_q[c]   <= SDF_R_DF;
        n_ofs_q[c]  <= SDF_R_DF_OFS;
        n_cmp_q[c]  <= SDF_R_CMP;
        n_thr_q[c]  <= SDF_R_CMP_THR;
        m_sup_q[c]  <= SDF_R_SUP;
        m_evf_q[c]  <= SDF_R_EVF;
        m_mdec_q[c] <= 16'd0;
        m_data_q[c] <= 17'd0;
      end
      m_df_pend_q <= 8'd0;
      m_cmp_pend_q <= 8'd0;
      m_gctrl_q <= SDF_R_GCTRL;
      m_fifo_ctrl_q <= 32'd0;
      m_status_q <= 32'd0;
      m_ovf_q <= 8'd0;
      m_mderr_q <= 8'd0;
      m_irq_en_q <= 32'd0;
      m_irq_en2_q <= 9'd0;
      m_irq_en2_mderr_q <= 8'd0;
      m_live_prev_q <= 32'd0;
      m_pin_prev_q <= 1'b0;
    end else begin
      for (int c = 0; c < 8; c++) begin
        logic df_run;
        logic cmp_run;
        logic this_ch;
        logic [15:0] count;
        df_run  = m_ctrl_q[c][SDF_F_EN] && m_ctrl_q[c][SDF_F_DF_EN];
        cmp_run = m_ctrl_q[c][SDF_F_EN] && m_ctrl_q[c][SDF_F_CMP_EN];
        this_ch = wr_ok && (ch == 3'(c));
        // commit of a pending set: at a boundary or with the filter not running
        if (m_df_pend_q[c] && (integ_bound_q[c] || !df_run)) begin
          m_df_q[c] <= n_df_q[c];
          m_ofs_q[c] <= n_ofs_q[c];
          m_df_pend_q[c] <= 1'b0;
        end
        if (m_cmp_pend_q[c] && (cmp_bound_q[c] || !cmp_run)) begin
          m_cmp_q[c] <= n_cmp_q[c];
          m_thr_q[c] <= n_thr_q[c];
          m_cmp_pend_q[c] <= 1'b0;
        end
        if (this_ch && in_ch) begin
          case (off)
            SDF_O_CTRL: m_ctrl_q[c] <= merge(m_ctrl_q[c], PWDATA, PSTRB) & SDF_M_CTRL;
            SDF_O_CLK: m_clk_q[c] <= clk_merged & SDF_M_CLK;
            SDF_O_DF, SDF_O_DF_OFS: begin
              logic [31:0] new_df;
              logic [31:0] new_ofs;
              new_df  = (off == SDF_O_DF) ? (df_merged & SDF_M_DF) : n_df_q[c];
              new_ofs = (off == SDF_O_DF_OFS) ? merge(n_ofs_q[c], PWDATA, PSTRB) : n_ofs_q[c];
              n_df_q[c]  <= new_df;
              n_ofs_q[c] <= new_ofs;
              if (df_run) begin
                m_df_pend_q[c] <= 1'b1;
              end else begin
                m_df_q[c]  <= new_df;
                m_ofs_q[c] <= new_ofs;
              end
            end
            SDF_O_CMP, SDF_O_CMP_THR: begin
              logic [31:0] new_cmp;
              logic [31:0] new_thr;
              new_cmp = (off == SDF_O_CMP) ? (cmp_merged & SDF_M_CMP) : n_cmp_q[c];
              new_thr = (off == SDF_O_CMP_THR) ? merge(n_thr_q[c], PWDATA, PSTRB) : n_thr_q[c];
              n_cmp_q[c] <= new_cmp;
              n_thr_q[c] <= new_thr;
              if (cmp_run) begin
                m_cmp_pend_q[c] <= 1'b1;
              end else begin
                m_cmp_q[c] <= new_cmp;
                m_thr_q[c] <= new_thr;
              end
            end
            SDF_O_SUP: m_sup_q[c] <= merge(m_sup_q[c], PWDATA, PSTRB) & SDF_M_SUP;
            default: ;
          endcase
        end
        if (this_ch && in_ch2 && (off == SDF_O2_EVF)) m_evf_q[c] <= evf_merged & SDF_M_EVF;
        // MDEC: a write clears the count; an error at the same edge counts after the clear
        count = (this_ch && in_ch2 && (off == SDF_O2_MDEC)) ? 16'd0 : m_mdec_q[c];
        if (sup_mderr_q[c] && (count != 16'hFFFF)) count = count + 16'd1;
        m_mdec_q[c] <= count;
        if (comb_valid_q[c]) m_data_q[c] <= {comb_sat_q[c], comb_data_q[16*c+:16]};
      end
      if (wr_ok && (PADDR == SDF_A_GCTRL))
        m_gctrl_q <= merge(m_gctrl_q, PWDATA, PSTRB) & SDF_M_GCTRL;
      if (wr_ok && (PADDR == SDF_A_FIFO_CTRL)) begin
        m_fifo_ctrl_q <= merge(m_fifo_ctrl_q, PWDATA, PSTRB) & SDF_M_FIFO_CTRL;
      end
      if (wr_ok && (PADDR == SDF_A_IRQ_EN)) m_irq_en_q <= merge(m_irq_en_q, PWDATA, PSTRB);
      if (wr_ok && (PADDR == SDF_A_IRQ_EN2)) begin
        logic [31:0] ie2;
        ie2 = merge({8'd0, m_irq_en2_mderr_q, 7'd0, m_irq_en2_q}, PWDATA, PSTRB) & SDF_M_IRQ_EN2;
        m_irq_en2_q <= ie2[8:0];
        m_irq_en2_mderr_q <= ie2[SDF_F_ST2_MDERR_LSB+:8];
      end
      // write one to clear; a bit that sets at the edge of its clearing write stays set
      m_status_q <= (m_status_q & ~((wr_ok && (PADDR == SDF_A_STATUS)) ? clear_bits : 32'd0)) |
          (live & ~m_live_prev_q);
      m_ovf_q <= (m_ovf_q & ~((wr_ok && (PADDR == SDF_A_STATUS2)) ? clear_bits[7:0] : 8'd0)) |
          fifo_drop_q;
      m_mderr_q <= (m_mderr_q & ~((wr_ok && (PADDR == SDF_A_STATUS2)) ? clear_bits[23:16] : 8'd0))
          | sup_mderr_q;
      m_live_prev_q <= live;
      m_pin_prev_q <= sync_pin_q;
    end
  end

  // settings outputs as the model holds them, in the order of the sdf_regs port list
  always_comb begin
    logic [7:0] en, df_run, cmp_run, sync_en, ckpol;
    logic [ 15:0] mode;
    logic [ 55:0] sdly;
    logic [ 63:0] mper;
    logic [ 23:0] df_ord;
    logic [ 63:0] df_ratio_m1;
    logic [ 39:0] df_shift;
    logic [255:0] df_ofs;
    logic [ 15:0] cmp_ord;
    logic [ 39:0] cmp_ratio_m1;
    logic [127:0] hyst, thr_hi, thr_lo, timeout;
    logic [7:0] hi_en, lo_en;
    logic [39:0] hi_w, hi_t, lo_w, lo_t;
    logic [63:0] stuck_n;
    for (int c = 0; c < 8; c++) begin
      en[c] = m_ctrl_q[c][SDF_F_EN];
      df_run[c] = m_ctrl_q[c][SDF_F_EN] && m_ctrl_q[c][SDF_F_DF_EN];
      cmp_run[c] = m_ctrl_q[c][SDF_F_EN] && m_ctrl_q[c][SDF_F_CMP_EN];
      sync_en[c] = m_ctrl_q[c][SDF_F_SYNC_EN];
      mode[c*2+:2] = {m_clk_q[c][SDF_F_MAN], m_clk_q[c][SDF_F_MODE]};
      ckpol[c] = m_clk_q[c][SDF_F_CKPOL];
      sdly[c*7+:7] = m_clk_q[c][SDF_F_SDLY_LSB+:7];
      mper[c*8+:8] = m_clk_q[c][SDF_F_MPER_LSB+:8];
      df_ord[c*3+:3] = m_df_q[c][SDF_F_DF_ORD_LSB+:3];
      df_ratio_m1[c*8+:8] = m_df_q[c][SDF_F_DF_RATIO_LSB+:8];
      df_shift[c*5+:5] = m_df_q[c][SDF_F_DF_SHIFT_LSB+:5];
      df_ofs[c*32+:32] = m_ofs_q[c];
      cmp_ord[c*2+:2] = m_cmp_q[c][SDF_F_CMP_ORD_LSB+:2];
      cmp_ratio_m1[c*5+:5] = m_cmp_q[c][SDF_F_CMP_RATIO_LSB+:5];
      hyst[c*16+:16] = m_cmp_q[c][SDF_F_HYST_LSB+:16];
      thr_lo[c*16+:16] = m_thr_q[c][SDF_F_THR_LO_LSB+:16];
      thr_hi[c*16+:16] = m_thr_q[c][SDF_F_THR_HI_LSB+:16];
      hi_en[c] = m_evf_q[c][SDF_F_EVF_HI_EN];
      hi_w[c*5+:5] = m_evf_q[c][SDF_F_EVF_HI_W_LSB+:5];
      hi_t[c*5+:5] = m_evf_q[c][SDF_F_EVF_HI_T_LSB+:5];
      lo_en[c] = m_evf_q[c][SDF_F_EVF_LO_EN];
      lo_w[c*5+:5] = m_evf_q[c][SDF_F_EVF_LO_W_LSB+:5];
      lo_t[c*5+:5] = m_evf_q[c][SDF_F_EVF_LO_T_LSB+:5];
      timeout[c*16+:16] = m_sup_q[c][SDF_F_TIMEOUT_LSB+:16];
      stuck_n[c*8+:8] = m_sup_q[c][SDF_F_STUCK_N_LSB+:8];
    end
    rm_settings = {
      m_gctrl_q[SDF_F_MCLK_EN],
      m_gctrl_q[SDF_F_MCLK_DIV_LSB+:6],
      en,
      df_run,
      cmp_run,
      sync_en,
      mode,
      ckpol,
      sdly,
      mper,
      df_ord,
      df_ratio_m1,
      df_shift,
      df_ofs,
      cmp_ord,
      cmp_ratio_m1,
      hyst,
      thr_hi,
      thr_lo,
      hi_en,
      hi_w,
      hi_t,
      lo_en,
      lo_w,
      lo_t,
      timeout,
      stuck_n
    };
  end

  assign rm_err = err;
  assign rm_wr_ok = wr_ok;
  assign rm_rd_word = rd_word;
  assign rm_status = m_status_q;
  assign rm_status2 = {m_mderr_q, m_ovf_q};
  assign rm_live_rise = live & ~m_live_prev_q;
  assign rm_irq_next = irq_next;
  assign rm_sync_next = sync_next;
  assign rm_irq_en = m_irq_en_q;
  assign rm_irq_en2 = m_irq_en2_q;
  assign rm_irq_en2_mderr = m_irq_en2_mderr_q;
  assign rm_fifo_thr = fifo_thr;
  assign rm_live_prev = m_live_prev_q;
  assign rm_pin_prev = m_pin_prev_q;
  assign rm_df_pend = m_df_pend_q;
  assign rm_cmp_pend = m_cmp_pend_q;
  always_comb begin
    logic [7:0] reserved;
    for (int c = 0; c < 8; c++) begin
      rm_df_en[c] = m_ctrl_q[c][SDF_F_DF_EN];
      rm_cmp_en[c] = m_ctrl_q[c][SDF_F_CMP_EN];
      rm_data[c*16+:16] = m_data_q[c][15:0];
      rm_sat[c] = m_data_q[c][16];
      rm_df_nxt[c*37+:37] = {n_ofs_q[c], n_df_q[c][SDF_F_DF_SHIFT_LSB+:5]};
      rm_cmp_nxt[c*48+:48] = {n_thr_q[c], n_cmp_q[c][SDF_F_HYST_LSB+:16]};
      rm_mdec[c*16+:16] = m_mdec_q[c];
      // the structure of the next set is the one in force; with nothing pending the next set
      // is the one in force
      reserved[c] = |((m_ctrl_q[c] & ~SDF_M_CTRL) | (m_clk_q[c] & ~SDF_M_CLK) |
                      (m_df_q[c] & ~SDF_M_DF) | (m_cmp_q[c] & ~SDF_M_CMP) |
                      (n_df_q[c] & ~SDF_M_DF) | (n_cmp_q[c] & ~SDF_M_CMP) |
                      (m_sup_q[c] & ~SDF_M_SUP) | (m_evf_q[c] & ~SDF_M_EVF)) ||
          (n_df_q[c][15:0] != m_df_q[c][15:0]) || (n_cmp_q[c][15:0] != m_cmp_q[c][15:0]) ||
          (!m_df_pend_q[c] && ((n_df_q[c] != m_df_q[c]) || (n_ofs_q[c] != m_ofs_q[c]))) ||
          (!m_cmp_pend_q[c] && ((n_cmp_q[c] != m_cmp_q[c]) || (n_thr_q[c] != m_thr_q[c])));
    end
    rm_clean = (reserved == 8'd0) && ((m_gctrl_q & ~SDF_M_GCTRL) == 32'd0) &&
        ((m_fifo_ctrl_q & ~SDF_M_FIFO_CTRL) == 32'd0);
  end

endmodule
