// Band-energy alarm shared definitions: widths, register addresses and fields, codes and
// latencies. Included inside every bea_ module body (localparams only). The band-energy alarm
// specification is the authority; the model carries the same numbers.

// ---------------------------------------------------------------- sizes
localparam integer BEA_NCH = 8;  // channels
localparam integer BEA_CH_W = 3;  // channel index width
localparam integer BEA_NBAND = 8;  // bands per channel
localparam integer BEA_BAND_W = 3;  // band index width
localparam integer BEA_NBINS = 32;  // bins per spectrum
localparam integer BEA_BIN_W = 16;  // signed bin
localparam integer BEA_IDX_W = 5;  // bin index
localparam integer BEA_PAIR_W = 4;  // pair index (bins 2i, 2i+1) or beat number
localparam integer BEA_POS_W = 6;  // stream position 0..32, saturating at 32
localparam integer BEA_MAG_W = 16;  // |X| up to 32768
localparam integer BEA_BYTE_W = 8;  // |X| split into two bytes for the square
localparam integer BEA_SQ_W = 31;  // X^2 <= 2^30
localparam integer BEA_PAIR_SUM_W = 32;  // two squares <= 2^31
localparam integer BEA_E_W = 36;  // band energy: 32 squares <= 2^35
localparam integer BEA_DIFF_W = 37;  // E - E_avg, signed
localparam integer BEA_AVG_A_W = 3;  // averaging shift 0..7
localparam integer BEA_THR_W = 32;  // thresholds, units of 16
localparam integer BEA_THR_SHIFT = 4;  // compared value V[35:4] against a threshold
localparam integer BEA_DEB_W = 4;  // debounce counts 1..15, run count 0..14
localparam integer BEA_CFG_W = 32;  // BAND register
localparam integer BEA_ROW_E_W = BEA_NBAND * BEA_E_W;  // 288: one channel's energies
localparam integer BEA_ROW_THR_W = BEA_NBAND * 2 * BEA_THR_W;  // 512: SET, CLR of 8 bands
localparam integer BEA_NBANDS_ALL = BEA_NCH * BEA_NBAND;  // 64
localparam integer BEA_CFG_ALL_W = BEA_NBANDS_ALL * BEA_CFG_W;  // 2048
localparam integer BEA_NRAM_ROWS = 8;  // one row per channel

// ---------------------------------------------------------------- AXI tap
localparam integer BEA_AXI_AW = 32;
localparam integer BEA_AXI_DW = 32;
localparam integer BEA_SLOT_LSB = 6;  // 64-byte spectrum slots
localparam integer BEA_SLOT_W = 26;  // address bits 31:6
localparam integer BEA_BEATS = 16;  // beats per spectrum burst
localparam [7:0] BEA_AXI_LEN = 8'd15;  // AWLEN of a spectrum burst
localparam [2:0] BEA_AXI_SIZE_4B = 3'd2;
localparam [1:0] BEA_AXI_BURST_INCR = 2'd1;
localparam [3:0] BEA_AXI_ID = 4'd0;
localparam [1:0] BEA_AXI_RESP_OKAY = 2'd0;
localparam [3:0] BEA_AXI_STRB_ALL = 4'hF;
localparam integer BEA_CHANS_W = 4;  // TAP_CHANS 1..8

// ---------------------------------------------------------------- sources
localparam BEA_SRC_IN = 1'b0;  // bin stream
localparam BEA_SRC_TAP = 1'b1;  // AXI tap

// ---------------------------------------------------------------- latencies (clk edges)
localparam integer BEA_TOK_LAT_IN = 0;  // last bin's handshake edge to its pair token edge
localparam integer BEA_TOK_LAT_TAP = 1;  // B (or W beat) handshake edge to its token edge
localparam integer BEA_EN_LAT = 5;  // token edge to frame result edge R (stages e1..e5)
localparam integer BEA_UPD_LAT = 2;  // R to update edge U (ENERGY, AVG, MAX, PRIMED)
localparam integer BEA_DEC_LAT = 4;  // R to decision edge D (levels, pins)
localparam integer BEA_DEC_LAT_IN = 9;  // end edge X (last bin) to D, bin stream
localparam integer BEA_DEC_LAT_TAP = 10;  // end edge X (B handshake) to D, tap
localparam integer BEA_STICKY_LAT = 1;  // D to sticky status and counters
localparam integer BEA_IRQ_LAT = 1;  // status to bea_irq

// ---------------------------------------------------------------- APB
localparam integer BEA_APB_AW = 12;
localparam integer BEA_APB_DW = 32;
localparam [31:0] BEA_ID_VALUE = 32'h4245_4101;  // "BEA", version 1

// global registers (byte addresses)
localparam [11:0] BEA_A_ID = 12'h000;
localparam [11:0] BEA_A_CTRL = 12'h004;
localparam [11:0] BEA_A_TAP_BASE = 12'h008;
localparam [11:0] BEA_A_TAP_STRIDE = 12'h00C;
localparam [11:0] BEA_A_TAP_CHANS = 12'h010;
localparam [11:0] BEA_A_STATUS = 12'h014;
localparam [11:0] BEA_A_IRQ_EN = 12'h018;
localparam [11:0] BEA_A_LIVE = 12'h01C;
localparam [11:0] BEA_A_TAP_CNT = 12'h020;
localparam [11:0] BEA_A_HI = 12'h024;
// per-channel global registers: base + 4 x c
localparam [11:0] BEA_A_CNT = 12'h040;
localparam [11:0] BEA_A_LEVELS = 12'h060;
localparam [11:0] BEA_A_MAXCLR = 12'h080;
localparam [11:0] BEA_A_PERCH_END = 12'h0A0;  // first address after MAXCLR[7]

// band registers: BEA_A_BAND_BASE + 0x100 x c + 0x20 x b + offset
localparam [11:0] BEA_A_BAND_BASE = 12'h800;
localparam integer BEA_A_BAND_OFS_W = 5;  // offset bits inside a band block (0x20)
localparam integer BEA_A_REG_W = 3;  // register number inside a band block (offset >> 2)
localparam [2:0] BEA_R_BAND = 3'd0;
localparam [2:0] BEA_R_WARN_SET = 3'd1;
localparam [2:0] BEA_R_WARN_CLR = 3'd2;
localparam [2:0] BEA_R_ALARM_SET = 3'd3;
localparam [2:0] BEA_R_ALARM_CLR = 3'd4;
localparam [2:0] BEA_R_ENERGY = 3'd5;
localparam [2:0] BEA_R_AVG = 3'd6;
localparam [2:0] BEA_R_MAX = 3'd7;

// CTRL
localparam integer BEA_F_EN_LSB = 0;
localparam integer BEA_F_SRC_LSB = 8;
localparam integer BEA_F_TAP_EN = 16;
// STATUS, IRQ_EN
localparam integer BEA_F_ST_WARN_LSB = 0;
localparam integer BEA_F_ST_ALARM_LSB = 8;
localparam integer BEA_F_ST_BAD_LSB = 16;
localparam integer BEA_F_ST_SEQ = 24;
localparam integer BEA_F_ST_OUTSIDE = 25;
localparam integer BEA_F_ST_OVERLAP = 26;
localparam integer BEA_F_ST_STRAY = 27;
localparam integer BEA_ST_W = 28;  // STATUS bits 27:0
// LIVE, LEVELS
localparam integer BEA_F_LIVE_WARN_LSB = 0;
localparam integer BEA_F_LIVE_ALARM_LSB = 8;
// TAP_CNT
localparam integer BEA_F_CNT_OUTSIDE_LSB = 0;
localparam integer BEA_F_CNT_OUTSIDE_W = 16;
localparam integer BEA_F_CNT_OVERLAP_LSB = 16;
localparam integer BEA_F_CNT_OVERLAP_W = 8;
localparam integer BEA_F_CNT_STRAY_LSB = 24;
localparam integer BEA_F_CNT_STRAY_W = 8;
// CNT[c]
localparam integer BEA_F_CNT_FRAMES_LSB = 0;
localparam integer BEA_F_CNT_BAD_LSB = 16;
localparam integer BEA_CNT_W = 16;
// HI
localparam integer BEA_HI_W = 4;  // bits 35:32
// BAND
localparam integer BEA_F_LO_LSB = 0;
localparam integer BEA_F_HI_LSB = 5;
localparam integer BEA_F_BEN = 10;
localparam integer BEA_F_AVG_A_LSB = 11;
localparam integer BEA_F_W_NSET_LSB = 16;
localparam integer BEA_F_W_NCLR_LSB = 20;
localparam integer BEA_F_A_NSET_LSB = 24;
localparam integer BEA_F_A_NCLR_LSB = 28;

// reset values
localparam [31:0] BEA_R_CTRL_RST = 32'h0000_0000;
localparam [31:0] BEA_R_TAP_CHANS_RST = 32'h0000_0008;
localparam [31:0] BEA_R_BAND_RST = 32'h1111_03E0;  // bins 0..31, disabled, A 0, counts 1

// writable-bit masks (reserved bits read 0, ignore writes)
localparam [31:0] BEA_M_CTRL = 32'h0001_FFFF;
localparam [31:0] BEA_M_TAP_ADDR = 32'hFFFF_FFC0;  // TAP_BASE, TAP_STRIDE
localparam [31:0] BEA_M_TAP_CHANS = 32'h0000_000F;
localparam [31:0] BEA_M_STATUS = 32'h0FFF_FFFF;
localparam [31:0] BEA_M_MAXCLR = 32'h0000_00FF;
localparam [31:0] BEA_M_BAND = 32'hFFFF_3FFF;
