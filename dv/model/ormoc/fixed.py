# =============================================================================
# fixed.py : fixed-point rounding, saturation and wrap helpers
# =============================================================================
"""Integer helpers that follow the project's fixed-point rules.

Every function takes a Python int or an integer array and returns the same
kind.  Arrays are computed in int64, so values must stay below 2^62.
"""

import numpy as np


def _is_scalar(value):
    return isinstance(value, (int, np.integer))


def _as_int(value):
    if type(value) is int:
        return value
    if _is_scalar(value):
        return int(value)
    array = np.asarray(value)
    if array.dtype.kind not in "iub":
        raise TypeError(f"integer input expected, got {array.dtype}")
    return array.astype(np.int64)


# =============================================================================
# Rounding
# =============================================================================

def round_shift(value, shift):
    """floor(value / 2^shift + 1/2), round half up."""
    if shift < 0:
        raise ValueError("shift must not be negative")
    value = _as_int(value)
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def round_float(value):
    """floor(value + 1/2) of a float or float array, as int or int64."""
    if isinstance(value, (float, int, np.floating, np.integer)):
        return int(np.floor(value + 0.5))
    return np.floor(np.asarray(value, dtype=np.float64) + 0.5).astype(np.int64)


# =============================================================================
# Saturation and wrap
# =============================================================================

def limits(width, signed=True):
    """Smallest and largest value of a width-bit register."""
    if signed:
        return -(1 << (width - 1)), (1 << (width - 1)) - 1
    return 0, (1 << width) - 1


def saturate(value, width, signed=True):
    low, high = limits(width, signed)
    value = _as_int(value)
    if type(value) is int:
        return min(max(value, low), high)
    return np.clip(value, low, high)


def wrap(value, width):
    """Value modulo 2^width, as the unsigned register contents."""
    return _as_int(value) & ((1 << width) - 1)


def to_signed(value, width):
    """Read the low width bits as two's complement."""
    raw = wrap(value, width)
    half = 1 << (width - 1)
    if _is_scalar(raw):
        return raw - (1 << width) if raw >= half else raw
    return np.where(raw >= half, raw - (1 << width), raw)


def round_sat(value, shift, width, signed=True):
    """Round by shift bits, then saturate to width bits."""
    return saturate(round_shift(value, shift), width, signed)


def quantize(value, frac_bits, width, signed=True):
    """Real value to a register of width bits with frac_bits fraction bits."""
    scaled = np.asarray(value, dtype=np.float64) * 2.0 ** frac_bits
    if scaled.ndim == 0:
        scaled = float(scaled)
    return saturate(round_float(scaled), width, signed)
