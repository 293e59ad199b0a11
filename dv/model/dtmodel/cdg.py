# ============================================================================
# cdg.py : CD bank generator model
# ============================================================================
import numpy as np

from .cdc import bitrev
from .fixed import sat

WAVELENGTH   = 1550e-9
LIGHT        = 299792458.0
SAMPLE_RATE  = 51.2e9
CORDIC_STEPS = 14
CORDIC_GAIN  = 1.6467602540
START_X      = 9949
WRITE_DELAY  = 21
MASK40       = (1 << 40) - 1


def k_turns(P):
    """K_P in turns per ps/nm and bin^2."""
    return WAVELENGTH ** 2 * 1e-3 * (SAMPLE_RATE / (4 * P)) ** 2 / (2 * LIGHT)


def k_integer(P):
    return int(round(k_turns(P) * 2 ** 40))


def angle_table():
    return [int(round(2 ** 18 * np.arctan(2.0 ** -i) / (2 * np.pi))) for i in range(CORDIC_STEPS)]


def coefficient(gain, f_squared):
    """One CORDIC lane: (H.I, H.Q) for fill gain G and f^2."""
    phase = ((gain * f_squared) & MASK40) >> 24
    t = (phase + (1 << 13)) & 0xFFFF
    quarter = t >> 14
    residual = (t & 0x3FFF) - (1 << 13)
    x, y = [(START_X, 0), (0, START_X), (-START_X, 0), (0, -START_X)][quarter]
    z = 4 * residual
    for i, step in enumerate(angle_table()):
        s = 1 if z >= 0 else -1
        x, y, z = x - s * (y >> i), y + s * (x >> i), z - s * step
    return int(sat((x + 8) >> 4, 12)), int(sat((y + 8) >> 4, 12))


def fill_gain(k, cd_value):
    """G = (-K * D) mod 2^40, so that the bank turns bin k by -K_P D f^2."""
    return (-k * int(cd_value)) & MASK40


def pack_coefficient(real, imag):
    return ((imag & 0xFFF) << 12) | (real & 0xFFF)


class Cdg:
    def __init__(self, P):
        self.P = P
        self.bits = int(np.log2(4 * P))
        self.k = k_integer(P)

    def bank_pairs(self, cd_value):
        """cdg_bank_data of every pair a for a signed dispersion value."""
        gain = fill_gain(self.k, cd_value)
        words = []
        for pair in range(2 * self.P):
            k0 = bitrev(2 * pair, self.bits)
            low = coefficient(gain, k0 * k0)
            high = coefficient(gain, (2 * self.P - k0) ** 2)
            words.append((pack_coefficient(*high) << 24) | pack_coefficient(*low))
        return words

    def natural_bank(self, cd_value):
        """Complex coefficients by natural bin, for the float comparison."""
        gain = fill_gain(self.k, cd_value)
        out = np.zeros(4 * self.P, dtype=complex)
        for k in range(4 * self.P):
            f = k if k < 2 * self.P else k - 4 * self.P
            real, imag = coefficient(gain, f * f)
            out[k] = real + 1j * imag
        return out

    def run(self, loads):
        """loads: (cycle, signed value). Returns writes [(cycle, addr, data)]
        and swap request cycles."""
        loads = sorted((int(c), int(v)) for c, v in loads)
        writes = []
        requests = []
        for index, (t0, value) in enumerate(loads):
            cutoff = loads[index + 1][0] if index + 1 < len(loads) else None
            for pair, data in enumerate(self.bank_pairs(value)):
                cycle = t0 + WRITE_DELAY + pair
                if cutoff is None or cycle <= cutoff:
                    writes.append((cycle, pair, data))
            request = t0 + WRITE_DELAY + 2 * self.P
            if cutoff is None or request <= cutoff:
                requests.append(request)
        return writes, requests
