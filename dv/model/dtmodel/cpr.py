# ============================================================================
# cpr.py : carrier phase recovery model (Viterbi-Viterbi, unwrap, pilots)
# ============================================================================
import numpy as np

from .fixed import sat
from .frame import Frame

HALF_WINDOW = 16
TANGENTS    = (403, 1243, 2189, 3362)
TEST_PHASES = np.arange(-16, 16)
DISTANCE_LIMIT = 31
CHUNK       = 1 << 15
SCORE_UP    = 32
SCORE_UP16  = 8
ERR_POWER_SYMBOLS = 2048
ERR_POWER_SHIFT   = 11
ERR_POWER_NONE    = 65535
ERR_POWER_DELAY   = 3


def phasor_table():
    tp = np.arange(-16, 16)
    angle = 2 * np.pi * tp / 128
    return (np.floor(511 * np.cos(angle) + 0.5).astype(np.int64),
            np.floor(511 * np.sin(angle) + 0.5).astype(np.int64))


def fourth_power(real, imag):
    real = np.asarray(real, dtype=np.int64)
    imag = np.asarray(imag, dtype=np.int64)
    a = (real + imag) * (real - imag)
    b = 2 * real * imag
    a2 = sat(a >> 8, 12)
    b2 = sat(b >> 8, 12)
    c = (a2 + b2) * (a2 - b2)
    d = 2 * a2 * b2
    return sat(c >> 6, 14), sat(d >> 6, 14)


def test_phase(v_real, v_imag):
    """tp in [-16, 15] from the window sum V."""
    x = np.abs(v_real)
    y = np.abs(v_imag)
    swap = y > x
    u = np.where(swap, y, x)
    v = np.where(swap, x, y)
    count = sum((4096 * v > t * u).astype(np.int64) for t in TANGENTS)
    s = np.where(swap, 8 - count, count)
    q = np.select([(v_real >= 0) & (v_imag >= 0), (v_real < 0) & (v_imag >= 0),
                   (v_real < 0) & (v_imag < 0)], [s, 16 - s, 16 + s], 32 - s) % 32
    tp = (q + 16) % 32
    return np.where(tp >= 16, tp - 32, tp)


def search_table():
    angle = 2 * np.pi * TEST_PHASES / 128
    return (np.floor(64 * np.cos(angle) + 0.5).astype(np.int64),
            np.floor(64 * np.sin(angle) + 0.5).astype(np.int64))


def grid_half(level):
    """Grid level Lc of the search for the word's L, a little inside L / 2."""
    return (31 * np.asarray(level, dtype=np.int64) + 32) >> 6


def grid_level(values, level):
    """Nearest level of the half-scale 16QAM grid, Lc or 3 Lc, by sign."""
    magnitude = np.abs(values)
    nearest = np.where(magnitude < 2 * level, level, 3 * level)
    return np.where(values < 0, -nearest, nearest)


def search_distances(real, imag, level):
    """d_k of every symbol for the 32 test phases, (n, 32)."""
    cos, sin = search_table()
    coarse_real = (np.asarray(real, dtype=np.int64) >> 2)[:, None]
    coarse_imag = (np.asarray(imag, dtype=np.int64) >> 2)[:, None]
    half = grid_half(level)[:, None]
    r_real = (coarse_real * cos + coarse_imag * sin + 16) >> 5
    r_imag = (coarse_imag * cos - coarse_real * sin + 16) >> 5
    h_real = np.minimum(np.abs(r_real - grid_level(r_real, half)), DISTANCE_LIMIT)
    h_imag = np.minimum(np.abs(r_imag - grid_level(r_imag, half)), DISTANCE_LIMIT)
    return h_real * h_real + h_imag * h_imag


def blind_phase_search(real, imag, level, valid):
    """tp_bps of every symbol of a flat stream; invalid symbols count as zero."""
    count = real.size
    out = np.empty(count, dtype=np.int64)
    span = 2 * HALF_WINDOW + 1
    for start in range(0, count, CHUNK):
        low = max(0, start - HALF_WINDOW)
        high = min(count, start + CHUNK + HALF_WINDOW)
        distance = search_distances(real[low:high], imag[low:high], level[low:high])
        distance[~valid[low:high]] = 0
        pad_front = HALF_WINDOW - (start - low)
        pad_back = HALF_WINDOW - (high - min(count, start + CHUNK))
        padded = np.concatenate([np.zeros((pad_front, 32), dtype=np.int64), distance,
                                 np.zeros((pad_back, 32), dtype=np.int64)])
        total = np.concatenate([np.zeros((1, 32), dtype=np.int64), np.cumsum(padded, axis=0)])
        sums = total[span:] - total[:-span]
        out[start:start + sums.shape[0]] = TEST_PHASES[np.argmin(sums, axis=1)]
    return out


def decision_error(real, imag, level, mod16):
    """e = y' - dec(y') on the fixed grid of level L, per part."""
    level = np.asarray(level, dtype=np.int64)
    mod16 = np.asarray(mod16, dtype=bool)

    def part(values):
        magnitude = np.abs(values)
        nearest = np.where(mod16 & (magnitude >= 2 * level), 3 * level, level)
        decision = np.where(values < 0, -nearest, nearest)
        return sat(values - decision, 10)
    return part(np.asarray(real, dtype=np.int64)), part(np.asarray(imag, dtype=np.int64))


def turn_back(real, imag, tp, table):
    c = table[0][tp + 16]
    s = table[1][tp + 16]
    return (sat((real * c + imag * s + 256) >> 9, 10),
            sat((imag * c - real * s + 256) >> 9, 10))


def quarter_turns(real, imag, turns):
    """(real + j imag) * (-j)^turns with saturation of the negated parts."""
    out_real = np.select([turns == 0, turns == 1, turns == 2], [real, imag, sat(-real, 10)],
                         sat(-imag, 10))
    out_imag = np.select([turns == 0, turns == 1, turns == 2], [imag, sat(-real, 10),
                                                                 sat(-imag, 10)], real)
    return out_real, out_imag


class Cpr:
    """Clock-indexed model of dt_cpr."""

    def __init__(self, P, frame_len=8192, train_len=64, pilot_gap=32):
        self.P = P
        self.frame = Frame(frame_len, train_len, pilot_gap)
        self.frame_len = frame_len
        self.lookahead = -(-HALF_WINDOW // P)
        # The output waits for the pilot that confirms a decision
        self.confirm_words = -(-pilot_gap // P)
        self.wait = max(4, self.confirm_words)
        self.latency = 9 + self.wait + self.lookahead
        self.pilot_gap = pilot_gap
        self.eq_latency = 6 + self.lookahead
        self.table = phasor_table()

    def estimates(self, words, valid, mod16=None, level=None):
        """Per clock and lane: tp and y' for one polarization. mod16 and level
        are the word's ctl_mod16 and ctl_eq_dd_level, per clock."""
        clocks = words.shape[0]
        real = np.where(valid[:, None], words.real, 0).astype(np.int64)
        imag = np.where(valid[:, None], words.imag, 0).astype(np.int64)
        a4, b4 = fourth_power(real, imag)
        a4 = np.where(valid[:, None], a4, 0).reshape(-1)
        b4 = np.where(valid[:, None], b4, 0).reshape(-1)
        pad = np.zeros(HALF_WINDOW, dtype=np.int64)
        cum_a = np.concatenate([[0], np.cumsum(np.concatenate([pad, a4, pad]))])
        cum_b = np.concatenate([[0], np.cumsum(np.concatenate([pad, b4, pad]))])
        span = 2 * HALF_WINDOW + 1
        v_real = (cum_a[span:] - cum_a[:-span])[:clocks * self.P]
        v_imag = (cum_b[span:] - cum_b[:-span])[:clocks * self.P]
        tp = test_phase(v_real, v_imag).reshape(clocks, self.P)
        if mod16 is not None and np.any(mod16):
            lanes = np.repeat(valid, self.P)
            levels = np.repeat(np.asarray(level, dtype=np.int64), self.P)
            searched = blind_phase_search(real.reshape(-1), imag.reshape(-1), levels, lanes)
            tp = np.where(np.asarray(mod16, dtype=bool)[:, None],
                          searched.reshape(clocks, self.P), tp)
        y_real, y_imag = turn_back(real, imag, tp, self.table)
        return tp, y_real, y_imag

    def known(self, pol, number):
        """Known symbol of a pilot lane: a training symbol below TRAIN_LEN,
        a pilot above it."""
        if number < self.frame.train_len:
            return self.frame.training[pol][number]
        return self.frame.pilots[pol][(number - self.frame.train_len) // self.frame.pilot_gap]

    def pilot_lanes(self, tag, tag_layout):
        index_bits, lane_bits = tag_layout
        word = tag & ((1 << index_bits) - 1)
        start = (tag >> index_bits) & ((1 << lane_bits) - 1)
        number = (self.P * word + np.arange(self.P) - start) % self.frame_len
        lanes = np.nonzero(number % self.pilot_gap == 0)[0]
        return lanes, number[lanes]

    def lane_numbers(self, tags, tag_layout):
        """Superframe symbol number and pilot mask of every lane of every word."""
        index_bits, lane_bits = tag_layout
        tags = np.asarray(tags, dtype=np.int64)
        word = tags & ((1 << index_bits) - 1)
        start = (tags >> index_bits) & ((1 << lane_bits) - 1)
        tag_valid = ((tags >> (index_bits + lane_bits)) & 1).astype(bool)
        number = (self.P * word[:, None] + np.arange(self.P)[None, :] - start[:, None]) \
            % self.frame_len
        pilot = (number % self.pilot_gap == 0) & tag_valid[:, None]
        return number, pilot, tag_valid

    def unwrap(self, tp, active, segment):
        """Quadrant count per lane of the active words, carry reset per segment."""
        rows = np.nonzero(active)[0]
        out = np.zeros(tp.shape, dtype=np.int64)
        if not rows.size:
            return out
        flat = tp[rows].reshape(-1)
        seg = np.repeat(segment[rows], self.P)
        previous = np.concatenate([[0], flat[:-1]])
        first = np.concatenate([[True], seg[1:] != seg[:-1]])
        previous[first] = 0
        d = flat - previous
        delta = np.where(d < -16, 1, np.where(d > 15, -1, 0))
        total = np.cumsum(delta)
        start = np.maximum.accumulate(np.where(first, np.arange(flat.size), 0))
        qu = (total - (total[start] - delta[start])) % 4
        out[rows] = qu.reshape(-1, self.P)
        return out

    def wrapped_steps(self, tp, active, segment):
        """d + 32 delta of every lane of the active words, carry as in unwrap."""
        rows = np.nonzero(active)[0]
        out = np.zeros(tp.shape, dtype=np.int64)
        if not rows.size:
            return out
        flat = tp[rows].reshape(-1)
        seg = np.repeat(segment[rows], self.P)
        previous = np.concatenate([[0], flat[:-1]])
        previous[np.concatenate([[True], seg[1:] != seg[:-1]])] = 0
        out[rows] = ((flat - previous + 16) % 32 - 16).reshape(-1, self.P)
        return out

    def full_windows(self, valid):
        """Lanes whose 33-symbol window lies in valid words only, (clocks, P).
        Clocks outside the record count as invalid."""
        clocks = valid.shape[0]
        lanes = np.arange(self.P)
        full = np.ones((clocks, self.P), dtype=bool)
        reach_words = -(-HALF_WINDOW // self.P)
        for shift in range(-reach_words, reach_words + 1):
            reach = (shift >= (lanes - HALF_WINDOW) // self.P) & \
                (shift <= (lanes + HALF_WINDOW) // self.P)
            neighbour = np.zeros(clocks, dtype=bool)
            low, high = max(0, -shift), min(clocks, clocks - shift)
            neighbour[low:high] = valid[low + shift:high + shift]
            full &= ~reach[None, :] | neighbour[:, None]
        return full

    def lock_track(self, tp, active, segment, mode, valid):
        """Lock score and cpr_lock after each active word, (clock, score, lock).
        A lane whose window reaches a word with foe_valid low is never rough."""
        need = np.where(mode, max(1, 3 * self.P // 16), 1)
        step = np.where(mode, SCORE_UP16, SCORE_UP)
        full = self.full_windows(np.asarray(valid, dtype=bool))
        rough = np.zeros(tp[0].shape[0], dtype=bool)
        for pol in range(2):
            steps = np.abs(self.wrapped_steps(tp[pol], active, segment))
            rough |= np.sum((steps >= 8) & full, axis=1) >= need
        track = []
        previous_segment = None
        for t in np.nonzero(active)[0]:
            if segment[t] != previous_segment:
                previous_segment = segment[t]
                score, lock = 255, False
            score = min(255, score + int(step[t])) if rough[t] else max(0, score - 1)
            if score == 0:
                lock = True
            elif score >= 128:
                lock = False
            track.append((int(t), score, lock))
        return track

    def pilot_terms(self, t, lane, number, y_real, y_imag):
        """g_T(z) for T = 0..3 of both polarizations at one pilot lane."""
        terms = []
        for pol in range(2):
            known = self.known(pol, int(number[t, lane]))
            p_i, p_q = int(known.real), int(known.imag)
            yi, yq = int(y_real[pol][t, lane]), int(y_imag[pol][t, lane])
            z_i, z_q = p_i * yi + p_q * yq, p_i * yq - p_q * yi
            terms.append((z_i, z_q, -z_i, -z_q))
        return terms

    def decide(self, active, segment, pilot, number, tp, qu, y_real, y_imag, quads):
        """Pilot decisions o per (clock, lane) and the initial quadrant per clock.

        Decisions do not depend on the applied offset, so they are made in a
        first pass over the words, with R, the count of disagreeing words and
        the kappa_free of the last pilot word.
        """
        decisions, quad_at = {}, {}
        previous_segment = None
        for t in np.nonzero(active)[0]:
            if segment[t] != previous_segment:
                previous_segment = segment[t]
                phase_diff, phase_valid, disagree, last_free = 0, False, 0, None
                quad_applied = False
                later = [item for item in quads if item[0] >= t]
                quad_choice = later[0] if later else None
            if quad_choice is not None and not quad_applied and \
                    t + self.latency >= quad_choice[0] + 3 + self.wait:
                quad_at[int(t)] = quad_choice[1]
                quad_applied = True
            if not (quad_applied and pilot[t].any()):
                continue

            lanes = np.nonzero(pilot[t])[0]
            free = {}
            for lane in lanes:
                terms = self.pilot_terms(t, lane, number, y_real, y_imag)
                single = [terms[pol].index(max(terms[pol])) for pol in range(2)]
                free[lane] = (single, (single[0] - single[1]) % 4, terms)
            first_free = free[lanes[0]][1]

            def kappa_of_r(lane):
                tpx, tpy = int(tp[0][t, lane]), int(tp[1][t, lane])
                return ((phase_diff - 8 * (tpx - tpy) + 128) % 1024) >> 8

            reload = False
            if phase_valid:
                disagree = disagree + 1 if first_free != kappa_of_r(lanes[0]) else 0
                reload = disagree >= 4

            last_d = None
            for lane in lanes:
                single, kappa_free, terms = free[lane]
                if phase_valid:
                    kappa = kappa_free if reload else kappa_of_r(lane)
                    scores = [terms[0][turn] + terms[1][(turn - kappa) % 4] for turn in range(4)]
                    turn_x = scores.index(max(scores))
                    turn_y = (turn_x - kappa) % 4
                else:
                    turn_x, turn_y = single
                    kappa = kappa_free
                qux, quy = int(qu[0][t, lane]), int(qu[1][t, lane])
                decisions[(int(t), int(lane))] = ((turn_x - qux) % 4, (turn_y - quy) % 4)
                tpx, tpy = int(tp[0][t, lane]), int(tp[1][t, lane])
                last_d = (8 * (32 * kappa + tpx - tpy)) % 1024

            if phase_valid and reload:
                phase_diff, disagree = last_d, 0
            elif phase_valid:
                error = ((last_d - phase_diff + 512) % 1024) - 512
                phase_diff = (phase_diff + (error >> 3)) % 1024
            elif last_free is not None and first_free == last_free:
                phase_diff, phase_valid, disagree = last_d, True, 0
            last_free = first_free
        return decisions, quad_at

    def offsets(self, active, segment, decisions, quad_at, clocks):
        """Applied offset of every lane: the initial quadrant, then each
        decision that the pilot PILOT_GAP symbols later confirms."""
        lane_offset = np.zeros((2, clocks, self.P), dtype=np.int64)
        for pol in range(2):
            offset = 0
            previous_segment = None
            for t in np.nonzero(active)[0]:
                if segment[t] != previous_segment:
                    previous_segment = segment[t]
                    offset = 0
                if int(t) in quad_at:
                    offset = (offset - ((quad_at[int(t)] >> (2 * pol)) & 3)) % 4
                lane_offset[pol, t] = offset
                for lane in range(self.P):
                    decision = decisions.get((int(t), lane))
                    if decision is None or decision[pol] == offset:
                        continue
                    ahead = divmod(int(t) * self.P + lane + self.pilot_gap, self.P)
                    after = decisions.get(ahead)
                    if after is not None and ahead[0] < clocks and \
                            segment[ahead[0]] == segment[t] and after[pol] != decision[pol]:
                        continue
                    offset = decision[pol]
                    lane_offset[pol, t, lane:] = offset
        return lane_offset

    def run(self, foe_x, foe_y, tags, valid, enable, quad_events, tag_layout, mod16=None,
            level=None):
        """Clock-indexed inputs from reset. Returns per clock the outputs
        (cpr_x, cpr_y) for valid words and the pilot errors per word, element
        2k + pol for the k-th pilot in lane order. The
        decision-error stream is left in self.eq_words as (clock, test
        phases (2, P), errors (2, P)). mod16 and level are callables of the
        clock, as enable; without them every word is QPSK."""
        clocks = foe_x.shape[0]
        valid = np.asarray(valid, dtype=bool)
        words = (foe_x, foe_y)
        enabled = np.array([bool(enable(t)) for t in range(clocks)])
        active = valid & enabled
        segment = np.cumsum(~enabled)
        if mod16 is not None:
            mode = np.array([bool(mod16(t)) for t in range(clocks)])
            levels = np.array([int(level(t)) for t in range(clocks)], dtype=np.int64)
        else:
            mode = np.zeros(clocks, dtype=bool)
            levels = np.zeros(clocks, dtype=np.int64)

        estimates = [self.estimates(w, valid, mode, levels) for w in words]
        tp = [e[0] for e in estimates]
        y_real = [e[1] for e in estimates]
        y_imag = [e[2] for e in estimates]
        qu = [self.unwrap(tp[pol], active, segment) for pol in range(2)]
        self.lock_words = self.lock_track(tp, active, segment, mode, valid)

        self.eq_words = []
        for t in np.nonzero(active)[0]:
            errors = []
            for pol in range(2):
                e_real, e_imag = decision_error(y_real[pol][t], y_imag[pol][t], levels[t],
                                                mode[t])
                errors.append(e_real + 1j * e_imag)
            self.eq_words.append((int(t) + self.eq_latency,
                                  np.array([tp[0][t], tp[1][t]]), np.array(errors)))
        number, pilot, tag_valid = self.lane_numbers(tags, tag_layout)

        pilot_errors = {}
        for t in np.nonzero(valid & tag_valid & pilot.any(axis=1))[0]:
            errors = []
            for lane in np.nonzero(pilot[t])[0]:
                for pol in range(2):
                    known = self.known(pol, int(number[t, lane]))
                    p_i, p_q = int(known.real), int(known.imag)
                    i, q = int(words[pol][t, lane].real), int(words[pol][t, lane].imag)
                    errors.append((int(sat((p_i * i + p_q * q + 1) >> 1, 10)),
                                   int(sat((p_i * q - p_q * i + 1) >> 1, 10))))
            pilot_errors[int(t)] = errors

        decisions, quad_at = self.decide(active, segment, pilot, number, tp, qu, y_real,
                                         y_imag, sorted(quad_events))
        lane_offset = self.offsets(active, segment, decisions, quad_at, clocks)

        out = []
        for pol in range(2):
            turns = (qu[pol] + lane_offset[pol]) % 4
            o_real, o_imag = quarter_turns(y_real[pol], y_imag[pol], turns)
            result = o_real + 1j * o_imag
            passthrough = valid & ~enabled
            result[passthrough] = words[pol][passthrough]
            out.append(result)
        return out[0], out[1], pilot_errors


# ---- Decision-error power -----------------------------------------------------------
def _low_spans(enable_changes):
    """[first, last] clock spans of ctl_cpr_en low from its (clock, value) changes,
    low from reset to the first change; the last span may be open (last None)."""
    spans = []
    low_from = 0
    for clock, value in enable_changes:
        if value and low_from is not None:
            if clock > low_from:
                spans.append((low_from, clock - 1))
            low_from = None
        elif not value and low_from is None:
            low_from = clock
    if low_from is not None:
        spans.append((low_from, None))
    return spans


def error_power_changes(eq_words, enable_changes, P):
    """cpr_err_power_x and cpr_err_power_y as (clock, x, y) at every change
    from their reset value. eq_words are (clock of cpr_eq_valid, test phases,
    errors (2, P)) as Cpr.run leaves them, and enable_changes the (clock,
    ctl_cpr_en) changes at the input from reset. A word at clock k is summed
    in k + 2 if ctl_cpr_en is high in k to k + 2, a window's value is out from
    k + 3, and a clock with ctl_cpr_en low clears the windows and sets the
    outputs from the next clock."""
    spans = _low_spans(sorted(enable_changes))
    per_window = ERR_POWER_SYMBOLS // P
    events = [(int(first), 0, None) for first, _ in spans]
    for clock, _, errors in eq_words:
        errors = np.asarray(errors)
        energy = (errors.real.astype(np.int64) ** 2 + errors.imag.astype(np.int64) ** 2).sum(axis=1)
        events.append((int(clock) + 2, 1, (int(clock), energy)))
    events.sort(key=lambda item: (item[0], item[1]))

    def blocked(first, last):
        for low, high in spans:
            if low <= last and (high is None or high >= first):
                return True
        return False

    value = (ERR_POWER_NONE, ERR_POWER_NONE)
    sums = [0, 0]
    count = 0
    changes = []
    for at, kind, payload in events:
        if kind == 0:
            sums, count = [0, 0], 0
            new = (ERR_POWER_NONE, ERR_POWER_NONE)
            if new != value:
                changes.append((at + 1, new[0], new[1]))
            value = new
            continue
        clock, energy = payload
        if blocked(clock, clock + 2):
            continue
        sums = [sums[pol] + int(energy[pol]) for pol in range(2)]
        count += 1
        if count == per_window:
            new = tuple(min(ERR_POWER_NONE, total >> ERR_POWER_SHIFT) for total in sums)
            if new != value:
                changes.append((clock + ERR_POWER_DELAY, new[0], new[1]))
            value = new
            sums, count = [0, 0], 0
    return changes
