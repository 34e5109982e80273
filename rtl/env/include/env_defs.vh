// Envelope demodulator shared definitions: widths, schedule, constants, register addresses and
// fields. Included inside every env_ module body (localparams only). The envelope demodulator
// specification is the authority.

// ---------------------------------------------------------------- sizes
localparam integer ENV_NCH = 8;  // channels
localparam integer ENV_CH_W = 3;  // channel index width
localparam integer ENV_X_W = 16;  // input and output samples, Q15
localparam integer ENV_FLAGS_W = 3;  // stream flags
localparam integer ENV_WORD_W = 22;  // FIFO word: data 15:0, channel 18:16, flags 21:19
localparam integer ENV_WORD_CH_LSB = 16;
localparam integer ENV_WORD_FLAGS_LSB = 19;
localparam integer ENV_IN_DEPTH = 8;  // input FIFO, head register included
localparam integer ENV_OUT_DEPTH = 8;  // output FIFO, head register included
localparam integer ENV_FIFO_AW = 3;
localparam integer ENV_FIFO_LVL_W = 4;  // level 0..8

// ---------------------------------------------------------------- arithmetic
localparam integer ENV_DW = 20;  // internal data word, Q19
localparam integer ENV_XSHIFT = 4;  // Q15 to Q19
localparam integer ENV_CW = 24;  // coefficients, Q2.22
localparam integer ENV_CFRAC = 22;  // coefficient fraction bits: result rounding shift
localparam integer ENV_PROD_W = 44;  // 24 x 20 product
localparam integer ENV_ACC_W = 46;  // accumulator, exact for five products
localparam integer ENV_MUL_LO_W = 10;  // multiplier split: data[9:0] unsigned, data[19:10] signed
localparam integer ENV_PP_W = 34;  // partial products
localparam integer ENV_SQ_SHIFT = 3;  // square: coefficient 8 x data
localparam integer ENV_DIFF_W = 17;  // Hilbert pair difference
localparam integer ENV_V_W = 16;  // delay line, Q15
localparam integer ENV_V_SHIFT = 4;  // Q19 to Q15 for v
localparam integer ENV_DSUM_W = 26;  // decimation sum
localparam integer ENV_DRND_W = 27;  // sum plus rounding term
localparam integer ENV_DM1_W = 6;  // D - 1, 0..63
localparam integer ENV_SHIFT_W = 5;  // output shift
localparam integer ENV_SHIFT_MAX = 25;

// ---------------------------------------------------------------- CORDIC
localparam integer ENV_COR_N = 12;  // iterations
localparam integer ENV_COR_G = 6;  // guard bits: Q15 to Q21
localparam integer ENV_COR_W = 24;  // internal signed width
localparam integer ENV_COR_CK_W = 23;  // compensation constant width
localparam [22:0] ENV_COR_CK = 23'd5094007;  // round(2^23 / K_12)
localparam integer ENV_COR_SHIFT = 25;  // Q21 x 2^23 to Q19
localparam integer ENV_COR_MUL_LO_W = 12;  // compensation multiply split
localparam integer ENV_COR_LAT = 16;  // operand cycle to cor_valid_q

// ---------------------------------------------------------------- Hilbert FIR (odd taps k = 2j + 1)
localparam integer ENV_HIL_NOPS = 8;  // pair products
localparam integer ENV_HIL_LEN = 31;  // taps and delay-line words per channel
localparam integer ENV_HIL_CTR = 16;  // lag of the centre tap v[n-16]
localparam [23:0] ENV_HIL_H1 = 24'd2643336;
localparam [23:0] ENV_HIL_H3 = 24'd811865;
localparam [23:0] ENV_HIL_H5 = 24'd411207;
localparam [23:0] ENV_HIL_H7 = 24'd224327;
localparam [23:0] ENV_HIL_H9 = 24'd118037;
localparam [23:0] ENV_HIL_H11 = 24'd56365;
localparam [23:0] ENV_HIL_H13 = 24'd24600;
localparam [23:0] ENV_HIL_H15 = 24'd14241;

// ---------------------------------------------------------------- memories
localparam integer ENV_NPROF = 4;
localparam integer ENV_NSECT = 6;  // sections per profile: 0..3 band-pass, 4..5 low-pass
localparam integer ENV_NCOEF = 5;  // b0 b1 b2 a1 a2
localparam integer ENV_LP_SECT0 = 4;  // coefficient section of low-pass section 0
localparam integer ENV_CMEM_WORDS = 120;  // 30 p + 5 s + k
localparam integer ENV_CMEM_AW = 7;
localparam integer ENV_PROF_WORDS = 30;
localparam integer ENV_K_B0 = 0;
localparam integer ENV_K_B1 = 1;
localparam integer ENV_K_B2 = 2;
localparam integer ENV_K_A1 = 3;
localparam integer ENV_K_A2 = 4;
localparam integer ENV_SMEM_WORDS = 128;  // 16 c + 2 g + b
localparam integer ENV_SMEM_AW = 7;
localparam integer ENV_SIG_S0 = 0;  // input signal s0 = 16 x
localparam integer ENV_SIG_D = 5;  // demodulator output, low-pass input
localparam integer ENV_DL_WORDS = 248;  // 31 c + i
localparam integer ENV_DL_AW = 8;
localparam integer ENV_CNT_W = 5;  // min(n, 31) and n mod 31

// ---------------------------------------------------------------- settings
localparam integer ENV_MODE_W = 2;
localparam [1:0] ENV_MODE_ABS = 2'd0;
localparam [1:0] ENV_MODE_SQR = 2'd1;
localparam [1:0] ENV_MODE_AMAG = 2'd2;
localparam integer ENV_PROF_W = 2;
localparam integer ENV_NBP_W = 3;
localparam integer ENV_NBP_MAX = 4;
localparam integer ENV_NLP_W = 2;
localparam integer ENV_NLP_MAX = 2;

// ---------------------------------------------------------------- MAC operand selects
localparam [1:0] ENV_CSEL_MEM = 2'd0;
localparam [1:0] ENV_CSEL_HIL = 2'd1;
localparam [1:0] ENV_CSEL_SQR = 2'd2;
localparam [2:0] ENV_DSEL_STATE = 3'd0;
localparam [2:0] ENV_DSEL_FWD = 3'd1;
localparam [2:0] ENV_DSEL_S0 = 3'd2;
localparam [2:0] ENV_DSEL_DEM = 3'd3;
localparam [2:0] ENV_DSEL_HIL = 3'd4;

// ---------------------------------------------------------------- schedule (cycles of a sample)
localparam integer ENV_MAC_LAT = 5;  // last op issue to mac_res_q
localparam integer ENV_SECT_OPS = 5;  // slots 0..3 state ops, slot 4 b0 x new input
localparam integer ENV_HIL_Q_CYC = 12;  // Hilbert sum in mac_res_q, CORDIC operands
localparam integer ENV_HIL_I_CYC = 8;  // centre tap read
localparam integer ENV_DL_WR_MIN = 9;  // earliest delay-line write (after the reads)
localparam integer ENV_AMAG_DD = 28;  // d available in AMAG
localparam integer ENV_FIN_LAT = 7;  // latency L = E + 7 edges
localparam integer ENV_T_MAX = 44;  // cycles per sample, worst configuration
localparam integer ENV_CYC_W = 6;  // cycle counter of a sample

// ---------------------------------------------------------------- stream flags
localparam integer ENV_FLAG_SAT = 0;
localparam integer ENV_FLAG_GAP = 1;
localparam integer ENV_FLAG_FIRST = 2;

// ---------------------------------------------------------------- APB
localparam integer ENV_APB_AW = 12;
localparam integer ENV_APB_DW = 32;
localparam [31:0] ENV_ID_VALUE = 32'h454E_5601;  // "ENV", version 1

// global registers (byte addresses)
localparam [11:0] ENV_A_ID = 12'h000;
localparam [11:0] ENV_A_FIFO_STAT = 12'h004;
localparam [11:0] ENV_A_IRQ_SUM = 12'h008;
localparam [11:0] ENV_A_STATUS = 12'h010;
localparam [11:0] ENV_A_IRQ_EN = 12'h014;

// channel registers: ENV_A_CH_BASE + ENV_A_CH_STRIDE * c + offset
localparam [11:0] ENV_A_CH_BASE = 12'h100;
localparam [11:0] ENV_A_CH_END = 12'h200;
localparam integer ENV_A_CH_OFS_W = 5;  // stride 0x20
localparam [4:0] ENV_O_CTRL = 5'h00;
localparam [4:0] ENV_O_CFG = 5'h04;
localparam [4:0] ENV_O_DEC = 5'h08;

// coefficient window: ENV_A_COEF_BASE + 0x80 p + 0x14 s + 4 k
localparam [11:0] ENV_A_COEF_BASE = 12'h800;
localparam [11:0] ENV_A_COEF_END = 12'hA00;
localparam integer ENV_A_PROF_OFS_W = 7;  // stride 0x80
localparam integer ENV_A_PROF_WORDS = 30;  // word offsets 0..29 used, 30 and 31 outside

// fields
localparam integer ENV_F_IN_LEVEL_LSB = 0;
localparam integer ENV_F_OUT_LEVEL_LSB = 8;
localparam integer ENV_F_ST_SAT_LSB = 0;
localparam integer ENV_F_ST_OVF_LSB = 8;
localparam integer ENV_F_EN = 0;
localparam integer ENV_F_MODE_LSB = 0;
localparam integer ENV_F_PROF_LSB = 4;
localparam integer ENV_F_NBP_LSB = 8;
localparam integer ENV_F_NLP_LSB = 12;
localparam integer ENV_F_DM1_LSB = 0;
localparam integer ENV_F_SHIFT_LSB = 8;

// reset values
localparam [31:0] ENV_R_CTRL = 32'h0000_0000;
localparam [31:0] ENV_R_CFG = 32'h0000_0000;
localparam [31:0] ENV_R_DEC = 32'h0000_0400;  // D = 1, SHIFT 4 (Q19 to Q15)

// writable-bit masks (reserved bits read 0, ignore writes)
localparam [31:0] ENV_M_STATUS = 32'h0000_FFFF;
localparam [31:0] ENV_M_IRQ_EN = 32'h0000_FFFF;
localparam [31:0] ENV_M_CTRL = 32'h0000_0001;
localparam [31:0] ENV_M_CFG = 32'h0000_3733;
localparam [31:0] ENV_M_DEC = 32'h0000_1F3F;
localparam [31:0] ENV_M_COEF = 32'h00FF_FFFF;
