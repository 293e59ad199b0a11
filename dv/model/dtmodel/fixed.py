# ============================================================================
# fixed.py : two's complement saturation
# ============================================================================
import numpy as np


def smin(width):
    return -(1 << (width - 1))


def smax(width):
    return (1 << (width - 1)) - 1


def sat(value, width):
    return np.minimum(np.maximum(np.asarray(value, dtype=np.int64), smin(width)), smax(width))
