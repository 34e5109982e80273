"""Envelope demodulator constants, from the envelope demodulator specification (sections 4,
5.4, 7.4, 8.1, 11). Written from the specification, not from the RTL or its include file."""

import math

NCH = 8
IN_DEPTH = 8
OUT_DEPTH = 8

# number formats (section 4)
DW = 20          # Q19 data word
CW = 24          # Q2.22 coefficient
CFRAC = 22
X_W = 16
V_W = 16
DSUM_W = 26

# modes (5.3)
ABS, SQR, AMAG = 0, 1, 2
MODE_NAMES = {ABS: "ABS", SQR: "SQR", AMAG: "AMAG"}
NBP_MAX = 4
NLP_MAX = 2
SHIFT_MAX = 25
D_MAX = 64
LP_SECT0 = 4

# Hilbert FIR (5.4): h_k for k = 1, 3, .., 15 and the table of the specification
HIL_K = tuple(range(1, 16, 2))
HIL_TABLE = (2643336, 811865, 411207, 224327, 118037, 56365, 24600, 14241)
HIL_CTR = 16
HIL_LEN = 31


def hilbert_tap(k):
    """h_k = round(2^22 * 2 / (pi k) * w_k), Hamming window over 31 taps."""
    w = 0.54 + 0.46 * math.cos(math.pi * k / 15)
    return int(round(2 ** 22 * 2 / (math.pi * k) * w))


HIL_H = HIL_TABLE

# CORDIC (7.4)
COR_N = 12
COR_G = 6
COR_K = math.prod(math.sqrt(1 + 2.0 ** (-2 * i)) for i in range(COR_N))
COR_C = 5094007
COR_SHIFT = 25
COR_BOUND = 3.0  # |cordic - 16 sqrt(I^2 + Q^2)| <= 3 Q19 units

# flags (10)
F_SAT, F_GAP, F_FIRST = 1, 2, 4

# register map (11)
ID_VALUE = 0x454E5601
A_ID, A_FIFO_STAT, A_IRQ_SUM, A_STATUS, A_IRQ_EN = 0x000, 0x004, 0x008, 0x010, 0x014
A_CH_BASE, A_CH_STRIDE = 0x100, 0x20
O_CTRL, O_CFG, O_DEC = 0x00, 0x04, 0x08
A_COEF_BASE, A_PROF_STRIDE = 0x800, 0x80
R_DEC = 0x00000400
M_STATUS = 0xFFFF
M_IRQ_EN = 0xFFFF
M_CTRL = 0x1
M_CFG = 0x3733
M_DEC = 0x1F3F
M_COEF = 0xFFFFFF


def ch_addr(c, ofs):
    return A_CH_BASE + A_CH_STRIDE * c + ofs


def coef_addr(p, s, k):
    return A_COEF_BASE + A_PROF_STRIDE * p + 0x14 * s + 4 * k


def cfg_word(mode, prof, nbp, nlp):
    return (mode & 3) | ((prof & 3) << 4) | ((nbp & 7) << 8) | ((nlp & 3) << 12)


def dec_word(d, shift):
    return ((d - 1) & 0x3F) | ((shift & 0x1F) << 8)


def cfg_fields(word):
    return dict(mode=word & 3, prof=(word >> 4) & 3, nbp=(word >> 8) & 7, nlp=(word >> 12) & 3)


def dec_fields(word):
    return dict(d=(word & 0x3F) + 1, shift=(word >> 8) & 0x1F)
