# ============================================================================
# ctl.py : dt_ctl monitor values
# ============================================================================

import numpy as np

from . import eqdet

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
    filters in the order xx, xy, yx, yy: the DGD stage of dt_eqa's engine."""
    return min(eqdet.dgd(np.asarray(taps)), FIELD_MAX)


# ---- RDE entry check --------------------------------------------------------------
OUT_POWER_SYMBOLS = 2048
OUT_POWER_SHIFT   = 11
OUT_POWER_DELAY   = 3
RDE_BAND_LOW      = 85
RDE_BAND_MEAN     = 132
RDE_BAND_HIGH     = 115
MODE_HOLD         = 0
MODE_CMA          = 1
MODE_RDE          = 2


def out_power_changes(words_x, words_y, cycles, P):
    """eqa_out_power of dt_eqa from the mimo words after a reset, as
    (clock, value) at every change from 0."""
    words = OUT_POWER_SYMBOLS // (2 * P)
    energy = np.zeros(len(cycles), dtype=np.int64)
    for words_pol in (words_x, words_y):
        real = np.asarray(words_pol.real, dtype=np.int64)
        imag = np.asarray(words_pol.imag, dtype=np.int64)
        energy += (real * real + imag * imag).sum(axis=1)
    changes = []
    value = 0
    for last in range(words - 1, len(cycles), words):
        total = int(energy[last - words + 1:last + 1].sum())
        new = min(FIELD_MAX, total >> OUT_POWER_SHIFT)
        if new != value:
            changes.append((int(cycles[last]) + OUT_POWER_DELAY, new))
        value = new
    return changes


def rde_power_passes(power, r2):
    """The band of the CMA to RDE transition: 0.85 to 1.15 of R2 / 1.32."""
    return RDE_BAND_LOW * r2 <= RDE_BAND_MEAN * power <= RDE_BAND_HIGH * r2


def cma_exits(mode_changes, mod16_at, power_at, r2_at, timeout):
    """Expected and recorded ctl_eq_mode after every CMA state with MOD16 set.

    mode_changes: (clock, ctl_eq_mode) at every change. CMA is entered where
    the mode rises from 0 to 1 and, with MOD16 set, ends at its timeout T4 in
    RDE (mode 2) or FAIL (mode 0), the new mode being present T4 + 1 clocks
    after the entry. The test takes the power and R2 of the clock before the
    clock of the timeout. Returns (entry, exit clock, expected mode, recorded
    mode, power, R2) per CMA state; an exit clock of None means that the mode
    left 1 before the timeout, which an override does."""
    result = []
    changes = list(mode_changes)
    for index, (clock, mode) in enumerate(changes):
        before = changes[index - 1][1] if index else MODE_HOLD
        if mode != MODE_CMA or before != MODE_HOLD or not mod16_at(clock):
            continue
        exit_clock = clock + timeout + 1
        following = changes[index + 1] if index + 1 < len(changes) else None
        if following is not None and following[0] < exit_clock:
            result.append((clock, None, None, following[1], None, None))
            continue
        power, r2 = power_at(exit_clock - 2), r2_at(exit_clock - 2)
        expected = MODE_RDE if rde_power_passes(power, r2) else MODE_HOLD
        recorded = following[1] if following is not None and following[0] == exit_clock \
            else MODE_CMA
        result.append((clock, exit_clock, expected, recorded, power, r2))
    return result


# ---- DD exit test -------------------------------------------------------------------
# floor(256 x decision_error_16qam) at 1 dB below the Es/N0 of BER 2e-2
DD_LIMIT_NUM   = 141
DD_LIMIT_SHIFT = 8
DD_LIMIT_MARGIN_DB = 1.0
DD_LIMIT_BER   = 2e-2
MODE_DD        = 3


def dd_error_passes(power_x, power_y, level):
    """The decision-error test at the end of DD: both powers within 141/256 of L^2."""
    limit = DD_LIMIT_NUM * level * level
    return (power_x << DD_LIMIT_SHIFT) <= limit and (power_y << DD_LIMIT_SHIFT) <= limit


def dd_exits(mode_changes, quad_changes, mod16_at, powers_at, level_at, timeout):
    """Expected and recorded outcome of every DD state.

    DD is entered where ctl_eq_mode rises to 3 and ends at its timeout T11,
    the new state being present T11 + 1 clocks after the entry: FRAME_LOCK,
    seen as ctl_quad_en rising in that clock, or FAIL, seen as ctl_eq_mode 0.
    With MOD16 set the test takes both powers and L from the clock before the
    clock of the timeout. Returns (entry, exit clock, expected, recorded,
    power_x, power_y, L) per DD state, with the outcomes "lock" or "fail"; an
    exit clock of None means that the mode left 3 before the timeout."""
    result = []
    changes = list(mode_changes)
    quad_rises = {clock for index, (clock, value) in enumerate(quad_changes)
                  if value and (index == 0 or not quad_changes[index - 1][1])}
    for index, (clock, mode) in enumerate(changes):
        before = changes[index - 1][1] if index else MODE_HOLD
        if mode != MODE_DD or before == MODE_DD:
            continue
        exit_clock = clock + timeout + 1
        following = changes[index + 1] if index + 1 < len(changes) else None
        if following is not None and following[0] < exit_clock:
            result.append((clock, None, None, None, None, None, None))
            continue
        power_x, power_y = powers_at(exit_clock - 2)
        level = level_at(exit_clock - 2)
        passes = not mod16_at(exit_clock - 2) or dd_error_passes(power_x, power_y, level)
        if following is not None and following[0] == exit_clock and following[1] == MODE_HOLD:
            recorded = "fail"
        elif exit_clock in quad_rises:
            recorded = "lock"
        else:
            recorded = None
        result.append((clock, exit_clock, "lock" if passes else "fail", recorded,
                       power_x, power_y, level))
    return result
