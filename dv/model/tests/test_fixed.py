# =============================================================================
# test_fixed.py : self-tests of the fixed-point helpers
# =============================================================================

from fractions import Fraction
import math

import numpy as np

from ormoc import fixed


def test_round_shift_half_up():
    rng = np.random.default_rng(11)
    values = rng.integers(-1 << 40, 1 << 40, size=2000)
    for shift in (1, 2, 5, 13):
        expected = [math.floor(Fraction(int(v), 1 << shift) + Fraction(1, 2)) for v in values]
        assert np.array_equal(fixed.round_shift(values, shift), expected)
    assert [fixed.round_shift(v, 1) for v in (-3, -2, -1, 0, 1, 2, 3)] == [-1, -1, 0, 0, 1, 1, 2]
    assert fixed.round_shift(-5, 0) == -5


def test_round_shift_big_ints():
    value = -(3 << 80) - 1
    expected = math.floor(Fraction(value, 1 << 70) + Fraction(1, 2))
    assert fixed.round_shift(value, 70) == expected
    assert isinstance(fixed.round_shift(np.int64(7), 1), int)


def test_round_float():
    assert [fixed.round_float(v) for v in (0.5, -0.5, -1.5, 2.4999, -2.5001)] == [1, 0, -1, 2, -3]
    assert np.array_equal(fixed.round_float(np.array([0.5, -0.5, 1.49])), [1, 0, 1])


def test_saturate():
    assert fixed.saturate(200, 8) == 127
    assert fixed.saturate(-200, 8) == -128
    assert fixed.saturate(-5, 8, signed=False) == 0
    assert fixed.saturate(300, 8, signed=False) == 255
    values = np.arange(-300, 300)
    assert np.array_equal(fixed.saturate(values, 9), np.clip(values, -256, 255))
    assert fixed.saturate(np.array([1 << 40]), 12)[0] == 2047


def test_wrap_and_signed():
    assert fixed.wrap(-1, 8) == 255
    assert fixed.to_signed(128, 8) == -128
    assert fixed.to_signed(127, 8) == 127
    values = np.arange(-2048, 2048)
    assert np.array_equal(fixed.to_signed(fixed.wrap(values, 12), 12), values)
    assert np.array_equal(fixed.to_signed(values + 4096 * 3, 12), values)
    assert fixed.wrap(4095 + 5, 12) == 4


def test_round_sat_and_quantize():
    assert fixed.round_sat(1000, 2, 8) == 127
    assert fixed.round_sat(-1000, 2, 8) == -128
    assert fixed.round_sat(13, 2, 8) == 3
    assert fixed.quantize(0.75, 1, 8) == 2
    assert fixed.quantize(-0.75, 1, 8) == -1
    assert np.array_equal(fixed.quantize(np.array([3.0, -9.0]), 4, 8), [48, -128])


def test_rejects_float_arrays():
    try:
        fixed.round_shift(np.array([1.5]), 1)
    except TypeError:
        return
    raise AssertionError("float array accepted")
