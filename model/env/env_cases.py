"""Programs and waves of the envelope demodulator's top-level tests.

Usage: python3 model/env/env_cases.py TEST OUTDIR

Writes OUTDIR/prog.txt (one command a line, five hex fields: op a b c d, run by
tb/env/top/tb_env_top.sv), OUTDIR/wave.hex (per channel WAVE_N words, flags 18:16, data 15:0)
and OUTDIR/meta.json (what the scoreboard needs beyond the record: defect frequencies). Each
test's scenario is a function below; every random choice comes from a fixed seed. Every file
written says in its first line (prog.txt, meta.json) or by its name that it is generated here.
"""

import json
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import env_defs as d  # noqa: E402
import env_design as ds  # noqa: E402
import env_model as m  # noqa: E402

WAVE_N = 16384
OP_END, OP_W, OP_R, OP_WAIT, OP_SRC, OP_JIT, OP_SINK, OP_RST, OP_DRAIN, OP_IDLE = range(10)


class Prog:
    def __init__(self, seed):
        self.lines = []
        self.rng = np.random.default_rng(seed)
        self.waves = np.zeros((8, WAVE_N), dtype=np.int64)
        self.meta = {"defect": {}}

    def cmd(self, op, a=0, b=0, c=0, e=0):
        self.lines.append("%x %x %x %x %x" % (op, a & 0xFFFFFFFF, b & 0xFFFFFFFF,
                                             c & 0xFFFFFFFF, e & 0xFFFFFFFF))

    def w(self, addr, data, strb=0xF):
        self.cmd(OP_W, addr, data, strb)

    def r(self, addr):
        self.cmd(OP_R, addr)

    def wait(self, n):
        self.cmd(OP_WAIT, n)

    def src(self, ch, period, phase, count):
        self.cmd(OP_SRC, ch, period, phase, count)

    def jit(self, jit_pct, gap_pct, seed=1):
        self.cmd(OP_JIT, jit_pct, gap_pct, seed)

    def sink(self, pct, seed=7):
        self.cmd(OP_SINK, pct, seed)

    def rst(self, n):
        self.cmd(OP_RST, n)

    def drain(self, quiet=200):
        self.cmd(OP_DRAIN, quiet)

    def idle(self, n):
        self.cmd(OP_IDLE, n)

    # ---------------------------------------------------------------- block-level helpers
    def load_profile(self, p, prof):
        for s in range(6):
            for k in range(5):
                self.w(d.coef_addr(p, s, k), prof[s][k] & 0xFFFFFF)

    def config(self, ch, mode, prof, nbp, nlp, dd, shift, enable=True):
        self.w(d.ch_addr(ch, d.O_CFG), d.cfg_word(mode, prof, nbp, nlp))
        self.w(d.ch_addr(ch, d.O_DEC), d.dec_word(dd, shift))
        if enable:
            self.w(d.ch_addr(ch, d.O_CTRL), 1)

    def stop(self, ch):
        self.w(d.ch_addr(ch, d.O_CTRL), 0)

    def stop_all(self):
        for ch in range(8):
            self.stop(ch)

    def set_wave(self, ch, xs, flags=None, at=0):
        xs = np.asarray(xs, dtype=np.int64)
        self.waves[ch, at:at + len(xs)] = xs & 0xFFFF
        if flags is not None:
            self.waves[ch, at:at + len(xs)] |= (np.asarray(flags, dtype=np.int64) & 7) << 16

    def write(self, outdir, name):
        os.makedirs(outdir, exist_ok=True)
        self.cmd(OP_END)
        with open(os.path.join(outdir, "prog.txt"), "w") as handle:
            handle.write("\n".join(self.lines) + "\n")
        words = (self.waves & 0x7FFFF).reshape(-1)
        with open(os.path.join(outdir, "wave.hex"), "w") as handle:
            handle.write("\n".join("%05x" % int(v) for v in words) + "\n")
        self.meta["test"] = name
        self.meta["generated"] = "model/env/env_cases.py"
        with open(os.path.join(outdir, "meta.json"), "w") as handle:
            json.dump(self.meta, handle, indent=1)


# ------------------------------------------------------------------ profiles
def profiles(variant=0):
    if variant == 0:
        return [m.profile(ds.design_bp(3500, 6500, 4), ds.design_lp(1500, 2)),
                m.profile(ds.design_bp(8000, 30000, 4), ds.design_lp(4000, 2)),
                m.profile(ds.design_bp(20000, 40000, 4), ds.design_lp(5000, 2)),
                m.profile(ds.design_bp(1000, 60000, 4), ds.design_lp(20000, 2))]
    return [m.profile(ds.design_bp(2500, 7500, 4), ds.design_lp(2500, 2)),
            m.profile(ds.design_bp(30000, 50000, 4), ds.design_lp(8000, 2)),
            m.profile(ds.design_bp(12000, 18000, 4), ds.design_lp(1000, 2)),
            m.profile(ds.design_bp(5000, 9000, 4), ds.design_lp(12000, 2))]


def load_all(p, variant=0):
    for i, prof in enumerate(profiles(variant)):
        p.load_profile(i, prof)


def mixed_wave(p, ch, kind, n, seed):
    if kind == "impact":
        xs = ds.impact_train(n, 5000.0, 710.0, amp=0.3, noise=0.03, seed=seed)
    elif kind == "sine":
        xs = ds.sine(n, 1000.0 + 3000.0 * ch, 0.4, noise=0.01, seed=seed)
    elif kind == "noise":
        xs = ds.noise(n, 0.15, seed=seed)
    elif kind == "steps":
        xs = ds.steps(n, 37, seed=seed)
    else:
        raise ValueError(kind)
    # source flags: GAP on about 1 % of the samples; SAT and FIRST of the source are ignored
    rng = np.random.default_rng(seed + 17)
    flags = (rng.random(n) < 0.01) * d.F_GAP | (rng.random(n) < 0.1) * d.F_SAT \
        | (rng.random(n) < 0.05) * d.F_FIRST
    p.set_wave(ch, xs, flags)


KINDS = ("impact", "sine", "noise", "steps")
WORST = (d.AMAG, 4, 2)


# ------------------------------------------------------------------ scenarios
def sc_thru8(p, burst=False, count=1500, jitter=0):
    """Eight channels at 200 kS/s (period 400 cycles each, one sample every 50 on average) in
    the worst configuration; staggered or all at once (burst)."""
    load_all(p)
    for ch in range(8):
        mixed_wave(p, ch, KINDS[ch % 3] if ch != 7 else "impact", count + 16, 100 + ch)
        p.config(ch, d.AMAG, ch % 4, 4, 2, 8, 7)
    p.jit(jitter, 0, 5)
    for ch in range(8):
        p.src(ch, 400, 8 if burst else 8 + 50 * ch, count)
    p.drain()


def sc_cps(p):
    """Every configuration (mode x NBP x NLP): saturating input (T from the handshake spacing),
    then isolated samples (latency from an idle block)."""
    load_all(p)
    rng = p.rng
    for ch in range(8):
        mixed_wave(p, ch, "noise", WAVE_N, 200 + ch)
    for mode in (d.ABS, d.SQR, d.AMAG):
        for nbp in range(5):
            for nlp in range(3):
                for ch in range(8):
                    p.config(ch, mode, int(rng.integers(4)), nbp, nlp, 1, 4)
                for ch in range(8):
                    p.src(ch, 1, 0, 3)
                p.drain(60)
                for ch in range(2):
                    p.src(ch, 1, 0, 1)
                    p.drain(60)
                p.stop_all()


def sc_rate_all(p, per=24):
    """Eight channels at 200 kS/s in every configuration (mode x NBP x NLP, all channels alike),
    the eight samples of each 400-cycle period arriving at once: no sample lost, the input
    FIFO never full."""
    load_all(p)
    rng = p.rng
    for ch in range(8):
        mixed_wave(p, ch, KINDS[ch % 4], WAVE_N, 1000 + ch)
    for mode in (d.ABS, d.SQR, d.AMAG):
        for nbp in range(5):
            for nlp in range(3):
                for ch in range(8):
                    p.config(ch, mode, ch % 4, nbp, nlp, int(rng.choice([1, 4, 8])), 6)
                for ch in range(8):
                    p.src(ch, 400, 0, per)
                p.drain(60)
                p.stop_all()


def sc_e2e(p, n=4096):
    """Impact train at 710 Hz on a 5 kHz resonance with noise, ABS, SQR and AMAG (channels 0 to
    2), then again on channels 3 to 5 with the other resonance profile; D = 16."""
    load_all(p)
    for ch in range(8):
        xs = ds.impact_train(n + 64, 5000.0, 710.0, amp=0.3, noise=0.03, seed=300 + ch)
        p.set_wave(ch, xs)
    for ch, mode in enumerate((d.ABS, d.SQR, d.AMAG)):
        p.config(ch, mode, 0, 4, 2, 16, 6 if mode == d.SQR else 8)
        p.meta["defect"][str(ch)] = 710.0
    p.meta["fs_out"] = 200000.0 / 16
    for ch in range(3):
        p.src(ch, 150, 50 * ch, n)
    p.drain()


def random_access(p, rng, enabled, in_use_prof):
    """One random APB access, legal or illegal (the scoreboard predicts each response)."""
    kind = rng.integers(12)
    ch = int(rng.integers(8))
    if kind == 0:
        p.r(int(rng.integers(0, 4096)))  # anywhere, aligned or not
    elif kind == 1:
        p.r(int(rng.choice([0, 4, 8, 0x10, 0x14])))
    elif kind == 2:
        p.w(int(rng.choice([0, 4, 8])), int(rng.integers(1 << 32)), 0xF)  # read-only
    elif kind == 3:
        p.w(int(rng.integers(0, 4096)) | 1, int(rng.integers(1 << 32)), 0xF)  # unaligned
    elif kind == 4:
        p.w(int(rng.choice([0xC, 0x18, 0xFC, 0x10C, 0x11C, 0x300, 0x878, 0x87C, 0xA00, 0xFFC])),
            int(rng.integers(1 << 32)))
    elif kind == 5 and enabled:
        c = int(rng.choice(enabled))
        p.w(d.ch_addr(c, int(rng.choice([d.O_CFG, d.O_DEC]))), int(rng.integers(1 << 16)))
    elif kind == 6 and in_use_prof:
        pr = int(rng.choice(in_use_prof))
        p.w(d.coef_addr(pr, int(rng.integers(6)), int(rng.integers(5))), int(rng.integers(1 << 24)))
    elif kind == 7:
        p.w(d.A_STATUS, int(rng.integers(1 << 16)), int(rng.integers(16)))
    elif kind == 8:
        p.w(d.A_IRQ_EN, int(rng.integers(1 << 32)), int(rng.integers(16)))
    elif kind == 9:
        p.r(d.ch_addr(ch, int(rng.choice([0, 4, 8, 0xC]))))
    elif kind == 10:
        p.r(d.coef_addr(int(rng.integers(4)), int(rng.integers(6)), int(rng.integers(5))))
    else:
        p.r(d.A_STATUS)


def sc_apb(p, n_acc=600, count=2000):
    load_all(p)
    rng = p.rng
    for ch in range(8):
        mixed_wave(p, ch, "steps" if ch in (1, 5) else "sine", WAVE_N, 400 + ch)
    # channels 0..3 run (profiles 0, 1), 4..7 stay off and take settings writes
    for ch in range(4):
        p.config(ch, (d.ABS, d.SQR, d.AMAG, d.ABS)[ch], ch % 2, 2, 1, 2, 0 if ch == 1 else 5)
        p.src(ch, 120, 30 * ch, count)
    p.sink(30, 9)
    p.w(d.A_IRQ_EN, 0xFFFF)
    for i in range(n_acc):
        random_access(p, rng, [0, 1, 2, 3], [0, 1])
        if i % 50 == 0:
            c = 4 + int(rng.integers(4))
            # settings of a stopped channel: legal, bad values, partial strobes
            p.w(d.ch_addr(c, d.O_CFG), int(rng.integers(1 << 16)), int(rng.integers(16)))
            p.w(d.ch_addr(c, d.O_DEC), int(rng.integers(1 << 16)), int(rng.integers(16)))
            p.w(d.coef_addr(2 + int(rng.integers(2)), int(rng.integers(6)), int(rng.integers(5))),
                int(rng.integers(1 << 32)), int(rng.integers(16)))
            p.r(d.ch_addr(c, d.O_CFG))
            p.r(d.ch_addr(c, d.O_DEC))
    p.sink(100)
    p.drain()
    p.r(d.A_STATUS)
    p.r(d.A_IRQ_SUM)
    p.w(d.A_STATUS, 0xFFFF)
    p.r(d.A_STATUS)


def sc_reload(p, runs=3):
    """Coefficient reload between runs: stop, drain, new profiles and settings, restart."""
    rng = p.rng
    for ch in range(8):
        mixed_wave(p, ch, KINDS[ch % 4], WAVE_N, 500 + ch)
    for run in range(runs):
        load_all(p, run % 2)
        for ch in range(8):
            p.config(ch, int(rng.integers(3)), int(rng.integers(4)), int(rng.integers(5)),
                     int(rng.integers(3)), int(rng.choice([1, 2, 4, 8, 64])), int(rng.integers(4, 12)))
        for ch in range(8):
            p.src(ch, 400, 50 * ch, 300)
        p.drain()
        p.stop_all()
        p.wait(60)


def sc_reset_mid(p, segs=3):
    rng = p.rng
    for ch in range(8):
        mixed_wave(p, ch, KINDS[ch % 4], WAVE_N, 600 + ch)
    for seg in range(segs):
        load_all(p, seg % 2)
        for ch in range(8):
            p.config(ch, int(rng.integers(3)), int(rng.integers(4)), int(rng.integers(5)),
                     int(rng.integers(3)), int(rng.choice([1, 3, 8])), 6)
            p.src(ch, 200, 25 * ch, 200)
        p.sink(60, 11 + seg)
        p.wait(int(rng.integers(3000, 20000)))
        p.rst(int(rng.integers(1, 6)))
        p.wait(5)
        for ch in range(8):
            p.src(ch, 0, 0, 0)
    p.sink(100)
    load_all(p)
    for ch in range(8):
        p.config(ch, d.AMAG, ch % 4, 4, 2, 4, 6)
        p.src(ch, 400, 50 * ch, 100)
    p.drain()


def sc_ovf(p):
    """A slow sink: the output FIFO fills, outputs are dropped, GAP and STATUS.OVF, env_irq."""
    load_all(p)
    for ch in range(8):
        mixed_wave(p, ch, "sine", WAVE_N, 700 + ch)
    p.w(d.A_IRQ_EN, 0xFF00)
    for ch in range(8):
        p.config(ch, d.ABS, 0, 0, ch % 3, 1, 4)
        p.src(ch, 40, 5 * ch, 300)
    p.sink(4, 13)
    for i in range(40):
        p.wait(200)
        p.r(d.A_STATUS)
        p.r(d.A_FIFO_STAT)
        p.r(d.A_IRQ_SUM)
    p.sink(100)
    p.drain()
    p.w(d.A_STATUS, 0xFF00)
    p.r(d.A_STATUS)


def sc_sat(p):
    """Full-scale steps in every mode: SAT flags, STATUS.SAT, output clamps (D = 4, S = 0)."""
    load_all(p)
    for ch in range(8):
        mixed_wave(p, ch, "steps", WAVE_N, 800 + ch)
    p.w(d.A_IRQ_EN, 0x00FF)
    for ch in range(8):
        p.config(ch, ch % 3, ch % 4, (0, 1, 4, 2, 0, 3, 4, 1)[ch], ch % 3,
                 (1, 4, 2, 1, 4, 1, 8, 2)[ch], (4, 0, 3, 0, 1, 4, 2, 5)[ch])
        p.src(ch, 100, 12 * ch, 400)
    for i in range(30):
        p.wait(500)
        p.r(d.A_STATUS)
        p.w(d.A_STATUS, int(p.rng.integers(256)))
        p.r(d.A_IRQ_SUM)
    p.drain()


def sc_stop(p):
    """Stop and restart channels while their samples are in the input FIFO: dropped samples,
    restart with n = 0, the partial sum discarded; coefficient writes locked while in use."""
    load_all(p)
    rng = p.rng
    for ch in range(8):
        mixed_wave(p, ch, "noise" if ch % 2 else "impact", WAVE_N, 900 + ch)
    for ch in range(8):
        p.config(ch, ch % 3, ch % 4, 4, 2, 5, 7)
        p.src(ch, 300, 7 * ch, 800)
    for i in range(60):
        p.wait(int(rng.integers(50, 600)))
        c = int(rng.integers(8))
        p.stop(c)
        p.w(d.coef_addr(c % 4, 0, 0), int(rng.integers(1 << 24)))  # locked or not
        p.r(d.ch_addr(c, d.O_CTRL))
        p.w(d.ch_addr(c, d.O_CFG), d.cfg_word(int(rng.integers(3)), c % 4, int(rng.integers(5)),
                                              int(rng.integers(3))))
        p.w(d.ch_addr(c, d.O_CTRL), 1)
    p.drain()


def sc_rand(p, epochs=4, resets=0, n_per=600):
    rng = p.rng
    for ch in range(8):
        mixed_wave(p, ch, KINDS[int(rng.integers(4))], WAVE_N, int(rng.integers(1 << 20)))
    reset_at = set(int(x) for x in rng.choice(epochs, size=resets, replace=False)) if resets else set()
    for ep in range(epochs):
        load_all(p, int(rng.integers(2)))
        p.w(d.A_IRQ_EN, int(rng.integers(1 << 16)))
        for ch in range(8):
            if rng.random() < 0.85:
                p.config(ch, int(rng.integers(3)), int(rng.integers(4)), int(rng.integers(5)),
                         int(rng.integers(3)), int(rng.integers(1, 65)) if rng.random() < 0.3
                         else int(rng.choice([1, 2, 4, 8])), int(rng.integers(0, 26)))
        p.jit(int(rng.integers(0, 50)), int(rng.integers(0, 30)), int(rng.integers(1000)))
        p.sink(int(rng.choice([100, 80, 40, 10])), int(rng.integers(1000)))
        for ch in range(8):
            p.src(ch, int(rng.choice([50, 200, 400, 800])), int(rng.integers(400)), n_per)
        for i in range(30):
            p.wait(int(rng.integers(100, 1500)))
            random_access(p, rng, [], [])
        if ep in reset_at:
            p.rst(int(rng.integers(1, 4)))
            for ch in range(8):
                p.src(ch, 0, 0, 0)
            p.wait(10)
        p.sink(100)
        p.drain()
        p.stop_all()
        p.r(d.A_STATUS)
        p.w(d.A_STATUS, 0xFFFF)


SCENARIOS = {
    "thru8": lambda p: sc_thru8(p),
    "burst8": lambda p: sc_thru8(p, burst=True, jitter=10),
    "thru_ivl": lambda p: sc_thru8(p, count=200),
    "cps": sc_cps,
    "rate_all": sc_rate_all,
    "e2e": sc_e2e,
    "apb": sc_apb,
    "apb_ivl": lambda p: sc_apb(p, n_acc=200, count=500),
    "reload": sc_reload,
    "reset_mid": sc_reset_mid,
    "ovf": sc_ovf,
    "sat": sc_sat,
    "stop": sc_stop,
    "rand1": lambda p: sc_rand(p, 4),
    "rand2": lambda p: sc_rand(p, 4, 1),
    "rand3": lambda p: sc_rand(p, 5, 2, 300),
}
SEEDS = {"rand1": 11, "rand2": 12, "rand3": 13}


def main(argv):
    if len(argv) != 3 or argv[1] not in SCENARIOS:
        print("usage: env_cases.py TEST OUTDIR; tests: " + " ".join(sorted(SCENARIOS)))
        return 2
    p = Prog(SEEDS.get(argv[1], 1))
    SCENARIOS[argv[1]](p)
    p.write(argv[2], argv[1])
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
