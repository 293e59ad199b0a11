# ============================================================================
# ctl.py : dt_ctl monitor values
# ============================================================================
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
