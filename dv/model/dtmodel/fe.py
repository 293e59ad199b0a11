# ============================================================================
# fe.py : front-end model (skew, DC, Gram-Schmidt, gain)
# ============================================================================
import numpy as np
from scipy.special import i0

from .fixed import sat

N_PHASE      = 64
N_TAP        = 8
TAP_ONE      = 1024
KAISER_BETA  = 5.0
GAIN_ONE     = 4096

D_WIDTH      = 24
V_WIDTH      = 12
O_WIDTH      = 10
RHO_WIDTH    = 16
C_WIDTH      = 16
GAIN_MAX     = 65535

DC_NEW_AT    = 9
DC_USED_AT   = 3
GAIN_NEW_AT  = 12
GAIN_USED_AT = 4


def interpolator_table():
    """64 phases of 8 taps, each phase summing to exactly 1024."""
    table = np.zeros((N_PHASE, N_TAP), dtype=np.int64)
    for phase in range(N_PHASE):
        t = np.arange(N_TAP) - 3 - phase / N_PHASE
        window = i0(KAISER_BETA * np.sqrt(np.maximum(0.0, 1 - (t / 4) ** 2))) / i0(KAISER_BETA)
        weights = np.sinc(t) * window
        taps = np.floor(TAP_ONE * weights / weights.sum() + 0.5).astype(np.int64)
        taps[int(np.argmax(weights))] += TAP_ONE - taps.sum()
        table[phase] = taps
    return table


def skew_fields(skew_word):
    """ctl_fe_skew to (integer part, phase) per lane."""
    skews = np.array([(skew_word >> (9 * lane)) & 0x1FF for lane in range(4)], dtype=np.int64)
    skews = np.where(skews >= 256, skews - 512, skews)
    return skews >> 6, skews & 63


class FeConfig:
    def __init__(self, skew=0, loop_en=0, loop_shift=0, gain_target=0, los_thresh=0):
        self.skew = skew
        self.loop_en = loop_en
        self.loop_shift = loop_shift
        self.gain_target = gain_target
        self.los_thresh = los_thresh


class Fe:
    """Word-level model of dt_fe. Call step() with the valid words in order."""

    def __init__(self, P):
        self.P = P
        self.nsmp = 2 * P
        self.shift_l = int(np.log2(2 * P))
        self.table = interpolator_table()
        self.history = np.zeros((4, 16), dtype=np.int64)
        self.dc = np.zeros(4, dtype=np.int64)
        self.gain = np.full(4, GAIN_ONE, dtype=np.int64)
        self.rho = np.zeros(2, dtype=np.int64)
        self.pending = []

    # ---- Interpolator over a run of words -----------------------------------
    def interpolate(self, lanes, skew_words):
        count = lanes.shape[1]
        stream = np.concatenate([self.history, lanes.reshape(4, -1)], axis=1)
        base = self.history.shape[1]
        integer = np.empty((count, 4), dtype=np.int64)
        phase = np.empty((count, 4), dtype=np.int64)
        for index, word in enumerate(skew_words):
            integer[index], phase[index] = skew_fields(int(word))
        sample = (np.arange(count)[:, None] * self.nsmp + np.arange(self.nsmp)[None, :])
        out = np.zeros((4, count, self.nsmp), dtype=np.int64)
        for lane in range(4):
            taps = self.table[phase[:, lane]]
            for j in range(N_TAP):
                position = base + sample - 11 + integer[:, lane][:, None] + j
                out[lane] += taps[:, j][:, None] * stream[lane, position]
        self.history = stream[:, -16:]
        return out

    # ---- Word processing -------------------------------------------------------
    def _apply_pending(self, now, kind):
        keep = []
        for item in self.pending:
            if item[0] == kind and item[1] <= now:
                item[2]()
            else:
                keep.append(item)
        self.pending = keep

    def step(self, adc_words, cycles=None, config=None):
        """adc_words: (n, 4, 2P) int samples; cycles: accept clock per word;
        config: callable (name, cycle) -> value, or an FeConfig for all clocks."""
        adc_words = np.asarray(adc_words, dtype=np.int64)
        count = adc_words.shape[0]
        if cycles is None:
            cycles = np.arange(count)
        if config is None:
            config = FeConfig()
        if isinstance(config, FeConfig):
            fixed = config
            config = lambda name, cycle: getattr(fixed, name[7:])  # noqa: E731

        skews = [config("ctl_fe_skew", int(c)) for c in cycles]
        lanes = np.transpose(adc_words, (1, 0, 2))
        u = self.interpolate(lanes, skews)

        out = np.zeros((4, count, self.nsmp), dtype=np.int64)
        for index in range(count):
            cycle = int(cycles[index])
            self._apply_pending(cycle + DC_USED_AT, "dc")
            self._apply_pending(cycle + GAIN_USED_AT - 1, "gain")
            applied_gain = self.gain.copy()
            cross = sat((self.gain[[1, 3]] * self.rho + (1 << 13)) >> 14, C_WIDTH)

            v = sat((u[:, index] - (self.dc >> 4)[:, None] + 128) >> 8, V_WIDTH)
            o = np.empty_like(v)
            o[[0, 2]] = sat((applied_gain[[0, 2]][:, None] * v[[0, 2]] + 2048) >> 12, O_WIDTH)
            o[[1, 3]] = sat((applied_gain[[1, 3]][:, None] * v[[1, 3]]
                             - cross[:, None] * v[[0, 2]] + 2048) >> 12, O_WIDTH)
            out[:, index] = o

            self._schedule(cycle, v.sum(axis=1), np.abs(o).sum(axis=1),
                           np.array([np.sum(o[0] * o[1]), np.sum(o[2] * o[3])]), config)
        return (out[0] + 1j * out[1]), (out[2] + 1j * out[3])

    def _schedule(self, cycle, dc_sum, abs_sum, cross_sum, config):
        shift_l = self.shift_l

        def update_dc():
            if int(config("ctl_fe_loop_en", cycle + 8)) & 1:
                k0 = int(config("ctl_fe_loop_shift", cycle + 8)) & 15
                self.dc = sat(self.dc + ((dc_sum << 12) >> (shift_l + k0)), D_WIDTH)

        def update_gain():
            enable = int(config("ctl_fe_loop_en", cycle + 11))
            shifts = int(config("ctl_fe_loop_shift", cycle + 11))
            if enable & 2:
                k1 = (shifts >> 4) & 15
                target = int(config("ctl_fe_gain_target", cycle + 11))
                step = (((target << shift_l) - abs_sum) << 8) >> (shift_l + k1)
                self.gain = np.clip(self.gain + step, 0, GAIN_MAX)
            if enable & 4:
                k2 = (shifts >> 8) & 15
                self.rho = sat(self.rho + ((cross_sum << 4) >> (shift_l + k2)), RHO_WIDTH)

        self.pending.append(("dc", cycle + DC_NEW_AT, update_dc))
        self.pending.append(("gain", cycle + GAIN_NEW_AT, update_gain))
