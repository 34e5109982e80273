"""Sigma-delta front end shared definitions for the model and the tests.

Mirrors rtl/sdf/include/sdf_defs.vh (same names without the SDF_ prefix, same numbers) and the
sigma-delta front end specification, which is the authority. Keep the three in step.
"""


# ---------------------------------------------------------------- sizes
NCH = 8  # channels
CH_W = 3  # channel index width
SYNC_W = 17  # synchronizer: mdat 7:0, mclk_in 15:8, sync_in 16
SYNC_MDAT_LSB = 0
SYNC_MCLK_LSB = 8
SYNC_PIN_BIT = 16
DATA_W = 16  # Q15 sample
FLAGS_W = 3  # stream flags
WORD_W = 22  # FIFO word: data 15:0, channel 18:16, flags 21:19
WORD_CH_LSB = 16
WORD_FLAGS_LSB = 19
FIFO_DEPTH = 16  # samples held, output register included
FIFO_AW = 4
FIFO_LVL_W = 5  # level 0..16

# ---------------------------------------------------------------- data filter
DF_ORD_MIN = 1
DF_ORD_MAX = 4
DF_RATIO_MIN = 4
DF_RATIO_MAX = 256
DF_ACC_W = 33  # integrators and combs, modulo 2^33 (4 x 8 + 1)
DF_RAW_W = 34  # after the +2^32 fix-up
DF_DIFF_W = 35  # raw - offset
DF_OFS_W = 32  # signed offset
DF_SHIFT_W = 5  # 0..31
NSLOT = 8  # comb schedule: one channel per cycle, slot = channel
DF_LAT_MAX = 24  # release 1.0 bound, kept: the fixed latency meets it
DF_LAT = 20  # capture edge of the last bit to the FIFO write, fixed (release 1.1)
DF_BOUND_LAT = 2  # capture edge of the last bit to the offset-set commit
AGE_W = 3  # request age: cycles waited for the comb slot
AGE_MAX = 7  # largest wait of a request

# ---------------------------------------------------------------- comparator filter
CMP_ORD_MIN = 1
CMP_ORD_MAX = 3
CMP_RATIO_MIN = 1
CMP_RATIO_MAX = 32
CMP_ACC_W = 16  # integrators and combs, modulo 2^16 (3 x 5 + 1)
CMP_RAW_W = 17  # after the +2^15 fix-up
CMP_CMP_W = 18  # threshold and hysteresis arithmetic
THR_W = 16  # signed thresholds
HYST_W = 16  # unsigned hysteresis
CMP_BOUND_LAT = 7  # capture edge to the compare edge x_m, threshold-set commit
EVF_LAT = 1  # vote stage after the compare edge
EVF_W_MAX = 32  # event-filter window, decisions
EVF_F_W = 5  # W_M1 and T_M1 field width
EVF_CNT_W = 6  # decision counts 0..32

# ---------------------------------------------------------------- clocks, supervision
MCLK_DIV_W = 6  # ratio 2 x (MCLK_DIV + 2) = 4..130
MCLK_HALF_OFS = 2  # half period H = MCLK_DIV + 2
SDLY_W = 7  # internal sample delay 0..127
TIMEOUT_W = 16  # missing-clock timeout, clk cycles, 0 off
STUCK_W = 8  # stuck-data run length, bits, 0 off; counter saturates
MODE_W = 2  # clock mode {CLK.MAN, CLK.MODE}
MODE_INT = 0  # clk divided, sample SDLY cycles after sdf_mclk_out rises
MODE_EXT = 1  # sdf_mclk_in synchronized and edge-detected
MODE_MAN = 2  # Manchester: bit clock recovered from the data line
CKPOL_RISE = 0b0  # external: rising edge; Manchester: IEEE 802.3 coding
CKPOL_FALL = 0b1  # external: falling edge; Manchester: inverse coding
MPER_W = 8  # Manchester nominal bit period, clk cycles
MPER_MIN = 8  # bit rate up to clk/8
MDEC_CNT_W = 9  # decoder interval counters, saturating
MDERR_W = 16  # decode-error count, saturating
MDERR_LAT = 4  # decode error edge t_e to sticky MDERR and count

# ---------------------------------------------------------------- latencies (clk edges)
CAP_LAT = 3  # sample edge s_k to capture edge c_k
SYNC_LAT = 2  # sync first-flop edge g: new phase from c_k >= g + 2
INTEG_LAT = 5  # c_k to request pending
CMP_LAT = 7  # c_k to live comparator flag
STICKY_LAT = 1  # live flag rise to sticky status
IRQ_LAT = 1  # status to sdf_irq
SUP_LAT = 2  # c + T (loss) or c_k (stuck) to sticky status

# ---------------------------------------------------------------- stream flags
FLAG_SAT = 0
FLAG_GAP = 1
FLAG_FIRST = 2

# ---------------------------------------------------------------- APB
APB_AW = 12
APB_DW = 32
ID_VALUE = 0x53444602  # "SDF", version 2 (release 1.1)
# global registers (byte addresses)
A_ID = 0x000
A_GCTRL = 0x004
A_SYNC_CMD = 0x008
A_FIFO_CTRL = 0x00C
A_FIFO_STAT = 0x010
A_IRQ_SUM = 0x014
A_STATUS = 0x020
A_STATUS2 = 0x024
A_IRQ_EN = 0x028
A_IRQ_EN2 = 0x02C
A_LIVE = 0x030
# channel registers: SDF_A_CH_BASE + SDF_A_CH_STRIDE * c + offset
A_CH_BASE = 0x100
A_CH_STRIDE = 0x020
A_CH_END = 0x200  # first address after the channel blocks
A_CH_OFS_W = 5  # offset bits inside a channel block (stride 0x20)
O_CTRL = 0x00
O_CLK = 0x04
O_DF = 0x08
O_DF_OFS = 0x0C
O_CMP = 0x10
O_CMP_THR = 0x14
O_SUP = 0x18
O_DATA = 0x1C
# second channel block: A_CH2_BASE + A_CH_STRIDE * c + offset
A_CH2_BASE = 0x200
A_CH2_END = 0x300
O2_PEND = 0x00
O2_EVF = 0x04
O2_DF_NXT = 0x08
O2_DF_OFS_NXT = 0x0C
O2_CMP_NXT = 0x10
O2_CMP_THR_NXT = 0x14
O2_MDEC = 0x18
# GCTRL
F_MCLK_EN = 0
F_MCLK_DIV_LSB = 8
# SYNC_CMD
F_SW_SYNC = 0
# FIFO_CTRL, FIFO_STAT
F_FIFO_THR_LSB = 0
F_FIFO_LEVEL_LSB = 0
# IRQ_SUM
F_SUM_FIFO = 8
# STATUS, IRQ_EN, LIVE: bit c of each byte
F_ST_CMP_HI_LSB = 0
F_ST_CMP_LO_LSB = 8
F_ST_LOSS_LSB = 16
F_ST_STUCK_LSB = 24
# STATUS2, IRQ_EN2
F_ST2_OVF_LSB = 0
F_ST2_MDERR_LSB = 16  # STATUS2 and IRQ_EN2
F_IE2_FIFO = 8
# channel CTRL
F_EN = 0
F_DF_EN = 1
F_CMP_EN = 2
F_SYNC_EN = 3
# channel CLK
F_MODE = 0
F_CKPOL = 1
F_MAN = 2
F_SDLY_LSB = 8
F_MPER_LSB = 16
# channel DF
F_DF_ORD_LSB = 0
F_DF_ORD_W = 3
F_DF_RATIO_LSB = 8  # ratio minus one, 3..255
F_DF_RATIO_W = 8
F_DF_SHIFT_LSB = 16
# channel CMP
F_CMP_ORD_LSB = 0
F_CMP_ORD_W = 2
F_CMP_RATIO_LSB = 8  # ratio minus one, 0..31
F_CMP_RATIO_W = 5
F_HYST_LSB = 16
# channel CMP_THR
F_THR_LO_LSB = 0
F_THR_HI_LSB = 16
# channel SUP
F_TIMEOUT_LSB = 0
F_STUCK_N_LSB = 16
# channel DATA
F_DATA_LSB = 0
F_DATA_SAT = 16
# channel PEND
F_PEND_DF = 0
F_PEND_CMP = 1
# channel EVF
F_EVF_HI_W_LSB = 0
F_EVF_HI_T_LSB = 8
F_EVF_HI_EN = 15
F_EVF_LO_W_LSB = 16
F_EVF_LO_T_LSB = 24
F_EVF_LO_EN = 31
# channel MDEC
F_MDEC_CNT_LSB = 0
# reset values
R_GCTRL = 0x00000000
R_CTRL = 0x00000000
R_CLK = 0x00000000
R_DF = 0x00033F03  # sinc3, R = 64, shift 3
R_DF_OFS = 0x00000000
R_CMP = 0x00000F03  # sinc3, Rc = 16, no hysteresis
R_CMP_THR = 0x7FFF8000  # THR_HI 32767, THR_LO -32768
R_SUP = 0x00000000
R_EVF = 0x00000000  # both flags bypassed, W = T = 1
R_MDEC = 0x00000000
# writable-bit masks (reserved bits read 0, ignore writes)
M_GCTRL = 0x00003F01
M_SYNC_CMD = 0x00000001
M_FIFO_CTRL = 0x0000001F
M_STATUS2 = 0x00FF00FF
M_IRQ_EN2 = 0x00FF01FF
M_CTRL = 0x0000000F
M_CLK = 0x00FF7F07
M_DF = 0x001FFF07
M_CMP = 0xFFFF1F03
M_SUP = 0x00FFFFFF
M_EVF = 0x9F1F9F1F


def ch_addr(channel, offset):
    """Byte address of a channel register."""
    return A_CH_BASE + A_CH_STRIDE * channel + offset


def ch2_addr(channel, offset):
    """Byte address of a register of the second channel block."""
    return A_CH2_BASE + A_CH_STRIDE * channel + offset


# Register table: name -> (address or channel offset, access, reset, writable mask).
# Access: RW, RO, W1C, W (write-only command, reads 0); RWL = RW, locked while CTRL.EN = 1;
# RWS = live fields staged while the filter runs, structural fields locked while CTRL.EN = 1.
GLOBAL_REGS = {
    "ID": (A_ID, "RO", ID_VALUE, 0),
    "GCTRL": (A_GCTRL, "RW", R_GCTRL, M_GCTRL),
    "SYNC_CMD": (A_SYNC_CMD, "W", 0, M_SYNC_CMD),
    "FIFO_CTRL": (A_FIFO_CTRL, "RW", 0, M_FIFO_CTRL),
    "FIFO_STAT": (A_FIFO_STAT, "RO", 0, 0),
    "IRQ_SUM": (A_IRQ_SUM, "RO", 0, 0),
    "STATUS": (A_STATUS, "W1C", 0, 0xFFFFFFFF),
    "STATUS2": (A_STATUS2, "W1C", 0, M_STATUS2),
    "IRQ_EN": (A_IRQ_EN, "RW", 0, 0xFFFFFFFF),
    "IRQ_EN2": (A_IRQ_EN2, "RW", 0, M_IRQ_EN2),
    "LIVE": (A_LIVE, "RO", 0, 0),
}
CHANNEL_REGS = {
    "CTRL": (O_CTRL, "RW", R_CTRL, M_CTRL),
    "CLK": (O_CLK, "RWL", R_CLK, M_CLK),
    "DF": (O_DF, "RWS", R_DF, M_DF),
    "DF_OFS": (O_DF_OFS, "RWS", R_DF_OFS, 0xFFFFFFFF),
    "CMP": (O_CMP, "RWS", R_CMP, M_CMP),
    "CMP_THR": (O_CMP_THR, "RWS", R_CMP_THR, 0xFFFFFFFF),
    "SUP": (O_SUP, "RWL", R_SUP, M_SUP),
    "DATA": (O_DATA, "RO", 0, 0),
}
CHANNEL2_REGS = {
    "PEND": (O2_PEND, "RO", 0, 0),
    "EVF": (O2_EVF, "RWL", R_EVF, M_EVF),
    "DF_NXT": (O2_DF_NXT, "RO", R_DF, 0),
    "DF_OFS_NXT": (O2_DF_OFS_NXT, "RO", R_DF_OFS, 0),
    "CMP_NXT": (O2_CMP_NXT, "RO", R_CMP, 0),
    "CMP_THR_NXT": (O2_CMP_THR_NXT, "RO", R_CMP_THR, 0),
    "MDEC": (O2_MDEC, "RW", R_MDEC, 0),
}
