// Register model of sdf_regs from the sigma-delta front end specification, section 9: the
// transfer's error rules, the register words, write one to clear, the interrupt and sync
// conditions. Shared by the formal wrapper (formal/sdf_regs_props.sv) and its concurrent-SVA
// twin (tb/checkers/sdf_regs_formal_sva.sv); outputs are for the transfer now on the bus.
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
    input  logic [   7:0] cmp_hi_q,
    input  logic [   7:0] cmp_lo_q,
    input  logic [   7:0] sup_loss_q,
    input  logic [   7:0] sup_stuck_q,
    input  logic [   7:0] fifo_drop_q,
    input  logic [   4:0] fifo_level_q,
    input  logic          comb_valid_q,
    input  logic [   2:0] comb_chan_q,
    input  logic [  15:0] comb_data_q,
    input  logic          comb_sat_q,
    output logic          rm_err,        // the transfer gets PSLVERR (section 9.1)
    output logic          rm_wr_ok,      // a write that acts at this edge
    output logic [  31:0] rm_rd_word,    // what a read of PADDR returns now
    output logic [1126:0] rm_settings,   // settings outputs, order of the sdf_regs port list
    output logic [  31:0] rm_status,
    output logic [   7:0] rm_status2,
    output logic [  31:0] rm_live_rise,  // live flags rising at this edge
    output logic          rm_irq_next,   // sdf_irq after this edge
    output logic          rm_sync_next,  // regs_sync_pulse after this edge
    output logic [   7:0] rm_df_en,      // state the outputs do not show
    output logic [   7:0] rm_cmp_en,
    output logic [ 127:0] rm_data,
    output logic [   7:0] rm_sat,
    output logic [  31:0] rm_irq_en,
    output logic [   8:0] rm_irq_en2,
    output logic [   4:0] rm_fifo_thr,
    output logic [  31:0] rm_live_prev,
    output logic          rm_pin_prev,
    output logic          rm_clean       // no reserved bit set in a model word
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
  logic [7:0][31:0] m_df_q;
  logic [7:0][31:0] m_ofs_q;
  logic [7:0][31:0] m_cmp_q;
  logic [7:0][31:0] m_thr_q;
  logic [7:0][31:0] m_sup_q;
  logic [7:0][16:0] m_data_q;  // SAT, sample
  logic [31:0] m_gctrl_q;
  logic [31:0] m_fifo_ctrl_q;
  logic [31:0] m_status_q;
  logic [7:0] m_status2_q;
  logic [31:0] m_irq_en_q;
  logic [8:0] m_irq_en2_q;
  logic [31:0] m_live_prev_q;
  logic m_pin_prev_q;

  // decode of the transfer on the bus
  logic access;
  logic in_ch;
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

  assign access = PSEL && PENABLE;
  assign in_ch = (PADDR >= SDF_A_CH_BASE) && (PADDR < SDF_A_CH_END);
  assign ch = 3'((PADDR - SDF_A_CH_BASE) / SDF_A_CH_STRIDE);
  assign off = 5'((PADDR - SDF_A_CH_BASE) % SDF_A_CH_STRIDE);
  assign glob_map = (PADDR == SDF_A_ID) || (PADDR == SDF_A_GCTRL) || (PADDR == SDF_A_SYNC_CMD) ||
      (PADDR == SDF_A_FIFO_CTRL) || (PADDR == SDF_A_FIFO_STAT) || (PADDR == SDF_A_IRQ_SUM) ||
      (PADDR == SDF_A_STATUS) || (PADDR == SDF_A_STATUS2) || (PADDR == SDF_A_IRQ_EN) ||
      (PADDR == SDF_A_IRQ_EN2) || (PADDR == SDF_A_LIVE);
  assign unmapped = (PADDR[1:0] != 2'b00) || !(glob_map || in_ch);
  assign read_only = PWRITE && ((PADDR == SDF_A_ID) || (PADDR == SDF_A_FIFO_STAT) ||
                                (PADDR == SDF_A_IRQ_SUM) || (PADDR == SDF_A_LIVE) ||
                                (in_ch && (off == SDF_O_DATA)));
  assign locked = PWRITE && in_ch && m_ctrl_q[ch][SDF_F_EN] &&
      ((off == SDF_O_CLK) || (off == SDF_O_DF) || (off == SDF_O_DF_OFS) ||
       (off == SDF_O_CMP) || (off == SDF_O_CMP_THR) || (off == SDF_O_SUP));
  // range checks on the merged word
  always_comb begin
    logic [31:0] df_merged;
    logic [31:0] cmp_merged;
    logic [ 2:0] df_ord;
    logic [ 7:0] df_ratio_m1;
    df_merged = merge(m_df_q[ch], PWDATA, PSTRB);
    cmp_merged = merge(m_cmp_q[ch], PWDATA, PSTRB);
    df_ord = df_merged[SDF_F_DF_ORD_LSB+:3];
    df_ratio_m1 = df_merged[SDF_F_DF_RATIO_LSB+:8];
    bad_range = PWRITE && in_ch &&
        (((off == SDF_O_DF) && ((df_ord < 3'(SDF_DF_ORD_MIN)) || (df_ord > 3'(SDF_DF_ORD_MAX)) ||
                                (df_ratio_m1 < 8'(SDF_DF_RATIO_MIN - 1)))) ||
         ((off == SDF_O_CMP) && (cmp_merged[SDF_F_CMP_ORD_LSB+:2] == 2'd0)));
  end
  assign err = unmapped || read_only || locked || bad_range;
  assign wr_ok = access && PWRITE && !err;
  assign clear_bits = merge(32'd0, PWDATA, PSTRB);

  assign live = {sup_stuck_q, sup_loss_q, cmp_lo_q, cmp_hi_q};
  assign fifo_thr = m_fifo_ctrl_q[SDF_F_FIFO_THR_LSB+:5];
  assign fifo_cond = m_irq_en2_q[SDF_F_IE2_FIFO] && (fifo_thr != 5'd0) && (fifo_level_q >= fifo_thr);
  always_comb begin
    for (int c = 0; c < 8; c++) begin
      ch_sum[c] = (m_status_q[c] && m_irq_en_q[c]) || (m_status_q[8+c] && m_irq_en_q[8+c]) ||
          (m_status_q[16+c] && m_irq_en_q[16+c]) || (m_status_q[24+c] && m_irq_en_q[24+c]) ||
          (m_status2_q[c] && m_irq_en2_q[c]);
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
      end else begin
        case (PADDR)
          SDF_A_ID: rd_word = SDF_ID_VALUE;
          SDF_A_GCTRL: rd_word = m_gctrl_q;
          SDF_A_FIFO_CTRL: rd_word = m_fifo_ctrl_q;
          SDF_A_FIFO_STAT: rd_word = {27'd0, fifo_level_q};
          SDF_A_IRQ_SUM: rd_word = {23'd0, fifo_cond, ch_sum};
          SDF_A_STATUS: rd_word = m_status_q;
          SDF_A_STATUS2: rd_word = {24'd0, m_status2_q};
          SDF_A_IRQ_EN: rd_word = m_irq_en_q;
          SDF_A_IRQ_EN2: rd_word = {23'd0, m_irq_en2_q};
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
        m_sup_q[c]  <= SDF_R_SUP;
        m_data_q[c] <= 17'd0;
      end
      m_gctrl_q     <= SDF_R_GCTRL;
      m_fifo_ctrl_q <= 32'd0;
      m_status_q    <= 32'd0;
      m_status2_q   <= 8'd0;
      m_irq_en_q    <= 32'd0;
      m_irq_en2_q   <= 9'd0;
      m_live_prev_q <= 32'd0;
      m_pin_prev_q  <= 1'b0;
    end else begin
      if (wr_ok && in_ch) begin
        case (off)
          SDF_O_CTRL: m_ctrl_q[ch] <= merge(m_ctrl_q[ch], PWDATA, PSTRB) & SDF_M_CTRL;
          SDF_O_CLK: m_clk_q[ch] <= merge(m_clk_q[ch], PWDATA, PSTRB) & SDF_M_CLK;
          SDF_O_DF: m_df_q[ch] <= merge(m_df_q[ch], PWDATA, PSTRB) & SDF_M_DF;
          SDF_O_DF_OFS: m_ofs_q[ch] <= merge(m_ofs_q[ch], PWDATA, PSTRB);
          SDF_O_CMP: m_cmp_q[ch] <= merge(m_cmp_q[ch], PWDATA, PSTRB) & SDF_M_CMP;
          SDF_O_CMP_THR: m_thr_q[ch] <= merge(m_thr_q[ch], PWDATA, PSTRB);
          SDF_O_SUP: m_sup_q[ch] <= merge(m_sup_q[ch], PWDATA, PSTRB) & SDF_M_SUP;
          default: ;
        endcase
      end
      if (wr_ok && (PADDR == SDF_A_GCTRL))
        m_gctrl_q <= merge(m_gctrl_q, PWDATA, PSTRB) & SDF_M_GCTRL;
      if (wr_ok && (PADDR == SDF_A_FIFO_CTRL)) begin
        m_fifo_ctrl_q <= merge(m_fifo_ctrl_q, PWDATA, PSTRB) & SDF_M_FIFO_CTRL;
      end
      if (wr_ok && (PADDR == SDF_A_IRQ_EN)) m_irq_en_q <= merge(m_irq_en_q, PWDATA, PSTRB);
      if (wr_ok && (PADDR == SDF_A_IRQ_EN2)) begin
        m_irq_en2_q <= 9'(merge({23'd0, m_irq_en2_q}, PWDATA, PSTRB) & SDF_M_IRQ_EN2);
      end
      // write one to clear; a bit that sets at the edge of its clearing write stays set
      m_status_q <= (m_status_q & ~((wr_ok && (PADDR == SDF_A_STATUS)) ? clear_bits : 32'd0)) |
          (live & ~m_live_prev_q);
      m_status2_q <= (m_status2_q & ~((wr_ok && (PADDR == SDF_A_STATUS2)) ? clear_bits[7:0] : 8'd0)) |
          fifo_drop_q;
      m_live_prev_q <= live;
      m_pin_prev_q <= sync_pin_q;
      for (int c = 0; c < 8; c++) begin
        if (comb_valid_q && (comb_chan_q == 3'(c))) m_data_q[c] <= {comb_sat_q, comb_data_q};
      end
    end
  end

  // settings outputs as the model holds them, in the order of SDF_RM_SETTINGS
  always_comb begin
    logic [7:0] en, df_run, cmp_run, sync_en, mode, ckpol;
    logic [ 55:0] sdly;
    logic [ 23:0] df_ord;
    logic [ 63:0] df_ratio_m1;
    logic [ 39:0] df_shift;
    logic [255:0] df_ofs;
    logic [ 15:0] cmp_ord;
    logic [ 39:0] cmp_ratio_m1;
    logic [127:0] hyst, thr_hi, thr_lo, timeout;
    logic [63:0] stuck_n;
    for (int c = 0; c < 8; c++) begin
      en[c] = m_ctrl_q[c][SDF_F_EN];
      df_run[c] = m_ctrl_q[c][SDF_F_EN] && m_ctrl_q[c][SDF_F_DF_EN];
      cmp_run[c] = m_ctrl_q[c][SDF_F_EN] && m_ctrl_q[c][SDF_F_CMP_EN];
      sync_en[c] = m_ctrl_q[c][SDF_F_SYNC_EN];
      mode[c] = m_clk_q[c][SDF_F_MODE];
      ckpol[c] = m_clk_q[c][SDF_F_CKPOL];
      sdly[c*7+:7] = m_clk_q[c][SDF_F_SDLY_LSB+:7];
      df_ord[c*3+:3] = m_df_q[c][SDF_F_DF_ORD_LSB+:3];
      df_ratio_m1[c*8+:8] = m_df_q[c][SDF_F_DF_RATIO_LSB+:8];
      df_shift[c*5+:5] = m_df_q[c][SDF_F_DF_SHIFT_LSB+:5];
      df_ofs[c*32+:32] = m_ofs_q[c];
      cmp_ord[c*2+:2] = m_cmp_q[c][SDF_F_CMP_ORD_LSB+:2];
      cmp_ratio_m1[c*5+:5] = m_cmp_q[c][SDF_F_CMP_RATIO_LSB+:5];
      hyst[c*16+:16] = m_cmp_q[c][SDF_F_HYST_LSB+:16];
      thr_lo[c*16+:16] = m_thr_q[c][SDF_F_THR_LO_LSB+:16];
      thr_hi[c*16+:16] = m_thr_q[c][SDF_F_THR_HI_LSB+:16];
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
      df_ord,
      df_ratio_m1,
      df_shift,
      df_ofs,
      cmp_ord,
      cmp_ratio_m1,
      hyst,
      thr_hi,
      thr_lo,
      timeout,
      stuck_n
    };
  end


  assign rm_err = err;
  assign rm_wr_ok = wr_ok;
  assign rm_rd_word = rd_word;
  assign rm_status = m_status_q;
  assign rm_status2 = m_status2_q;
  assign rm_live_rise = live & ~m_live_prev_q;
  assign rm_irq_next = irq_next;
  assign rm_sync_next = sync_next;
  assign rm_irq_en = m_irq_en_q;
  assign rm_irq_en2 = m_irq_en2_q;
  assign rm_fifo_thr = fifo_thr;
  assign rm_live_prev = m_live_prev_q;
  assign rm_pin_prev = m_pin_prev_q;
  always_comb begin
    logic [7:0] reserved;
    for (int c = 0; c < 8; c++) begin
      rm_df_en[c] = m_ctrl_q[c][SDF_F_DF_EN];
      rm_cmp_en[c] = m_ctrl_q[c][SDF_F_CMP_EN];
      rm_data[c*16+:16] = m_data_q[c][15:0];
      rm_sat[c] = m_data_q[c][16];
      reserved[c] = |((m_ctrl_q[c] & ~SDF_M_CTRL) | (m_clk_q[c] & ~SDF_M_CLK) |
                      (m_df_q[c] & ~SDF_M_DF) | (m_cmp_q[c] & ~SDF_M_CMP) |
                      (m_sup_q[c] & ~SDF_M_SUP));
    end
    rm_clean = (reserved == 8'd0) && ((m_gctrl_q & ~SDF_M_GCTRL) == 32'd0) &&
        ((m_fifo_ctrl_q & ~SDF_M_FIFO_CTRL) == 32'd0);
  end

endmodule
