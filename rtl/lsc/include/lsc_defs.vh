// Lockstep comparator shared definitions: limits, register addresses and fields, codes,
// latencies and the group map of the engine pair. Included inside every lsc_ module body
// (localparams only). The lockstep comparator specification is the authority.

// ---------------------------------------------------------------- limits
localparam integer LSC_G_MAX = 32;  // groups
localparam integer LSC_GRP_MAX = 256;  // bits in one group (self-test offset is 8 bits)
localparam integer LSC_DELAY_MAX = 4;  // main-side delay, cycles
localparam integer LSC_GEND_W = 16;  // width of one GROUP_END field
localparam integer LSC_BIT_W = 8;  // width of one ST_BIT field
localparam integer LSC_CNT_W = 32;  // compared-sample counter, saturating

// ---------------------------------------------------------------- latencies (edges)
localparam integer LSC_DET_LAT = 1;  // error pair and fatal: shadow sample edge s + 1
localparam integer LSC_STATUS_LAT = 2;  // STATUS, GSTICKY, FIRST_*: s + 2
localparam integer LSC_IRQ_LAT = 3;  // lsc_irq: s + 3
localparam integer LSC_ST_LAT = 5;  // STATUS.ST_DONE after the START write edge

// ---------------------------------------------------------------- two-rail error pair {p, n}
localparam [1:0] LSC_PAIR_OK = 2'b01;  // no mismatch
localparam [1:0] LSC_PAIR_ERR = 2'b10;  // mismatch in an enabled group

// ---------------------------------------------------------------- self-test sequence
// A one-hot shift register: the start enters bit 0 and walks one bit per edge.
localparam integer LSC_SEQ_W = 4;
localparam integer LSC_SEQ_INJ_A = 0;  // tree A operand flipped
localparam integer LSC_SEQ_INJ_B = 1;  // tree B operand flipped; evaluation of A
localparam integer LSC_SEQ_EVAL_B = 2;  // evaluation of B
localparam integer LSC_SEQ_DONE = 3;  // result valid, done pulse

// ---------------------------------------------------------------- APB
localparam integer LSC_APB_AW = 12;
localparam integer LSC_APB_DW = 32;
localparam [31:0] LSC_ID_VALUE = 32'h4C53_4301;  // "LSC", version 1

localparam [11:0] LSC_A_ID = 12'h000;
localparam [11:0] LSC_A_PARAM = 12'h004;
localparam [11:0] LSC_A_CTRL = 12'h008;
localparam [11:0] LSC_A_GMASK = 12'h00C;
localparam [11:0] LSC_A_ST_CTRL = 12'h010;
localparam [11:0] LSC_A_ST_RESULT = 12'h014;
localparam [11:0] LSC_A_STATUS = 12'h018;
localparam [11:0] LSC_A_IRQ_EN = 12'h01C;
localparam [11:0] LSC_A_GSTICKY = 12'h020;
localparam [11:0] LSC_A_FIRST_GRP = 12'h024;
localparam [11:0] LSC_A_FIRST_CYC = 12'h028;
localparam [11:0] LSC_A_CYCLE = 12'h02C;
localparam [11:0] LSC_A_STATE = 12'h030;
localparam [11:0] LSC_A_ST_BIT0 = 12'h040;  // ST_BIT0 .. ST_BIT7 at 0x040 .. 0x05C
localparam integer LSC_ST_BIT_REGS = 8;
localparam integer LSC_ST_BIT_PER_REG = 4;

// PARAM fields
localparam integer LSC_F_PARAM_W_LSB = 0;
localparam integer LSC_F_PARAM_G_LSB = 16;
localparam integer LSC_F_PARAM_DELAY_LSB = 24;
// CTRL fields
localparam integer LSC_F_CTRL_EN = 0;
// ST_CTRL fields
localparam integer LSC_F_ST_START = 0;
localparam integer LSC_F_ST_BUSY = 8;
// STATUS and IRQ_EN fields
localparam integer LSC_STATUS_W = 4;
localparam integer LSC_F_MISMATCH = 0;
localparam integer LSC_F_FAULT = 1;
localparam integer LSC_F_ST_DONE = 2;
localparam integer LSC_F_ST_FAIL = 3;
// STATE fields
localparam integer LSC_STATE_W = 5;
localparam integer LSC_F_STATE_FATAL = 0;
localparam integer LSC_F_STATE_ACTIVE = 1;
localparam integer LSC_F_STATE_ST_BUSY = 2;
localparam integer LSC_F_STATE_ERR_P = 3;
localparam integer LSC_F_STATE_ERR_N = 4;

// ---------------------------------------------------------------- engine pair group map
localparam integer LSC_PAIR_W = 181;
localparam integer LSC_PAIR_G = 7;
localparam integer LSC_PAIR_DELAY = 2;  // default of lsc_usp_pair
localparam integer LSC_GRP_AW = 0;
localparam integer LSC_GRP_W = 1;
localparam integer LSC_GRP_BREADY = 2;
localparam integer LSC_GRP_AR = 3;
localparam integer LSC_GRP_RREADY = 4;
localparam integer LSC_GRP_RESULT = 5;
localparam integer LSC_GRP_STATUS = 6;
// field g (16 bits each, group 0 lowest) is the last bit of group g
localparam [LSC_PAIR_G*LSC_GEND_W-1:0] LSC_PAIR_GROUP_END = {
  16'd180, 16'd161, 16'd155, 16'd154, 16'd96, 16'd95, 16'd57
};
// low bit of each pair signal in the compared vector
localparam integer LSC_V_AWADDR = 0;
localparam integer LSC_V_AWLEN = 32;
localparam integer LSC_V_AWSIZE = 40;
localparam integer LSC_V_AWBURST = 43;
localparam integer LSC_V_AWID = 45;
localparam integer LSC_V_AWLOCK = 49;
localparam integer LSC_V_AWCACHE = 50;
localparam integer LSC_V_AWPROT = 54;
localparam integer LSC_V_AWVALID = 57;
localparam integer LSC_V_WDATA = 58;
localparam integer LSC_V_WSTRB = 90;
localparam integer LSC_V_WLAST = 94;
localparam integer LSC_V_WVALID = 95;
localparam integer LSC_V_BREADY = 96;
localparam integer LSC_V_ARADDR = 97;
localparam integer LSC_V_ARLEN = 129;
localparam integer LSC_V_ARSIZE = 137;
localparam integer LSC_V_ARBURST = 140;
localparam integer LSC_V_ARID = 142;
localparam integer LSC_V_ARLOCK = 146;
localparam integer LSC_V_ARCACHE = 147;
localparam integer LSC_V_ARPROT = 151;
localparam integer LSC_V_ARVALID = 154;
localparam integer LSC_V_RREADY = 155;
localparam integer LSC_V_RESULT_VALID = 156;
localparam integer LSC_V_RESULT_BAD = 157;
localparam integer LSC_V_RESULT_CHANNEL = 158;
localparam integer LSC_V_RESULT_SAT = 161;
localparam integer LSC_V_STATUS_READY = 162;
localparam integer LSC_V_STATUS_BUSY = 163;
localparam integer LSC_V_STATUS_ERR_CODE = 164;
localparam integer LSC_V_STATUS_ERR_INDEX = 168;
localparam integer LSC_V_STATUS_OVERRUN = 177;
localparam integer LSC_V_STATUS_SAT = 178;
localparam integer LSC_V_STATUS_WR_ERR = 179;
localparam integer LSC_V_STATUS_RD_FAULT = 180;

// shadow input vector of the pair, low bit of each input
localparam integer LSC_PAIR_IN_W = 184;
localparam integer LSC_I_ENABLE = 0;
localparam integer LSC_I_FRAME_TICK = 1;
localparam integer LSC_I_PROG_BASE = 2;
localparam integer LSC_I_IN_BASE = 34;
localparam integer LSC_I_OUT_BASE = 66;
localparam integer LSC_I_STRIDE = 98;
localparam integer LSC_I_CHANNELS = 130;
localparam integer LSC_I_ARREADY = 134;
localparam integer LSC_I_RDATA = 135;
localparam integer LSC_I_RRESP = 167;
localparam integer LSC_I_RID = 169;
localparam integer LSC_I_RLAST = 173;
localparam integer LSC_I_RVALID = 174;
localparam integer LSC_I_AWREADY = 175;
localparam integer LSC_I_WREADY = 176;
localparam integer LSC_I_BRESP = 177;
localparam integer LSC_I_BID = 179;
localparam integer LSC_I_BVALID = 183;
