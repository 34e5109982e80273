"""ubiety-spectra instruction set: field positions, widths, codes and symbol tables.

Same numbers as rtl/include/usp_defs.vh (names without the USP_ prefix); the specification,
sections "Instruction word", "Load-time validation and error codes" and "Programs and files",
is the authority.
"""

# ---------------------------------------------------------------- datapath sizes
NREG = 32
RADDR_W = 6
DATA_W = 16
PROD_W = 32
ACC_W = 40
NRPORT = 4
NWPORT = 3
NFUIN = 6
NFU = 3
NMAC = 2
RF_IDX_W = 5
FRAME_LEN = 32
BANK_AW = 5
BEATS = 16
BEAT_AW = 4
IMEM_DEPTH = 512
IMEM_AW = 9
COEF_DEPTH = 1024
COEF_AW = 10
CH_MAX = 8
CH_W = 3
CFG_CH_W = 4

# ---------------------------------------------------------------- link mask layout
LINK_W = 33
LINK_WR_BASE = 24
IN_MAC0_A = 0
IN_MAC0_B = 1
IN_MAC1_A = 2
IN_MAC1_B = 3
IN_ALU_A = 4
IN_ALU_B = 5
FU_MAC0 = 0
FU_MAC1 = 1
FU_ALU = 2
LINK_MASK_ALL = (1 << LINK_W) - 1

# ---------------------------------------------------------------- instruction word
INSTR_W = 160
INSTR_WORDS = 5
F_RA_LSB = 0
F_RA_W = 6
F_SEL_LSB = 24
F_SEL_W = 3
F_WP_LSB = 42
F_WP_STRIDE = 9
F_WP_SRC_OFS = 0
F_WP_SRC_W = 3
F_WP_DST_OFS = 3
F_WP_DST_W = 6
F_MAC_LSB = 69
F_MAC_STRIDE = 21
F_MAC_ACC_OFS = 0
F_MAC_ACC_W = 2
F_MAC_SRC_OFS = 2
F_MAC_PTR_OFS = 3
F_MAC_PTR_W = 2
F_MAC_CAP_OFS = 5
F_MAC_SH_OFS = 6
F_MAC_SH_W = 5
F_MAC_IMM_OFS = 11
F_MAC_IMM_W = 10
F_ALU_LSB = 111
F_ALU_OP_OFS = 0
F_ALU_OP_W = 4
F_ALU_AM_OFS = 4
F_ALU_AM_W = 2
F_ALU_IMM_OFS = 6
F_ALU_IMM_W = 16
F_SEQ_LSB = 133
F_SEQ_OP_OFS = 0
F_SEQ_OP_W = 2
F_SEQ_CNT_OFS = 2
F_SEQ_CNT_W = 10
F_SEQ_END_OFS = 12
F_SEQ_END_W = 9
F_ROT_LSB = 154
F_ROT_W = 5
F_RSVD_LSB = 159
F_RSVD_W = 1

# ---------------------------------------------------------------- field codes
SEL_NONE = 0
SEL_PORT0 = 1
SEL_MAX = 4

WSRC_NONE = 0
WSRC_MAC0 = 1
WSRC_MAC1 = 2
WSRC_ALU = 3

ACC_HOLD = 0
ACC_START = 1
ACC_ADD = 2
ACC_SUB = 3

MSRC_COEF = 0
MSRC_B = 1

PTR_HOLD = 0
PTR_INC = 1
PTR_SET = 2
PTR_UNDEF = 3

ALU_NOP = 0
ALU_ADD = 1
ALU_SUB = 2
ALU_ADDS = 3
ALU_SUBS = 4
ALU_SRA = 5
ALU_SLS = 6
ALU_SATN = 7
ALU_MOV = 8
ALU_LDI = 9
ALU_LD = 10
ALU_ST = 11
ALU_LAST = 11

AM_IMM = 0
AM_PINC = 1
AM_PSET = 2

SEQ_NOP = 0
SEQ_LOOP = 1
SEQ_END = 2

# ---------------------------------------------------------------- error codes
ERR_NONE = 0
ERR_CFG = 1
ERR_HEADER = 2
ERR_LOAD_BUS = 3
ERR_LINK = 4
ERR_REG = 5
ERR_UNIT = 6
ERR_OP = 7
ERR_WCONF = 8
ERR_LOOP = 9
ERR_END = 10
ERR_ROT = 11
ERR_W = 4
ERR_IDX_W = 9

ERR_NAMES = {
    ERR_NONE: "NONE",
    ERR_CFG: "CFG",
    ERR_HEADER: "HEADER",
    ERR_LOAD_BUS: "LOAD_BUS",
    ERR_LINK: "LINK",
    ERR_REG: "REG",
    ERR_UNIT: "UNIT",
    ERR_OP: "OP",
    ERR_WCONF: "WCONF",
    ERR_LOOP: "LOOP",
    ERR_END: "END",
    ERR_ROT: "ROT",
}

# ---------------------------------------------------------------- program image
IMAGE_MAGIC = 0x55535043
IMAGE_VERSION = 1
HEADER_WORDS = 4
HDR_MAGIC = 0
HDR_VERSION = 1
HDR_COUNT = 2
HDR_COEFS = 3
HDR_VER_W = 16
HDR_RSZ_LSB = 16
HDR_RSZ_W = 6
RSZ_MAX = 32
RRB_W = 5
BURST_MAX = 16

# ---------------------------------------------------------------- timing
READ_BUDGET = 256
L_OVERHEAD = 8
RESULT_DELAY = 6
MAC_LAT = 5
ALU_LAT = 2
LOOP_MIN_BODY = 3
LOOP_DEPTH = 2
LOOP_CNT_MAX = 1024

# ---------------------------------------------------------------- AXI4 subset
AXI_ID_W = 4
AXI_ADDR_W = 32
AXI_DATA_W = 32
AXI_PAGE_BYTES = 4096
AXI_SIZE_4B = 0b010
AXI_BURST_INCR = 0b01
AXI_CACHE = 0b0011
AXI_PROT = 0b000
AXI_RESP_OKAY = 0b00
AXI_RESP_EXOKAY = 0b01
AXI_RESP_SLVERR = 0b10
AXI_RESP_DECERR = 0b11

# ---------------------------------------------------------------- frame controller states
ST_IDLE = 0
ST_CONFIG = 1
ST_LOAD = 2
ST_ARMED = 3
ST_RUN = 4
ST_ERROR = 5
ST_STOPPING = 6

# ---------------------------------------------------------------- field map
# Field name (= .prog column name) -> (lsb, width). Together the fields cover all 160 bits.
FU_INPUT_NAMES = ("m0a", "m0b", "m1a", "m1b", "alua", "alub")


def _field_map():
    fields = {}
    for port in range(NRPORT):
        fields["ra%d" % port] = (F_RA_LSB + F_RA_W * port, F_RA_W)
    for fu_input, name in enumerate(FU_INPUT_NAMES):
        fields[name] = (F_SEL_LSB + F_SEL_W * fu_input, F_SEL_W)
    for wport in range(NWPORT):
        base = F_WP_LSB + F_WP_STRIDE * wport
        fields["w%dsrc" % wport] = (base + F_WP_SRC_OFS, F_WP_SRC_W)
        fields["w%ddst" % wport] = (base + F_WP_DST_OFS, F_WP_DST_W)
    for mac in range(2):
        base = F_MAC_LSB + F_MAC_STRIDE * mac
        fields["m%dacc" % mac] = (base + F_MAC_ACC_OFS, F_MAC_ACC_W)
        fields["m%dsrc" % mac] = (base + F_MAC_SRC_OFS, 1)
        fields["m%dptr" % mac] = (base + F_MAC_PTR_OFS, F_MAC_PTR_W)
        fields["m%dcap" % mac] = (base + F_MAC_CAP_OFS, 1)
        fields["m%dsh" % mac] = (base + F_MAC_SH_OFS, F_MAC_SH_W)
        fields["m%dimm" % mac] = (base + F_MAC_IMM_OFS, F_MAC_IMM_W)
    fields["aluop"] = (F_ALU_LSB + F_ALU_OP_OFS, F_ALU_OP_W)
    fields["aluam"] = (F_ALU_LSB + F_ALU_AM_OFS, F_ALU_AM_W)
    fields["aluimm"] = (F_ALU_LSB + F_ALU_IMM_OFS, F_ALU_IMM_W)
    fields["seq"] = (F_SEQ_LSB + F_SEQ_OP_OFS, F_SEQ_OP_W)
    fields["cnt"] = (F_SEQ_LSB + F_SEQ_CNT_OFS, F_SEQ_CNT_W)
    fields["end"] = (F_SEQ_LSB + F_SEQ_END_OFS, F_SEQ_END_W)
    fields["rstep"] = (F_ROT_LSB, F_ROT_W)
    fields["rsvd"] = (F_RSVD_LSB, F_RSVD_W)
    return fields


FIELDS = _field_map()
FIELD_NAMES = tuple(FIELDS)

# ---------------------------------------------------------------- .prog symbol tables
SEL_NAMES = {"NONE": SEL_NONE, "P0": 1, "P1": 2, "P2": 3, "P3": 4}
WSRC_NAMES = {"NONE": WSRC_NONE, "MAC0": WSRC_MAC0, "MAC1": WSRC_MAC1, "ALU": WSRC_ALU}
ACC_NAMES = {"HOLD": ACC_HOLD, "START": ACC_START, "ADD": ACC_ADD, "SUB": ACC_SUB}
MSRC_NAMES = {"COEF": MSRC_COEF, "B": MSRC_B}
PTR_NAMES = {"HOLD": PTR_HOLD, "INC": PTR_INC, "SET": PTR_SET}
ALU_OP_NAMES = {
    "NOP": ALU_NOP,
    "ADD": ALU_ADD,
    "SUB": ALU_SUB,
    "ADDS": ALU_ADDS,
    "SUBS": ALU_SUBS,
    "SRA": ALU_SRA,
    "SLS": ALU_SLS,
    "SATN": ALU_SATN,
    "MOV": ALU_MOV,
    "LDI": ALU_LDI,
    "LD": ALU_LD,
    "ST": ALU_ST,
}
AM_NAMES = {"IMM": AM_IMM, "PINC": AM_PINC, "PSET": AM_PSET}
SEQ_NAMES = {"NOP": SEQ_NOP, "LOOP": SEQ_LOOP, "END": SEQ_END}

# Column name -> symbol table ("reg" for register fields, None for plain numbers).
COLUMN_SYMBOLS = {}
for _name in FIELD_NAMES:
    COLUMN_SYMBOLS[_name] = None
for _port in range(NRPORT):
    COLUMN_SYMBOLS["ra%d" % _port] = "reg"
for _name in FU_INPUT_NAMES:
    COLUMN_SYMBOLS[_name] = SEL_NAMES
for _wport in range(NWPORT):
    COLUMN_SYMBOLS["w%dsrc" % _wport] = WSRC_NAMES
    COLUMN_SYMBOLS["w%ddst" % _wport] = "reg"
for _mac in range(2):
    COLUMN_SYMBOLS["m%dacc" % _mac] = ACC_NAMES
    COLUMN_SYMBOLS["m%dsrc" % _mac] = MSRC_NAMES
    COLUMN_SYMBOLS["m%dptr" % _mac] = PTR_NAMES
COLUMN_SYMBOLS["aluop"] = ALU_OP_NAMES
COLUMN_SYMBOLS["aluam"] = AM_NAMES
COLUMN_SYMBOLS["seq"] = SEQ_NAMES
del _name, _port, _wport, _mac


def read_link_bit(fu_input, sel_code):
    """LINK_MASK bit of FU input fu_input fed by select code 1..4 (read port code-1)."""
    return 4 * fu_input + sel_code - 1


def write_link_bit(wport, wsrc_code):
    """LINK_MASK bit of write port wport fed by source code 1..3 (FU code-1)."""
    return LINK_WR_BASE + 3 * wport + wsrc_code - 1
