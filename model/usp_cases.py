"""Top-level test-case generator (specification section 12, Programs and files).

Usage: python3 model/usp_cases.py CASE OUTDIR   (CASE "all" writes every case to OUTDIR/<case>)

Writes OUTDIR/image.hex, frames.hex, expect.hex, flags.hex and case.txt. Frames are processed
in the engine's round-robin order (frame number n is channel n mod C, frame n div C); the
expected spectra come from the instruction-set simulator run in that order on one engine and
are asserted equal to the integer models of model/usp_math.py. case.txt also carries the
expected load result (error code and index) under the trimmed and the all-ones link mask. A
case of RELOADS (several programs loaded one after another) writes one such set per load, load
k >= 1 in OUTDIR/load<k>.
"""

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(HERE)
sys.path.insert(0, HERE)

import usp_image  # noqa: E402
import usp_isa  # noqa: E402
import usp_iss  # noqa: E402
import usp_math  # noqa: E402

CASES_DIR = os.path.join(ROOT, "tests", "cases")
TRIMMED_MASK_PATH = os.path.join(ROOT, "rtl", "include", "trimmed", "usp_link_mask.vh")
FULL_MASK = usp_isa.LINK_MASK_ALL
BAD_MAGIC = usp_isa.IMAGE_MAGIC ^ 0x07  # "USPD": the magic with its last letter changed
Q15_MIN = -32768
Q15_MAX = 32767
N = usp_math.FRAME_LEN


# ------------------------------------------------------------------ programs
def program_paths(name):
    """Returns (table, MAC0 coefficients, MAC1 coefficients) paths of program "dct" or "fir"."""
    return (
        os.path.join(CASES_DIR, name + ".prog"),
        os.path.join(CASES_DIR, name + "_coef_mac0.txt"),
        os.path.join(CASES_DIR, name + "_coef_mac1.txt"),
    )


def load_program(name):
    """Returns (160-bit instruction words, MAC0 coefficients, MAC1 coefficients, RSZ)."""
    table, coef0_path, coef1_path = program_paths(name)
    rows, rsz = usp_image.read_program(table)
    words = [usp_image.encode(fields) for fields in rows]
    return words, usp_image.read_coef(coef0_path), usp_image.read_coef(coef1_path), rsz


def fir_taps():
    return usp_math.read_taps(os.path.join(CASES_DIR, "fir_taps.txt"))


def trimmed_mask():
    return usp_image.read_link_mask(TRIMMED_MASK_PATH)


def set_field(word, lsb, width, value):
    """Returns the 160-bit word with field [lsb +: width] replaced by value."""
    mask = ((1 << width) - 1) << lsb
    return (word & ~mask) | ((value << lsb) & mask)


def set_named(word, name, value):
    """Returns the word with the named field (a .prog column name) set to value."""
    lsb, width = usp_isa.FIELDS[name]
    return set_field(word, lsb, width, value)


# ------------------------------------------------------------------ frame recipes
def _clip16(values):
    return np.clip(np.round(np.asarray(values, dtype=np.float64)), Q15_MIN, Q15_MAX).astype(
        np.int64
    )


def frame_tone(rng):
    """A DCT basis-like tone at a random bin, random amplitude and phase, with a little noise."""
    n = np.arange(N)
    k = rng.integers(0, N)
    amp = rng.uniform(2000.0, 32000.0)
    phase = rng.uniform(0.0, 2.0 * np.pi) if rng.integers(0, 2) else 0.0
    tone = amp * np.cos(np.pi * k * (2 * n + 1) / 64.0 + phase)
    return _clip16(tone + rng.normal(0.0, 30.0, N))


def frame_bearing(rng):
    """Bearing-fault-like impulse train: decaying resonance bursts at a defect period."""
    n = np.arange(N)
    period = rng.integers(5, 12)
    start = rng.integers(0, period)
    omega = rng.uniform(0.8, 2.6)
    decay = rng.uniform(0.25, 0.7)
    amp = rng.uniform(8000.0, 30000.0)
    out = np.zeros(N)
    for hit in range(start, N, period):
        lag = n - hit
        live = lag >= 0
        out[live] += amp * np.exp(-decay * lag[live]) * np.sin(omega * lag[live] + 0.3)
    return _clip16(out + rng.normal(0.0, 400.0, N))


def frame_noise(rng):
    return rng.integers(Q15_MIN, Q15_MAX + 1, N).astype(np.int64)


def frame_square(rng):
    """Full-scale square wave (-32768 / +32767) with a random half period and offset."""
    half = rng.integers(1, 9)
    offset = rng.integers(0, 2 * half)
    phase = ((np.arange(N) + offset) // half) % 2
    return np.where(phase == 0, Q15_MAX, Q15_MIN).astype(np.int64)


def frame_const(value):
    return np.full(N, value, dtype=np.int64)


def frame_fir_saturating(rng, taps):
    """x[n0 - t] = s * sign(h[t]) for t = 0..15 drives |y[n0]| to sum|h| > 2^15: clamps."""
    x = frame_noise(rng) // 4
    n0 = int(rng.integers(15, N))
    high = bool(rng.integers(0, 2))
    for t, tap in enumerate(taps):
        positive = (tap >= 0) == high
        x[n0 - t] = Q15_MAX if positive else Q15_MIN
    return x


def frame_fir_step(rng):
    """A full-scale step at a random position (exercises the x[m < 0] = 0 start-up)."""
    x = np.zeros(N, dtype=np.int64)
    x[int(rng.integers(0, N)) :] = Q15_MAX if rng.integers(0, 2) else Q15_MIN
    return x


def frames_dct_main(rng, channels, frames):
    """Mix of tones, impulse trains, noise and square waves; one all -32768 and one all
    +32767 frame."""
    makers = [frame_tone, frame_bearing, frame_noise, frame_square]
    out = [makers[n % len(makers)](rng) for n in range(channels * frames)]
    out[5] = frame_const(Q15_MIN)
    out[18] = frame_const(Q15_MAX)
    return out


def frames_dct_mixed(rng, channels, frames):
    makers = [frame_bearing, frame_tone, frame_square, frame_noise]
    return [makers[n % len(makers)](rng) for n in range(channels * frames)]


def frames_minus1(rng, channels, frames):
    del rng
    return [frame_const(Q15_MIN) for _ in range(channels * frames)]


def frames_fir_main(rng, channels, frames):
    out = frames_fir_mixed(rng, channels, frames)
    out[7] = frame_const(Q15_MIN)
    out[14] = frame_const(Q15_MAX)
    return out


def frames_fir_mixed(rng, channels, frames):
    """The FIR recipes in turn, a saturating frame first: short runs see every kind."""
    taps = fir_taps()
    makers = [
        lambda r: frame_fir_saturating(r, taps),
        frame_noise,
        frame_tone,
        frame_fir_step,
        frame_square,
        frame_bearing,
    ]
    return [makers[n % len(makers)](rng) for n in range(channels * frames)]


def frames_zero(rng, channels, frames):
    del rng
    return [frame_const(0) for _ in range(channels * frames)]


# ------------------------------------------------------------------ bad images
# An instruction corruption takes (words, RSZ) and returns (words, index of the bad word); a
# header corruption takes the four header words and returns them changed.
def corrupt_link_last(words, rsz):
    """Adds MAC0.B <- read port 0 (absent in the trimmed mask) to the END word."""
    del rsz
    out = list(words)
    out[-1] = set_named(out[-1], "m0b", usp_isa.SEL_PORT0)
    return out, len(out) - 1


def corrupt_reg(words, rsz):
    """Read port 2 names register code 40 in a middle word."""
    del rsz
    out = list(words)
    index = len(out) // 2
    out[index] = set_named(out[index], "ra2", 40)
    return out, index


def corrupt_unit(words, rsz):
    """Write port 1 source code 5 (out of range) in a middle word."""
    del rsz
    out = list(words)
    index = len(out) // 2 + 1
    out[index] = set_named(out[index], "w1src", 5)
    return out, index


def corrupt_end(words, rsz):
    """The last word loses its END (seq.op back to NOP)."""
    del rsz
    out = list(words)
    out[-1] = set_named(out[-1], "seq", usp_isa.SEQ_NOP)
    return out, len(out) - 1


def corrupt_rot_last(words, rsz):
    """The END word steps the base by RSZ, one more than the largest legal step."""
    if rsz == 0:
        raise ValueError("the step = RSZ corruption needs a rotating program")
    out = list(words)
    out[-1] = set_named(out[-1], "rstep", rsz)
    return out, len(out) - 1


def header_bad_magic(header):
    return [BAD_MAGIC] + list(header[1:])


def header_rsz_over(header):
    """RSZ one over its maximum of 32 in header word 1."""
    out = list(header)
    out[usp_isa.HDR_VERSION] = usp_image.header_word1(usp_isa.RSZ_MAX + 1)
    return out


# name: program, channels, frames, seed, frame recipe, instruction corruption, header corruption
CASES = {
    "dct_main": ("dct", 8, 10, 11, frames_dct_main, None, None),
    "dct_minus1": ("dct", 2, 3, 12, frames_minus1, None, None),
    "dct_one_ch": ("dct", 1, 6, 13, frames_dct_mixed, None, None),
    "fir_main": ("fir", 8, 6, 14, frames_fir_main, None, None),
    "bad_link_last": ("dct", 1, 2, 15, frames_dct_mixed, corrupt_link_last, None),
    "bad_reg": ("dct", 1, 1, 16, frames_zero, corrupt_reg, None),
    "bad_unit": ("dct", 1, 1, 17, frames_zero, corrupt_unit, None),
    "bad_header": ("dct", 1, 1, 18, frames_zero, None, header_bad_magic),
    "bad_end": ("dct", 1, 1, 19, frames_zero, corrupt_end, None),
    "bad_rot_last": ("fir", 1, 1, 20, frames_zero, corrupt_rot_last, None),
    "bad_rsz": ("fir", 1, 1, 21, frames_zero, None, header_rsz_over),
}

# Several loads in one simulation (specification section 9: every enable rise loads the image
# at cfg_prog_base again, and L belongs to the program loaded). Load 0 is written to OUTDIR,
# load k to OUTDIR/load<k>, each a complete case of one program; OUTDIR/case.txt also gives the
# number of loads. Rows as in CASES, without corruptions.
RELOADS = {
    "dct_fir": (
        ("dct", 2, 3, 22, frames_dct_mixed),
        ("fir", 3, 3, 23, frames_fir_mixed),
    ),
}

# Expected load result per mask (trimmed, full), by error name; the index is checked against the
# corrupted word.
EXPECTED_ERRORS = {
    "bad_link_last": ("LINK", "NONE"),
    "bad_reg": ("REG", "REG"),
    "bad_unit": ("UNIT", "UNIT"),
    "bad_header": ("HEADER", "HEADER"),
    "bad_end": ("END", "END"),
    "bad_rot_last": ("ROT", "ROT"),
    "bad_rsz": ("HEADER", "HEADER"),
}
ERROR_CODES = {name: code for code, name in usp_isa.ERR_NAMES.items()}


# ------------------------------------------------------------------ expected results
def model_frame(program, x):
    """Returns (spectrum, saturated) from the integer model of the program."""
    if program == "dct":
        return usp_math.dct_model(x), False
    return usp_math.fir_model(x, fir_taps())


def run_frames(words, coef0, coef1, rsz, program, frames_by_n):
    """Runs the ISS over the frames in global order; returns (spectra, sat flags, L)."""
    engine = usp_iss.Engine(words, coef0, coef1, rsz)
    spectra, flags, latency = [], [], None
    for n, x in enumerate(frames_by_n):
        result = engine.run_frame([int(v) for v in x])
        if result.errors:
            raise AssertionError("frame %d: ISS program errors: %s" % (n, result.errors))
        if any(v is None for v in result.out):
            raise AssertionError("frame %d: outputs not written: %s" % (n, result.out))
        got = np.array([int(v) for v in result.out], dtype=np.int64)
        got = ((got + 0x8000) & 0xFFFF) - 0x8000
        want, want_sat = model_frame(program, x)
        if not np.array_equal(got, want):
            raise AssertionError("frame %d: ISS %s != model %s" % (n, got, want))
        if bool(result.sat) != bool(want_sat):
            raise AssertionError("frame %d: ISS sat %s != model %s" % (n, result.sat, want_sat))
        if latency is not None and result.L != latency:
            raise AssertionError("frame %d: L %d is not static (%d)" % (n, result.L, latency))
        latency = result.L
        spectra.append(got)
        flags.append(bool(want_sat))
    return spectra, flags, latency


def beat_lines(samples):
    """16 beat words of one frame: beat i = (sample 2i+1 << 16) | sample 2i."""
    vals = [int(v) & 0xFFFF for v in samples]
    return ["%08x" % ((vals[2 * i + 1] << 16) | vals[2 * i]) for i in range(N // 2)]


def by_channel(items, channels, frames):
    """Reorders global-order items (n = f*C + c) to file order (c*F + f)."""
    return [items[f * channels + c] for c in range(channels) for f in range(frames)]


def generate(case, outdir):
    """Writes one case into outdir; returns a dict of its case.txt values (of load 0 for a
    case of RELOADS, with "loads" and the list of every load's values under "load_info")."""
    if case in RELOADS:
        return generate_reloads(case, outdir)
    return generate_one(case, CASES[case], outdir)


def generate_reloads(case, outdir):
    """Writes each load of a RELOADS case (load 0 in outdir, load k in outdir/load<k>)."""
    loads = RELOADS[case]
    infos = []
    for k, row in enumerate(loads):
        subdir = outdir if k == 0 else os.path.join(outdir, "load%d" % k)
        infos.append(generate_one("%s/load%d" % (case, k), tuple(row) + (None, None), subdir))
    if len(set(info["L"] for info in infos)) < 2:
        raise AssertionError("%s: the loads do not differ in L" % case)
    with open(os.path.join(outdir, "case.txt"), "a", encoding="ascii") as handle:
        handle.write("loads %d\n" % len(loads))
    info = dict(infos[0])
    info["loads"] = len(loads)
    info["load_info"] = infos
    return info


def generate_one(case, row, outdir):
    """Writes the case of one CASES row into outdir; returns a dict of its case.txt values."""
    program, channels, frames, seed, recipe, corrupt, corrupt_header = row
    words, coef0, coef1, rsz = load_program(program)
    bad_index = 0
    if corrupt is not None:
        words, bad_index = corrupt(words, rsz)
    image = usp_image.pack(words, coef0, coef1, rsz)
    if corrupt_header is not None:
        header = corrupt_header(image[: usp_isa.HEADER_WORDS])
        image = header + image[usp_isa.HEADER_WORDS :]
        code = usp_image.check_header_words(header)
        errors = {"trimmed": (code, 0), "full": (code, 0)}
    else:
        errors = {
            "trimmed": tuple(usp_image.validate(words, trimmed_mask(), rsz)),
            "full": tuple(usp_image.validate(words, FULL_MASK, rsz)),
        }
    if case in EXPECTED_ERRORS:
        for mask, name in zip(("trimmed", "full"), EXPECTED_ERRORS[case]):
            index = bad_index if name not in ("NONE", "HEADER") else 0
            if errors[mask] != (ERROR_CODES[name], index):
                raise AssertionError(
                    "%s: %s mask gives %s, expected %s at %d"
                    % (case, mask, errors[mask], name, index)
                )
    elif errors["trimmed"] != (0, 0) or errors["full"] != (0, 0):
        raise AssertionError("%s: good image rejected: %s" % (case, errors))

    rng = np.random.default_rng(seed)
    frames_by_n = recipe(rng, channels, frames)
    loads = errors["trimmed"][0] == 0 or errors["full"][0] == 0
    if loads:
        spectra, flags, latency = run_frames(words, coef0, coef1, rsz, program, frames_by_n)
    else:
        spectra = [np.zeros(N, dtype=np.int64) for _ in frames_by_n]
        flags = [False for _ in frames_by_n]
        latency = 0

    os.makedirs(outdir, exist_ok=True)
    usp_image.write_hex(image, os.path.join(outdir, "image.hex"))
    with open(os.path.join(outdir, "frames.hex"), "w", encoding="ascii") as handle:
        for x in by_channel(frames_by_n, channels, frames):
            handle.write("\n".join(beat_lines(x)) + "\n")
    with open(os.path.join(outdir, "expect.hex"), "w", encoding="ascii") as handle:
        for y in by_channel(spectra, channels, frames):
            handle.write("\n".join(beat_lines(y)) + "\n")
    with open(os.path.join(outdir, "flags.hex"), "w", encoding="ascii") as handle:
        for sat in by_channel(flags, channels, frames):
            handle.write("%x\n" % int(sat))
    info = {
        "program": program,
        "channels": channels,
        "frames": frames,
        "L": latency,
        "err_code.trimmed": errors["trimmed"][0],
        "err_index.trimmed": errors["trimmed"][1],
        "err_code.full": errors["full"][0],
        "err_index.full": errors["full"][1],
    }
    with open(os.path.join(outdir, "case.txt"), "w", encoding="ascii") as handle:
        for key, value in info.items():
            handle.write("%s %s\n" % (key, value))
    info["sat_frames"] = sum(flags)
    return info


def main(argv):
    names = list(CASES) + list(RELOADS)
    if len(argv) != 3 or (argv[1] not in names and argv[1] != "all"):
        sys.stderr.write("usage: %s CASE|all OUTDIR\ncases: %s\n" % (argv[0], " ".join(names)))
        return 2
    if argv[1] == "all":
        for case in names:
            generate(case, os.path.join(argv[2], case))
    else:
        generate(argv[1], argv[2])
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
