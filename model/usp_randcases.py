"""Constrained-random top-level cases (specification section 12 case format), from the list of
fixed seeds in tb/top/rand_tests.txt.

Usage: python3 model/usp_randcases.py LIST OUTDIR [-j JOBS] [--only NAME ...]

Each list line is ``name kind seed rot mask...``: kind ``trimmed`` (links of the trimmed mask,
legal on both builds), ``full`` (every link, all-ones build only) or ``bad-<CLASS>`` (a
trimmed-links program with one field of one word changed into error class CLASS, with the
code and index the packer predicts for each build); rot ``on``, ``off`` or a number (rotating
register region drawn at random, RSZ 0, or that RSZ). Writes OUTDIR/<name>/ image.hex,
frames.hex, expect.hex, flags.hex, case.txt (with the program's figures) and run.args (the
test's plusargs: seed, tick count, random bus timing, bases and stride), and
OUTDIR/rand_summary.txt.
"""

import argparse
import multiprocessing
import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(HERE)
sys.path.insert(0, HERE)

import usp_cases  # noqa: E402
import usp_image  # noqa: E402
import usp_isa as isa  # noqa: E402
import usp_randprog as rp  # noqa: E402

TRIMMED_MASK_PATH = os.path.join(ROOT, "rtl", "include", "trimmed", "usp_link_mask.vh")
MASKS = ("trimmed", "full")
IMAGE_BYTES_MAX = 4 * (isa.HEADER_WORDS + isa.INSTR_WORDS * isa.IMEM_DEPTH + isa.COEF_DEPTH)
IN_BASE = 0x10000  # the bench's default frame base: the image must end below it


def parse_list(path):
    entries = []
    with open(path, encoding="utf-8") as handle:
        for line_no, raw in enumerate(handle, 1):
            tokens = raw.split("#", 1)[0].split()
            if not tokens:
                continue
            where = "%s:%d" % (path, line_no)
            if len(tokens) < 5:
                raise ValueError("%s: name kind seed rot mask... expected" % where)
            name, kind, seed, rot = tokens[:4]
            masks = tokens[4:]
            if kind not in ("trimmed", "full") and not (
                    kind.startswith("bad-") and kind[4:] in rp.ERROR_CLASSES):
                raise ValueError("%s: unknown kind %s" % (where, kind))
            if rot in ("on", "off"):
                rotation = rot == "on"
            elif rot.isdigit() and int(rot) <= isa.RSZ_MAX:
                rotation = int(rot)
            else:
                rotation = None
            if rotation is None or any(m not in MASKS for m in masks):
                raise ValueError("%s: rot on/off/RSZ and masks trimmed/full expected" % where)
            if kind == "full" and masks != ["full"]:
                raise ValueError("%s: an all-links program runs on the full build only" % where)
            entries.append({"name": name, "kind": kind, "seed": int(seed), "rot": rotation,
                            "masks": masks})
    names = [e["name"] for e in entries]
    if len(set(names)) != len(names):
        raise ValueError("%s: duplicate test name" % path)
    return entries


def case_shape(rng):
    """(channels, frames per channel): 4 to 10 frames in all."""
    channels = rp._weighted(rng, [(1, 3), (2, 2), (3, 1), (rng.randint(4, 7), 2), (8, 2)])
    total = rng.randint(max(4, channels), max(10, channels))
    return channels, max(1, total // channels)


def run_args(rng, seed, ticks, channels):
    """Plusargs: fixed worst-case bus (16 cycles to the first beat, up to 8 waits per beat),
    random ready probability, tick spacing, image base (4 KB crossings), stride."""
    prog_base = rng.randrange(0, IN_BASE - IMAGE_BYTES_MAX, 4)
    stride = rp._weighted(rng, [(0x40, 3), (0x80, 1), (0x400, 1), (0x1040, 1),
                                (0, 2 if channels == 1 else 0)])
    return ("+seed=%d +ticks=%d +lat_max=16 +wait_max=8 +ready_pct=%d +period_extra=%d "
            "+prog_base=%x +stride=%x" % (seed, ticks, rng.randint(25, 100),
                                          rng.choice((0, 3, 40, 200)), prog_base, stride))


def build_case(entry, outdir, trimmed_mask):
    """Writes one case; returns its summary line."""
    seed = entry["seed"]
    rng = random.Random(seed * 7919 + 17)
    channels, frames = case_shape(rng)
    ticks = channels * frames
    frames_by_n = rp.random_frames(random.Random(seed * 31 + 5), ticks)
    kind = entry["kind"]
    flavour = "full" if kind == "full" else "trimmed"
    rotation = entry["rot"]
    if rotation is True and kind == "bad-ROT":
        rotation = rng.choice((1, rng.randint(2, 31), 31))  # a region a step can overrun
    prog = rp.generate(seed, flavour, trimmed_mask, n_frames=ticks, rotation=rotation,
                       frames=frames_by_n)
    words = prog.words
    errors = {"trimmed": rp.validate(words, trimmed_mask, prog.rsz),
              "full": rp.validate(words, isa.LINK_MASK_ALL, prog.rsz)}
    detail = prog.describe()
    if kind.startswith("bad-"):
        bad = rp.mutate(prog, kind[4:], trimmed_mask, seed, frames_by_n)
        words = bad.words
        errors = bad.expect
        detail = "%s; %s" % (bad.describe(), detail)
    for mask in entry["masks"]:
        if kind in ("trimmed", "full") and errors[mask] != (0, 0):
            raise AssertionError("%s: legal program rejected on %s: %s" % (
                entry["name"], mask, errors[mask]))
    spectra = [[0] * isa.FRAME_LEN for _ in range(ticks)]
    flags = [False] * ticks
    latency = 0
    if any(errors[m][0] == 0 for m in MASKS):
        variant = rp.RandProgram(seed, flavour, prog.mask, prog.rows, prog.coef0, prog.coef1,
                                 prog.rsz, prog.layout, ticks)
        variant.words = words
        results = rp.confirm(variant, frames_by_n)
        spectra = [r.out for r in results]
        flags = [bool(r.sat) for r in results]
        latency = prog.L
    os.makedirs(outdir, exist_ok=True)
    usp_image.write_hex(usp_image.pack(words, prog.coef0, prog.coef1, prog.rsz),
                        os.path.join(outdir, "image.hex"))
    order = usp_cases.by_channel
    with open(os.path.join(outdir, "frames.hex"), "w", encoding="ascii") as handle:
        for x in order(frames_by_n, channels, frames):
            handle.write("\n".join(usp_cases.beat_lines(x)) + "\n")
    with open(os.path.join(outdir, "expect.hex"), "w", encoding="ascii") as handle:
        for y in order(spectra, channels, frames):
            handle.write("\n".join(usp_cases.beat_lines(y)) + "\n")
    with open(os.path.join(outdir, "flags.hex"), "w", encoding="ascii") as handle:
        for sat in order(flags, channels, frames):
            handle.write("%x\n" % int(sat))
    info = [
        ("program", "rand"),
        ("channels", channels),
        ("frames", frames),
        ("L", latency),
        ("err_code.trimmed", errors["trimmed"][0]),
        ("err_index.trimmed", errors["trimmed"][1]),
        ("err_code.full", errors["full"][0]),
        ("err_index.full", errors["full"][1]),
        ("ticks", ticks),
        ("kind", kind),
        ("seed", seed),
        ("flavour", flavour),
        ("layout", prog.layout),
        ("instructions", len(words)),
        ("n_exec", prog.n_exec),
        ("rsz", prog.rsz),
        ("sat_frames", sum(flags)),
    ]
    with open(os.path.join(outdir, "case.txt"), "w", encoding="ascii") as handle:
        for key, value in info:
            handle.write("%s %s\n" % (key, value))
    with open(os.path.join(outdir, "run.args"), "w", encoding="ascii") as handle:
        handle.write(run_args(rng, seed, ticks, channels) + "\n")
    return "%s: %s; %d x %d frames, %d saturating" % (entry["name"], detail, channels, frames,
                                                      sum(flags))


def _worker(job):
    entry, outdir, mask = job
    try:
        return True, build_case(entry, os.path.join(outdir, entry["name"]), mask)
    except (RuntimeError, AssertionError, ValueError) as exc:
        return False, "%s: %s" % (entry["name"], exc)


def main(argv=None):
    parser = argparse.ArgumentParser(description="random top-level cases")
    parser.add_argument("list")
    parser.add_argument("outdir")
    parser.add_argument("-j", "--jobs", type=int, default=1)
    parser.add_argument("--only", nargs="*")
    args = parser.parse_args(argv)
    entries = parse_list(args.list)
    if args.only:
        entries = [e for e in entries if e["name"] in args.only]
    mask = usp_image.read_link_mask(TRIMMED_MASK_PATH)
    jobs = [(e, args.outdir, mask) for e in entries]
    if args.jobs > 1:
        with multiprocessing.Pool(args.jobs) as pool:
            results = pool.map(_worker, jobs, chunksize=1)
    else:
        results = [_worker(job) for job in jobs]
    os.makedirs(args.outdir, exist_ok=True)
    lines = [text for _ok, text in results]
    with open(os.path.join(args.outdir, "rand_summary.txt"), "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")
    failed = [text for ok, text in results if not ok]
    for text in failed:
        print("rand case %s" % text, file=sys.stderr)
    print("rand cases: %d written, %d failed (trimmed mask 0x%09x)" % (
        len(results) - len(failed), len(failed), mask))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
