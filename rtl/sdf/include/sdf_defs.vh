// Sigma-delta front end shared definitions: widths, register addresses and fields, codes and
// latencies. Included inside every sdf_ module body (localparams only). The sigma-delta front
// end specification is the authority; model/sdf/sdf_defs.py carries the same numbers.

// ---------------------------------------------------------------- sizes
localparam integer SDF_NCH = 8;  // channels
localparam integer SDF_CH_W = 3;  // channel index width
localparam integer SDF_SYNC_W = 17;  // synchronizer: mdat 7:0, mclk_in 15:8, sync_in 16
localparam integer SDF_SYNC_MDAT_LSB = 0;
localparam integer SDF_SYNC_MCLK_LSB = 8;
localparam integer SDF_SYNC_PIN_BIT = 16;
localparam integer SDF_DATA_W = 16;  // Q15 sample
localparam integer SDF_FLAGS_W = 3;  // stream flags
localparam integer SDF_WORD_W = 22;  // FIFO word: data 15:0, channel 18:16, flags 21:19
localparam integer SDF_WORD_CH_LSB = 16;
localparam integer SDF_WORD_FLAGS_LSB = 19;
localparam integer SDF_FIFO_DEPTH = 16;  // samples held, output register included
localparam integer SDF_FIFO_AW = 4;
localparam integer SDF_FIFO_LVL_W = 5;  // level 0..16

// ---------------------------------------------------------------- data filter
localparam integer SDF_DF_ORD_MIN = 1;
localparam integer SDF_DF_ORD_MAX = 4;
localparam integer SDF_DF_RATIO_MIN = 4;
localparam integer SDF_DF_RATIO_MAX = 256;
localparam integer SDF_DF_ACC_W = 33;  // integrators and combs, modulo 2^33 (4 x 8 + 1)
localparam integer SDF_DF_RAW_W = 34;  // after the +2^32 fix-up
localparam integer SDF_DF_DIFF_W = 35;  // raw - offset
localparam integer SDF_DF_OFS_W = 32;  // signed offset
localparam integer SDF_DF_SHIFT_W = 5;  // 0..31
localparam integer SDF_NSLOT = 8;  // comb schedule: one channel per cycle, slot = channel
localparam integer SDF_DF_LAT_MAX = 24;  // release 1.0 bound, kept: the fixed latency meets it
localparam integer SDF_DF_LAT = 20;  // capture edge of the last bit to the FIFO write, fixed
localparam integer SDF_DF_BOUND_LAT = 2;  // capture edge of the last bit to the offset-set commit
localparam integer SDF_AGE_W = 3;  // request age: cycles waited for the comb slot
localparam integer SDF_AGE_MAX = 7;  // largest wait of a request

// ---------------------------------------------------------------- comparator filter
localparam integer SDF_CMP_ORD_MIN = 1;
localparam integer SDF_CMP_ORD_MAX = 3;
localparam integer SDF_CMP_RATIO_MIN = 1;
localparam integer SDF_CMP_RATIO_MAX = 32;
localparam integer SDF_CMP_ACC_W = 16;  // integrators and combs, modulo 2^16 (3 x 5 + 1)
localparam integer SDF_CMP_RAW_W = 17;  // after the +2^15 fix-up
localparam integer SDF_CMP_CMP_W = 18;  // threshold and hysteresis arithmetic
localparam integer SDF_THR_W = 16;  // signed thresholds
localparam integer SDF_HYST_W = 16;  // unsigned hysteresis
localparam integer SDF_CMP_BOUND_LAT = 7;  // capture edge to the compare edge, threshold commit
localparam integer SDF_EVF_LAT = 1;  // vote stage after the compare edge
localparam integer SDF_EVF_W_MAX = 32;  // event-filter window, decisions
localparam integer SDF_EVF_F_W = 5;  // W_M1 and T_M1 field width
localparam integer SDF_EVF_CNT_W = 6;  // decision counts 0..32

// ---------------------------------------------------------------- clocks, supervision
localparam integer SDF_MCLK_DIV_W = 6;  // ratio 2 x (MCLK_DIV + 2) = 4..130
localparam integer SDF_MCLK_HALF_OFS = 2;  // half period H = MCLK_DIV + 2
localparam integer SDF_SDLY_W = 7;  // internal sample delay 0..127
localparam integer SDF_TIMEOUT_W = 16;  // missing-clock timeout, clk cycles, 0 off
localparam integer SDF_STUCK_W = 8;  // stuck-data run length, bits, 0 off; counter saturates
localparam integer SDF_MODE_W = 2;  // clock mode {CLK.MAN, CLK.MODE}
localparam [1:0] SDF_MODE_INT = 2'd0;  // clk divided, sample SDLY cycles after sdf_mclk_out rises
localparam [1:0] SDF_MODE_EXT = 2'd1;  // sdf_mclk_in synchronized and edge-detected
localparam [1:0] SDF_MODE_MAN = 2'd2;  // Manchester: bit clock recovered from the data line
localparam SDF_CKPOL_RISE = 1'b0;  // external: rising edge; Manchester: IEEE 802.3 coding
localparam SDF_CKPOL_FALL = 1'b1;  // external: falling edge; Manchester: inverse coding
localparam integer SDF_MPER_W = 8;  // Manchester nominal bit period, clk cycles
localparam integer SDF_MPER_MIN = 8;  // bit rate up to clk/8
localparam integer SDF_MDEC_CNT_W = 9;  // decoder interval counters, saturating (> 5 x 255 / 4)
localparam integer SDF_MDERR_W = 16;  // decode-error count, saturating

// ---------------------------------------------------------------- latencies (clk edges)
localparam integer SDF_CAP_LAT = 3;  // sample edge s_k to capture edge c_k
localparam integer SDF_SYNC_LAT = 2;  // sync first-flop edge g: new phase from c_k >= g + 2
localparam integer SDF_INTEG_LAT = 5;  // c_k to request pending
localparam integer SDF_CMP_LAT = 7;  // c_k to live comparator flag
localparam integer SDF_STICKY_LAT = 1;  // live flag rise to sticky status
localparam integer SDF_IRQ_LAT = 1;  // status to sdf_irq
localparam integer SDF_SUP_LAT = 2;  // c + T (loss) or c_k (stuck) to sticky status
localparam integer SDF_MDERR_LAT = 4;  // decode error edge t_e to sticky MDERR and count

// ---------------------------------------------------------------- stream flags
localparam integer SDF_FLAG_SAT = 0;
localparam integer SDF_FLAG_GAP = 1;
localparam integer SDF_FLAG_FIRST = 2;

// ---------------------------------------------------------------- APB
localparam integer SDF_APB_AW = 12;
localparam integer SDF_APB_DW = 32;
localparam [31:0] SDF_ID_VALUE = 32'h5344_4602;  // "SDF", version 2 (release 1.1)

// global registers (byte addresses)
localparam [11:0] SDF_A_ID = 12'h000;
localparam [11:0] SDF_A_GCTRL = 12'h004;
localparam [11:0] SDF_A_SYNC_CMD = 12'h008;
localparam [11:0] SDF_A_FIFO_CTRL = 12'h00C;
localparam [11:0] SDF_A_FIFO_STAT = 12'h010;
localparam [11:0] SDF_A_IRQ_SUM = 12'h014;
localparam [11:0] SDF_A_STATUS = 12'h020;
localparam [11:0] SDF_A_STATUS2 = 12'h024;
localparam [11:0] SDF_A_IRQ_EN = 12'h028;
localparam [11:0] SDF_A_IRQ_EN2 = 12'h02C;
localparam [11:0] SDF_A_LIVE = 12'h030;

// channel registers: SDF_A_CH_BASE + SDF_A_CH_STRIDE * c + offset
localparam [11:0] SDF_A_CH_BASE = 12'h100;
localparam [11:0] SDF_A_CH_STRIDE = 12'h020;
localparam [11:0] SDF_A_CH_END = 12'h200;  // first address after the channel blocks
localparam integer SDF_A_CH_OFS_W = 5;  // offset bits inside a channel block (stride 0x20)
localparam [4:0] SDF_O_CTRL = 5'h00;
localparam [4:0] SDF_O_CLK = 5'h04;
localparam [4:0] SDF_O_DF = 5'h08;
localparam [4:0] SDF_O_DF_OFS = 5'h0C;
localparam [4:0] SDF_O_CMP = 5'h10;
localparam [4:0] SDF_O_CMP_THR = 5'h14;
localparam [4:0] SDF_O_SUP = 5'h18;
localparam [4:0] SDF_O_DATA = 5'h1C;
// second channel block: SDF_A_CH2_BASE + SDF_A_CH_STRIDE * c + offset
localparam [11:0] SDF_A_CH2_BASE = 12'h200;
localparam [11:0] SDF_A_CH2_END = 12'h300;
localparam [4:0] SDF_O2_PEND = 5'h00;
localparam [4:0] SDF_O2_EVF = 5'h04;
localparam [4:0] SDF_O2_DF_NXT = 5'h08;
localparam [4:0] SDF_O2_DF_OFS_NXT = 5'h0C;
localparam [4:0] SDF_O2_CMP_NXT = 5'h10;
localparam [4:0] SDF_O2_CMP_THR_NXT = 5'h14;
localparam [4:0] SDF_O2_MDEC = 5'h18;

// GCTRL
localparam integer SDF_F_MCLK_EN = 0;
localparam integer SDF_F_MCLK_DIV_LSB = 8;
// SYNC_CMD
localparam integer SDF_F_SW_SYNC = 0;
// FIFO_CTRL, FIFO_STAT
localparam integer SDF_F_FIFO_THR_LSB = 0;
localparam integer SDF_F_FIFO_LEVEL_LSB = 0;
// IRQ_SUM
localparam integer SDF_F_SUM_FIFO = 8;
// STATUS, IRQ_EN, LIVE: bit c of each byte
localparam integer SDF_F_ST_CMP_HI_LSB = 0;
localparam integer SDF_F_ST_CMP_LO_LSB = 8;
localparam integer SDF_F_ST_LOSS_LSB = 16;
localparam integer SDF_F_ST_STUCK_LSB = 24;
// STATUS2, IRQ_EN2
localparam integer SDF_F_ST2_OVF_LSB = 0;
localparam integer SDF_F_ST2_MDERR_LSB = 16;  // STATUS2 and IRQ_EN2
localparam integer SDF_F_IE2_FIFO = 8;
// channel CTRL
localparam integer SDF_F_EN = 0;
localparam integer SDF_F_DF_EN = 1;
localparam integer SDF_F_CMP_EN = 2;
localparam integer SDF_F_SYNC_EN = 3;
// channel CLK
localparam integer SDF_F_MODE = 0;
localparam integer SDF_F_CKPOL = 1;
localparam integer SDF_F_MAN = 2;
localparam integer SDF_F_MPER_LSB = 16;
localparam integer SDF_F_SDLY_LSB = 8;
// channel DF
localparam integer SDF_F_DF_ORD_LSB = 0;
localparam integer SDF_F_DF_ORD_W = 3;
localparam integer SDF_F_DF_RATIO_LSB = 8;  // ratio minus one, 3..255
localparam integer SDF_F_DF_RATIO_W = 8;
localparam integer SDF_F_DF_SHIFT_LSB = 16;
// channel CMP
localparam integer SDF_F_CMP_ORD_LSB = 0;
localparam integer SDF_F_CMP_ORD_W = 2;
localparam integer SDF_F_CMP_RATIO_LSB = 8;  // ratio minus one, 0..31
localparam integer SDF_F_CMP_RATIO_W = 5;
localparam integer SDF_F_HYST_LSB = 16;
// channel CMP_THR
localparam integer SDF_F_THR_LO_LSB = 0;
localparam integer SDF_F_THR_HI_LSB = 16;
// channel SUP
localparam integer SDF_F_TIMEOUT_LSB = 0;
localparam integer SDF_F_STUCK_N_LSB = 16;
// channel DATA
localparam integer SDF_F_DATA_LSB = 0;
localparam integer SDF_F_DATA_SAT = 16;
// channel PEND
localparam integer SDF_F_PEND_DF = 0;
localparam integer SDF_F_PEND_CMP = 1;
// channel EVF
localparam integer SDF_F_EVF_HI_W_LSB = 0;
localparam integer SDF_F_EVF_HI_T_LSB = 8;
localparam integer SDF_F_EVF_HI_EN = 15;
localparam integer SDF_F_EVF_LO_W_LSB = 16;
localparam integer SDF_F_EVF_LO_T_LSB = 24;
localparam integer SDF_F_EVF_LO_EN = 31;
// channel MDEC
localparam integer SDF_F_MDEC_CNT_LSB = 0;

// reset values
localparam [31:0] SDF_R_GCTRL = 32'h0000_0000;
localparam [31:0] SDF_R_CTRL = 32'h0000_0000;
localparam [31:0] SDF_R_CLK = 32'h0000_0000;
localparam [31:0] SDF_R_DF = 32'h0003_3F03;  // sinc3, R = 64, shift 3
localparam [31:0] SDF_R_DF_OFS = 32'h0000_0000;
localparam [31:0] SDF_R_CMP = 32'h0000_0F03;  // sinc3, Rc = 16, no hysteresis
localparam [31:0] SDF_R_CMP_THR = 32'h7FFF_8000;  // THR_HI 32767, THR_LO -32768
localparam [31:0] SDF_R_SUP = 32'h0000_0000;
localparam [31:0] SDF_R_EVF = 32'h0000_0000;  // both flags bypassed, W = T = 1
localparam [31:0] SDF_R_MDEC = 32'h0000_0000;

// writable-bit masks (reserved bits read 0, ignore writes)
localparam [31:0] SDF_M_GCTRL = 32'h0000_3F01;
localparam [31:0] SDF_M_SYNC_CMD = 32'h0000_0001;
localparam [31:0] SDF_M_FIFO_CTRL = 32'h0000_001F;
localparam [31:0] SDF_M_STATUS2 = 32'h00FF_00FF;
localparam [31:0] SDF_M_IRQ_EN2 = 32'h00FF_01FF;
localparam [31:0] SDF_M_CTRL = 32'h0000_000F;
localparam [31:0] SDF_M_CLK = 32'h00FF_7F07;
localparam [31:0] SDF_M_DF = 32'h001F_FF07;
localparam [31:0] SDF_M_CMP = 32'hFFFF_1F03;
localparam [31:0] SDF_M_SUP = 32'h00FF_FFFF;
localparam [31:0] SDF_M_EVF = 32'h9F1F_9F1F;
