"""Data filter, comparator and supervision model against independent computations: scipy's
lfilter with the boxcar kernel raised to the order, decimated; a direct window sum; the
hardware arithmetic (integrators and combs modulo 2^33 or 2^16 with the fix-up of section 5.2);
the full-scale rails, offset, shift and saturation written out by hand."""

import itertools

import numpy as np
import pytest
from scipy import signal

import sdf_mod2 as mod2
import sdf_model as model

RATIOS = [4, 5, 16, 63, 64, 255, 256]
ORDERS = [1, 2, 3, 4]


def stream(kind, length, seed=1):
    rng = np.random.default_rng(seed)
    if kind == "ones":
        return np.ones(length, dtype=np.uint8)
    if kind == "zeros":
        return np.zeros(length, dtype=np.uint8)
    if kind == "random":
        return rng.integers(0, 2, length).astype(np.uint8)
    if kind == "sine":
        return mod2.modulate(mod2.sine(length, 0.9, 0.7 / length * 3, noise=0.05, rng=rng))
    raise ValueError(kind)


def scipy_raw(bits, order, ratio):
    """Independent check of section 5.1: lfilter with h_N, decimated at k_m = (m+1)R-1."""
    box = np.ones(ratio)
    taps = box
    for _ in range(order - 1):
        taps = np.convolve(taps, box)
    values = 2.0 * np.asarray(bits, dtype=np.float64) - 1.0
    out = signal.lfilter(taps, [1.0], values)[ratio - 1 :: ratio]
    count = len(bits) // ratio
    return np.rint(out[:count]).astype(np.int64)


def window_raw(bits, order, ratio, m):
    """raw[m] by the window sum of section 5.1, Python integers."""
    taps = model.kernel(order, ratio)
    last = (m + 1) * ratio - 1
    values = model.pm1(bits)
    return sum(int(taps[j]) * int(values[last - j]) for j in range(len(taps)) if last - j >= 0)


@pytest.mark.parametrize("order", ORDERS)
@pytest.mark.parametrize("ratio", RATIOS)
@pytest.mark.parametrize("kind", ["ones", "zeros", "random", "sine"])
def test_raw_matches_scipy(order, ratio, kind):
    length = max(12 * ratio, order * ratio + 40)
    bits = stream(kind, length, seed=order * 1000 + ratio)
    raw = model.decimated_raw(model.pm1(bits), order, ratio)
    ref = scipy_raw(bits, order, ratio)
    assert len(raw) == len(ref) == length // ratio
    assert np.array_equal(raw, ref)
    for m in (0, order - 1, len(raw) - 1):
        assert raw[m] == window_raw(bits, order, ratio, m)
    assert np.max(np.abs(raw)) <= ratio**order


@pytest.mark.parametrize("order", ORDERS)
@pytest.mark.parametrize("ratio", [4, 256])
def test_kernel(order, ratio):
    taps = model.kernel(order, ratio)
    assert len(taps) == order * (ratio - 1) + 1
    assert taps.sum() == ratio**order
    assert np.array_equal(taps, taps[::-1])


@pytest.mark.parametrize("order", ORDERS)
@pytest.mark.parametrize("ratio", [4, 7, 64, 256])
@pytest.mark.parametrize("kind", ["ones", "zeros", "random", "sine"])
def test_hardware_arithmetic_equals_convolution(order, ratio, kind):
    """33-bit modular integrators and combs with the fix-up give raw exactly (section 5.2)."""
    length = (order + 4) * ratio
    bits = stream(kind, length, seed=ratio + order)
    hw = model.cic_modular(bits, order, ratio, 33)
    assert np.array_equal(hw, model.decimated_raw(model.pm1(bits), order, ratio))


def test_plus_two_to_the_32():
    """All 1,021 bits +1 at N = 4, R = 256: raw = +2^32, which 33 bits read as -2^32; the newest
    bit tells it from the all -1 window (section 5.2)."""
    ones = np.ones(256 * 6, dtype=np.uint8)
    zeros = np.zeros(256 * 6, dtype=np.uint8)
    raw_p = model.decimated_raw(model.pm1(ones), 4, 256)
    raw_n = model.decimated_raw(model.pm1(zeros), 4, 256)
    assert raw_p[3] == 2**32 and raw_n[3] == -(2**32)
    assert np.array_equal(model.cic_modular(ones, 4, 256, 33), raw_p)
    assert np.array_equal(model.cic_modular(zeros, 4, 256, 33), raw_n)
    # the comb result without the fix-up is -2^32 for both
    mask = (1 << 33) - 1
    assert model.to_signed(2**32 & mask, 33) == -(2**32)
    # post-processing: full scale with shift 17 saturates, shift 18 gives 2^14 .. 2^15 - 1
    out = model.data_filter(ones, 4, 256, 0, 17)
    assert out[0][:4] == (3, 32767, True, True)
    out = model.data_filter(ones, 4, 256, 0, 18)
    assert out[0][:4] == (3, 16384, False, True)
    out = model.data_filter(zeros, 4, 256, 0, 17)
    assert out[0][:4] == (3, -32768, False, True)
    out = model.data_filter(ones, 4, 256, -(2**31), 31)
    # (2^32 + 2^31) >> 31 = 3, exact in 35 bits
    assert out[0][1] == 3
    out = model.data_filter(zeros, 4, 256, 2**31 - 1, 0)
    assert out[0][1:3] == (-32768, True)


def test_first_output_and_suppression():
    """Outputs m < N - 1 are not emitted; m = N - 1 carries FIRST; its window starts at bit 0."""
    bits = stream("random", 4 * 64 + 10)
    for order in ORDERS:
        out = model.data_filter(bits, order, 64, 0, 0)
        assert out[0][0] == order - 1 and out[0][3]
        assert all(not item[3] for item in out[1:])
        assert out[0][4] == order * 64 - 1
        # the first emitted window starts at bit N - 1; the one before reaches below bit 0
        assert (out[0][0] + 1) * 64 - order * 63 - 1 == order - 1
        assert out[0][0] * 64 - order * 63 - 1 < 0


@pytest.mark.parametrize("shift", [0, 1, 3, 17, 31])
@pytest.mark.parametrize("offset", [0, 1, -1, 12345, -(2**31), 2**31 - 1])
def test_offset_shift_saturation(shift, offset):
    raws = np.array([-(2**32), -(2**32) + 1, -65536, -32769, -1, 0, 1, 32767, 65535, 2**32], dtype=np.int64)
    data, sat = model.post_process(raws, offset, shift)
    for raw, value, flag in zip(raws, data, sat):
        exact = (int(raw) - offset) // (1 << shift)  # floor
        clamped = min(max(exact, -32768), 32767)
        assert value == clamped
        assert flag == (clamped != exact)


def test_offset_shift_example():
    """Reset settings: sinc3, R = 64, shift 3 maps full scale 2^18 to 2^15 (saturating)."""
    ones = np.ones(64 * 5, dtype=np.uint8)
    out = model.data_filter(ones, 3, 64, 0, 3)
    assert out[0][1:3] == (32767, True)
    out = model.data_filter(np.zeros(64 * 5, dtype=np.uint8), 3, 64, 0, 3)
    assert out[0][1:3] == (-32768, False)


# ------------------------------------------------------------------ comparator
@pytest.mark.parametrize("order", [1, 2, 3])
@pytest.mark.parametrize("ratio", [1, 2, 16, 31, 32])
@pytest.mark.parametrize("kind", ["ones", "zeros", "random", "sine"])
def test_comparator_arithmetic(order, ratio, kind):
    """16-bit modular filter with the fix-up at 2^15 equals the convolution; |v| <= 32768."""
    bits = stream(kind, (order + 5) * ratio + 3, seed=ratio)
    values = model.decimated_raw(model.pm1(bits), order, ratio)
    assert np.array_equal(model.cic_modular(bits, order, ratio, 16), values)
    assert np.array_equal(values, scipy_raw(bits, order, ratio))
    if kind == "ones" and order == 3 and ratio == 32:
        assert values[2] == 32768


def test_comparator_ratio_one_is_the_bit():
    bits = stream("random", 50)
    out = model.comparator(bits, 1, 1, 1, -1, 0)
    assert [v for _, v, _, _, _ in out] == list(model.pm1(bits))


def test_hysteresis_rules():
    # HI sets at v >= THR_HI, clears at v < THR_HI - HYST; LO sets at v <= THR_LO, clears at
    # v > THR_LO + HYST
    values = [0, 99, 100, 95, 90, 89, 100, -50, -51, -40, -39, -60, 200]
    flags = model.hysteresis(values, 100, -50, 10)
    hi = [f[0] for f in flags]
    lo = [f[1] for f in flags]
    assert hi == [False, False, True, True, True, False, True, False, False, False, False, False, True]
    assert lo == [False, False, False, False, False, False, False, True, True, True, False, True, False]
    assert model.hysteresis([-50, -41, -40], 100, -50, 10)[2] == (False, True)
    # no hysteresis: clears as soon as below; thresholds at the 16-bit limits never trip for
    # |v| < 32768, 18-bit arithmetic lets THR_HI - HYST go below -32768
    flags = model.hysteresis([32767, 32768, 32767], 32767, -32768, 0)
    assert [f[0] for f in flags] == [True, True, True]
    flags = model.hysteresis([-32768, 0, -32768], 32767, -32768, 65535)
    assert [f[1] for f in flags] == [True, True, True]
    flags = model.hysteresis([32767, -32768], -32768, 32767, 65535)
    assert flags == [(True, True), (True, True)]


def test_comparator_start_and_suppression():
    bits = stream("ones", 40)
    out = model.comparator(bits, 3, 4, 60, -60, 0)
    assert out[0][0] == 2 and out[0][1] == 64 and out[0][2] and out[0][4] == 11


# ------------------------------------------------------------------ supervision
def test_stuck_runs():
    bits = [1, 1, 1, 0, 0, 0, 0, 1] + [1] * 300
    assert model.stuck_runs(bits, 3) == [False, False, True, False, False, True, True, False] + [
        n >= 1 for n in range(300)
    ]
    assert not any(model.stuck_runs(bits, 0))
    # the run saturates at 255: STUCK_N 255 trips, a run of 300 stays tripped
    flags = model.stuck_runs([0] * 300, 255)
    assert flags.index(True) == 254 and all(flags[254:])


def test_field_decoding():
    assert model.df_fields(0x00033F03) == (3, 64, 3)
    assert model.df_fields(0x001FFF04) == (4, 256, 31)
    assert model.cmp_fields(0x00000F03, 0x7FFF8000) == (3, 16, 0, 32767, -32768)
    assert model.cmp_fields(0xFFFF1F01, 0x00010002) == (1, 32, 65535, 1, 2)


# ------------------------------------------------------------------ modulator
def test_modulator_tracks_its_input():
    """The decimated bitstream follows the sine within 2 % of full scale (sinc3, R = 64)."""
    length = 64 * 400
    wave = mod2.sine(length, 0.8, 1.0 / 6000)
    bits = mod2.modulate(wave)
    raw = model.decimated_raw(model.pm1(bits), 3, 64) / 64.0**3
    delay = 3 * 63 / 2.0 + 2
    idx = np.arange(3, len(raw))
    ref = np.interp(idx * 64 + 63 - delay, np.arange(length), wave)
    assert np.max(np.abs(raw[3:] - ref)) < 0.02


@pytest.mark.parametrize("level", [-0.9, -0.5, 0.0, 0.3, 0.9])
def test_modulator_dc(level):
    bits = mod2.modulate(np.full(20000, level))
    assert abs(model.pm1(bits).mean() - level) < 0.002


def test_all_settings_corner_grid():
    """Every order 1..4 with ratio 4 and 256 on the rails: |raw| = R^N from output N - 1 on."""
    for order, ratio in itertools.product(ORDERS, [4, 256]):
        length = (order + 2) * ratio
        for kind, sign in (("ones", 1), ("zeros", -1)):
            raw = model.decimated_raw(model.pm1(stream(kind, length)), order, ratio)
            assert all(r == sign * ratio**order for r in raw[order - 1 :])
            assert all(abs(r) < ratio**order for r in raw[: order - 1])
