# ============================================================================
# tr.py : timing recovery model (detector, interpolator, loop)
# ============================================================================
from fractions import Fraction

import numpy as np

from .edge import tone_products, tree_stages
from .fixed import sat

CORDIC_STEPS  = 16
HISTORY       = 8
PHASE_RANGE   = 1024
SYMBOL        = 1 << 18
GEAR_LIMIT    = 1 << 15
FAR_COUNT_MAX = 255
MODE_DD       = 3


def atan_table():
    return [int(np.floor(2 ** 20 * np.arctan(2.0 ** -i) / (2 * np.pi) + 0.5))
            for i in range(CORDIC_STEPS)]


def cordic_angle(x, y):
    """Vectoring CORDIC of section 4.5.3: theta in 2^-16 turn and final x."""
    table = atan_table()
    x = np.asarray(x, dtype=np.int64).copy()
    y = np.asarray(y, dtype=np.int64).copy()
    z = np.zeros_like(x)
    turn = x < 0
    x = np.where(turn, -x, x)
    y = np.where(turn, -y, y)
    z = np.where(turn, 1 << 19, z)
    for i in range(CORDIC_STEPS):
        d = np.where(y >= 0, 1, -1)
        x, y = x + d * (y >> i), y - d * (x >> i)
        z = z + d * table[i]
    theta = ((z + 8) >> 4) & 0xFFFF
    theta = np.where(theta >= 1 << 15, theta - (1 << 16), theta)
    return theta, x


def _signed(value, width):
    value = np.asarray(value, dtype=np.int64) & ((1 << width) - 1)
    return np.where(value >= 1 << (width - 1), value - (1 << width), value)


def lagrange_weights():
    """512 x 4 weights w_q(mu) for q = -1 .. 2."""
    table = np.zeros((512, 4), dtype=np.int64)
    for mu in range(512):
        v = Fraction(mu, 512)
        exact = [-v * (v - 1) * (v - 2) / 6, (v + 1) * (v - 1) * (v - 2) / 2,
                 -(v + 1) * v * (v - 2) / 2, (v + 1) * v * (v - 1) / 6]
        for q, value in enumerate(exact):
            scaled = 4096 * value + Fraction(1, 2)
            table[mu, q] = scaled.numerator // scaled.denominator
    return table


def symbol_wrap(smoothed):
    """W of section 4.5.4: one symbol taken off s once it has drifted past one."""
    if smoothed >= SYMBOL:
        return SYMBOL
    if smoothed < -SYMBOL:
        return -SYMBOL
    return 0


def measured_phase(edges):
    """m per edge block, signed 18 bits in 2^-18 symbol, and CORDIC x."""
    s_real, s_imag = tone_products(edges)
    theta, magnitude = cordic_angle(s_real.sum(axis=1), s_imag.sum(axis=1))
    return _signed(-4 * theta, 18), magnitude


class Tr:
    """Word-level model of dt_tr's detector, smoothing and interpolator."""

    def __init__(self, P):
        self.P = P
        self.nedge = (3 * P) // 4
        self.update_delay = 23 + tree_stages(self.nedge)
        self.weights = lagrange_weights()
        self.history = np.zeros((2, HISTORY), dtype=complex)
        self.smoothed = None
        self.target = 0
        self.updates = []
        self.smoothed_at = []
        self.gears = Gears()

    def phase_updates(self, edges, edge_cycles, config=None):
        """(cycle from which u applies, u) per edge block. config(name, cycle)
        gives the ctl_* nets that select the gear, none for gear 0 throughout."""
        m, _ = measured_phase(edges)
        updates = []
        for cycle, value in zip(edge_cycles, m):
            value = int(value)
            present = int(cycle) + self.update_delay - 1
            if self.smoothed is None:
                self.smoothed = value
            else:
                shift = 4 + 2 * self.gears.at(present - 1, config)
                error = int(_signed(value - self.smoothed, 18))
                self.smoothed = (self.smoothed + ((error + (1 << (shift - 1))) >> shift)
                                 - symbol_wrap(self.smoothed))
            u = int(sat((self.smoothed + 128) >> 8, 16))
            updates.append((present + 1, u))
            self.smoothed_at.append((present, self.smoothed))
            self.gears.new_s[present] = self.smoothed
        return updates

    def interpolate(self, words_x, words_y, rho):
        """Words (n, 2P) with their applied phase rho (n,)."""
        rho = np.asarray(rho, dtype=np.int64)
        count = words_x.shape[0]
        a = rho >> 9
        mu = rho - 512 * a
        weights = self.weights[mu]
        out = []
        for pol, words in enumerate((words_x, words_y)):
            stream = np.concatenate([self.history[pol], words.reshape(-1)])
            base = HISTORY + 2 * self.P * np.arange(count)[:, None] + np.arange(2 * self.P)[None, :]
            acc_real = np.zeros((count, 2 * self.P), dtype=np.int64)
            acc_imag = np.zeros((count, 2 * self.P), dtype=np.int64)
            for q in range(-1, 3):
                samples = stream[base - 4 + a[:, None] + q]
                weight = weights[:, q + 1][:, None]
                acc_real += weight * samples.real.astype(np.int64)
                acc_imag += weight * samples.imag.astype(np.int64)
            out.append(sat((acc_real + (1 << 11)) >> 12, 10) + 1j * sat((acc_imag + (1 << 11)) >> 12, 10))
            self.history[pol] = stream[-HISTORY:]
        return out[0], out[1]

    def run(self, cdc_x, cdc_y, word_cycles, edges, edge_cycles, shifts=(), config=None):
        """Open-loop replay. shifts: (cycle, direction) of eqa_shift_req.
        Returns tr_x, tr_y, tr_phase and the words that carry tr_shift_ack."""
        self.updates.extend(self.phase_updates(edges, edge_cycles, config))
        updates = self.updates
        update_cycles = np.array([c for c, _ in updates], dtype=np.int64)
        update_values = np.array([u for _, u in updates], dtype=np.int64)
        word_cycles = np.asarray(word_cycles, dtype=np.int64)
        position = np.searchsorted(update_cycles, word_cycles, side="right") - 1
        u = np.where(position >= 0, update_values[np.maximum(position, 0)], 0)

        shifts = sorted((int(c), int(d)) for c, d in shifts)
        target = np.zeros(word_cycles.size, dtype=np.int64)
        ack = np.zeros(word_cycles.size, dtype=bool)
        shift_index = 0
        for index, cycle in enumerate(word_cycles):
            moved = False
            while shift_index < len(shifts) and shifts[shift_index][0] < cycle:
                step = 512 if shifts[shift_index][1] else -512
                self.target = int(sat(self.target + step, 16))
                shift_index += 1
                moved = True
            ack[index] = moved
            target[index] = self.target
        rho = np.clip(u - target, -PHASE_RANGE, PHASE_RANGE)
        out_x, out_y = self.interpolate(np.atleast_2d(cdc_x), np.atleast_2d(cdc_y), rho)
        return out_x, out_y, rho, ack


# ---- Gears ------------------------------------------------------------------------
class Gears:
    """Gear G, flag H and far count F of section 4.5.9, walked clock by
    clock. at(c) is G during clock c, which the end of clock c - 1 set."""

    def __init__(self):
        self.new_s = {}
        self.clock = 0
        self.gear = 0
        self.flag = 0
        self.far_count = 0
        self.history = [0]

    def at(self, clock, config):
        if config is None or clock <= 0:
            return 0
        while self.clock < clock:
            dd = int(config("ctl_eq_mode", self.clock)) == MODE_DD
            if not dd:
                self.gear, self.flag, self.far_count = 0, 0, 0
            elif self.clock in self.new_s:
                s = self.new_s[self.clock]
                far = s >= GEAR_LIMIT or s < -GEAR_LIMIT
                end = far and self.far_count == FAR_COUNT_MAX
                self.far_count = min(self.far_count + 1, FAR_COUNT_MAX) if far else 0
                self.gear = int(not self.flag and not end)
                if end:
                    self.flag = 1
            self.clock += 1
            self.history.append(self.gear)
        return self.history[clock]


# ---- Timing loop ----------------------------------------------------------------
LINE_LENGTH = 64
PEND_DELAY  = 3
WORD_WIDTH  = 24
RAIL_RESET  = (1 << 23) - 1


def loop_delay(P):
    """D of section 4.5.8, the clocks from a word to its smoothed phase that
    the pending sum covers beyond the synthesizer latency."""
    points = int(np.log2(4 * P))
    fft_stages = points + (points + 1) // 2 - 1
    return 6 + fft_stages + tree_stages((3 * P) // 4) + 20


def synth_words(P, smoothed_at, last_cycle, config, start=0, gears=None):
    """synth_freq for clocks 0 .. last_cycle, as signed 24-bit values. The
    registers hold their reset values until they first load at clock start.
    smoothed_at: (clock at which a new s is present, s). gears: the Gears of
    the detector run, none for gear 0 throughout."""
    ptw = 14 - int(np.log2(P))
    delay = loop_delay(P)
    new_s = dict(smoothed_at)
    line = [0] * LINE_LENGTH
    history = []
    pend = 0
    ep = 0
    p = 0
    integrator = 0
    word = 0
    p_word = 0
    synth = 0
    p_sent = 0
    s_value = 0
    out = np.zeros(last_cycle + 1, dtype=np.int64)
    for clock in range(last_cycle + 1):
        out[clock] = synth
        if clock + 1 < start:
            continue
        enable = int(config("ctl_tr_loop_en", clock))
        base = int(config("ctl_synth_base", clock))
        base = base - (1 << 24) if base >> 23 else base
        kp = int(config("ctl_tr_kp", clock))
        ki = int(config("ctl_tr_ki", clock))
        latency = int(config("ctl_tr_synth_lat", clock))
        rail = int(config("ctl_tr_rail", clock)) << 16

        # Values for the next clock, from this clock's registers
        history.append((list(line), latency))
        if len(history) > PEND_DELAY:
            history.pop(0)
        if clock in new_s:
            s_value = new_s[clock]
        next_line = [p_sent] + line[:-1]
        old_line, old_latency = history[0] if len(history) == PEND_DELAY else ([0] * LINE_LENGTH, 0)
        next_pend = sum(old_line[:min(old_latency + delay, LINE_LENGTH)])
        next_ep = int(sat(s_value + (pend >> ptw), WORD_WIDTH)) if clock in new_s else ep
        next_p, next_integrator = p, integrator
        if not enable:
            next_p, next_integrator = 0, 0
        elif clock - 1 in new_s:
            gear = gears.at(clock, config) if gears is not None else 0
            n = -ep
            next_p = int(sat((n << ptw) >> (kp + 2 + 3 * gear), WORD_WIDTH))
            next_integrator = max(-rail, min(rail, integrator
                                             + ((n << (ptw + 16)) >> (ki + 5 + 6 * gear))))
        next_word = int(sat((integrator >> 16) + p, WORD_WIDTH))
        next_p_word = p
        if enable:
            next_synth = int(sat(base + word, WORD_WIDTH))
            next_p_sent = p_word
        else:
            next_synth = base
            next_p_sent = 0
        line, pend, ep, p, integrator = next_line, next_pend, next_ep, next_p, next_integrator
        word, p_word, synth, p_sent = next_word, next_p_word, next_synth, next_p_sent
    return out
