"""Band-energy alarm constants, typed from the band-energy alarm specification (sections 3, 7,
8 and 9); the model and the benches' case writers use these, never the RTL include file."""

NCH = 8
NBANDS = 8
NBINS = 32
BEATS = 16
E_W = 36
E_MASK = (1 << E_W) - 1

# decision latency (section 7): end edge X to decision edge D, and the stages before it
DEC_LAT_IN = 9
DEC_LAT_TAP = 10
UPD_LAT_IN = 7  # U = R + 2, R = X + 5 (stream)
UPD_LAT_TAP = 8  # R = X + 6 (tap)

# ------------------------------------------------------------------ register map (section 9)
A_ID = 0x000
A_CTRL = 0x004
A_TAP_BASE = 0x008
A_TAP_STRIDE = 0x00C
A_TAP_CHANS = 0x010
A_STATUS = 0x014
A_IRQ_EN = 0x018
A_LIVE = 0x01C
A_TAP_CNT = 0x020
A_HI = 0x024
A_CNT = 0x040
A_LEVELS = 0x060
A_MAXCLR = 0x080
A_BAND_BASE = 0x800

ID_VALUE = 0x42454101

R_BAND = 0
R_WARN_SET = 1
R_WARN_CLR = 2
R_ALARM_SET = 3
R_ALARM_CLR = 4
R_ENERGY = 5
R_AVG = 6
R_MAX = 7
BAND_REG_NAMES = ("BAND", "WARN_SET", "WARN_CLR", "ALARM_SET", "ALARM_CLR", "ENERGY", "AVG",
                  "MAX")

BAND_RESET = 0x111103E0
BAND_MASK = 0xFFFF3FFF  # bits 15:14 reserved
CTRL_MASK = 0x1FFFF
TAP_SLOT_MASK = 0xFFFFFFC0
STATUS_MASK = 0x0FFFFFFF
TAP_CHANS_RESET = 8

# STATUS bits (section 8)
ST_WARN = 0
ST_ALARM = 8
ST_BAD = 16
ST_SEQ = 24
ST_OUTSIDE = 25
ST_OVERLAP = 26
ST_STRAY = 27


def band_addr(chan, band, reg):
    return A_BAND_BASE + 0x100 * chan + 0x20 * band + 4 * reg


def band_fields(word):
    """BAND register fields: (lo, hi, ben, avg_a, w_nset, w_nclr, a_nset, a_nclr)."""
    return (word & 0x1F, (word >> 5) & 0x1F, (word >> 10) & 1, (word >> 11) & 7,
            (word >> 16) & 0xF, (word >> 20) & 0xF, (word >> 24) & 0xF, (word >> 28) & 0xF)


def band_word(lo, hi, ben, avg_a=0, w_nset=1, w_nclr=1, a_nset=1, a_nclr=1):
    return (lo | (hi << 5) | (ben << 10) | (avg_a << 11) | (w_nset << 16) | (w_nclr << 20)
            | (a_nset << 24) | (a_nclr << 28))


def decode(addr):
    """Register at byte address addr: (name, chan, band, reg) or None outside the map or
    misaligned. name is the register kind; chan/band/reg as they apply."""
    if addr & 3 or addr < 0 or addr > 0xFFF:
        return None
    if addr >= A_BAND_BASE:
        off = addr - A_BAND_BASE
        return ("BAND_REG", off >> 8, (off >> 5) & 7, (off >> 2) & 7)
    glob = {A_ID: "ID", A_CTRL: "CTRL", A_TAP_BASE: "TAP_BASE", A_TAP_STRIDE: "TAP_STRIDE",
            A_TAP_CHANS: "TAP_CHANS", A_STATUS: "STATUS", A_IRQ_EN: "IRQ_EN", A_LIVE: "LIVE",
            A_TAP_CNT: "TAP_CNT", A_HI: "HI"}
    if addr in glob:
        return (glob[addr], 0, 0, 0)
    for base, name in ((A_CNT, "CNT"), (A_LEVELS, "LEVELS"), (A_MAXCLR, "MAXCLR")):
        if base <= addr < base + 0x20:
            return (name, (addr - base) >> 2, 0, 0)
    return None
