# ============================================================================
# test_model_lag.py : training lag check and row moves of the model
# ============================================================================
import os
import sys

import numpy as np
import pytest

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "model"))

from dtmodel import eqa, fsync  # noqa: E402
from dtmodel.frame import Frame  # noqa: E402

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
