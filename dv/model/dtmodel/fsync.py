# ============================================================================
# fsync.py : frame synchronization model (search, tag, quadrant, timestamp)
# ============================================================================
import numpy as np

from .eqa import centroid
from .fixed import sat
from .frame import Frame

SCAN    = 0
CONFIRM = 1
FOUND   = 2

GROUP_DELAY_SCALE = -352454
TS_WIDTH          = 48
TS_DELAY          = 17
CENT_DELAY        = 14
CENT_PIPE         = 17
CURV_CARRIER_SHIFT = 9
QUAD_DELAY        = 8
MOVE_MAX          = 2
LAG_THR_NUM       = 5
LAG_THR_DEN       = 8
SEARCH_LAG_MIN    = 64
MISS_MAX          = 255
LAGS              = (-1, 0, 1)


def quadrant(real, imag):
    sign_i = (np.asarray(real) < 0).astype(np.int64)
    sign_q = (np.asarray(imag) < 0).astype(np.int64)
    return 2 * sign_q + (sign_i ^ sign_q)


def training_steps(symbols):
    q = quadrant(symbols.real, symbols.imag)
    return (q[1:] - q[:-1]) % 4


def sectors(words):
    """Sector of each differential product along one output stream, the
    first symbol taken against zero."""
    real = np.asarray(words.real, dtype=np.int64).reshape(-1) >> 4
    imag = np.asarray(words.imag, dtype=np.int64).reshape(-1) >> 4
    before_real = np.concatenate([[0], real[:-1]])
    before_imag = np.concatenate([[0], imag[:-1]])
    re = real * (before_real + before_imag) - imag * (before_real - before_imag)
    im = real * (before_real - before_imag) + imag * (before_real + before_imag)
    return quadrant(re, im)


class FsyncParams:
    def __init__(self, P, frame_len, train_len, pilot_gap):
        self.P = P
        self.frame_len = frame_len
        self.train_len = train_len
        self.depth = -(-(train_len - 1) // P)
        self.words = frame_len // P
        self.log2p = int(np.log2(P))
        self.act_delay = 4 + self.log2p
        self.frame = Frame(frame_len, train_len, pilot_gap)
        self.steps = [training_steps(seq) for seq in self.frame.training]
        # Mean terms of the training differences, and the noise-free metric
        self.means = [complex(np.rint(np.sum(1j ** (-steps.astype(float)))))
                      for steps in self.steps]
        length = train_len - 1
        self.energy = 2 * length * length - sum(int(abs(k) ** 2 + 0.5) for k in self.means)
        self.output_energy = [length * length - int(abs(k) ** 2 + 0.5) for k in self.means]
        # A shorter training scores a lag one off as high as the right lag
        self.search_lag = train_len >= SEARCH_LAG_MIN


def output_metrics(fp, words_x, words_y):
    """Metrics (n_words, P + 2, 2, 4) of each output against each sequence
    and conjugation, for start lanes -1 .. P of the candidate word delivered
    with each valid word. The last index is 2*s + c, s the sequence (0 X,
    1 Y) and c the conjugation."""
    count = words_x.shape[0]
    P = fp.P
    history = (fp.depth + 1) * P
    length = fp.train_len - 1
    out = np.zeros((count, P + 2, 2, 4), dtype=np.int64)
    for output, words in enumerate((words_x, words_y)):
        dq = np.concatenate([np.zeros(history + 1, dtype=np.int64), sectors(words), [0]])
        phasor = np.array([1, 1j, -1, -1j])[dq]
        # Lane -1 of a word is the last lane of the word before it
        starts = history + (np.arange(count)[:, None] - fp.depth) * P \
            + np.arange(-1, P + 1)[None, :] + 1
        window = np.zeros(starts.shape, dtype=complex)
        for n in range(1, length + 1):
            window += phasor[starts + n]
        for sequence, (steps, mean) in enumerate(zip(fp.steps, fp.means)):
            even = np.zeros(starts.shape, dtype=complex)
            odd = np.zeros(starts.shape, dtype=complex)
            for n in range(1, length + 1):
                k = steps[n - 1]
                term = phasor[starts + n] * (1j ** (-k))
                if k % 2 == 0:
                    even += term
                else:
                    odd += term
            # The training mean is removed, so that a window of equal sectors scores 0
            plain = length * (even + odd) - window * mean
            conj = length * (even - odd) - window * np.conj(mean)
            out[:, :, output, 2 * sequence] = np.rint(np.abs(plain.real) + np.abs(plain.imag))
            out[:, :, output, 2 * sequence + 1] = np.rint(np.abs(conj.real) + np.abs(conj.imag))
    return out


def own_metrics(per_output, h):
    """Metric of each output under hypothesis h = {swap, conj}, (..., 2)."""
    swap, conj = h >> 1, h & 1
    x = per_output[..., 0, 2 * swap + conj]
    y = per_output[..., 1, 2 * (1 - swap) + conj]
    return np.stack([x, y], axis=-1)


def search_lag(fp, window, h):
    """Lag and match of each output at a search check. window: the output
    metrics (3, 2, 4) at start lanes Lf - 1, Lf and Lf + 1. Returns
    [(lag, match)] for outputs X and Y."""
    own = own_metrics(np.asarray(window), h)
    out = []
    for output in range(2):
        sequence = output ^ (h >> 1)
        metric = {lag: int(own[lag + 1, output]) for lag in LAGS}
        if metric[0] >= metric[-1] and metric[0] >= metric[1]:
            lag = 0
        elif metric[-1] >= metric[1]:
            lag = -1
        else:
            lag = 1
        match = LAG_THR_DEN * metric[lag] >= LAG_THR_NUM * fp.output_energy[sequence]
        out.append((lag, match))
    return out


def movable_lag(results):
    """One output matches on time and the other one symbol off."""
    on_time = [lag == 0 and match for lag, match in results]
    off = [lag != 0 and match for lag, match in results]
    return any(on_time) and any(off)


def search_lagged(fp, results):
    """Verdict of a search check, which the frame state acts on: a movable
    lag, and never with a training shorter than SEARCH_LAG_MIN."""
    return fp.search_lag and movable_lag(results)


def cleared_while_low(steps, enable):
    """A [(first clock, value)] step list cleared from the clock after every
    clock at which enable is 0."""
    out = []
    for index, (start, value) in enumerate(steps):
        end = steps[index + 1][0] if index + 1 < len(steps) else None
        out.append((start, value))
        if not value:
            continue
        low = enable.first_low(start - 1, None if end is None else end - 1)
        if low is not None and (end is None or low + 1 < end):
            out.append((low + 1, False))
    merged = out[:1]
    for start, value in out[1:]:
        if value != merged[-1][1]:
            merged.append((start, value))
    return merged


def search_metrics(fp, words_x, words_y):
    """Metrics (n_words, P, 4) of the candidates delivered with each valid word."""
    per_output = output_metrics(fp, words_x, words_y)[:, 1:fp.P + 1]
    return np.stack([own_metrics(per_output, h).sum(axis=-1) for h in range(4)], axis=-1)


def training_symbols(words, rows, start_lane, P, train_len):
    """Received training symbols r[0 .. TRAIN_LEN-1] of one polarization."""
    received = np.zeros(train_len, dtype=complex)
    for offset, row in enumerate(rows):
        for lane in range(P):
            m = P * offset + lane - start_lane
            if 0 <= m < train_len:
                received[m] = words[row, lane]
    return received


def lag_sums(received, known):
    """S_l as (S_lI, S_lQ) for l = -1, 0, +1 over n = 1 .. TRAIN_LEN-2, and
    the amplitude sum A of the whole training."""
    length = len(known)
    parts_i = [int(value) for value in np.asarray(received).real]
    parts_q = [int(value) for value in np.asarray(received).imag]
    sums = {}
    for lag in LAGS:
        s_i = s_q = 0
        for n in range(1, length - 1):
            a, b = int(known[n].real), int(known[n].imag)
            i, q = parts_i[n + lag], parts_q[n + lag]
            s_i += a * i + b * q
            s_q += a * q - b * i
        sums[lag] = (s_i, s_q)
    amplitude = sum(abs(i) + abs(q) for i, q in zip(parts_i, parts_q))
    return sums, amplitude


def lag_decision(sums, amplitude):
    """Lag of one polarization and whether it matches there."""
    power = {lag: s_i * s_i + s_q * s_q for lag, (s_i, s_q) in sums.items()}
    if power[0] >= power[-1] and power[0] >= power[1]:
        lag = 0
    elif power[-1] >= power[1]:
        lag = -1
    else:
        lag = 1
    return lag, 2 * power[lag] >= amplitude * amplitude


def lock_function(checks, timeline):
    """fsync_lock by clock: from a quadrant's clock while found stays 1 and
    no check in lock has cleared it."""
    starts = np.array([item[0] for item in timeline])
    found_at = [item[1] for item in timeline]
    rises = [check["at"] for check in checks if check["quad"] is not None]
    falls = [check["at"] for check in checks if check["unlock"]]

    def lock_at(cycle):
        for rise in rises:
            if rise > cycle:
                break
            if any(rise < fall <= cycle for fall in falls):
                continue
            first = int(np.searchsorted(starts, rise, side="right")) - 1
            last = int(np.searchsorted(starts, cycle, side="right")) - 1
            if all(found_at[first:last + 1]):
                return True
        return False
    return lock_at


class Fsync:
    """Word-level model of dt_fsync on the recorded input and cpr streams."""

    def __init__(self, P, frame_len=8192, train_len=64, pilot_gap=32):
        self.fp = FsyncParams(P, frame_len, train_len, pilot_gap)

    def matches(self, metric):
        return 8 * int(metric) >= 5 * self.fp.energy

    # ---- Frame state ---------------------------------------------------------------
    def frame_state(self, metrics, cycles, enable, per_output=None, quad_enable=None,
                    reload=lambda clock: 0):
        """Timeline of (first clock of effect, found, Lf, cf, hf).

        With per_output (output_metrics of the same words), the lag checks
        of the search are kept in self.lag_checks, each with the clock of
        its fsync_move and fsync_lagged, the results of both outputs,
        whether the lag is movable, the row move and the first clock of its
        found run, and fsync_lagged in self.lagged as [(first clock,
        value)]. quad_enable and reload give ctl_quad_en and eqa_reload by
        clock, and both block only the row move."""
        fp = self.fp
        P = fp.P
        flat = metrics.reshape(metrics.shape[0], -1)
        best = np.argmax(flat, axis=1)
        best_metric = flat[np.arange(flat.shape[0]), best]
        state = SCAN
        window = None
        window_best = None
        candidate = (0, 0, 0)
        hits = misses = 0
        found = False
        timeline = [(0, False, 0, 0, 0)]
        self.search_checks = []
        self.lag_checks = []
        self.lagged = [(0, False)]
        self._loaded = [(0, False)]
        found_start, moves = None, 0
        previous_act = -1
        # The cleared history delivers no candidate until D + 1 words are in
        for w in range(fp.depth, metrics.shape[0]):
            act = int(cycles[w]) + fp.act_delay
            counter = (w - fp.depth) % fp.words
            was_found = found
            if not enable(act) or enable.low_between(previous_act, act):
                state, window, found, hits, misses = SCAN, None, False, 0, 0
                candidate = (0, 0, 0)
                if not enable(act):
                    previous_act = act
                    if was_found != found:
                        timeline.append((act + 1, False, 0, 0, 0))
                    continue
            previous_act = act
            if state == SCAN:
                if window is None:
                    window = 0
                    window_best = None
                lane, h = divmod(int(best[w]), 4)
                if window_best is None or best_metric[w] > window_best[0]:
                    window_best = (int(best_metric[w]), lane, counter, h)
                window += 1
                if window == fp.words:
                    if self.matches(window_best[0]):
                        candidate = window_best[1:]
                        hits = 1
                        state = CONFIRM
                    window = None
            elif counter == candidate[1]:
                passed = self.matches(metrics[w, candidate[0], candidate[2]])
                if state == CONFIRM:
                    if passed:
                        hits += 1
                        if hits == 3:
                            state, found, misses = FOUND, True, 0
                            found_start, moves = act + 1, 0
                    else:
                        state, window = SCAN, None
                else:
                    self.search_checks.append((act, passed))
                    misses = 0 if passed else misses + 1
                    if misses == 3:
                        state, window, found = SCAN, None, False

                # The check that clears found still loads the flag, but moves no row
                if per_output is not None and (found or was_found):
                    held = not found or (quad_enable is not None and quad_enable(act)) \
                        or moves >= MOVE_MAX or reload(act)
                    moves += self._lag_check(per_output[w], candidate, act, found_start,
                                             held)
            if found != was_found or (found and timeline[-1][2:] != candidate):
                timeline.append((act + 1, found) + tuple(candidate))
        self.lagged = cleared_while_low(self._loaded, enable)
        return timeline

    def _lag_check(self, per_output, candidate, act, found_start, held):
        """Lag check of the search at the check of clock act; returns the
        number of rows moved (0 or 1). held blocks the move."""
        lane, _, h = candidate
        results = search_lag(self.fp, per_output[lane:lane + 3], h)
        lagged = search_lagged(self.fp, results)
        move = None
        if lagged and not held:
            # Outputs here are dt_mimo's, before the exchange, so each is its own row
            output = [lag != 0 and match for lag, match in results].index(True)
            move = (output, 1 if results[output][0] > 0 else 0)
        self.lag_checks.append({"at": act + 1, "results": results, "lagged": lagged,
                                "move": move, "epoch": found_start})
        self._loaded.append((act + 1, lagged))
        return int(move is not None)

    # ---- In-line stage -----------------------------------------------------------------
    def inline(self, words_x, words_y, cycles, timeline):
        fp = self.fp
        starts = np.array([item[0] for item in timeline])
        position = np.searchsorted(starts, cycles, side="right") - 1
        found = np.array([timeline[i][1] for i in position], dtype=bool)
        lane = np.array([timeline[i][2] for i in position]) * found
        word = np.array([timeline[i][3] for i in position])
        h = np.array([timeline[i][4] for i in position]) * found
        swap, conj = h >> 1, h & 1
        u = np.where(swap[:, None] == 1, words_y, words_x)
        v = np.where(swap[:, None] == 1, words_x, words_y)

        def conjugate(values, flag):
            negated = sat(-values.imag.astype(np.int64), 10)
            return np.where(flag[:, None] == 1, values.real + 1j * negated, values)
        out_x = conjugate(u, conj)
        out_y = conjugate(v, conj)
        index = (np.arange(len(cycles)) - word) % fp.words * found
        tag_index = index
        tag = (found.astype(np.int64) << (fp.log2p + int(np.log2(fp.words)))) \
            | (lane << int(np.log2(fp.words))) | tag_index
        return out_x, out_y, tag, swap, conj, found, lane, tag_index

    # ---- Quadrant, lag and row moves ----------------------------------------------------
    def training_checks(self, cpr_x, cpr_y, cpr_tag, cpr_cycles, timeline, quad_enable,
                        tag_layout, reload=lambda clock: 0):
        """Every training at dt_cpr's output while found is 1, with the clock
        of its last word, the clock at which its result is seen, the lag,
        match and quadrant of each polarization, the quadrant or row move
        that it sends, and whether it clears the lock. reload gives
        eqa_reload by clock."""
        fp = self.fp
        index_bits, lane_bits = tag_layout
        starts = np.array([item[0] for item in timeline])
        search_moves = [(check["at"] - 1, check["epoch"])
                        for check in getattr(self, "lag_checks", []) if check["move"]]
        checks = []
        sent_epoch = None
        move_epoch, moves = None, 0
        previous_first = None
        locked = False
        k = 0
        while k < len(cpr_cycles):
            tag = int(cpr_tag[k])
            valid = tag >> (index_bits + lane_bits)
            word_index = tag & ((1 << index_bits) - 1)
            cycle = int(cpr_cycles[k])
            position = int(np.searchsorted(starts, cycle, side="right")) - 1
            if not (valid and word_index == 0 and timeline[position][1]):
                k += 1
                continue
            epoch = self._found_epoch(timeline, position)
            start_lane = (tag >> index_bits) & ((1 << lane_bits) - 1)
            rows = list(range(k, min(k + fp.depth + 1, len(cpr_cycles))))
            if len(rows) < fp.depth + 1:
                break
            results = []
            for pol, words in enumerate((cpr_x, cpr_y)):
                received = training_symbols(words, rows, start_lane, fp.P, fp.train_len)
                sums, amplitude = lag_sums(received, fp.frame.training[pol])
                lag, match = lag_decision(sums, amplitude)
                s_i, s_q = sums[0]
                q0 = int(quadrant(s_i - s_q, s_i + s_q))
                results.append((lag, match, (4 - q0) % 4))
            last = int(cpr_cycles[rows[-1]])
            if move_epoch != epoch:
                move_epoch, moves, locked, previous_first = epoch, 0, False, None
            # A training whose search check moved a row is not marked
            searched = [act for act, at_epoch in search_moves
                        if at_epoch == epoch and act < cycle]
            moved_here = bool(searched) and (previous_first is None
                                             or searched[-1] >= previous_first)
            previous_first = cycle
            total_moves = moves + len(searched)
            check = {"first": cycle, "last": last, "at": last + QUAD_DELAY,
                     "results": results, "quad": None, "move": None, "unlock": False,
                     "passed": all(lag == 0 and match and q == 0 for lag, match, q in results)}
            lagged = [lag != 0 and match for lag, match, _ in results]
            if locked and any(lagged):
                check["unlock"] = True
                locked = False
            elif quad_enable(cycle) and sent_epoch != epoch and not moved_here:
                on_time = [lag == 0 and match for lag, match, _ in results]
                lagged = [lag != 0 and match for lag, match, _ in results]
                if all(on_time):
                    check["quad"] = results[0][2] | (results[1][2] << 2)
                    sent_epoch = epoch
                    locked = True
                elif any(on_time) and any(lagged) and total_moves < MOVE_MAX and \
                        not reload(check["at"] - 1):
                    output = lagged.index(True)
                    held = int(np.searchsorted(starts, check["at"] - 1, side="right")) - 1
                    swap = timeline[held][4] >> 1
                    check["move"] = (output ^ swap, 1 if results[output][0] > 0 else 0)
                    moves += 1
            checks.append(check)
            k = rows[-1] + 1
        return checks

    def quadrant_events(self, cpr_x, cpr_y, cpr_tag, cpr_cycles, timeline, quad_enable,
                        tag_layout):
        """[(clock of fsync_quad_valid, value)]."""
        checks = self.training_checks(cpr_x, cpr_y, cpr_tag, cpr_cycles, timeline,
                                      quad_enable, tag_layout)
        return [(check["at"], check["quad"]) for check in checks if check["quad"] is not None]

    def miss_count(self, checks, timeline, enable):
        """fsync_miss_count as [(first clock, value)], from the trainings'
        checks at dt_cpr's output and the frame state's search checks in
        FOUND (self.search_checks, as (clock, passed))."""
        lock_at = lock_function(checks, timeline)

        events = [(act, 1, passed) for act, passed in self.search_checks]
        events += [(check["at"] - 1, 2, check["passed"]) for check in checks]
        events += [(int(cycle), 0, None) for cycle, value in zip(enable.cycles, enable.values)
                   if not value]
        events.sort(key=lambda item: item[:2])
        count = 0
        last_search = True
        changes = [(0, 0)]
        for clock, kind, passed in events:
            if kind == 0:
                if count:
                    changes.append((clock + 1, 0))
                count = 0
                continue
            if kind == 1:
                last_search = passed
                failed = not passed
            else:
                failed = not passed and last_search
            if failed and lock_at(clock) and count < MISS_MAX:
                count += 1
                changes.append((clock + 1, count))
        return changes

    @staticmethod
    def _found_epoch(timeline, position):
        while position > 0 and timeline[position - 1][1]:
            position -= 1
        return timeline[position][0]

    # ---- Timestamp ------------------------------------------------------------------------
    def timestamps(self, cycles, found, lane, tag_index, conj, lock_at, terms):
        """terms: callable per clock returning (T, phi, cent, cd_applied, F,
        curv, curv_valid, delay_valid), with cent and delay_valid taken
        CENT_DELAY clocks after the clock.

        The timing term is the mean of phi - cent over the clocks since the
        previous stamp when that stamp came exactly one superframe earlier,
        and the training word's own phi - cent otherwise (section 4.8.7). A
        training with either valid bit low is no stamp.
        """
        out = []
        k0 = terms.k0
        words = self.fp.words
        shift = 4 + int(np.log2(words))
        previous = None
        for row, cycle in enumerate(cycles):
            cycle = int(cycle)
            if not (found[row] and tag_index[row] == 0 and lock_at(cycle)):
                continue
            symtime, phi, cent, cd_applied, freq, curv, curv_valid, delay_valid = terms(cycle)
            if not (curv_valid and delay_valid):
                continue
            fo = -freq if conj[row] else freq
            m1 = cd_applied * fo
            m2 = (m1 >> 14) * GROUP_DELAY_SCALE
            g = (m2 + (1 << 25)) >> 26
            q = (curv * (fo >> CURV_CARRIER_SHIFT) + (1 << 15)) >> 16
            fixed = k0 + 1024 * int(lane[row]) + g + q
            if previous is not None and cycle - previous == words:
                total = 0
                for clock in range(previous + 1, cycle + 1):
                    phi_t, cent_t = terms(clock)[1:3]
                    total += phi_t - cent_t
                corr = words * fixed + total
            else:
                corr = words * (fixed + phi - cent)
            value = (64 * symtime + ((corr + 8 * words) >> shift)) % (1 << TS_WIDTH)
            out.append((cycle + TS_DELAY, value))
            previous = cycle
        return out


def k0_constant(params):
    p = params
    return (-1024 * p.P * (p.DT_LAT_FE + p.DT_LAT_CDC + p.DT_LAT_TR + p.DT_LAT_MIMO)
            - 512 * p.DT_GRID_DLY_SMP)


def centroid_at(taps_cycles, taps_values, cycle):
    """eqa_centroid at a clock: the centroid of the taps 17 clocks earlier."""
    position = int(np.searchsorted(taps_cycles, cycle - CENT_PIPE, side="right")) - 1
    if position < 0:
        return 0
    return centroid(taps_values[position])
