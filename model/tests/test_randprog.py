"""Constrained-random program generator: legal programs pass the packer's validation and run
free of program errors in the simulator on every frame, store every output address, stay within
the executed-count bounds; one-field mutations give the predicted code at the mutated word."""

import os
import random

import pytest

import usp_image as im
import usp_isa as isa
import usp_randprog as rp

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TRIMMED = im.read_link_mask(os.path.join(ROOT, "rtl", "include", "trimmed", "usp_link_mask.vh"))
SEEDS = (7, 8, 9)


def frames_for(seed, count):
    return rp.random_frames(random.Random(seed), count)


@pytest.mark.parametrize("rotation", [False, True])
@pytest.mark.parametrize("flavour", ["trimmed", "full"])
@pytest.mark.parametrize("seed", SEEDS)
def test_legal_programs(flavour, seed, rotation):
    frames = frames_for(seed, 4)
    prog = rp.generate(seed, flavour, TRIMMED, n_frames=4, frames=frames, rotation=rotation)
    assert (prog.rsz != 0) == rotation
    # the abstract state of the generator agrees with the simulator at the first attempt
    assert prog.attempts == 1
    assert rp.validate(prog.words, prog.mask, prog.rsz) == (0, 0)
    if flavour == "trimmed":
        assert rp.validate(prog.words, isa.LINK_MASK_ALL, prog.rsz) == (0, 0)
        assert im.links_used(prog.words) & ~TRIMMED == 0
    assert rp.EXEC_MIN <= prog.n_exec <= rp.EXEC_MAX
    for result in rp.confirm(prog, frames):
        assert result.errors == []
        assert all(result.stored)
        assert result.L == prog.L


def test_generator_is_deterministic():
    first = rp.generate(11, "full", TRIMMED, n_frames=3, rotation=True)
    second = rp.generate(11, "full", TRIMMED, n_frames=3, rotation=True)
    assert first.words == second.words and first.coef0 == second.coef0


def test_confirm_catches_a_broken_program():
    """The simulator check is not a formality: a read moved one word ahead of its write
    (latency broken) is reported."""
    frames = frames_for(3, 2)
    prog = rp.generate(3, "full", TRIMMED, n_frames=2, frames=frames, rotation=False)
    broken = rp.RandProgram(prog.seed, prog.flavour, prog.mask, [dict(r) for r in prog.rows],
                            prog.coef0, prog.coef1, prog.rsz, prog.layout, 2)
    for row in broken.rows:
        if row["w2src"] == isa.WSRC_ALU:
            row["w2src"] = isa.WSRC_MAC0  # MAC0 has no landed result this early
            break
    broken.words = [im.encode(r) for r in broken.rows]
    with pytest.raises(RuntimeError):
        rp.confirm(broken, frames)


@pytest.mark.parametrize("rotation", [False, 13])
@pytest.mark.parametrize("err_class", rp.ERROR_CLASSES)
def test_mutations(err_class, rotation):
    frames = frames_for(5, 3)
    prog = rp.generate(5, "trimmed", TRIMMED, n_frames=3, frames=frames, rotation=rotation)
    assert prog.rsz == (rotation or 0)
    bad = rp.mutate(prog, err_class, TRIMMED, 5, frames)
    code = rp.ERR_BY_NAME[err_class]
    assert sum(a != b for a, b in zip(bad.words, prog.words)) == 1
    assert bad.words[bad.index] != prog.words[bad.index]
    diff = im.decode(bad.words[bad.index])
    base = im.decode(prog.words[bad.index])
    assert [k for k in diff if diff[k] != base[k]] == [bad.field]
    assert bad.expect["trimmed"] == (code, bad.index)
    if err_class == "LINK":
        assert bad.expect["full"] == (0, 0)
    else:
        assert bad.expect["full"] == (code, bad.index)


def test_rotation_is_exercised():
    """Steps and base wraps occur in rotating programs; the rotation statistics count them."""
    prog = rp.generate(41, "trimmed", TRIMMED, n_frames=2, rotation=32)
    assert prog.stats["rot_step"] > 0 and prog.stats["rot_wrap"] > 0
