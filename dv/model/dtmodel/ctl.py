# ============================================================================
# ctl.py : dt_ctl monitor values
# ============================================================================
import math

import numpy as np

SNR_OCTAVE_DB = 771
SNR_16QAM     = 654
FIELD_MAX     = 65535
FREQ_BLOCK    = 1024


def log2_approx(value):
    """L(v) = 256 e + f, with e the leading-one position and f the next eight bits."""
    value = int(value)
    if value <= 0:
        return 0
    exponent = value.bit_length() - 1
    return 256 * exponent + (((value << 8) >> exponent) & 0xFF)


def snr_field(amplitude, noise, mod16):
    """SNR monitor of one polarization in 1/256 dB from dt_dmap's a and N."""
    if amplitude == 0 or noise == 0:
        return 0
    signal = 2 * amplitude * amplitude
    decibels = ((log2_approx(signal) - log2_approx(noise)) * SNR_OCTAVE_DB) >> 8
    return min(max(decibels - SNR_16QAM * int(mod16), 0), FIELD_MAX)


def cd_channel(cd_applied, conj):
    """CD_CHANNEL: the applied dispersion with the conjugation undone."""
    if not conj:
        return cd_applied
    return min(-cd_applied, 32767)


def freq_offset_field(words):
    """FREQ_OFFSET in kHz from the foe_nco_freq of the 1,024 clocks of a block."""
    mean = int(np.sum(np.asarray(words, dtype=np.int64))) // FREQ_BLOCK
    return min(max((mean * 100000) // 65536, -(1 << 23)), (1 << 23) - 1)


def dgd_field(taps):
    """DGD monitor in 1/1024 symbol from one tap set (4, 15) of complex integers,
    filters in the order xx, xy, yx, yy."""
    taps = np.asarray(taps)
    offsets = np.arange(taps.shape[1]) - 7
    real = taps.real.astype(np.int64)
    imag = taps.imag.astype(np.int64)
    sums = [complex(int(real[f].sum()), int(imag[f].sum())) for f in range(4)]
    moments = [complex(int((offsets * real[f]).sum()), int((offsets * imag[f]).sum()))
               for f in range(4)]
    w0 = [[sums[0], sums[1]], [sums[2], sums[3]]]
    w1 = [[moments[0], moments[1]], [moments[2], moments[3]]]

    def product(row, col):
        total_real = total_imag = 0
        for k in range(2):
            a, b = w1[row][k], w0[col][k]
            # a * conj(b), exact in integers
            total_real += int(a.real) * int(b.real) + int(a.imag) * int(b.imag)
            total_imag += int(a.imag) * int(b.real) - int(a.real) * int(b.imag)
        return total_real, total_imag

    m11, m12, m21, m22 = product(0, 0), product(0, 1), product(1, 0), product(1, 1)
    u = (m11[0] - m22[0]) >> 8
    v = (m12[0] + m21[0]) >> 8
    w = (m12[1] - m21[1]) >> 8
    root = _isqrt(u * u + v * v + w * w)
    power = sum(int(s.real) ** 2 + int(s.imag) ** 2 for s in sums)
    if power == 0:
        return 0
    return min((2 ** 18 * root + power // 2) // power, FIELD_MAX)


def _isqrt(value):
    return math.isqrt(int(value))
