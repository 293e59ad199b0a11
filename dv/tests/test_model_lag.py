# ============================================================================
# test_model_lag.py : training lag check and row moves of the model
# ============================================================================
import os
import sys

import numpy as np
import pytest

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "model"))

from dtmodel import eqa, foe, fsync  # noqa: E402
from dtmodel.frame import Frame  # noqa: E402
from dtmodel.record import Config, Signal  # noqa: E402

AMPLITUDE = 91
TRAIN_LENGTHS = (16, 64)


def received_training(train_len, pol, lag, turns, rng, noise=0.0):
    """Training symbols of one polarization at the given lag and quarter
    turns among random QPSK symbols, on the 10-bit grid. Slot m carries
    training symbol m - lag."""
    known = Frame(8192, train_len, 32).training[pol]
    stream = (rng.choice([-1, 1], size=train_len + 4)
              + 1j * rng.choice([-1, 1], size=train_len + 4)).astype(complex)
    stream[2:2 + train_len] = known
    slots = stream[2 - lag:2 - lag + train_len] * 1j ** turns * AMPLITUDE
    slots = slots + noise * (rng.normal(size=train_len) + 1j * rng.normal(size=train_len))
    return np.round(slots.real) + 1j * np.round(slots.imag), known


def complex_sums(received, known):
    """S_l and A written with complex arithmetic, apart from the model's
    integer parts."""
    n = np.arange(1, len(known) - 1)
    sums = {lag: np.sum(received[n + lag] * np.conj(known[n])) for lag in (-1, 0, 1)}
    return sums, np.sum(np.abs(received.real) + np.abs(received.imag))


# ---- Sums ----------------------------------------------------------------------

@pytest.mark.parametrize("train_len", TRAIN_LENGTHS)
def test_sums_against_complex_form(train_len):
    rng = np.random.default_rng(31)
    for trial in range(20):
        received, known = received_training(train_len, trial % 2, trial % 3 - 1, trial % 4,
                                            rng, noise=40.0)
        sums, amplitude = fsync.lag_sums(received, known)
        reference, reference_amplitude = complex_sums(received, known)
        assert amplitude == reference_amplitude
        for lag in (-1, 0, 1):
            assert complex(*sums[lag]) == reference[lag]


def test_amplitude_counts_the_most_negative_part_as_512():
    received = np.full(16, -512 - 512j)
    _, amplitude = fsync.lag_sums(received, Frame(8192, 16, 8).training[0])
    assert amplitude == 16 * 1024


# ---- Decision ---------------------------------------------------------------------

@pytest.mark.parametrize("train_len", TRAIN_LENGTHS)
@pytest.mark.parametrize("lag", [-1, 0, 1])
def test_lag_found_at_every_turn(train_len, lag):
    rng = np.random.default_rng(32 + lag)
    for pol in range(2):
        for turns in range(4):
            received, known = received_training(train_len, pol, lag, turns, rng)
            sums, amplitude = fsync.lag_sums(received, known)
            found, match = fsync.lag_decision(sums, amplitude)
            assert (found, match) == (lag, True), "pol %d turns %d" % (pol, turns)
            if lag == 0:
                s_i, s_q = sums[0]
                q0 = int(fsync.quadrant(s_i - s_q, s_i + s_q))
                assert (4 - q0) % 4 == (4 - turns) % 4


@pytest.mark.parametrize("train_len", TRAIN_LENGTHS)
def test_random_symbols_score_low(train_len):
    # On random symbols |S_0| is about sqrt(TRAIN_LEN - 2) / TRAIN_LEN of A
    rng = np.random.default_rng(33)
    known = Frame(8192, train_len, 32).training[0]
    ratios, matched = [], 0
    for _ in range(400):
        received = AMPLITUDE * (rng.choice([-1, 1], size=train_len)
                                + 1j * rng.choice([-1, 1], size=train_len))
        sums, amplitude = fsync.lag_sums(received, known)
        ratios.append(abs(complex(*sums[0])) / amplitude)
        matched += fsync.lag_decision(sums, amplitude)[1]
    expected = np.sqrt(train_len - 2) / train_len
    assert abs(np.sqrt(np.mean(np.square(ratios))) - expected) < 0.1 * expected
    if train_len == 64:
        assert matched == 0


def test_threshold_is_0707_of_the_amplitude():
    # 2 M >= A^2: |S| = 71 of 100 matches, 70 does not
    assert fsync.lag_decision({-1: (0, 0), 0: (71, 0), 1: (0, 0)}, 100) == (0, True)
    assert fsync.lag_decision({-1: (0, 0), 0: (70, 0), 1: (0, 0)}, 100) == (0, False)
    assert fsync.lag_decision({-1: (42, 57), 0: (0, 0), 1: (0, 0)}, 100) == (-1, True)
    assert fsync.lag_decision({-1: (30, 40), 0: (0, 0), 1: (0, 0)}, 100) == (-1, False)


@pytest.mark.parametrize("train_len", TRAIN_LENGTHS)
def test_sum_one_symbol_off_never_matches(train_len):
    # A noise-free training read one symbol off the right lag
    rng = np.random.default_rng(37)
    for pol in range(2):
        received, known = received_training(train_len, pol, 1, 0, rng)
        sums, amplitude = fsync.lag_sums(received, known)
        assert 2 * (sums[0][0] ** 2 + sums[0][1] ** 2) < amplitude ** 2


@pytest.mark.parametrize("train_len", TRAIN_LENGTHS)
def test_aligned_pair_is_never_found_lagged(train_len):
    """Aligned QPSK pairs at every quarter turn, noise-free and at an Es/N0
    of 13 and 10 dB with no phase error left by dt_cpr. No polarization may
    match one symbol off, so the check at dt_cpr's output moves no row on an
    aligned pair."""
    rng = np.random.default_rng(51)
    for esn0 in (None, 13, 10):
        noise = 0.0 if esn0 is None else AMPLITUDE / np.sqrt(10 ** (esn0 / 10))
        right, off, lagged = [], [], 0
        for trial in range(1000):
            results = []
            for pol in range(2):
                received, known = received_training(train_len, pol, 0, trial % 4, rng, noise)
                sums, amplitude = fsync.lag_sums(received, known)
                right.append(np.hypot(*sums[0]) / amplitude)
                off.append(max(np.hypot(*sums[lag]) / amplitude for lag in (-1, 1)))
                results.append(fsync.lag_decision(sums, amplitude))
            lagged += any(lag != 0 and match for lag, match in results)
        print("TRAIN_LEN %d Es/N0 %s: right lag >= %.3f A, one off <= %.3f A, %d of 1000 "
              "pairs found lagged" % (train_len, esn0, min(right), max(off), lagged))
        assert lagged == 0


def test_ties_prefer_lag_zero_then_early():
    assert fsync.lag_decision({-1: (60, 0), 0: (0, 60), 1: (-60, 0)}, 100)[0] == 0
    assert fsync.lag_decision({-1: (60, 0), 0: (10, 0), 1: (0, -60)}, 100)[0] == -1
    assert fsync.lag_decision({-1: (59, 0), 0: (10, 0), 1: (0, -60)}, 100)[0] == 1


# ---- Acquisition -------------------------------------------------------------------

def training_stream(P, train_len, lags, swap, rng, trainings=3, start_lane=3):
    """dt_cpr output words with a training every NW words, and the frame
    state's timeline that tags them. lags: lag of each output, or of each
    output at each training as a list of pairs."""
    if not isinstance(lags, list):
        lags = [lags] * trainings
    frame_len = 16 * P * 4
    words = frame_len // P
    fp = fsync.FsyncParams(P, frame_len, train_len, 8)
    count = trainings * words
    out = []
    for output in range(2):
        symbols = AMPLITUDE * (rng.choice([-1, 1], size=count * P)
                               + 1j * rng.choice([-1, 1], size=count * P))
        sequence = fp.frame.training[output]
        for number in range(trainings):
            first = number * words * P + start_lane + lags[number][output]
            symbols[first:first + train_len] = AMPLITUDE * sequence
        out.append(symbols.reshape(count, P))
    index_bits = int(np.log2(words))
    tags = np.array([(1 << (index_bits + int(np.log2(P)))) | (start_lane << index_bits)
                     | (k % words) for k in range(count)])
    cycles = 100 + np.arange(count)
    timeline = [(0, False, 0, 0, 0), (50, True, start_lane, 0, 2 * swap)]
    return fsync.Fsync(P, frame_len, train_len, 8), out, tags, cycles, timeline, \
        (index_bits, int(np.log2(P)))


@pytest.mark.parametrize("swap", [0, 1])
@pytest.mark.parametrize("lag", [-1, 1])
def test_lagged_output_moves_its_row(swap, lag):
    rng = np.random.default_rng(34)
    model, (cpr_x, cpr_y), tags, cycles, timeline, layout = training_stream(
        16, 64, (0, lag), swap, rng)
    checks = model.training_checks(cpr_x, cpr_y, tags, cycles, timeline, lambda c: 1, layout)
    moves = [check["move"] for check in checks if check["move"] is not None]
    quads = [check["quad"] for check in checks if check["quad"] is not None]
    # Output Y is lagged, so the filter row is Y unless the frame swapped them
    assert moves == [(1 ^ swap, 1 if lag > 0 else 0)] * fsync.MOVE_MAX
    assert not quads
    assert checks[0]["at"] == checks[0]["last"] + 8


def test_aligned_outputs_send_the_quadrant_once():
    rng = np.random.default_rng(35)
    model, (cpr_x, cpr_y), tags, cycles, timeline, layout = training_stream(
        16, 64, (0, 0), 0, rng)
    checks = model.training_checks(cpr_x, cpr_y, tags, cycles, timeline, lambda c: 1, layout)
    assert [check["quad"] for check in checks] == [0, None, None]
    assert not any(check["move"] for check in checks)
    assert all(check["passed"] for check in checks)


def test_both_outputs_lagged_move_nothing():
    rng = np.random.default_rng(36)
    model, (cpr_x, cpr_y), tags, cycles, timeline, layout = training_stream(
        16, 64, (1, 1), 0, rng)
    checks = model.training_checks(cpr_x, cpr_y, tags, cycles, timeline, lambda c: 1, layout)
    assert not any(check["move"] or check["quad"] is not None for check in checks)


def test_no_move_while_reload_is_high():
    rng = np.random.default_rng(38)
    model, (cpr_x, cpr_y), tags, cycles, timeline, layout = training_stream(
        16, 64, (0, 1), 0, rng)
    checks = model.training_checks(cpr_x, cpr_y, tags, cycles, timeline, lambda c: 1, layout,
                                   reload=lambda c: 1)
    assert not any(check["move"] for check in checks)


def test_lag_in_lock_clears_the_lock():
    rng = np.random.default_rng(39)
    model, (cpr_x, cpr_y), tags, cycles, timeline, layout = training_stream(
        16, 64, [(0, 0), (0, 0), (0, -1), (0, 0)], 0, rng, trainings=4)
    checks = model.training_checks(cpr_x, cpr_y, tags, cycles, timeline, lambda c: 1, layout)
    assert [check["quad"] is not None for check in checks] == [True, False, False, False]
    assert [check["unlock"] for check in checks] == [False, False, True, False]
    assert not any(check["move"] for check in checks)
    lock_at = fsync.lock_function(checks, timeline)
    assert lock_at(checks[0]["at"]) and not lock_at(checks[0]["at"] - 1)
    assert lock_at(checks[2]["at"] - 1) and not lock_at(checks[2]["at"])
    assert not lock_at(checks[3]["at"])


def test_reload_follows_firing_hold_and_init():
    reload = eqa.reload_function([100], [500, 1200, 2000], [], 16)
    assert [reload(c) for c in (100, 101, 1200, 1201)] == [0, 1, 1, 0]
    # The pulse lifts the hold and keeps the flag until the next start
    reload = eqa.reload_function([100], [1200], [300], 16)
    assert [reload(c) for c in (101, 300, 301, 1200, 1201)] == [1, 1, 1, 1, 0]


# ---- Row move of dt_eqa ----------------------------------------------------------------

def test_move_row_shifts_two_taps_and_holds_the_other_row():
    taps = np.arange(60).reshape(4, 15) + 1j * np.arange(60, 120).reshape(4, 15)
    earlier = eqa.move_row(taps, 1, 1)
    assert np.array_equal(earlier[:2], taps[:2])
    assert np.array_equal(earlier[2:, :13], taps[2:, 2:])
    assert not np.any(earlier[2:, 13:])
    later = eqa.move_row(taps, 0, 0)
    assert np.array_equal(later[2:], taps[2:])
    assert np.array_equal(later[:2, 2:], taps[:2, :13])
    assert not np.any(later[:2, :2])


def test_move_applied_late_after_recentering_and_cancelled_by_init_or_reload():
    requests = [(100, 0, 1), (300, 1, 0), (500, 1, 1), (700, 0, 0)]
    applied = eqa.row_move_clocks(requests, acks=[300], inits=[501, 100],
                                  reload=lambda clock: int(clock == 700))
    assert applied == [(301, 1, 0), (500, 1, 1)]


# ---- Slip inside a training --------------------------------------------------------

def slipped_training(known, turn, noise, rng):
    """A training whose second half a corrected slip has turned by a quarter."""
    length = len(known)
    slots = known * AMPLITUDE
    slots[length // 2:] *= turn
    slots = slots + noise * (rng.normal(size=length) + 1j * rng.normal(size=length))
    return np.clip(np.round(slots.real), -512, 511) + 1j * np.clip(np.round(slots.imag), -512, 511)


def passes_check(received, known):
    sums, amplitude = fsync.lag_sums(received, known)
    lag, match = fsync.lag_decision(sums, amplitude)
    s_i, s_q = sums[0]
    return lag == 0 and match and (4 - int(fsync.quadrant(s_i - s_q, s_i + s_q))) % 4 == 0


def test_slip_in_training_usually_fails():
    """A quarter-turn slip corrected in the middle of a 64-symbol training
    leaves the right sum at about 0.69 of A, under the 0.707 threshold, so
    the noise-free training fails its check. Noise lifts some trainings over
    the threshold, and the fraction that passes the whole check at lag 0
    and quadrant 0 is measured at Es/N0 of 10 and 13 dB."""
    rng = np.random.default_rng(35)
    trials = 10000
    trainings = Frame(8192, 64, 32).training
    for known in trainings:
        for turn in (1j, -1j):
            clean = slipped_training(known, turn, 0.0, rng)
            sums, amplitude = fsync.lag_sums(clean, known)
            ratio = np.hypot(*sums[0]) / amplitude
            assert 0.68 <= ratio < 0.707 and not passes_check(clean, known), (turn, ratio)
    rates = {}
    for esn0 in (10, 13):
        noise = AMPLITUDE / np.sqrt(10 ** (esn0 / 10))
        passed = 0
        for trial in range(trials):
            known = trainings[trial % 2]
            turn = 1j if trial % 4 < 2 else -1j
            passed += passes_check(slipped_training(known, turn, noise, rng), known)
        rates[esn0] = passed / trials
    print("slipped trainings passing the check: %.3f at 10 dB, %.3f at 13 dB"
          % (rates[10], rates[13]))
    assert rates[10] < 0.5 and rates[13] < 0.5, rates


# ---- Frame search with a lag at TRAIN_LEN = 16 ---------------------------------------

def search_window_wins(lag_pol, lag, esn0, frames=101, seed=5):
    """Windows of the P = 4, 256-symbol frame in which a true start wins
    the SCAN window of the frame search and passes its threshold, with one
    polarization lagged. A true start is one at which either
    polarization's training lies, and a window spans one frame from two
    words before the frame start."""
    rng = np.random.default_rng(seed)
    params = fsync.FsyncParams(4, 256, 16, 8)
    frame = params.frame
    words = []
    for pol in range(2):
        symbols = np.concatenate([
            frame.symbols(pol, rng.integers(0, 2, frame.bits_per_frame(False)), False)
            for _ in range(frames)])
        if pol == lag_pol:
            symbols = np.roll(symbols, lag)
        samples = symbols * AMPLITUDE
        if esn0 is not None:
            noise = AMPLITUDE / np.sqrt(10 ** (esn0 / 10))
            samples = samples + noise * (rng.normal(size=samples.size)
                                         + 1j * rng.normal(size=samples.size))
        samples = (np.clip(np.round(samples.real), -512, 511)
                   + 1j * np.clip(np.round(samples.imag), -512, 511))
        words.append(samples.reshape(-1, 4))
    metrics = fsync.search_metrics(params, words[0], words[1])
    sync = fsync.Fsync(4, 256, 16, 8)
    won = 0
    for k in range(1, frames - 1):
        first = k * params.words + params.depth - 2
        window = metrics[first:first + params.words].reshape(params.words, -1)
        true = max(metrics[(start // 4) + params.depth, start % 4, 0]
                   for start in {k * 256, k * 256 + lag})
        won += int(true >= window.max() and sync.matches(true))
    return won / (frames - 2)


def test_lag_at_train_len_16_hides_the_frame():
    """At TRAIN_LEN = 16 a polarization one symbol off lowers the true
    start's metric below the best random candidate of a SCAN window, so the
    frame is not found and the lag check never runs. Aligned outputs find
    it in most windows. Noise-free and at an Es/N0 of 13 dB."""
    rates = {}
    for esn0 in (None, 13):
        rates[(0, esn0)] = search_window_wins(1, 0, esn0)
        for lag_pol in (0, 1):
            for lag in (-1, 1):
                rates[(lag_pol, lag, esn0)] = search_window_wins(lag_pol, lag, esn0)
    aligned = [rate for key, rate in rates.items() if len(key) == 2]
    lagged = [rate for key, rate in rates.items() if len(key) == 3]
    print("windows won by a true start: aligned %s, lagged %s" % (
        ["%.2f" % rate for rate in aligned], ["%.2f" % rate for rate in lagged]))
    assert min(aligned) >= 0.8, rates
    assert max(lagged) <= 0.05, rates


# ---- Lag at the search check -----------------------------------------------------

def search_stream(fp, lagged, lag, mod16, esn0, rng, lane):
    """Equalizer output words of both outputs with the training starting at
    lane `lane` of word D, output `lagged` carrying it `lag` symbols late.
    Noise at Es/N0 of the data, a random phase and a frequency offset of up
    to 0.06 turn per symbol, on the 10-bit grid."""
    P = fp.P
    words = 2 * fp.depth + 3
    count = words * P
    level = 35 if mod16 else 91
    points = [-3, -1, 1, 3] if mod16 else [-1, 1]
    out = []
    for output in range(2):
        symbols = rng.choice(points, size=count) + 1j * rng.choice(points, size=count)
        first = fp.depth * P + lane + (lag if output == lagged else 0)
        symbols[first:first + fp.train_len] = (3 if mod16 else 1) * fp.frame.training[output]
        signal = level * symbols
        if esn0 is not None:
            power = level * level * (10 if mod16 else 2)
            sigma = np.sqrt(power / 10 ** (esn0 / 10) / 2)
            signal = signal + sigma * (rng.normal(size=count) + 1j * rng.normal(size=count))
        turn = rng.uniform(-0.0977, 0.0977) * np.arange(count) + rng.uniform(0, 1)
        signal = signal * np.exp(2j * np.pi * turn)
        signal = np.clip(np.round(signal.real), -512, 511) \
            + 1j * np.clip(np.round(signal.imag), -512, 511)
        out.append(signal.reshape(words, P))
    return out


def search_lag_figures(P, train_len, mod16, esn0, trials, seed):
    """Right-lag and one-off metrics over E_o, and the number of outputs for
    which the rule gives a wrong lag or no match."""
    frame_len = 8192 if train_len == 64 else 256
    fp = fsync.FsyncParams(P, frame_len, train_len, 8)
    rng = np.random.default_rng(seed)
    right, off, wrong = [], [], 0
    for _ in range(trials):
        lane = int(rng.integers(0, P))
        lag = int(rng.choice([-1, 1]))
        lagged = int(rng.integers(0, 2))
        h = int(rng.integers(0, 4))
        words_x, words_y = search_stream(fp, lagged, lag, mod16, esn0, rng, lane)
        if h & 2:
            words_x, words_y = words_y, words_x
        if h & 1:
            words_x = np.conj(words_x) + 0
            words_y = np.conj(words_y) + 0
            words_x = words_x.real + 1j * np.where(words_x.imag > 511, 511, words_x.imag)
            words_y = words_y.real + 1j * np.where(words_y.imag > 511, 511, words_y.imag)
        per_output = fsync.output_metrics(fp, words_x, words_y)[2 * fp.depth]
        window = per_output[lane:lane + 3]
        results = fsync.search_lag(fp, window, h)
        own = fsync.own_metrics(window, h)
        for output in range(2):
            sequence = output ^ (h >> 1)
            expected = lag if sequence == lagged else 0
            energy = fp.output_energy[sequence]
            right.append(own[expected + 1, output] / energy)
            off.extend(own[other + 1, output] / energy
                       for other in (-1, 0, 1) if other != expected)
            wrong += results[output] != (expected, True)
    return min(right), max(off), wrong, 2 * trials


SEARCH_CASES = [(P, train_len, mod16, esn0)
                for P, train_len in ((64, 64), (16, 64), (4, 16))
                for mod16 in (0, 1) for esn0 in (None, 13, 10)]


@pytest.mark.parametrize("case", SEARCH_CASES,
                         ids=["p%d_t%d_%s_%s" % (c[0], c[1], "16qam" if c[2] else "qpsk",
                                                 "clean" if c[3] is None else "%ddb" % c[3])
                              for c in SEARCH_CASES])
def test_search_lag_margins(case):
    P, train_len, mod16, esn0 = case
    right, off, wrong, outputs = search_lag_figures(P, train_len, mod16, esn0,
                                                    100 if P == 64 else 200, 41 + P)
    print("P %d TRAIN_LEN %d %s Es/N0 %s: right lag >= %.3f E_o, one off <= %.3f E_o, "
          "%d of %d outputs wrong" % (P, train_len, "16QAM" if mod16 else "QPSK",
                                      esn0, right, off, wrong, outputs))
    if train_len == 16:
        # The threshold does not separate the two at this size, which is why
        # the search check gives no verdict here. The noise-free rule is held.
        assert 8 * right < 5 or 8 * off >= 5
        if esn0 is None:
            assert wrong == 0
        return
    assert wrong == 0
    assert 8 * right >= 5 and 8 * off < 5


def level(changes, name="net"):
    """A cfg net with the given (clock, value) changes."""
    cycles = np.array([clock for clock, _ in changes], dtype=np.int64)
    return Signal(Config({name: (cycles, [value for _, value in changes])}), name)


FIRST_CLOCK = 1000
SEARCH_P = 16
# The first SCAN window holds training 0, so training 2 is the third match
FOUND_TRAINING = 2


# Five isolated symbols of X's training negated. X's own metric drops to
# about 0.71 of E_X, still a match, and a pair with Y a symbol off then
# misses the joint threshold.
DAMAGED_SYMBOLS = (6, 13, 20, 27, 34)


def mimo_stream(P, lags, lane=5, seed=43, sequences=None, damaged=(), frame=(8192, 64, 32)):
    """dt_mimo output words of several superframes, training at `lane` of
    word 0 of each, output o carrying training k lags[k][o] symbols late.
    sequences[k][o] is the training that output o carries, its own by
    default, or None for random symbols. Trainings listed in damaged have
    DAMAGED_SYMBOLS negated on X. frame gives FRAME_LEN, TRAIN_LEN and
    PILOT_GAP."""
    rng = np.random.default_rng(seed)
    fp = fsync.FsyncParams(P, *frame)
    if sequences is None:
        sequences = [(0, 1)] * len(lags)
    count = len(lags) * fp.words + 2 * fp.depth + 2
    out = []
    for output in range(2):
        symbols = AMPLITUDE * (rng.choice([-1, 1], size=count * P)
                               + 1j * rng.choice([-1, 1], size=count * P))
        for number, (pair, carried) in enumerate(zip(lags, sequences)):
            if carried[output] is None:
                continue
            training = fp.frame.training[carried[output]].copy()
            if output == 0 and number in damaged:
                training[list(DAMAGED_SYMBOLS)] *= -1
            first = number * fp.words * P + lane + pair[output]
            symbols[first:first + fp.train_len] = AMPLITUDE * training
        out.append(symbols.reshape(count, P))
    return fp, out


def search_lag_run(lags, swap=0, reload=lambda clock: 0, quad_enable=None, sequences=None,
                   damaged=(), enable=None, words=False):
    fp, (words_x, words_y) = mimo_stream(SEARCH_P, lags, sequences=sequences, damaged=damaged)
    if swap:
        words_x, words_y = words_y, words_x
    model = fsync.Fsync(SEARCH_P, 8192, 64, 32)
    per_output = fsync.output_metrics(fp, words_x, words_y)
    metrics = fsync.search_metrics(fp, words_x, words_y)
    cycles = FIRST_CLOCK + np.arange(words_x.shape[0])
    if quad_enable is None:
        quad_enable = level([(0, 0)])
    if enable is None:
        enable = level([(0, 1)])
    timeline = model.frame_state(metrics, cycles, enable, per_output, quad_enable, reload)
    if words:
        return model, timeline, (words_x, words_y, cycles, per_output)
    return model, timeline


def check_clock(training):
    """First clock of fsync_lagged and fsync_move after the search check of a
    training, t0 + D + 5 + log2(P) with t0 its first word on mimo_x."""
    fp = fsync.FsyncParams(SEARCH_P, 8192, 64, 32)
    return FIRST_CLOCK + training * fp.words + fp.depth + 5 + int(np.log2(SEARCH_P))


def found_clock(timeline):
    return next(item[0] for item in timeline if item[1])


@pytest.mark.parametrize("swap", [0, 1])
@pytest.mark.parametrize("lag", [-1, 1])
def test_search_check_moves_the_lagged_row(swap, lag):
    # Trainings 0 to 4 carry output Y lagged, as if the first move were lost
    lags = [(0, lag)] * 5 + [(0, 0)] * 3
    model, timeline = search_lag_run(lags, swap)
    assert found_clock(timeline) == check_clock(FOUND_TRAINING)
    checks = {check["at"]: check for check in model.lag_checks}
    expected_row = 1 ^ swap
    moves = [checks[check_clock(k)]["move"] for k in (2, 3, 4)]
    assert moves == [(expected_row, 1 if lag > 0 else 0)] * 2 + [None]
    assert all(checks[check_clock(k)]["lagged"] for k in (2, 3, 4))
    assert not any(checks[check_clock(k)]["lagged"] or checks[check_clock(k)]["move"]
                   for k in (5, 6, 7))
    # The lag left after both moves keeps the flag up
    assert model.lagged == [(0, False), (check_clock(2), True), (check_clock(5), False)]


@pytest.mark.parametrize("swap", [0, 1])
@pytest.mark.parametrize("lag", [-1, 1])
def test_lagged_from_found_until_the_row_has_moved(swap, lag):
    # eqa_reload is high through the check that sets found, and the row
    # moved by the check of training 3 carries training 4 on time
    lags = [(0, lag)] * 4 + [(0, 0)] * 3
    found_check = check_clock(FOUND_TRAINING) - 1
    model, timeline = search_lag_run(lags, swap, reload=lambda clock: clock <= found_check)
    assert found_clock(timeline) == check_clock(FOUND_TRAINING)
    assert model.lagged == [(0, False), (check_clock(2), True), (check_clock(4), False)]
    moves = [(check["at"], check["move"]) for check in model.lag_checks if check["move"]]
    assert moves == [(check_clock(3), (1 ^ swap, 1 if lag > 0 else 0))]


def test_search_check_moves_nothing_while_reload_is_high():
    lags = [(0, 1)] * 6
    found_check = check_clock(FOUND_TRAINING) - 1
    model, _ = search_lag_run(lags, reload=lambda clock: clock <= found_check)
    moves = [check["move"] for check in model.lag_checks]
    assert moves[0] is None and moves[1] == (1, 1)
    assert model.lag_checks[0]["lagged"]


@pytest.mark.parametrize("lag", [-1, 0, 1])
def test_outputs_on_one_polarization_are_never_lagged(lag):
    # Trainings 3 and 4 carry X's training on both outputs, on Y `lag` symbols late
    lags = [(0, 0)] * 3 + [(0, lag)] * 2 + [(0, 0)] * 2
    sequences = [(0, 1)] * 3 + [(0, 0)] * 2 + [(0, 1)] * 2
    model, timeline = search_lag_run(lags, sequences=sequences)

    # found survives two misses, so both checks run with it high
    assert found_clock(timeline) == check_clock(FOUND_TRAINING)
    assert all(item[1] for item in timeline[1:])
    checks = {check["at"]: check for check in model.lag_checks}
    for training in (3, 4):
        results = checks[check_clock(training)]["results"]
        assert results[0] == (0, True) and not results[1][1], results

    assert model.lagged == [(0, False)]
    assert not any(check["lagged"] or check["move"] for check in model.lag_checks)


def rule_lag(metric, energy):
    """Lag and match of one output from its metrics at l = -1, 0, +1."""
    if metric[1] >= metric[0] and metric[1] >= metric[2]:
        lag = 0
    elif metric[0] >= metric[2]:
        lag = -1
    else:
        lag = 1
    return lag, 8 * int(metric[lag + 1]) >= 5 * energy


def search_check_by_rule(fp, per_output, training, lane=5, h=0):
    """Joint pass, and lag and match of X and Y, at the search check of a
    training, from the search metrics of its start lane and its neighbours."""
    own = fsync.own_metrics(per_output[training * fp.words + fp.depth][lane:lane + 3], h)
    joint = 8 * int(own[1, 0] + own[1, 1]) >= 5 * fp.energy
    return joint, [rule_lag(own[:, output], fp.output_energy[output ^ (h >> 1)])
                   for output in range(2)]


def found_changes(timeline):
    changes = [timeline[0][:2]]
    for item in timeline[1:]:
        if item[1] != changes[-1][1]:
            changes.append(item[:2])
    return changes


# Trainings 0 to 2 are aligned and set found with no move, 3 and 4 carry no
# training and miss, and 5 has Y a symbol off and a damaged X, so its check
# is the third miss in a row. Trainings 6 to 9 are aligned, and found rises
# again at the check of training 8.
CLEARING_SEQUENCES = [(0, 1)] * 3 + [(None, None)] * 2 + [(0, 1)] * 5


def clearing_lags(lag):
    return [(0, 0)] * 5 + [(0, lag)] + [(0, 0)] * 4


@pytest.mark.parametrize("lag", [-1, 1])
def test_check_that_clears_found_loads_lagged_and_moves_nothing(lag):
    model, timeline, (words_x, words_y, cycles, per_output) = search_lag_run(
        clearing_lags(lag), sequences=CLEARING_SEQUENCES, damaged=(5,), words=True)
    fp = model.fp

    # Training 5 by the rule: X on time, Y one off, joint metric missed
    joint, results = search_check_by_rule(fp, per_output, 5)
    assert not joint and results == [(0, True), (lag, True)], (joint, results)
    for training in (3, 4):
        assert not search_check_by_rule(fp, per_output, training)[0]
    assert found_changes(timeline) == [(0, False), (check_clock(2), True),
                                       (check_clock(5), False), (check_clock(8), True)]

    # ctl_quad_en and eqa_reload are low and no row has moved, so only the
    # clearing of found holds the move back
    clearing = [check for check in model.lag_checks if check["at"] == check_clock(5)]
    assert len(clearing) == 1 and clearing[0]["lagged"] and clearing[0]["move"] is None
    assert not any(check["move"] for check in model.lag_checks)
    assert model.lagged == [(0, False), (check_clock(5), True), (check_clock(8), False)]

    # dt_foe sees in-line words one clock after dt_fsync and drops the
    # estimate of training 5. Trainings 6 to 8 are untagged, and the tail of
    # the stream is tagged as training 10.
    out_x, out_y, tags, *_ = model.inline(words_x, words_y, cycles, timeline)
    estimator = foe.Foe(SEARCH_P, 8192, 64, 32)
    layout = (int(np.log2(fp.words)), fp.log2p)

    def done_clock(training):
        return FIRST_CLOCK + training * fp.words + 1 + fp.depth + 27

    flag = foe.step_function([(clock, int(value)) for clock, value in model.lagged])
    args = (out_x, out_y, tags, cycles + 1, level([(0, 1)]), layout)
    kept = estimator.estimates(*args, flag)
    taken = estimator.estimates(*args)
    assert [clock for clock, _ in taken] == [done_clock(k) for k in (3, 4, 5, 9, 10)]
    assert [clock for clock, _ in kept] == [done_clock(k) for k in (3, 4, 9, 10)]


@pytest.mark.parametrize("quad", ["reset", "at_check", "after_check", "falls"])
def test_lagged_is_loaded_while_the_quadrant_enable_is_high(quad):
    """Y is a symbol late on trainings 0 to 3 and 6 and 7, on time on 4, 5
    and 8. ctl_quad_en is high from reset, rises in the clock of the check
    that sets found or in the clock after it, or is high from reset and
    falls between the checks of trainings 5 and 6."""
    lags = [(0, 1)] * 4 + [(0, 0)] * 2 + [(0, 1)] * 2 + [(0, 0)]
    c2, c5 = check_clock(2), check_clock(5)
    quad_enable = level({"reset": [(0, 1)], "at_check": [(0, 0), (c2 - 1, 1)],
                         "after_check": [(0, 0), (c2, 1)],
                         "falls": [(0, 1), (c5 + 100, 0)]}[quad])
    model, timeline = search_lag_run(lags, quad_enable=quad_enable)
    assert found_changes(timeline) == [(0, False), (check_clock(2), True)]

    # Loaded at every check whatever ctl_quad_en holds
    assert model.lagged == [(0, False), (check_clock(2), True), (check_clock(4), False),
                            (check_clock(6), True), (check_clock(8), False)]
    assert [check["lagged"] for check in model.lag_checks][:7] == \
        [True, True, False, False, True, True, False]

    # Moves only from checks that see ctl_quad_en low, at most two since found rose
    moves = [(check["at"], check["move"]) for check in model.lag_checks if check["move"]]
    moved = {"reset": [], "at_check": [], "after_check": [2], "falls": [6, 7]}[quad]
    assert moves == [(check_clock(k), (1, 1)) for k in moved]


@pytest.mark.parametrize("case", ["after_found_fell", "quadrant_enable_high"])
def test_fsync_enable_low_clears_lagged(case):
    """ctl_fsync_en is low for one clock, 200 clocks after the check that
    cleared found with the flag at 1, or 100 clocks after the check of
    training 3 with Y a symbol late on trainings 0 to 7 and ctl_quad_en high.
    In the second case the window that opens after the low clock holds
    training 4, so found and the flag return at the check of training 6."""
    if case == "after_found_fell":
        low = check_clock(5) + 200
        model, timeline = search_lag_run(clearing_lags(1), sequences=CLEARING_SEQUENCES,
                                         damaged=(5,), enable=level([(0, 1), (low, 0),
                                                                     (low + 1, 1)]))
        expected = [(0, False), (check_clock(5), True), (low + 1, False)]
        found = [(0, False), (check_clock(2), True), (check_clock(5), False),
                 (check_clock(8), True)]
    else:
        low = check_clock(3) + 100
        model, timeline = search_lag_run([(0, 1)] * 8 + [(0, 0)], quad_enable=level([(0, 1)]),
                                         enable=level([(0, 1), (low, 0), (low + 1, 1)]))
        expected = [(0, False), (check_clock(2), True), (low + 1, False),
                    (check_clock(6), True), (check_clock(8), False)]
        found = [(0, False), (check_clock(2), True), (low + 1, False),
                 (check_clock(6), True)]
    assert found_changes(timeline) == found
    assert model.lagged == expected
    assert not any(check["move"] for check in model.lag_checks)


def test_aligned_outputs_are_never_lagged():
    model, timeline = search_lag_run([(0, 0)] * 5)
    assert found_clock(timeline) == check_clock(FOUND_TRAINING)
    assert model.lag_checks
    assert model.lagged == [(0, False)]
    assert not any(check["lagged"] or check["move"] for check in model.lag_checks)


# P = 4 with the 256-symbol frame
SHORT_P = 4
SHORT_FRAME = (256, 16, 8)


@pytest.mark.parametrize("lag", [-1, 1])
def test_short_training_search_check_moves_nothing(lag):
    """With the 16-symbol training the search check neither moves a row nor
    raises fsync_lagged, also on trainings whose lag rule finds Y a symbol
    off. Trainings 0 to 2 are aligned and set found, 3 and 4 carry Y `lag`
    symbols late, and 5 to 7 are aligned."""
    lags = [(0, 0)] * 3 + [(0, lag)] * 2 + [(0, 0)] * 3
    fp, (words_x, words_y) = mimo_stream(SHORT_P, lags, lane=1, frame=SHORT_FRAME)
    model = fsync.Fsync(SHORT_P, *SHORT_FRAME)
    per_output = fsync.output_metrics(fp, words_x, words_y)
    metrics = fsync.search_metrics(fp, words_x, words_y)
    cycles = FIRST_CLOCK + np.arange(words_x.shape[0])
    timeline = model.frame_state(metrics, cycles, level([(0, 1)]), per_output, level([(0, 0)]))

    # found rises at the check of training 2 and holds through the lagged checks
    first = FIRST_CLOCK + 2 * fp.words + fp.depth + 5 + fp.log2p
    assert found_changes(timeline) == [(0, False), (first, True)]
    # Checks of trainings 2 to 7 and of the tail, which carries none
    assert len(model.lag_checks) == 7

    # The rule alone finds the lag, and the check gives no verdict on it
    rule = [fsync.movable_lag(check["results"]) for check in model.lag_checks]
    assert rule == [False, True, True, False, False, False, False], rule
    assert not any(check["lagged"] or check["move"] for check in model.lag_checks)
    assert model.lagged == [(0, False)]


def test_frame_lock_check_skips_a_training_that_the_search_moved():
    rng = np.random.default_rng(44)
    model, (cpr_x, cpr_y), tags, cycles, timeline, layout = training_stream(
        16, 64, (0, 1), 0, rng)
    # One search move just before training 0 reaches dt_cpr
    model.lag_checks = [{"at": int(cycles[0]) - 5, "move": (1, 1), "epoch": 50,
                         "lagged": True, "results": None}]
    checks = model.training_checks(cpr_x, cpr_y, tags, cycles, timeline, lambda c: 1, layout)
    moves = [check["move"] for check in checks]
    # Training 0 is not marked, training 1 takes the second move of the
    # count, and training 2 has none left
    assert moves == [None, (1, 1), None]
    assert not any(check["quad"] is not None for check in checks)


def search_rate_figures(P, train_len, mod16, esn0, trials, seed):
    """For lagged pairs, the share of search checks that pass the joint
    threshold and the number of checks whose verdict is lagged, and for
    aligned pairs the failed joint checks, the checks whose verdict is
    lagged and the checks at which the lag rule alone finds a movable lag."""
    frame_len = 8192 if train_len == 64 else 256
    fp = fsync.FsyncParams(P, frame_len, train_len, 8)
    sync = fsync.Fsync(P, frame_len, train_len, 8)
    rng = np.random.default_rng(seed)
    passed, found_lagged, aligned_failed, aligned_lagged, aligned_rule = 0, 0, 0, 0, 0
    for aligned in (False, True):
        for _ in range(trials):
            lane = int(rng.integers(0, P))
            lag = 0 if aligned else int(rng.choice([-1, 1]))
            h = 2 * int(rng.integers(0, 2))
            words_x, words_y = search_stream(fp, int(rng.integers(0, 2)), lag, mod16, esn0,
                                             rng, lane)
            if h & 2:
                words_x, words_y = words_y, words_x
            per_output = fsync.output_metrics(fp, words_x, words_y)[2 * fp.depth]
            results = fsync.search_lag(fp, per_output[lane:lane + 3], h)
            lagged = fsync.search_lagged(fp, results)
            joint = sync.matches(fsync.own_metrics(per_output[lane + 1], h).sum())
            if aligned:
                aligned_failed += not joint
                aligned_lagged += lagged
                aligned_rule += fsync.movable_lag(results)
            else:
                passed += joint
                found_lagged += lagged
    return passed / trials, found_lagged, aligned_failed, aligned_lagged, aligned_rule


RATE_CASES = [(P, train_len, mod16, esn0) for P, train_len in ((16, 64), (4, 16))
              for mod16 in (0, 1) for esn0 in (13, 10)]


@pytest.mark.parametrize("case", RATE_CASES,
                         ids=["p%d_t%d_%s_%ddb" % (c[0], c[1], "16qam" if c[2] else "qpsk", c[3])
                              for c in RATE_CASES])
def test_search_rates_with_and_without_a_lag(case):
    P, train_len, mod16, esn0 = case
    trials = 300
    passed, found_lagged, aligned_failed, aligned_lagged, aligned_rule = search_rate_figures(
        P, train_len, mod16, esn0, trials, 47 + P)
    print("P %d TRAIN_LEN %d %s %d dB: lagged pairs passed %.3f and were found lagged %d, "
          "aligned pairs failed %d and were found lagged %d (lag rule alone %d), of %d"
          % (P, train_len, "16QAM" if mod16 else "QPSK", esn0, passed, found_lagged,
             aligned_failed, aligned_lagged, aligned_rule, trials))
    # An aligned pair must never be judged lagged
    assert aligned_lagged == 0
    if train_len == 64:
        # The joint threshold passes a lagged frame on only part of its trainings
        assert found_lagged == trials
        assert aligned_failed == 0
        assert passed > 0.5
    else:
        # The 16-symbol training gives no lag verdict at the search check
        assert found_lagged == 0


# ---- Lagged trainings in dt_foe ---------------------------------------------------

FOE_P = 16
FOE_FRAME = 1024
FOE_FIRST = 100
FOE_LANE = 3
FOE_OFFSET = 0.01
FOE_AMPLITUDE = 256


def foe_stream(lags_y, seed=5):
    """dt_foe input words with a training at FOE_LANE of word 0 of every
    superframe, Y carrying training k lags_y[k] symbols late, the whole
    stream turned by FOE_OFFSET turn per symbol."""
    rng = np.random.default_rng(seed)
    model = foe.Foe(FOE_P, FOE_FRAME, 64, 8)
    words = FOE_FRAME // FOE_P
    count = len(lags_y) * words
    index = np.arange(count * FOE_P)
    carrier = np.exp(2j * np.pi * (FOE_OFFSET * index + 0.3))
    out = []
    for output in range(2):
        symbols = (rng.choice([-1, 1], size=count * FOE_P)
                   + 1j * rng.choice([-1, 1], size=count * FOE_P))
        for number, lag in enumerate(lags_y):
            first = number * words * FOE_P + FOE_LANE + (lag if output else 0)
            symbols[first:first + 64] = model.known[output]
        signal = FOE_AMPLITUDE * symbols * carrier
        out.append((np.round(signal.real) + 1j * np.round(signal.imag)).reshape(count, FOE_P))
    index_bits, lane_bits = int(np.log2(words)), int(np.log2(FOE_P))
    tags = np.array([(1 << (index_bits + lane_bits)) | (FOE_LANE << index_bits)
                     | (k % words) for k in range(count)])
    cycles = FOE_FIRST + np.arange(count)
    return model, out, tags, cycles, (index_bits, lane_bits)


def foe_done_clock(training):
    """27 clocks after the last training word, D = 4 words after the first."""
    return FOE_FIRST + training * FOE_FRAME // FOE_P + 4 + 27


def foe_flag_clock(training):
    """First clock of fsync_lagged from the search check of a training whose
    first word reaches dt_foe at t1, one clock after dt_fsync's input:
    t1 - 1 + D + 5 + log2(P)."""
    return FOE_FIRST + training * FOE_FRAME // FOE_P - 1 + 4 + 5 + 4


def test_foe_discards_the_estimate_of_a_lagged_training():
    # Y is a symbol late on training 1, whose check raises fsync_lagged
    # until the check of training 2
    model, (words_x, words_y), tags, cycles, layout = foe_stream([0, 1, 0])
    lagged = foe.step_function([(0, 0), (foe_flag_clock(1), 1), (foe_flag_clock(2), 0)])
    enable = level([(0, 1)])
    offset = FOE_OFFSET * (1 << 24)

    kept = model.estimates(words_x, words_y, tags, cycles, enable, layout, lagged)
    assert [done for done, _ in kept] == [foe_done_clock(0), foe_done_clock(2)]
    assert all(abs(value - offset) < 4096 for _, value in kept), kept

    # Taken, the lagged estimate would differ from the others by more than
    # the lock tolerance, so the lock below shows that it was never judged
    taken = model.estimates(words_x, words_y, tags, cycles, enable, layout)
    assert len(taken) == 3 and abs(taken[1][1] - offset) > foe.LOCK_LIMIT, taken

    changes, done = foe.Foe.frequency(kept, [], enable, level([(0, 0)]),
                                      lambda name, clock: 0)
    first, second = kept[0][1], kept[1][1]
    averaged = foe.signed24(first + (foe.signed24(second - first) >> 2))
    assert done == [(foe_done_clock(0), first), (foe_done_clock(2), averaged)]
    frequency = foe.step_function(changes)
    assert [frequency(foe_done_clock(k)) for k in range(3)] == [first, first, averaged]
    assert frequency(foe_done_clock(2) - 1) == first
    assert foe.Foe.lock_changes(kept, enable) == [(0, 0), (foe_done_clock(2), 1)]


@pytest.mark.parametrize("high", ["complete", "done", "outside"])
def test_foe_discard_samples_the_clock_of_completion(high):
    """fsync_lagged is high only in the clock in which training 1's estimate
    is complete, only in the clock of its foe_coarse_done, or everywhere
    but these two."""
    model, (words_x, words_y), tags, cycles, layout = foe_stream([0, 0, 0])
    done = foe_done_clock(1)
    lagged = {"complete": foe.step_function([(0, 0), (done - 1, 1), (done, 0)]),
              "done": foe.step_function([(0, 0), (done, 1), (done + 1, 0)]),
              "outside": foe.step_function([(0, 1), (done - 1, 0), (done + 1, 1)])}[high]
    kept = model.estimates(words_x, words_y, tags, cycles, level([(0, 1)]), layout, lagged)
    clocks = [clock for clock, _ in kept]
    if high == "complete":
        assert clocks == [foe_done_clock(0), foe_done_clock(2)]
    elif high == "done":
        assert clocks == [foe_done_clock(k) for k in range(3)]
    else:
        assert clocks == [done]


def test_foe_lock_judges_kept_estimates_and_clears_with_the_enable():
    enable = level([(0, 1), (500, 0), (520, 1)])
    estimates = [(100, 1000), (200, 1000 + foe.LOCK_LIMIT), (300, 1000 + 3 * foe.LOCK_LIMIT),
                 (400, 1000 + 3 * foe.LOCK_LIMIT - 5), (600, 0)]
    # The first estimate after ctl_foe_en rises sets 0, and the low enable
    # clears the lock in the clock after it is seen
    assert foe.Foe.lock_changes(estimates, enable) == [(0, 0), (200, 1), (300, 0), (400, 1),
                                                       (501, 0)]
