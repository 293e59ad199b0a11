# ============================================================================
# dmap.py : demapper and output stream model
# ============================================================================
import numpy as np

from .foe import step_function
from .frame import PAYLOAD, PILOT, Frame

LLR_LIMIT  = 15
K_START    = 4096
THIRD      = 21846
NC_MIN     = 128
SCALE_MAX  = 65535
TS_LEAD    = 2
MOD16_LEAD = 6

# ---- 16QAM start values -------------------------------------------------------
D_RESET     = 42
K16_RESET   = 1344
C_RESET     = 112896
K16_GAIN    = 48771
LEVEL_FRAC  = 6
LEVEL_SHIFT = 5
LEVEL_RESET = 126 * 64


class Beat:
    def __init__(self, cycle, data, count, sof=False, last=False, abort=False, timestamp=0,
                 stamped=False):
        self.cycle = cycle
        self.data = data
        self.count = count
        self.sof = sof
        self.last = last
        self.abort = abort
        self.timestamp = timestamp
        self.stamped = stamped


class Dmap:
    """Word-level model of dt_dmap."""

    def __init__(self, params):
        p = params
        self.p = p
        self.P = p.P
        self.frame = Frame(p.FRAME_LEN, p.TRAIN_LEN, p.PILOT_GAP)
        self.words = p.FRAME_LEN // p.P
        self.train_words = p.TRAIN_LEN // p.P
        grid = p.DT_GRID_DLY_SMP
        self.grid_words = -(-grid // (2 * p.P))
        self.n_estimate = self.frame.n_pilot
        self.mean_scale = (2 ** 24 + self.n_estimate) // (2 * self.n_estimate)
        self.square_scale = (2 ** 25 + self.n_estimate) // (2 * self.n_estimate)
        kinds = self.frame.kind.reshape(self.words, self.P)
        self.payload_slots = [np.nonzero(row == PAYLOAD)[0] for row in kinds]
        self.pilot_slots = [np.nonzero(row == PILOT)[0] for row in kinds]

    def hold(self, lane):
        return (2 * lane - self.p.DT_GRID_DLY_SMP) // (2 * self.P) + self.grid_words

    @staticmethod
    def rounded(term):
        """An LLR from its term. A nonzero term that rounds to 0 keeps its sign."""
        value = np.clip((term + 8192) >> 14, -LLR_LIMIT, LLR_LIMIT)
        return np.where((value == 0) & (term != 0), np.sign(term), value)

    def llr(self, values, scale):
        return self.rounded(np.asarray(values, dtype=np.int64) * scale)

    def estimate(self, s1, s2):
        """Amplitude a and unclamped noise variance N from the sums over every
        pilot. m is S1/(2 NP) with 8 fractional bits."""
        mean = (s1 * self.mean_scale + (1 << 15)) >> 16
        amplitude = min(max((mean + 128) >> 8, 0), 1023)
        noise = ((s2 * self.square_scale + (1 << 23)) >> 24) - ((2 * mean * mean + (1 << 15)) >> 16)
        return amplitude, noise

    def pilot_sums(self, symbols, pol):
        """S1 and S2 of one polarization from a superframe's symbols in order."""
        s1 = s2 = 0
        for pilot_index in range(self.n_estimate):
            number = self.p.TRAIN_LEN + pilot_index * self.p.PILOT_GAP
            known = self.frame.pilots[pol][pilot_index]
            i, q = int(symbols[number].real), int(symbols[number].imag)
            s1 += int(known.real) * i + int(known.imag) * q
            s2 += i * i + q * q
        return s1, s2

    def scale(self, s1, s2):
        """(K, d, K16, C) and the noise variance from the pilot sums."""
        amplitude, noise = self.estimate(s1, s2)
        clamped = min(max(noise, NC_MIN), 65535)
        reciprocal = (1 << 24) // clamped
        inner = (amplitude * THIRD) >> 16
        k16 = min((inner * reciprocal) >> 8, SCALE_MAX)
        return ((min((amplitude * reciprocal) >> 8, SCALE_MAX), inner, k16, 2 * inner * k16),
                min(max(noise, 0), 65535))

    def pilot_levels(self, aligned, first_cycle):
        """Running pilot level V of each polarization as [(clock, V)] changes.

        Every aligned word with pilots moves V by 1/32 of the difference to
        its mean of |I| + |Q| per part, whatever ctl_llr_en is, and V takes
        the new value at clock a+2.
        """
        pilots = max(1, self.P // self.p.PILOT_GAP)
        shift = LEVEL_FRAC - (2 * pilots).bit_length() + 1
        levels = [[(first_cycle, LEVEL_RESET)], [(first_cycle, LEVEL_RESET)]]
        for beat_cycle, index, aligned_x, aligned_y in aligned:
            slots = self.pilot_slots[index]
            if not len(slots):
                continue
            clock_a = beat_cycle - self.p.DT_LAT_DMAP
            for pol, symbols in enumerate((aligned_x, aligned_y)):
                picked = symbols[slots]
                total = int(np.abs(picked.real).sum() + np.abs(picked.imag).sum())
                level = levels[pol][-1][1]
                level += ((total << shift) - level) >> LEVEL_SHIFT
                levels[pol].append((clock_a + 2, level))
        return levels

    @staticmethod
    def start_scale(level_at, first_cycle, cycle):
        """(K, d, K16, C) that the start registers hold at a clock.

        d0, K0 and C0 each load from the one before, so they follow the
        pilot level of one, two and three clocks earlier. They hold their
        reset values through first_cycle, the first clock out of reset.
        """
        def inner(clock):
            if clock <= first_cycle:
                return D_RESET
            amplitude = min(max((level_at(clock - 1) + 32) >> 6, 0), 1023)
            return (amplitude * THIRD) >> 16

        def inner_scale(clock):
            if clock <= first_cycle:
                return K16_RESET
            return min((inner(clock - 1) * K16_GAIN) >> 8, SCALE_MAX)

        def offset(clock):
            if clock <= first_cycle:
                return C_RESET
            return 2 * inner(clock - 1) * inner_scale(clock - 1)

        return (K_START, inner(cycle), inner_scale(cycle), offset(cycle))

    @staticmethod
    def last_low(enable, upto):
        """Last clock at or before upto at which the enable is 0, or None."""
        position = int(np.searchsorted(enable.cycles, upto, side="right")) - 1
        if position < 0:
            return None
        if enable.values[position] == 0:
            return upto
        earlier = np.nonzero(enable.values[:position] == 0)[0]
        if not earlier.size:
            return None
        return int(enable.cycles[earlier[-1] + 1]) - 1

    def held_start(self, llr_enable, level_at, first_cycle, upto):
        """Scale in use after the start values were last loaded.

        ctl_llr_en is registered first, so the scale loads the start
        registers at every clock that follows a clock with ctl_llr_en low.
        After the last low clock c it holds the start registers of c + 1,
        and it keeps the reset values when no low clock follows reset.
        """
        low = self.last_low(llr_enable, upto)
        if low is None or low < first_cycle:
            return (K_START, D_RESET, K16_RESET, C_RESET)
        return self.start_scale(level_at, first_cycle, low + 1)

    def llr16(self, values, scale):
        """Sign and level LLRs of 16QAM parts."""
        _, inner, k16, offset = scale
        v = np.asarray(values, dtype=np.int64)
        x = v * k16
        sign = np.where(v < 0, -1, 1)
        x0 = np.where(np.abs(v) <= 2 * inner, x, 2 * x - sign * offset)
        x1 = np.abs(x) - offset
        return self.rounded(x0), self.rounded(x1)

    def aligned_words(self, words_x, words_y, tags, cycles, tag_layout):
        """(clock of beat, index j, aligned x, aligned y) for each aligned word."""
        index_bits, lane_bits = tag_layout
        valid_bit = index_bits + lane_bits
        out = []
        for k in range(len(cycles) - 1):
            first, second = int(tags[k]), int(tags[k + 1])
            if not ((first >> valid_bit) & 1 and (second >> valid_bit) & 1):
                continue
            if int(cycles[k + 1]) != int(cycles[k]) + 1:
                continue
            lane = (first >> index_bits) & ((1 << lane_bits) - 1)
            index = first & ((1 << index_bits) - 1)
            aligned_x = np.concatenate([words_x[k, lane:], words_x[k + 1, :lane]])
            aligned_y = np.concatenate([words_y[k, lane:], words_y[k + 1, :lane]])
            beat_cycle = int(cycles[k + 1]) + 2 + self.hold(lane) + self.p.DT_LAT_DMAP
            out.append((beat_cycle, index, aligned_x, aligned_y))
        return out

    def run(self, words_x, words_y, tags, cycles, tag_layout, llr_enable, timestamps,
            mod16=lambda cycle: 0, first_cycle=0):
        """Returns the beats that leave on m_axis, in order.

        first_cycle is the first clock after the datapath reset, for the
        16QAM start values.
        """
        aligned = self.aligned_words(words_x, words_y, tags, cycles, tag_layout)
        level_at = [step_function(changes) for changes in self.pilot_levels(aligned, first_cycle)]
        ts_cycles = np.array([c for c, _ in timestamps], dtype=np.int64)
        beats = []
        scale = [(K_START, D_RESET, K16_RESET, C_RESET)] * 2
        # The estimate of superframe s is applied at word 0 of s + 2, so one
        # finished estimate waits a superframe (section 4.11.5)
        finished = None
        waiting = None
        sums = None
        open_frame = False
        last_clock = -1
        word0_clock = None
        # A timestamp belongs to the first marker position after it, sent or not
        marker_before = None
        for beat_cycle, index, aligned_x, aligned_y in aligned:
            # Clock a of this aligned word (section 4.11.3)
            clock_a = beat_cycle - self.p.DT_LAT_DMAP
            if index == 0:
                # An estimate counts only if LLRs stayed enabled from the
                # measured superframe's word 0 to this one
                since = waiting[0] if waiting is not None else word0_clock
                enabled = since is not None and \
                    llr_enable.first_low(since - 1, clock_a) is None
                if not enabled:
                    scale = [self.held_start(llr_enable, level_at[pol], first_cycle, clock_a)
                             for pol in range(2)]
                elif waiting is not None:
                    scale = waiting[1]
                waiting = finished
                finished = None
                sums = [[0, 0], [0, 0]]
                word0_clock = clock_a
            if sums is not None:
                for pol, symbols in enumerate((aligned_x, aligned_y)):
                    for slot in self.pilot_slots[index]:
                        number = self.P * index + slot
                        pilot_index = (number - self.p.TRAIN_LEN) // self.p.PILOT_GAP
                        if pilot_index >= self.n_estimate:
                            continue
                        known = self.frame.pilots[pol][pilot_index]
                        i, q = int(symbols[slot].real), int(symbols[slot].imag)
                        sums[pol][0] += int(known.real) * i + int(known.imag) * q
                        sums[pol][1] += i * i + q * q
                if index == self.words - 1:
                    finished = (word0_clock, [self.scale(*sums[pol])[0] for pol in range(2)])
                    sums = None

            if open_frame:
                abort_at = llr_enable.first_low(last_clock, beat_cycle - 1)
                if abort_at is not None:
                    beats.append(Beat(abort_at + 1, self._zero(), 0, last=True, abort=True))
                    open_frame = False
            last_clock = beat_cycle - 1
            if index < self.train_words:
                continue
            marker = index == self.train_words
            stamped = False
            timestamp = 0
            if marker:
                position = int(np.searchsorted(ts_cycles, beat_cycle - TS_LEAD, side="right")) - 1
                stamped = position >= 0 and (marker_before is None
                                             or ts_cycles[position] > marker_before - TS_LEAD)
                timestamp = timestamps[position][1] if stamped else 0
                marker_before = beat_cycle
            # A marker needs LLRs enabled since its own word 0 (section 4.11.6)
            since_word0 = word0_clock is not None and \
                llr_enable.first_low(word0_clock - 1, clock_a) is None
            if marker and not open_frame and llr_enable(beat_cycle - 1) and since_word0:
                open_frame = True
            elif not open_frame:
                continue
            data = np.zeros((2, self.P, 4), dtype=np.int64)
            slots = self.payload_slots[index]
            sixteen = int(mod16(beat_cycle - MOD16_LEAD))
            for pol, symbols in enumerate((aligned_x, aligned_y)):
                picked = symbols[slots]
                if sixteen:
                    data[pol, :len(slots), 0], data[pol, :len(slots), 1] = \
                        self.llr16(picked.real, scale[pol])
                    data[pol, :len(slots), 2], data[pol, :len(slots), 3] = \
                        self.llr16(picked.imag, scale[pol])
                else:
                    data[pol, :len(slots), 0] = self.llr(picked.real, scale[pol][0])
                    data[pol, :len(slots), 1] = self.llr(picked.imag, scale[pol][0])
            last = index == self.words - 1
            beats.append(Beat(beat_cycle, data, len(slots), sof=marker, last=last,
                              timestamp=timestamp, stamped=stamped))
            if last:
                open_frame = False
        if open_frame:
            abort_at = llr_enable.first_low(last_clock, None)
            if abort_at is not None:
                beats.append(Beat(abort_at + 1, self._zero(), 0, last=True, abort=True))
        return beats

    def _zero(self):
        return np.zeros((2, self.P, 4), dtype=np.int64)

    def tuser(self, beat):
        p = self.p
        return (int(beat.sof) << p.DT_TUSER_SOF) | (int(beat.abort) << p.DT_TUSER_ABORT) \
            | (beat.count << p.DT_TUSER_CNT_LSB) | (beat.timestamp << p.DT_TUSER_TS_LSB) \
            | (int(beat.stamped) << p.DT_TUSER_TS_VALID)
