# ============================================================================
# fixed.py : two's complement rounding, saturation and wrapping
# ============================================================================
import numpy as np


def smin(width):
    return -(1 << (width - 1))


def smax(width):
    return (1 << (width - 1)) - 1


def sat(value, width):
    return np.minimum(np.maximum(np.asarray(value, dtype=np.int64), smin(width)), smax(width))


def wrap(value, width):
    value = np.asarray(value, dtype=np.int64)
    mask = (1 << width) - 1
    value = value & mask
    return np.where(value >= (1 << (width - 1)), value - (1 << width), value)


def uwrap(value, width):
    return np.asarray(value, dtype=np.int64) & ((1 << width) - 1)


def round_shift(value, shift):
    """Round half up, then shift right arithmetically."""
    value = np.asarray(value, dtype=np.int64)
    if shift <= 0:
        return value << (-shift)
    return (value + (1 << (shift - 1))) >> shift


def round_sat(value, shift, width):
    return sat(round_shift(value, shift), width)


def trunc_shift(value, shift):
    return np.asarray(value, dtype=np.int64) >> shift


def cround_sat(real, imag, shift, width):
    return round_sat(real, shift, width), round_sat(imag, shift, width)
