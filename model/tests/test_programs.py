"""Checks the shipped DCT-II and FIR programs against their integer models.

The instruction-set simulator runs the program tables of tests/cases/ over seeded frames and
must match model/usp_math.py bit for bit, without program errors; the DCT is checked against
scipy.fft.dct and the FIR against scipy.signal.lfilter (the independent references), and the
link mask, the latency, the coefficient files and the top-level case generator are checked
against the tables.
"""

import os
import sys

import numpy as np
import pytest
from scipy import fft, signal

HERE = os.path.dirname(os.path.abspath(__file__))
MODEL = os.path.dirname(HERE)
ROOT = os.path.dirname(MODEL)
sys.path.insert(0, MODEL)
sys.path.insert(0, os.path.join(ROOT, "tests", "cases"))

import fir_design  # noqa: E402
import gen_coef  # noqa: E402
import usp_cases  # noqa: E402
import usp_image  # noqa: E402
import usp_iss  # noqa: E402
import usp_math  # noqa: E402

N = usp_math.FRAME_LEN
L_TARGET = {"dct": 600, "fir": 320}  # the requirements' latency targets
L_SPEC = {"dct": 559, "fir": 283}  # the figures stated in the specification, section 12
DCT_ISS_FRAMES = 2000
FIR_ISS_FRAMES = 400


def program(name):
    return usp_cases.load_program(name)


def corner_frames():
    """All -32768, all +32767, zero, alternating signs, impulses at both ends and inside."""
    frames = [
        np.full(N, -32768),
        np.full(N, 32767),
        np.zeros(N, dtype=np.int64),
        np.where(np.arange(N) % 2 == 0, 32767, -32768),
        np.where(np.arange(N) % 2 == 0, -32768, 32767),
        np.where((np.arange(N) // 2) % 2 == 0, 32767, -32768),
    ]
    for pos in (0, 1, 15, 16, 30, 31):
        for amp in (32767, -32768):
            imp = np.zeros(N, dtype=np.int64)
            imp[pos] = amp
            frames.append(imp)
    return np.array(frames, dtype=np.int64)


def random_frames(rng, count):
    """Uniform noise, tones at random bins, full-scale squares and small-signal noise."""
    n = np.arange(N)
    out = np.empty((count, N), dtype=np.int64)
    for i in range(count):
        kind = i % 4
        if kind == 0:
            out[i] = rng.integers(-32768, 32768, N)
        elif kind == 1:
            k = rng.integers(0, N)
            amp = rng.uniform(100.0, 32767.0)
            tone = amp * np.cos(np.pi * k * (2 * n + 1) / 64.0 + rng.uniform(0, 2 * np.pi))
            out[i] = np.clip(np.round(tone), -32768, 32767)
        elif kind == 2:
            half = rng.integers(1, 17)
            out[i] = np.where(((n + rng.integers(0, 32)) // half) % 2 == 0, 32767, -32768)
        else:
            out[i] = rng.integers(-64, 65, N)
    return out


def run_iss(words, coef0, coef1, rsz, frames):
    """Runs the frames on one engine; returns (outputs M x 32, sat flags, L values, errors)."""
    engine = usp_iss.Engine(words, coef0, coef1, rsz)
    outs = np.empty((len(frames), N), dtype=np.int64)
    sats = np.empty(len(frames), dtype=bool)
    lats = set()
    errors = []
    for i, x in enumerate(frames):
        res = engine.run_frame([int(v) for v in x])
        if res.errors:
            errors.append((i, res.errors))
        assert all(v is not None for v in res.out), "frame %d: output not written" % i
        outs[i] = [int(v) for v in res.out]
        sats[i] = bool(res.sat)
        lats.add(res.L)
    outs = ((outs + 0x8000) & 0xFFFF) - 0x8000
    return outs, sats, lats, errors


# ------------------------------------------------------------------ DCT
def test_dct_iss_matches_model():
    rng = np.random.default_rng(2024)
    frames = np.concatenate([corner_frames(), random_frames(rng, DCT_ISS_FRAMES)])
    outs, sats, lats, errors = run_iss(*program("dct"), frames)
    assert not errors, "ISS program errors: %s" % errors[:3]
    want = usp_math.dct_model(frames)
    bad = np.nonzero(np.any(outs != want, axis=1))[0]
    assert bad.size == 0, "frame %d: ISS %s, model %s" % (bad[0], outs[bad[0]], want[bad[0]])
    assert not sats.any(), "the DCT capture never saturates"
    assert len(lats) == 1
    # the ISS outputs themselves against the independent reference
    ref = fft.dct(frames.astype(np.float64), type=2, axis=-1) / 64.0
    err = np.abs(outs - ref).max()
    print("DCT ISS vs scipy.fft.dct / 64: max error %.3f LSB" % err)
    assert err <= 2.0


def test_dct_minus_one_row0_fits():
    got = usp_math.dct_model(np.full(N, -32768))
    assert got[0] == -32767


def test_dct_model_against_scipy():
    rng = np.random.default_rng(7)
    frames = np.concatenate(
        [corner_frames(), random_frames(rng, 20000), rng.integers(-32768, 32768, (20000, N))]
    )
    want = fft.dct(frames.astype(np.float64), type=2, axis=-1) / 64.0
    err = np.abs(usp_math.dct_model(frames) - want)
    print("DCT model vs scipy.fft.dct / 64: max error %.3f LSB" % err.max())
    assert err.max() <= 2.0, "DCT model off by %.3f LSB" % err.max()


def test_dct_coef_matrix():
    mat = usp_math.dct_coef_matrix()
    assert mat.shape == (N, N)
    assert (mat[0] == 32767).all()
    assert mat[16, 0] == round(32768 * np.cos(np.pi * 16 / 64))
    assert mat.min() >= -32768 and mat.max() <= 32767


# ------------------------------------------------------------------ FIR
def fir_frames(rng, taps, count):
    out = list(corner_frames())
    sign_high = np.where(np.asarray(taps) >= 0, 32767, -32768)
    sign_low = np.where(np.asarray(taps) >= 0, -32768, 32767)
    for n0 in (15, 20, 31):
        for pattern in (sign_high, sign_low):
            x = np.zeros(N, dtype=np.int64)
            x[n0 - 15 : n0 + 1] = pattern[::-1]
            out.append(x)
    out += list(random_frames(rng, count))
    return np.array(out, dtype=np.int64)


def test_fir_iss_matches_model():
    taps = usp_cases.fir_taps()
    frames = fir_frames(np.random.default_rng(99), taps, FIR_ISS_FRAMES)
    outs, sats, lats, errors = run_iss(*program("fir"), frames)
    assert not errors, "ISS program errors: %s" % errors[:3]
    want, want_sat = usp_math.fir_model(frames, taps)
    bad = np.nonzero(np.any(outs != want, axis=1))[0]
    assert bad.size == 0, "frame %d: ISS %s, model %s" % (bad[0], outs[bad[0]], want[bad[0]])
    assert np.array_equal(sats, want_sat), "saturation flags differ"
    assert want_sat.sum() >= 6, "the saturating patterns must clamp"
    assert (~want_sat).sum() > 0
    assert len(lats) == 1


def lfilter_reference(frames, taps):
    """sat16(floor(lfilter(h, 1, x) / 2^15)) per frame, with the saturation flags. The sums of
    16 products of 16-bit integers are exact in double precision."""
    acc = signal.lfilter(np.asarray(taps, dtype=np.float64), [1.0],
                         frames.astype(np.float64), axis=-1)
    assert np.all(acc == np.round(acc)) and np.abs(acc).max() < 2.0 ** 52
    raw = np.floor(acc / 32768.0).astype(np.int64)
    out = np.clip(raw, -32768, 32767)
    return out, np.any(out != raw, axis=-1)


def test_fir_iss_matches_lfilter():
    """The FIR program on the ISS against scipy.signal.lfilter, bit-exact with the floor and
    sat16 of section 11 (x[m < 0] = 0 is lfilter's zero initial state)."""
    taps = usp_cases.fir_taps()
    frames = fir_frames(np.random.default_rng(4242), taps, FIR_ISS_FRAMES)
    frames = np.concatenate([frames, np.random.default_rng(1).integers(-32768, 32768, (200, N))])
    outs, sats, _, errors = run_iss(*program("fir"), frames)
    assert not errors, "ISS program errors: %s" % errors[:3]
    want, want_sat = lfilter_reference(frames, taps)
    bad = np.nonzero(np.any(outs != want, axis=1))[0]
    assert bad.size == 0, "frame %d: ISS %s, lfilter %s" % (bad[0], outs[bad[0]], want[bad[0]])
    assert np.array_equal(sats, want_sat)
    assert want_sat.sum() >= 6 and (~want_sat).sum() > 0
    print("FIR ISS vs scipy.signal.lfilter: %d frames bit-exact, %d saturating" % (
        len(frames), want_sat.sum()))


def test_fir_model_matches_lfilter():
    taps = usp_cases.fir_taps()
    rng = np.random.default_rng(8)
    frames = np.concatenate([fir_frames(rng, taps, 2000), rng.integers(-32768, 32768, (5000, N))])
    got, got_sat = usp_math.fir_model(frames, taps)
    want, want_sat = lfilter_reference(frames, taps)
    assert np.array_equal(got, want) and np.array_equal(got_sat, want_sat)


def test_fir_model_definition():
    """fir_model against a direct loop over the definition of section 11."""
    taps = usp_cases.fir_taps()
    rng = np.random.default_rng(5)
    for x in fir_frames(rng, taps, 50):
        y, sat = usp_math.fir_model(x, taps)
        want = []
        for n in range(N):
            acc = sum(taps[t] * int(x[n - t]) for t in range(16) if n - t >= 0)
            want.append(acc >> 15)
        clamp = [min(max(v, -32768), 32767) for v in want]
        assert list(y) == clamp
        assert sat == (clamp != want)


def test_fir_taps_are_the_design():
    assert usp_cases.fir_taps() == fir_design.design()
    with open(os.path.join(ROOT, "tests", "cases", "fir_taps.txt"), encoding="ascii") as handle:
        assert handle.read() == fir_design.render(fir_design.design())


# ------------------------------------------------------------------ static properties
@pytest.mark.parametrize("name", ["dct", "fir"])
def test_latency(name):
    engine = usp_iss.Engine(*program(name))
    res = engine.run_frame([0] * N)
    print("%s: L = %d (n_exec %d), target %d" % (name, res.L, res.n_exec, L_TARGET[name]))
    assert res.L == res.n_exec + 8
    assert res.L == engine.static_L()
    assert res.L <= L_TARGET[name]
    assert res.L == L_SPEC[name]


def test_region_sizes():
    """The DCT runs without rotation; the FIR rotates r0..r19 and keeps static registers."""
    assert program("dct")[3] == 0
    assert program("fir")[3] == 20


@pytest.mark.parametrize("name", ["dct", "fir"])
def test_bad_frame_gives_zero(name):
    """A bank marked bad reads as zero: the whole result is zero, without flags or errors."""
    engine = usp_iss.Engine(*program(name))
    rng = np.random.default_rng(3)
    for in_bad in (False, True, False, True):
        x = [int(v) for v in rng.integers(-32768, 32768, N)]
        res = engine.run_frame(x, in_bad=in_bad)
        assert not res.errors
        if in_bad:
            assert res.out == [0] * N and not res.sat


@pytest.mark.parametrize("name", ["dct", "fir"])
def test_validate_both_masks(name):
    words, _, _, rsz = program(name)
    assert tuple(usp_image.validate(words, usp_cases.trimmed_mask(), rsz)) == (0, 0)
    assert tuple(usp_image.validate(words, usp_cases.FULL_MASK, rsz)) == (0, 0)


def test_trimmed_mask_is_the_union():
    used = usp_image.links_used(program("dct")[0]) | usp_image.links_used(program("fir")[0])
    assert used == usp_cases.trimmed_mask()


def test_each_program_uses_a_strict_subset_of_the_union():
    dct = usp_image.links_used(program("dct")[0])
    fir = usp_image.links_used(program("fir")[0])
    union = usp_cases.trimmed_mask()
    print("links: DCT %#x, FIR %#x, union %#x (%d links)" % (
        dct, fir, union, bin(union).count("1")))
    for used in (dct, fir):
        assert used & ~union == 0 and used != union


def test_coefficient_files_are_generated():
    for name, coefs in gen_coef.tables().items():
        path = os.path.join(ROOT, "tests", "cases", name)
        with open(path, encoding="ascii") as handle:
            assert handle.read() == gen_coef.render(name, coefs), "%s edited by hand" % name
        assert usp_image.read_coef(path) == coefs


def test_coefficient_layout():
    """DCT: MAC0 address 32j + n is row 2j, MAC1 row 2j+1; FIR: the 16 taps in each MAC."""
    dct0, dct1 = program("dct")[1:3]
    mat = usp_math.dct_coef_matrix()
    assert dct0[32 * 5 + 7] == mat[10][7] and dct1[32 * 5 + 7] == mat[11][7]
    fir0, fir1 = program("fir")[1:3]
    taps = usp_cases.fir_taps()
    assert fir0 == taps and fir1 == taps  # address t = h[t] in both MACs


# ------------------------------------------------------------------ case generator
@pytest.mark.parametrize("case", list(usp_cases.CASES))
def test_cases_generate(case, tmp_path):
    info = usp_cases.generate(case, str(tmp_path))
    lines = {}
    for name in ("image.hex", "frames.hex", "expect.hex", "flags.hex", "case.txt"):
        with open(tmp_path / name, encoding="ascii") as handle:
            lines[name] = handle.read().split("\n")[:-1]
    pairs = info["channels"] * info["frames"]
    assert len(lines["frames.hex"]) == 16 * pairs
    assert len(lines["expect.hex"]) == 16 * pairs
    assert len(lines["flags.hex"]) == pairs
    keys = [line.split()[0] for line in lines["case.txt"]]
    assert keys == [
        "program",
        "channels",
        "frames",
        "L",
        "err_code.trimmed",
        "err_index.trimmed",
        "err_code.full",
        "err_index.full",
    ]
    if case == "fir_main":
        assert info["sat_frames"] > 0
    if case in usp_cases.EXPECTED_ERRORS:
        names = usp_cases.EXPECTED_ERRORS[case]
        for mask, name in zip(("trimmed", "full"), names):
            assert info["err_code." + mask] == usp_cases.ERROR_CODES[name]
    if case == "bad_rot_last":
        n_instr = len(program("fir")[0])
        assert info["err_index.trimmed"] == info["err_index.full"] == n_instr - 1
        image = [int(v, 16) for v in lines["image.hex"]]
        assert image[1] >> 16 == 20 and image[2] == n_instr
    if case == "bad_rsz":
        assert int(lines["image.hex"][1], 16) >> 16 == 33
    if not case.startswith("bad_"):
        assert info["L"] == L_SPEC[info["program"]] and info["err_code.trimmed"] == 0
        # header word 1 carries the program's RSZ beside version 1
        rsz = program(info["program"])[3]
        assert int(lines["image.hex"][1], 16) == (rsz << 16) | 1
        # expect.hex decodes back to the model of frames.hex, frame by frame
        beats_in = [int(v, 16) for v in lines["frames.hex"]]
        beats_out = [int(v, 16) for v in lines["expect.hex"]]
        taps = usp_cases.fir_taps()
        for pair in range(pairs):
            x = decode(beats_in[16 * pair : 16 * pair + 16])
            y = decode(beats_out[16 * pair : 16 * pair + 16])
            if info["program"] == "dct":
                want, sat = usp_math.dct_model(x), False
            else:
                want, sat = usp_math.fir_model(x, taps)
            assert list(y) == list(want)
            assert int(lines["flags.hex"][pair], 16) == int(sat)


def decode(beats):
    samples = []
    for beat in beats:
        for half in (beat & 0xFFFF, beat >> 16):
            samples.append(half - 0x10000 if half & 0x8000 else half)
    return np.array(samples, dtype=np.int64)
