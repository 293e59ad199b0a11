# ============================================================================
# foe.py : frequency offset model (coarse, fine loop, rotator)
# ============================================================================
import numpy as np

from .fixed import sat
from .fsync import training_steps
from .frame import Frame

NCO_WIDTH    = 24
NCO_MASK     = (1 << NCO_WIDTH) - 1
CORDIC_STEPS = 20
DONE_DELAY   = 27
PILOT_DELAY  = 3
G_LIMIT      = 1 << 20
FREQ_DELAY   = 2
ACQ_UPDATES  = 256
LOCK_LIMIT   = 1 << 16


def sincos_table():
    k = np.arange(256)
    return np.floor(511 * np.cos(2 * np.pi * (k + 0.5) / 1024) + 0.5).astype(np.int64)


def angle_table():
    return [int(np.floor(2 ** 24 * np.arctan(2.0 ** -i) / (2 * np.pi) + 0.5))
            for i in range(CORDIC_STEPS)]


def signed24(value):
    value = int(value) & NCO_MASK
    return value - (1 << 24) if value >> 23 else value


def phasor(theta, table):
    """(eI, eQ) of e = Cs - j Sn for NCO phases theta."""
    top = (np.asarray(theta, dtype=np.int64) >> 14) & 0x3FF
    quarter = top >> 8
    k = top & 0xFF
    direct = table[k]
    mirror = table[255 - k]
    cs = np.select([quarter == 0, quarter == 1, quarter == 2], [direct, -mirror, -direct], mirror)
    sn = np.select([quarter == 0, quarter == 1, quarter == 2], [mirror, direct, -mirror], -direct)
    return cs, -sn


def rotate(symbols, e_real, e_imag):
    real = symbols.real.astype(np.int64)
    imag = symbols.imag.astype(np.int64)
    out_real = sat((real * e_real - imag * e_imag + 256) >> 9, 10)
    out_imag = sat((real * e_imag + imag * e_real + 256) >> 9, 10)
    return out_real + 1j * out_imag


def coarse_angle(z_real, z_imag):
    x, y, a = int(z_real), int(z_imag), 0
    if x < 0:
        x, y, a = -x, -y, 1 << 23
    for i, step in enumerate(angle_table()):
        d = 1 if y >= 0 else -1
        x, y = x + d * (y >> i), y - d * (x >> i)
        a = (a + d * step) & NCO_MASK
    return signed24(a)


class Foe:
    """Word-level model of dt_foe."""

    def __init__(self, P, frame_len=8192, train_len=64, pilot_gap=32):
        self.P = P
        self.train_len = train_len
        self.depth = -(-(train_len - 1) // P)
        frame = Frame(frame_len, train_len, pilot_gap)
        self.known = frame.training
        self.steps = [training_steps(seq) for seq in frame.training]
        self.table = sincos_table()

    def differential_sum(self, words_x, words_y, start_lane):
        """z over the training held by D+1 consecutive words."""
        z_real = z_imag = 0
        for pol, words in enumerate((words_x, words_y)):
            flat = words.reshape(-1)
            real = flat.real.astype(np.int64) >> 3
            imag = flat.imag.astype(np.int64) >> 3
            for n in range(1, self.train_len):
                here = n + start_lane
                before = here - 1
                d_real = real[here] * real[before] + imag[here] * imag[before]
                d_imag = imag[here] * real[before] - real[here] * imag[before]
                k = self.steps[pol][n - 1]
                rotated = [(d_real, d_imag), (d_imag, -d_real),
                           (-d_real, -d_imag), (-d_imag, d_real)][k]
                z_real += rotated[0]
                z_imag += rotated[1]
        return z_real, z_imag

    def estimates(self, words_x, words_y, tags, cycles, enable, tag_layout, lagged=None):
        """Raw coarse estimates Fe as [(done clock, Fe)] from the input stream.
        lagged gives fsync_lagged by clock, and an estimate that is complete
        while it is 1 is dropped with its training."""
        index_bits, lane_bits = tag_layout
        valid_bit = index_bits + lane_bits
        out = []
        k = 0
        while k < len(cycles):
            cycle = int(cycles[k])
            tag = int(tags[k])
            rows = list(range(k, k + self.depth + 1))
            starts_training = (tag >> valid_bit) & 1 and tag & ((1 << index_bits) - 1) == 0
            if not starts_training or rows[-1] >= len(cycles):
                k += 1
                continue
            done = int(cycles[rows[-1]]) + DONE_DELAY
            if not enable.high_through(cycle, done) or \
                    any(not (int(tags[r]) >> valid_bit) & 1 for r in rows):
                k += 1
                continue
            k = rows[-1] + 1
            if lagged is not None and lagged(done - 1):
                continue
            start_lane = (tag >> index_bits) & ((1 << lane_bits) - 1)
            z_real, z_imag = self.differential_sum(words_x[rows], words_y[rows], start_lane)
            out.append((done, coarse_angle(z_real, z_imag)))
        return out

    @staticmethod
    def lock_changes(estimates, enable):
        """foe_lock as [(clock, value)] from the estimates that were kept,
        judged against the previous kept estimate since ctl_foe_en rose."""
        changes = [(0, 0)]
        previous = None
        last = -1
        for done, value in estimates:
            low = enable.first_low(last, done)
            if low is not None:
                previous = None
                changes.append((low + 1, 0))
            last = done
            lock = 0
            if previous is not None:
                lock = int(abs(signed24(value - previous)) <= LOCK_LIMIT)
            previous = value
            changes.append((done, lock))
        low = enable.first_low(last, None)
        if low is not None:
            changes.append((low + 1, 0))
        settled = {}
        for clock, lock in sorted(changes, key=lambda item: item[0]):
            settled[clock] = lock
        out = []
        for clock, lock in settled.items():
            if not out or out[-1][1] != lock:
                out.append((clock, lock))
        return out

    @staticmethod
    def frequency(estimates, pilots, enable, pll_enable, config):
        """foe_nco_freq as a step function. estimates: (done clock, Fe);
        pilots: (clock, [slot errors]) with each slot a list of (eI, eQ) per
        polarization. Returns the changes [(clock, F)] and the coarse_done
        events [(clock, F)]."""
        events = [(cycle, 0, value) for cycle, value in estimates]
        events += [(cycle, 1, slots) for cycle, slots in pilots]
        events.sort(key=lambda item: (item[0], item[1]))
        coarse = grown = proportional = 0
        stored = None
        updates = 0
        loaded = False
        coarse_changes = [(0, 0)]
        fine_changes = [(0, 0)]
        done_cycles = []
        last = -1
        for cycle, kind, payload in events:
            low = enable.first_low(last, cycle)
            if low is not None:
                coarse = grown = proportional = 0
                stored = None
                updates = 0
                loaded = False
                coarse_changes.append((low + 1, 0))
                fine_changes.append((low + 1, 0))
            low = pll_enable.first_low(last, cycle)
            if low is not None:
                grown = proportional = 0
                stored = None
                updates = 0
                fine_changes.append((low + 1, 0))
            last = cycle
            if kind == 0:
                if not loaded:
                    coarse, loaded = payload, True
                elif not pll_enable(cycle):
                    coarse = signed24(coarse + (signed24(payload - coarse) >> 2))
                coarse_changes.append((cycle, coarse))
                done_cycles.append(cycle)
                continue
            if not (loaded and pll_enable(cycle)):
                continue

            # Steps between consecutive present slots, the first from the stored pilot
            eps = 0
            stepped = False
            for errors in payload:
                if not any(e_i or e_q for e_i, e_q in errors):
                    continue
                if stored is not None:
                    eps += sum(e_q * o_i - e_i * o_q
                               for (e_i, e_q), (o_i, o_q) in zip(errors, stored))
                    stepped = True
                stored = errors
            if not stepped:
                continue

            ki = int(config("ctl_foe_ki", cycle))
            kp = int(config("ctl_foe_kp", cycle))
            if updates < ACQ_UPDATES:
                ki, kp = max(ki - 1, 0), max(kp - 1, 0)
            updates += 1
            grown = max(-G_LIMIT, min(G_LIMIT - 1, grown + (eps >> ki)))
            proportional = eps >> kp
            # A clear before the step lands wins over the step
            if enable.first_low(cycle, cycle + PILOT_DELAY - 1) is None and \
                    pll_enable.first_low(cycle, cycle + PILOT_DELAY - 1) is None:
                fine_changes.append((cycle + PILOT_DELAY, grown + proportional))
        low = enable.first_low(last, None)
        if low is not None:
            coarse_changes.append((low + 1, 0))
            fine_changes.append((low + 1, 0))

        coarse_at = step_function(sorted(coarse_changes, key=lambda item: item[0]))
        fine_at = step_function(sorted(fine_changes, key=lambda item: item[0]))
        clocks = sorted({cycle for cycle, _ in coarse_changes + fine_changes})
        changes = [(clock, signed24(coarse_at(clock) + fine_at(clock))) for clock in clocks]
        done = [(clock, signed24(coarse_at(clock) + fine_at(clock))) for clock in done_cycles]
        return changes, done

    def rotator(self, words_x, words_y, cycles, freq_at):
        """Derotated words and their phasors, the accumulator from reset."""
        count = words_x.shape[0]
        freq = np.array([freq_at(int(c) - FREQ_DELAY) for c in cycles], dtype=np.int64)
        step = (self.P * freq) & NCO_MASK
        phase = np.zeros(count, dtype=np.int64)
        if count > 1:
            phase[1:] = np.cumsum(step[:-1]) & NCO_MASK
        theta = (phase[:, None] + np.arange(self.P)[None, :] * freq[:, None]) & NCO_MASK
        e_real, e_imag = phasor(theta, self.table)
        return rotate(words_x, e_real, e_imag), rotate(words_y, e_real, e_imag), e_real, e_imag


def step_function(changes):
    """Callable value(clock) of a sorted (clock, value) change list."""
    cycles = np.array([cycle for cycle, _ in changes], dtype=np.int64)
    values = [value for _, value in changes]

    def value(clock):
        position = int(np.searchsorted(cycles, clock, side="right")) - 1
        return values[position] if position >= 0 else 0
    return value
