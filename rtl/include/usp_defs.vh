// ubiety-spectra shared definitions: widths, depths, instruction field positions, codes,
// error codes and timing constants. Included inside every module body (localparams only).
// The specification (doc/spec.rst, sections "Instruction word" and "Frame timeline") is the
// authority; this file and the reference model carry the same numbers.

// ---------------------------------------------------------------- datapath sizes
localparam integer USP_NREG = 32;  // register file depth
localparam integer USP_RADDR_W = 6;  // register code width; codes 32..63 are rejected
localparam integer USP_DATA_W = 16;  // register, operand and sample width (Q15)
localparam integer USP_PROD_W = 32;  // 16x16 signed product (Q30)
localparam integer USP_ACC_W = 40;  // MAC accumulator, wraps modulo 2^40
localparam integer USP_NRPORT = 4;  // register-file read ports
localparam integer USP_NWPORT = 3;  // register-file write ports
localparam integer USP_NFUIN = 6;  // FU inputs: MAC0.A MAC0.B MAC1.A MAC1.B ALU.A ALU.B
localparam integer USP_NFU = 3;  // FU outputs: MAC0 MAC1 ALU
localparam integer USP_NMAC = 2;  // MAC instances
localparam integer USP_RF_IDX_W = 5;  // register index inside the file (codes 0..31)
localparam integer USP_FRAME_LEN = 32;  // samples per frame and outputs per spectrum
localparam integer USP_BANK_AW = 5;  // frame-bank sample address width
localparam integer USP_BEATS = 16;  // 32-bit beats per frame or spectrum burst
localparam integer USP_BEAT_AW = 4;  // beat index width inside a bank
localparam integer USP_IMEM_DEPTH = 512;  // instruction memory words
localparam integer USP_IMEM_AW = 9;
localparam integer USP_COEF_DEPTH = 1024;  // coefficient memory words per MAC
localparam integer USP_COEF_AW = 10;
localparam integer USP_CH_MAX = 8;  // channel count upper limit (cfg_channels)
localparam integer USP_CH_W = 3;  // result_channel width
localparam integer USP_CFG_CH_W = 4;  // cfg_channels pin width (0 and 9..15 rejected)

// ---------------------------------------------------------------- link mask layout
// Read link bit  : 4*fu_input + read_port            (bits 0..23)
// Write link bit : 24 + 3*write_port + fu_output       (bits 24..32)
localparam integer USP_LINK_W = 33;
localparam integer USP_LINK_WR_BASE = 24;
localparam integer USP_IN_MAC0_A = 0;
localparam integer USP_IN_MAC0_B = 1;
localparam integer USP_IN_MAC1_A = 2;
localparam integer USP_IN_MAC1_B = 3;
localparam integer USP_IN_ALU_A = 4;
localparam integer USP_IN_ALU_B = 5;
localparam integer USP_FU_MAC0 = 0;
localparam integer USP_FU_MAC1 = 1;
localparam integer USP_FU_ALU = 2;

// ---------------------------------------------------------------- instruction word
// 160 bits, stored in the image as five 32-bit words, word 0 = bits 31:0.
localparam integer USP_INSTR_W = 160;
localparam integer USP_INSTR_WORDS = 5;
// read addresses: port p at 6*p
localparam integer USP_F_RA_LSB = 0;
localparam integer USP_F_RA_W = 6;
// FU-input selects: input i at 24 + 3*i
localparam integer USP_F_SEL_LSB = 24;
localparam integer USP_F_SEL_W = 3;
// write ports: port w at 42 + 9*w, source (3 bits) then destination (6 bits)
localparam integer USP_F_WP_LSB = 42;
localparam integer USP_F_WP_STRIDE = 9;
localparam integer USP_F_WP_SRC_OFS = 0;
localparam integer USP_F_WP_SRC_W = 3;
localparam integer USP_F_WP_DST_OFS = 3;
localparam integer USP_F_WP_DST_W = 6;
// MAC fields: MAC m at 69 + 21*m
localparam integer USP_F_MAC_LSB = 69;
localparam integer USP_F_MAC_STRIDE = 21;
localparam integer USP_F_MAC_ACC_OFS = 0;
localparam integer USP_F_MAC_ACC_W = 2;
localparam integer USP_F_MAC_SRC_OFS = 2;
localparam integer USP_F_MAC_PTR_OFS = 3;
localparam integer USP_F_MAC_PTR_W = 2;
localparam integer USP_F_MAC_CAP_OFS = 5;
localparam integer USP_F_MAC_SH_OFS = 6;
localparam integer USP_F_MAC_SH_W = 5;
localparam integer USP_F_MAC_IMM_OFS = 11;
localparam integer USP_F_MAC_IMM_W = 10;
// ALU fields
localparam integer USP_F_ALU_LSB = 111;
localparam integer USP_F_ALU_OP_OFS = 0;
localparam integer USP_F_ALU_OP_W = 4;
localparam integer USP_F_ALU_AM_OFS = 4;
localparam integer USP_F_ALU_AM_W = 2;
localparam integer USP_F_ALU_IMM_OFS = 6;
localparam integer USP_F_ALU_IMM_W = 16;
// sequencer fields
localparam integer USP_F_SEQ_LSB = 133;
localparam integer USP_F_SEQ_OP_OFS = 0;
localparam integer USP_F_SEQ_OP_W = 2;
localparam integer USP_F_SEQ_CNT_OFS = 2;  // loop count minus one
localparam integer USP_F_SEQ_CNT_W = 10;
localparam integer USP_F_SEQ_END_OFS = 12;  // loop end address (last body instruction)
localparam integer USP_F_SEQ_END_W = 9;
// rotating register base step (rot.step), applied at the end of the instruction's D
localparam integer USP_F_ROT_LSB = 154;
localparam integer USP_F_ROT_W = 5;
// reserved, must be zero
localparam integer USP_F_RSVD_LSB = 159;
localparam integer USP_F_RSVD_W = 1;

// ---------------------------------------------------------------- field codes
localparam [2:0] USP_SEL_NONE = 3'd0;  // operand register holds its value
localparam [2:0] USP_SEL_PORT0 = 3'd1;  // read port p is code p+1; 5..7 out of range
localparam [2:0] USP_SEL_MAX = 3'd4;

localparam [2:0] USP_WSRC_NONE = 3'd0;  // write port idle
localparam [2:0] USP_WSRC_MAC0 = 3'd1;
localparam [2:0] USP_WSRC_MAC1 = 3'd2;
localparam [2:0] USP_WSRC_ALU = 3'd3;  // 4..7 out of range

localparam [1:0] USP_ACC_HOLD = 2'd0;
localparam [1:0] USP_ACC_START = 2'd1;  // acc = p
localparam [1:0] USP_ACC_ADD = 2'd2;  // acc = acc + p
localparam [1:0] USP_ACC_SUB = 2'd3;  // acc = acc - p

localparam USP_MSRC_COEF = 1'b0;  // p = A x coef[addr]
localparam USP_MSRC_B = 1'b1;  // p = A x B

localparam [1:0] USP_PTR_HOLD = 2'd0;  // addr = ptr
localparam [1:0] USP_PTR_INC = 2'd1;  // addr = ptr, ptr = ptr + 1
localparam [1:0] USP_PTR_SET = 2'd2;
localparam [1:0] USP_PTR_UNDEF = 2'd3;  // rejected at load (OP)  // addr = imm, ptr = imm + 1; code 3 undefined

localparam [3:0] USP_ALU_NOP = 4'd0;
localparam [3:0] USP_ALU_ADD = 4'd1;
localparam [3:0] USP_ALU_SUB = 4'd2;
localparam [3:0] USP_ALU_ADDS = 4'd3;
localparam [3:0] USP_ALU_SUBS = 4'd4;
localparam [3:0] USP_ALU_SRA = 4'd5;
localparam [3:0] USP_ALU_SLS = 4'd6;
localparam [3:0] USP_ALU_SATN = 4'd7;
localparam [3:0] USP_ALU_MOV = 4'd8;
localparam [3:0] USP_ALU_LDI = 4'd9;
localparam [3:0] USP_ALU_LD = 4'd10;
localparam [3:0] USP_ALU_ST = 4'd11;
localparam [3:0] USP_ALU_LAST = 4'd11;  // 12..15 undefined

localparam [1:0] USP_AM_IMM = 2'd0;  // addr = imm[4:0]
localparam [1:0] USP_AM_PINC = 2'd1;  // addr = ptr, ptr = ptr + 1 (mod 32)
localparam [1:0] USP_AM_PSET = 2'd2;  // addr = imm[4:0], ptr = imm[4:0] + 1; code 3 undefined

localparam [1:0] USP_SEQ_NOP = 2'd0;
localparam [1:0] USP_SEQ_LOOP = 2'd1;
localparam [1:0] USP_SEQ_END = 2'd2;  // code 3 undefined

// ---------------------------------------------------------------- error codes
localparam [3:0] USP_ERR_NONE = 4'd0;
localparam [3:0] USP_ERR_CFG = 4'd1;  // configuration pins
localparam [3:0] USP_ERR_HEADER = 4'd2;  // image header
localparam [3:0] USP_ERR_LOAD_BUS = 4'd3;  // bus error while loading
localparam [3:0] USP_ERR_LINK = 4'd4;  // select names a trimmed link
localparam [3:0] USP_ERR_REG = 4'd5;  // register code out of range
localparam [3:0] USP_ERR_UNIT = 4'd6;  // read-port select or write source out of range
localparam [3:0] USP_ERR_OP = 4'd7;  // undefined op, mode or reserved bit
localparam [3:0] USP_ERR_WCONF = 4'd8;  // two write ports to one register
localparam [3:0] USP_ERR_LOOP = 4'd9;  // malformed loop
localparam [3:0] USP_ERR_END = 4'd10;  // END missing or misplaced
localparam [3:0] USP_ERR_ROT = 4'd11;  // rotation step with no region, or not below RSZ
localparam integer USP_ERR_W = 4;
localparam integer USP_ERR_IDX_W = 9;

// ---------------------------------------------------------------- program image
localparam [31:0] USP_IMAGE_MAGIC = 32'h5553_5043;  // "USPC"
localparam [31:0] USP_IMAGE_VERSION = 32'd1;
localparam integer USP_HEADER_WORDS = 4;
localparam [1:0] USP_HDR_MAGIC = 2'd0;  // header word indices
localparam [1:0] USP_HDR_VERSION = 2'd1;
localparam [1:0] USP_HDR_COUNT = 2'd2;
localparam [1:0] USP_HDR_COEFS = 2'd3;
// header word 1: version in bits 15:0, RSZ in bits 21:16, bits 31:22 zero
localparam integer USP_HDR_VER_W = 16;
localparam integer USP_HDR_RSZ_LSB = 16;
localparam integer USP_HDR_RSZ_W = 6;
localparam integer USP_RSZ_MAX = 32;  // region size 0 (off) .. 32
localparam integer USP_RRB_W = 5;  // rotating register base width
localparam integer USP_BURST_MAX = 16;  // beats per burst, all masters

// ---------------------------------------------------------------- timing
localparam integer USP_READ_BUDGET = 256;  // cycles from the fetch start to its judgment
localparam integer USP_L_OVERHEAD = 8;  // L = executed instructions + this
localparam integer USP_RESULT_DELAY = 6;  // END in stage D to result_valid
localparam integer USP_MAC_LAT = 5;  // issue to first instruction that can move it
localparam integer USP_ALU_LAT = 2;
localparam integer USP_LOOP_MIN_BODY = 3;  // loop end >= LOOP address + 3
localparam integer USP_LOOP_DEPTH = 2;
localparam integer USP_LOOP_CNT_MAX = 1024;

// ---------------------------------------------------------------- AXI4 subset
localparam integer USP_AXI_ID_W = 4;  // IDs driven zero; a non-zero RID/BID is a fault
localparam integer USP_AXI_ADDR_W = 32;
localparam integer USP_AXI_DATA_W = 32;
localparam integer USP_AXI_PAGE_BYTES = 4096;  // no burst crosses this boundary
localparam [2:0] USP_AXI_SIZE_4B = 3'b010;
localparam [1:0] USP_AXI_BURST_INCR = 2'b01;
localparam [3:0] USP_AXI_CACHE = 4'b0011;  // normal, non-cacheable, bufferable
localparam [2:0] USP_AXI_PROT = 3'b000;
localparam [1:0] USP_AXI_RESP_OKAY = 2'b00;
localparam [1:0] USP_AXI_RESP_EXOKAY = 2'b01;
localparam [1:0] USP_AXI_RESP_SLVERR = 2'b10;
localparam [1:0] USP_AXI_RESP_DECERR = 2'b11;

// ---------------------------------------------------------------- frame controller states
localparam [2:0] USP_ST_IDLE = 3'd0;
localparam [2:0] USP_ST_CONFIG = 3'd1;
localparam [2:0] USP_ST_LOAD = 3'd2;
localparam [2:0] USP_ST_ARMED = 3'd3;
localparam [2:0] USP_ST_RUN = 3'd4;
localparam [2:0] USP_ST_ERROR = 3'd5;
localparam [2:0] USP_ST_STOPPING = 3'd6;
