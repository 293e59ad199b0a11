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
GAIN_NEW_AT  = 12

# A word accepted at c uses D as held at c + 3, and G and C as held at c + 4,
# which follow g and rho of c + 3. Both therefore include every update whose
# new value is visible by c + 3.
APPLIED_AT   = 3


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
        fields = {}
        for index, word in enumerate(skew_words):
            word = int(word)
            if word not in fields:
                fields[word] = skew_fields(word)
            integer[index], phase[index] = fields[word]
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
    def step(self, adc_words, cycles=None, config=None):
        """adc_words: (n, 4, 2P) int samples; cycles: accept clock per word;
        config: callable (name, cycle) -> value, or an FeConfig for all clocks."""
        adc_words = np.asarray(adc_words, dtype=np.int64)
        count = adc_words.shape[0]
        if cycles is None:
            cycles = np.arange(count)
        cycles = np.asarray(cycles, dtype=np.int64)
        if config is None:
            config = FeConfig()
        if isinstance(config, FeConfig):
            fixed = config
            config = lambda name, cycle: getattr(fixed, name[7:])  # noqa: E731

        skews = [config("ctl_fe_skew", int(c)) for c in cycles]
        lanes = np.transpose(adc_words, (1, 0, 2))
        u = self.interpolate(lanes, skews)

        # Loop settings at each word's update clocks
        dc_en = [int(config("ctl_fe_loop_en", int(c) + 8)) & 1 for c in cycles]
        dc_k = [int(config("ctl_fe_loop_shift", int(c) + 8)) & 15 for c in cycles]
        gain_en = [int(config("ctl_fe_loop_en", int(c) + 11)) for c in cycles]
        gain_shift = [int(config("ctl_fe_loop_shift", int(c) + 11)) for c in cycles]
        target = [int(config("ctl_fe_gain_target", int(c) + 11)) for c in cycles]

        if not self.pending and not any(dc_en) and not any(e & 6 for e in gain_en):
            return self._static(u)

        shift_l = self.shift_l
        out = np.zeros((4, count, self.nsmp), dtype=np.int64)
        for index in range(count):
            cycle = int(cycles[index])
            while self.pending and self.pending[0][1] <= cycle + APPLIED_AT:
                self._apply(self.pending.pop(0))
            gain = self.gain[:, None]
            cross = sat((self.gain[1::2] * self.rho + (1 << 13)) >> 14, C_WIDTH)[:, None]
            v = sat((u[:, index] - (self.dc >> 4)[:, None] + 128) >> 8, V_WIDTH)
            o = out[:, index]
            o[0::2] = sat((gain[0::2] * v[0::2] + 2048) >> 12, O_WIDTH)
            o[1::2] = sat((gain[1::2] * v[1::2] - cross * v[0::2] + 2048) >> 12, O_WIDTH)

            if dc_en[index]:
                step = (v.sum(axis=1) << 12) >> (shift_l + dc_k[index])
                self._queue(("dc", cycle + DC_NEW_AT, step))
            enable = gain_en[index]
            if enable & 6:
                gain_step = None
                rho_step = None
                if enable & 2:
                    k1 = (gain_shift[index] >> 4) & 15
                    gain_step = (((target[index] << shift_l) - np.abs(o).sum(axis=1)) << 8) \
                        >> (shift_l + k1)
                if enable & 4:
                    k2 = (gain_shift[index] >> 8) & 15
                    cross_sum = np.sum(o[0::2] * o[1::2], axis=1)
                    rho_step = (cross_sum << 4) >> (shift_l + k2)
                self._queue(("gain", cycle + GAIN_NEW_AT, gain_step, rho_step))
        return (out[0] + 1j * out[1]), (out[2] + 1j * out[3])

    def _queue(self, item):
        self.pending.append(item)
        self.pending.sort(key=lambda entry: entry[1])

    def _apply(self, item):
        if item[0] == "dc":
            self.dc = sat(self.dc + item[2], D_WIDTH)
            return
        if item[2] is not None:
            self.gain = np.clip(self.gain + item[2], 0, GAIN_MAX)
        if item[3] is not None:
            self.rho = sat(self.rho + item[3], RHO_WIDTH)

    def _static(self, u):
        cross = sat((self.gain[[1, 3]] * self.rho + (1 << 13)) >> 14, C_WIDTH)
        v = sat((u - (self.dc >> 4)[:, None, None] + 128) >> 8, V_WIDTH)
        o = np.empty_like(v)
        o[[0, 2]] = sat((self.gain[[0, 2]][:, None, None] * v[[0, 2]] + 2048) >> 12, O_WIDTH)
        o[[1, 3]] = sat((self.gain[[1, 3]][:, None, None] * v[[1, 3]]
                         - cross[:, None, None] * v[[0, 2]] + 2048) >> 12, O_WIDTH)
        return (o[0] + 1j * o[1]), (o[2] + 1j * o[3])
