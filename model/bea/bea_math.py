"""Band-energy alarm arithmetic (band-energy alarm specification): band energies, the
exponential average, max-hold and the two-level hysteresis and debounce state machine.

Everything is exact integer arithmetic in Python ints. The energies are accumulated bin by bin in
stream order, as the block receives them; numpy sums of squares in int64 are the independent
check (model/bea/tests).
"""

import numpy as np

NBINS = 32
NCH = 8
NBANDS = 8
BIN_MIN = -32768
BIN_MAX = 32767


def to_signed16(word):
    word &= 0xFFFF
    return word - 0x10000 if word & 0x8000 else word


def band_energy(spectrum, lo, hi):
    """E = sum of X[k]^2 for lo <= k <= hi (inclusive); 0 for an empty range (lo > hi)."""
    total = 0
    for k in range(NBINS):
        if lo <= k <= hi:
            value = int(spectrum[k])
            total += value * value
    return total


def band_energies_numpy(spectrum, bands):
    """Independent check: numpy int64 sums of squares over each (lo, hi) range."""
    x = np.asarray(spectrum, dtype=np.int64)
    out = []
    for lo, hi in bands:
        out.append(int(np.sum(x[lo : hi + 1] ** 2)) if lo <= hi else 0)
    return out


def avg_step(avg, energy, shift):
    """E_avg += (E - E_avg) >>> a, the shift an arithmetic (floor) shift."""
    return avg + ((energy - avg) >> shift)


class Level:
    """One level (warning or alarm) of one band: set after n_set consecutive frames at or over
    set_thr, clear after n_clr consecutive frames under clr_thr. A bad frame neither counts nor
    breaks a run."""

    def __init__(self):
        self.on = False
        self.run = 0

    def reset(self):
        self.on = False
        self.run = 0

    def step(self, value, set_thr, clr_thr, n_set, n_clr):
        """One good frame; returns True when the level changed."""
        if not self.on:
            self.run = self.run + 1 if value >= set_thr else 0
            if self.run >= n_set:
                self.on = True
                self.run = 0
                return True
        else:
            self.run = self.run + 1 if value < clr_thr else 0
            if self.run >= n_clr:
                self.on = False
                self.run = 0
                return True
        return False
