# ============================================================================
# test_model_carrier.py : decision-directed error and mode switches of the model
# ============================================================================
import numpy as np
import pytest

from dtmodel import eqa
from dtmodel.cpr import phasor_table

P = 16


def random_word(rng, width=10, scale=120):
    return (rng.integers(-scale, scale + 1, P) + 1j * rng.integers(-scale, scale + 1, P))


def test_dd_error_against_float_turns():
    """The two turns of the decision error against complex arithmetic. Each
    rounding adds at most half an LSB per part, and the second turn carries
    the first one's error, so a part may differ by up to 1.25 LSB."""
    rng = np.random.default_rng(7)
    table = phasor_table()
    for trial in range(200):
        dec_err = np.array([random_word(rng, scale=300), random_word(rng, scale=300)])
        phases = rng.integers(-16, 16, (2, P))
        angle = rng.uniform(0, 2 * np.pi, P)
        phasors = np.floor(511 * np.cos(angle) + 0.5) + 1j * np.floor(511 * np.sin(angle) + 0.5)
        swap, conj = trial & 1, (trial >> 1) & 1
        bound = int(rng.integers(20, 256))
        errors, limited = eqa.dd_errors(dec_err, phases, phasors, swap, conj, bound)
        for row in range(2):
            source = row ^ swap
            eps = dec_err[source]
            clipped = np.clip(eps.real, -bound, bound) + 1j * np.clip(eps.imag, -bound, bound)
            turn = (table[0][phases[source] + 16] + 1j * table[1][phases[source] + 16]) / 512
            expected = -clipped * turn * np.conj(phasors) / 512
            if conj:
                expected = np.conj(expected)
                assert np.array_equal(limited[row], np.conj(-clipped))
            else:
                assert np.array_equal(limited[row], -clipped)
            assert np.max(np.abs(errors[row].real - expected.real)) <= 1.25
            assert np.max(np.abs(errors[row].imag - expected.imag)) <= 1.25


class Schedule(eqa.EqaConfig):
    """Mode by clock, the other inputs constant."""

    def __init__(self, modes, **kwargs):
        super().__init__(**kwargs)
        self.modes = modes

    def __call__(self, name, cycle):
        if name == "ctl_eq_mode":
            return self.modes(cycle)
        return super().__call__(name, cycle)


def dd_inputs(rng, mimo_cycles):
    selects = np.asarray(mimo_cycles) + eqa.select_offset(P)
    count = len(mimo_cycles)
    dec_err = np.array([[random_word(rng, scale=40), random_word(rng, scale=40)]
                        for _ in range(count)])
    phases = rng.integers(-16, 16, (count, 2, P))
    phasors = np.full((count, P), 511 + 0j)
    return eqa.DdInputs(selects, dec_err, phases, np.asarray(mimo_cycles) + eqa.FOE_AT,
                        phasors, np.asarray(mimo_cycles) + eqa.FSYNC_AT,
                        np.zeros(count, dtype=int), np.zeros(count, dtype=int))


def replay(modes, avg, dd, words=12, seed=3):
    rng = np.random.default_rng(seed)
    tr_x = np.array([np.concatenate([random_word(rng), random_word(rng)]) for _ in range(words)])
    tr_y = np.array([np.concatenate([random_word(rng), random_word(rng)]) for _ in range(words)])
    mimo_x = np.array([random_word(rng) for _ in range(words)])
    mimo_y = np.array([random_word(rng) for _ in range(words)])
    cycles = 100 + 40 * np.arange(words)
    config = Schedule(modes, mu=9, avg=avg, dd_mu=9, dd_avg=0)
    timeline, power = eqa.Eqa(P).run(tr_x, tr_y, mimo_x, mimo_y, cycles, config,
                                     dd=dd(rng, cycles) if dd else None)
    return timeline, power


def test_mode_switch_discards_open_average():
    """A CMA average of two blocks left open by a switch to DD never updates."""
    switch = 100 + 40 * 3 + eqa.select_offset(P)

    def modes(cycle):
        return eqa.MODE_CMA if cycle < switch else eqa.MODE_DD

    timeline, power = replay(modes, avg=1, dd=dd_inputs)
    update_cycles = [cycle for cycle, _ in power]
    # Blocks 0-1 and then block 2 alone open CMA averages; block 2's is discarded
    first_dd = 100 + 40 * 3 + (eqa.select_offset(P) + 9)
    cma = [cycle for cycle in update_cycles if cycle < first_dd]
    assert cma == [100 + 40 * 1 + (eqa.select_offset(P) + 9)], update_cycles
    assert len([cycle for cycle in update_cycles if cycle >= first_dd]) == 12 - 3


def test_dd_without_decisions_holds():
    """DD blocks without cpr_eq_valid at their select clock do not adapt."""
    timeline, power = replay(lambda cycle: eqa.MODE_DD, avg=0, dd=None)
    assert len(timeline) == 1 and not power


def qam16_stream(rng, count, phase, esn0_db, scale=128.0):
    levels = np.array([-3, -1, 1, 3])
    points = rng.choice(levels, count) + 1j * rng.choice(levels, count)
    sigma = np.sqrt(10 ** (-esn0_db / 10) / 2)
    noise = sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    received = (points / np.sqrt(10) + noise) * np.exp(1j * phase) * scale
    return np.rint(received.real).astype(np.int64), np.rint(received.imag).astype(np.int64)


def test_blind_phase_search_finds_the_phase():
    """At a high SNR the search lands within one step of the true phase,
    modulo a quarter turn, for phases across the whole quarter turn."""
    from dtmodel.cpr import blind_phase_search
    rng = np.random.default_rng(11)
    level = int(round(128 / np.sqrt(10)))
    for step in range(-16, 16, 3):
        phase = 2 * np.pi * (step + 0.3) / 128
        real, imag = qam16_stream(rng, 400, phase, 24.0)
        found = blind_phase_search(real, imag, np.full(400, level), np.ones(400, dtype=bool))
        error = (found[40:-40] - step + 16) % 32 - 16
        assert np.all(np.abs(error) <= 1), (step, np.unique(error))


def test_blind_phase_search_window_edges():
    """Invalid symbols count as zero, so an all-invalid window gives -16."""
    from dtmodel.cpr import blind_phase_search
    rng = np.random.default_rng(12)
    real, imag = qam16_stream(rng, 200, 0.2, 24.0)
    valid = np.ones(200, dtype=bool)
    valid[60:140] = False
    found = blind_phase_search(real, imag, np.full(200, 40), valid)
    assert np.all(found[77:123] == -16)
    step = 0.2 / (2 * np.pi) * 128
    assert np.all(np.abs((found[16:44] - step + 16) % 32 - 16) <= 1.5)


def direct_search(real, imag, level, valid):
    """Blind phase search written symbol by symbol from the formulas of the
    dt_cpr section, with plain integer arithmetic."""
    def nearest(r, half):
        if r < 0:
            return -nearest(-r, half)
        return half if r < 2 * half else 3 * half

    def round_half_up(value):
        return int(np.floor(value + 0.5))

    table = [(round_half_up(64 * np.cos(2 * np.pi * k / 128)),
              round_half_up(64 * np.sin(2 * np.pi * k / 128))) for k in range(-16, 16)]
    count = len(real)
    distance = [[0] * 32 for _ in range(count)]
    for n in range(count):
        if not valid[n]:
            continue
        coarse_i, coarse_q = int(real[n]) >> 2, int(imag[n]) >> 2
        half = (31 * int(level[n]) + 32) >> 6
        for index, (c, s) in enumerate(table):
            r_i = (coarse_i * c + coarse_q * s + 16) >> 5
            r_q = (coarse_q * c - coarse_i * s + 16) >> 5
            h_i = min(abs(r_i - nearest(r_i, half)), 31)
            h_q = min(abs(r_q - nearest(r_q, half)), 31)
            distance[n][index] = h_i * h_i + h_q * h_q
    out = []
    for n in range(count):
        sums = [sum(distance[m][index] for m in range(max(0, n - 16), min(count, n + 17)))
                for index in range(32)]
        out.append(sums.index(min(sums)) - 16)
    return np.array(out)


@pytest.mark.parametrize("esn0_db", [12.7, 20.0])
def test_blind_phase_search_against_direct_sums(esn0_db):
    """Levels that change per word, gaps and a low SNR at which the sums of
    distant test phases come close."""
    from dtmodel.cpr import blind_phase_search
    rng = np.random.default_rng(int(esn0_db * 10))
    count = 16 * 40
    real, imag = qam16_stream(rng, count, 0.4, esn0_db, scale=110.0)
    level = np.repeat(rng.choice([33, 34, 35, 36, 91], 40), 16)
    valid = np.repeat(rng.random(40) > 0.15, 16)
    expected = direct_search(real, imag, level, valid)
    assert np.array_equal(blind_phase_search(real, imag, level, valid), expected)


def test_blind_phase_search_ties_to_smallest_phase():
    """A symbol at the origin is equally far from the grid at every test
    phase, so a window of them ties and gives -16."""
    from dtmodel.cpr import blind_phase_search
    zeros = np.zeros(64, dtype=np.int64)
    found = blind_phase_search(zeros, zeros, np.full(64, 35), np.ones(64, dtype=bool))
    assert np.all(found == -16)
    assert np.array_equal(found, direct_search(zeros, zeros, np.full(64, 35), [True] * 64))


def test_window_history_kept_across_enable():
    """ctl_cpr_en low does not clear the window history, so the first enabled
    word's estimate reads the symbols of the words before it."""
    from dtmodel.cpr import Cpr, blind_phase_search
    rng = np.random.default_rng(21)
    words = 24
    real, imag = qam16_stream(rng, words * P, 0.3, 12.7, scale=110.0)
    stream = (real + 1j * imag).reshape(words, P)
    model = Cpr(P, 256 * P, 16, 8)
    model.run(stream, stream, np.zeros(words, dtype=np.int64), np.ones(words, dtype=bool),
              lambda clock: clock >= 10, [], (8, 4), lambda clock: 1, lambda clock: 35)
    first_clock, phases, _ = model.eq_words[0]
    assert first_clock == 10 + model.eq_latency
    expected = blind_phase_search(real, imag, np.full(words * P, 35),
                                  np.ones(words * P, dtype=bool)).reshape(words, P)
    assert np.array_equal(phases[0], expected[10])
    cut = np.concatenate([np.zeros(10 * P, dtype=bool), np.ones(14 * P, dtype=bool)])
    cleared = blind_phase_search(real, imag, np.full(words * P, 35), cut).reshape(words, P)
    assert not np.array_equal(cleared[10], expected[10])


def test_decision_error_grid():
    from dtmodel.cpr import decision_error
    values = np.array([0, 5, -5, 79, 80, 81, -80, -81, 200, -200, 511])
    qpsk, _ = decision_error(values, values, 40, False)
    assert list(qpsk) == [-40, -35, 35, 39, 40, 41, -40, -41, 160, -160, 471]
    qam, _ = decision_error(values, values, 40, True)
    assert list(qam) == [-40, -35, 35, 39, -40, -39, 40, 39, 80, -80, 391]


def pilot_stream(jump_at=None, bad_pilot=None, words=1200, seed=5):
    """Clean QPSK superframes through the dt_cpr model, X and Y alike.

    jump_at turns both polarizations by a quarter turn from that symbol on,
    and bad_pilot turns the pilot with that index alone by a quarter turn.
    Returns the sent and the output symbols as flat streams.
    """
    from dtmodel.cpr import Cpr
    from dtmodel.frame import Frame
    from dtmodel.params import Params
    params = Params(P)
    frame = Frame()
    rng = np.random.default_rng(seed)
    count = words * P
    number = np.arange(count) % frame.frame_len
    sent = [(rng.choice([-1, 1], count) + 1j * rng.choice([-1, 1], count)) for _ in range(2)]
    for pol in range(2):
        known = frame.known_symbols(pol, False)
        sent[pol] = np.where(frame.kind[number] != 0, known[number], sent[pol])
    received = [symbols * 90 for symbols in sent]
    if bad_pilot is not None:
        position = frame.pilot_position(bad_pilot) + frame.frame_len
        for pol in range(2):
            received[pol][position] *= 1j
    if jump_at is not None:
        for pol in range(2):
            received[pol][jump_at:] *= 1j
    word_index = np.arange(words) % (frame.frame_len // P)
    tags = (1 << (params.DT_WIDX_W + params.DT_LANE_W)) | word_index
    model = Cpr(P)
    out_x, out_y, _ = model.run(received[0].reshape(words, P), received[1].reshape(words, P),
                                tags, np.ones(words, dtype=bool), lambda t: 1, [(0, 0)],
                                (params.DT_WIDX_W, params.DT_LANE_W),
                                lambda t: 0, lambda t: 91)
    return sent, [out_x.reshape(-1), out_y.reshape(-1)], frame


def wrong_symbols(sent, out):
    decided = np.sign(out.real) + 1j * np.sign(out.imag)
    return np.nonzero(decided != sent)[0]


def test_slip_corrected_at_the_next_pilot():
    """A quarter-turn jump between pilots leaves errors only up to the first
    pilot after it, because that pilot and the one after agree."""
    jump = 8192 + 64 + 32 * 40 + 11
    sent, out, frame = pilot_stream(jump_at=jump)
    next_pilot = 8192 + 64 + 32 * 41
    for pol in range(2):
        wrong = wrong_symbols(sent[pol], out[pol])
        wrong = wrong[wrong > 300]
        assert wrong.size > 0, "the jump left no error at all"
        assert wrong.min() >= jump - 16 and wrong.max() < next_pilot, (wrong.min(), wrong.max())


def test_single_wrong_pilot_is_not_applied():
    """One pilot turned alone is outvoted by the pilot after it."""
    sent, out, frame = pilot_stream(bad_pilot=60)
    for pol in range(2):
        wrong = wrong_symbols(sent[pol], out[pol])
        wrong = wrong[(wrong > 300) & (frame.kind[wrong % frame.frame_len] == 0)]
        assert wrong.size == 0, wrong[:10]


def test_lock_after_clean_words():
    """A steady estimate locks after 255 clean words. At P = 16 a 16QAM word
    is rough from three rough lanes of one polarization, so one outlier (two
    rough lanes) passes and two outliers add 8. A QPSK word is rough from
    one rough lane and adds 32. A lane whose window reaches a word with foe_valid low, or
    a word before the first, is never rough, and such a word leaves the score
    alone."""
    from dtmodel.cpr import Cpr
    words = 300
    tp = np.full((words, P), 12)
    tp[280, 5] = 0
    tp[285, [5, 9]] = 0
    tp[290, 3] = 0
    valid = np.ones(words, dtype=bool)
    valid[291] = False
    segment = np.zeros(words, dtype=np.int64)
    model = Cpr(P, 256 * P, 16, 8)
    estimates = [tp, np.full((words, P), 12)]
    for mod16 in (True, False):
        track = model.lock_track(estimates, valid, segment, np.full(words, mod16), valid)
        clocks = [clock for clock, _, _ in track]
        scores = dict((clock, score) for clock, score, _ in track)
        locks = [lock for _, _, lock in track]
        assert 291 not in clocks
        assert scores[0] == 254 and locks.index(True) == 254
        if mod16:
            assert scores[280] == 0 and scores[285] == 8 and locks[285]
        else:
            assert scores[280] == 32 and scores[285] == 60 and locks[285]
        assert scores[290] == scores[289] - 1 and scores[292] == scores[290] - 1


def qam16_words(seed, words, esn0_db, scale, level=35, linewidth=200e3):
    """DP-16QAM words at the grid of level L times scale, with Wiener phase."""
    rng = np.random.default_rng(seed)
    count = words * P
    points = rng.choice([-3, -1, 1, 3], count) + 1j * rng.choice([-3, -1, 1, 3], count)
    phase = np.cumsum(rng.normal(0.0, np.sqrt(2 * np.pi * linewidth / 25.6e9), count))
    sigma = np.sqrt(10 * (level * scale) ** 2 / 10 ** (esn0_db / 10) / 2)
    received = points * level * scale * np.exp(1j * phase) + sigma * (
        rng.standard_normal(count) + 1j * rng.standard_normal(count))
    return (np.clip(np.rint(received.real), -512, 511)
            + 1j * np.clip(np.rint(received.imag), -512, 511)).reshape(words, P)


# An equalizer that minimizes the error settles the signal at SNR / (1 + SNR)
# of the grid, 0.95 at the 16QAM target, and CMA at the paired radius does
# the same.
@pytest.mark.parametrize("scale", [
    pytest.param(1.0, id="on_grid"),
    pytest.param(0.95, id="mmse_gain")])
def test_qam16_lock_at_target(scale):
    """The lock score of the dt_cpr section on DP-16QAM at the Es/N0 of a
    2e-2 BER with 200 kHz linewidth: cpr_lock must rise and stay up for most
    of 2,000 words."""
    from dtmodel.cpr import Cpr
    from dtmodel.theory import esn0_for_ber
    words = 2000
    esn0_db = esn0_for_ber(2e-2, True)
    model = Cpr(P)
    model.run(qam16_words(1, words, esn0_db, scale), qam16_words(2, words, esn0_db, scale),
              np.zeros(words, dtype=np.int64), np.ones(words, dtype=bool), lambda clock: 1, [],
              (9, 4), lambda clock: 1, lambda clock: 35)
    locked = np.array([lock for _, _, lock in model.lock_words])
    rough = np.mean(np.diff([score for _, score, _ in model.lock_words]) > 0)
    print("rough words %.3f, locked %.2f of the words" % (rough, locked.mean()))
    assert locked.any(), "cpr_lock never rose, %.1f%% rough words" % (100 * rough)
    assert locked[words // 2:].mean() > 0.5


def test_qam16_lock_holds_below_the_grid():
    """At 11.7 dB and 0.935 of the grid, where the equalizer of the seed 2101
    run leaves the signal, about 2% of the 16QAM words are rough and they
    cluster. Once cpr_lock rises it must hold for 8,000 words."""
    from dtmodel.cpr import Cpr
    words = 8000
    model = Cpr(P)
    model.run(qam16_words(3, words, 11.7, 0.935), qam16_words(4, words, 11.7, 0.935),
              np.zeros(words, dtype=np.int64), np.ones(words, dtype=bool), lambda clock: 1, [],
              (9, 4), lambda clock: 1, lambda clock: 35)
    scores = np.array([score for _, score, _ in model.lock_words])
    locked = np.array([lock for _, _, lock in model.lock_words])
    assert locked.any(), "cpr_lock never rose"
    first = int(np.argmax(locked))
    print("rough words %.3f, peak score in lock %d" % (
        np.mean(np.diff(scores) > 0), scores[first:].max()))
    assert locked[first:].all(), "cpr_lock fell at word %d" % (
        first + int(np.argmin(locked[first:])))


def settled_gain(esn0_db, rde, level=35, r2=16170, count=200000):
    """Gain on signal plus noise at which the blind error of the model has
    no mean radial component, by bisection between 0.5 and 1.2."""
    rng = np.random.default_rng(31)
    points = rng.choice([-3, -1, 1, 3], count) + 1j * rng.choice([-3, -1, 1, 3], count)
    sigma = np.sqrt(10 / 10 ** (esn0_db / 10) / 2)
    noisy = points + sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    flags = np.full((1, count), rde)

    def radial(gain):
        scaled = noisy * level * gain
        symbols = (np.rint(scaled.real) + 1j * np.rint(scaled.imag))[None, :]
        error = eqa.cma_error(symbols, np.array([r2]), flags, np.array([r2]))
        return float(np.mean((np.conj(symbols) * error).real))

    low, high = 0.5, 1.2
    for _ in range(30):
        middle = 0.5 * (low + high)
        low, high = (middle, high) if radial(middle) > 0 else (low, middle)
    return 0.5 * (low + high)


def test_rde_holds_the_cma_level():
    """The dt_eqa section pairs the CMA radius with the DD level so that CMA
    and RDE leave the output at the level that DD holds. With the noise of the
    16QAM target, the gain at which each blind error has no radial component
    must agree within 2%."""
    from dtmodel.theory import esn0_for_ber
    esn0_db = esn0_for_ber(2e-2, True)
    cma = settled_gain(esn0_db, False)
    rde = settled_gain(esn0_db, True)
    print("settled gain CMA %.3f, RDE %.3f" % (cma, rde))
    assert abs(rde - cma) <= 0.02 * cma


def test_float_search_finds_the_phase():
    """The float blind phase search of the penalty split turns 16QAM at 25 dB
    with a slow drift back to the grid, up to one quarter turn per pilot
    interval, with no symbol error."""
    from dtmodel.float_model import bps_float, pilot_quadrant
    from dtmodel.frame import slice_grid
    rng = np.random.default_rng(7)
    count = 4096
    sent = (rng.choice([-3, -1, 1, 3], count) + 1j * rng.choice([-3, -1, 1, 3], count)) \
        / np.sqrt(10)
    drift = 0.3 + np.cumsum(rng.normal(0.0, 0.002, count))
    sigma = np.sqrt(10 ** (-25 / 10) / 2)
    received = sent * np.exp(1j * drift) + sigma * (rng.standard_normal(count)
                                                     + 1j * rng.standard_normal(count))
    turned = pilot_quadrant(bps_float(received), sent)[16:-16]
    decided = slice_grid(turned * np.sqrt(10), True)
    wrong = np.count_nonzero(decided != slice_grid(sent[16:-16] * np.sqrt(10), True))
    assert wrong == 0, "%d symbol errors after the search" % wrong


def rrc_pulse(beta, span):
    """Root-raised-cosine taps at two samples per symbol, unit energy."""
    time = np.arange(-2 * span, 2 * span + 1) / 2.0
    taps = np.empty(time.size)
    for index, t in enumerate(time):
        if t == 0:
            taps[index] = 1 - beta + 4 * beta / np.pi
        elif abs(abs(4 * beta * t) - 1) < 1e-9:
            taps[index] = beta / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * beta))
                                               + (1 - 2 / np.pi) * np.cos(np.pi / (4 * beta)))
        else:
            taps[index] = (np.sin(np.pi * t * (1 - beta))
                           + 4 * beta * t * np.cos(np.pi * t * (1 + beta))) \
                / (np.pi * t * (1 - (4 * beta * t) ** 2))
    return taps / np.sqrt(np.sum(taps ** 2))


def dd_loop(tr_x, tr_y, h_int, level, mu=6):
    """Closed loop of the dt_mimo and dt_eqa models in DD mode on a stream
    without carrier phase, so that the decision error is dt_cpr's at test
    phase 0 with the NCO at rest. Returns the internal taps after each word."""
    from dtmodel.cpr import decision_error
    from dtmodel.mimo import Mimo
    words = tr_x.shape[0]
    mimo = Mimo(P)
    model = eqa.Eqa(P)
    model.h_int = h_int.copy()
    taps = eqa.bus_from_internal(model.h_int)
    pending, history = [], []
    phasors = np.full(P, 511 + 0j)
    zero = np.zeros((2, P), dtype=np.int64)
    for word in range(words):
        while pending and pending[0][0] <= word:
            taps = pending.pop(0)[1]
        out = mimo.step(tr_x[word:word + 1], tr_y[word:word + 1], taps)
        errors = []
        for pol in range(2):
            real, imag = decision_error(out[pol][0].real, out[pol][0].imag, level, True)
            errors.append(real + 1j * imag)
        turned, _ = eqa.dd_errors(np.array(errors), zero, phasors, 0, 0, 255)
        grad, energy = model.gradients(tr_x[word:word + 1], tr_y[word:word + 1],
                                       turned[0][None], turned[1][None])
        if model.block(grad[0], energy[0], eqa.MODE_DD, lambda: (0, mu)):
            pending.append((word + model.loop_words, eqa.bus_from_internal(model.h_int)))
        history.append(model.h_int.copy())
    return history


def test_dd_leak_sheds_out_of_band_taps():
    """The DD leak of the dt_eqa section removes 2^-16 of every tap per
    symbol. At Es/N0 22 dB the decision error hardly restores the directions
    of a T/2 filter outside the signal band, so tap energy left there by the
    blind modes must fall at least at the leak's own rate. Starting from the
    least-squares filter with out-of-band energy of 35% of its error power,
    the out-of-band part must fall below 0.4 of its start within 3,000 words,
    where the leak alone gives exp(-2 * 3000 * 16 / 65536) = 0.23."""
    from dtmodel.mimo import HISTORY, N_TAP
    rng = np.random.default_rng(11)
    words, level, esn0_db = 3000, 35, 22.0
    count = words * P + 64
    sent = (rng.choice([-3, -1, 1, 3], (2, count))
            + 1j * rng.choice([-3, -1, 1, 3], (2, count))) / np.sqrt(10)
    upsampled = np.zeros((2, 2 * count), dtype=complex)
    upsampled[:, ::2] = sent
    pulse = rrc_pulse(0.2, 8)
    field = np.stack([np.convolve(upsampled[pol], pulse, mode="same") for pol in range(2)])
    turn = np.array([[np.cos(0.4), -np.sin(0.4)], [np.sin(0.4), np.cos(0.4)]])
    field = turn @ field
    sigma = np.sqrt(10 ** (-esn0_db / 10) / 2)
    field += sigma * (rng.standard_normal(field.shape) + 1j * rng.standard_normal(field.shape))
    field *= 164.6 / np.sqrt(np.mean(np.abs(field) ** 2))
    samples = np.clip(np.rint(field.real), -512, 511) + 1j * np.clip(np.rint(field.imag), -512, 511)
    tr_x = samples[0, :words * 2 * P].reshape(words, 2 * P)
    tr_y = samples[1, :words * 2 * P].reshape(words, 2 * P)

    # Filter rows as dt_mimo forms them, and the least-squares filter
    symbols = words * P
    index = HISTORY + 2 * np.arange(symbols)[:, None] + 1 - np.arange(N_TAP)[None, :]
    rows = np.concatenate([np.concatenate([np.zeros(HISTORY), samples[pol, :2 * symbols]])[index]
                           for pol in range(2)], axis=1)
    correlation = rows.conj().T @ rows / symbols
    eigen, vectors = np.linalg.eigh(correlation)
    outside = eigen < 0.25 * np.mean(eigen)
    assert 8 <= np.count_nonzero(outside) <= 16
    best = None
    for delay in range(-4, 5):
        target = np.roll(sent, delay, axis=1)[:, :symbols] * np.sqrt(10) * level * 0.9
        fit = [np.linalg.lstsq(rows[1000:], target[pol, 1000:], rcond=None) for pol in range(2)]
        error = sum(float(item[1][0]) for item in fit)
        if best is None or error < best[0]:
            best = (error, [item[0] for item in fit], error / (2 * (symbols - 1000)))
    _, solution, mse = best

    def outside_energy(row_taps):
        projection = vectors.conj().T @ row_taps
        return float(np.sum(eigen[outside] * np.abs(projection[outside]) ** 2))

    start = []
    for pol in range(2):
        junk = vectors[:, outside] @ (rng.standard_normal(np.count_nonzero(outside))
                                      + 1j * rng.standard_normal(np.count_nonzero(outside)))
        junk *= np.sqrt(0.35 * mse / outside_energy(junk))
        start.append(solution[pol] + junk)
    filters = np.array([start[0][:N_TAP], start[0][N_TAP:], start[1][:N_TAP], start[1][N_TAP:]])
    h_int = np.rint(filters.real * 2 ** 20) + 1j * np.rint(filters.imag * 2 ** 20)

    history = dd_loop(tr_x, tr_y, h_int, level)
    ratios = []
    for pol in range(2):
        first = outside_energy(np.concatenate([h_int[2 * pol], h_int[2 * pol + 1]]) / 2 ** 20)
        last = outside_energy(np.concatenate([history[-1][2 * pol],
                                              history[-1][2 * pol + 1]]) / 2 ** 20)
        ratios.append(last / first)
    print("out-of-band tap energy after %d words: %.3f, %.3f of the start" % (words, *ratios))
    assert max(ratios) <= 0.4


# ---- Decision-error power and the DD exit test --------------------------------------

# The Es/N0 of the requirements' DP-16QAM operating point and of its theory point
QAM_OPERATING_DB = 13.51
QAM_THEORY_DB    = 12.71
MIX_P            = 64
MIX_WORDS        = 3000


def mixed_words(share, esn0_db, seed, level=35, scale=0.95, linewidth=200e3, words=MIX_WORDS,
                P=MIX_P):
    """X output carrying its own polarization with 1 - share of the power and
    the other with share, Y output clean, both with one Wiener phase and the
    noise of esn0_db, as words of P lanes."""
    rng = np.random.default_rng(seed)
    count = words * P
    points = [rng.choice([-3, -1, 1, 3], count) + 1j * rng.choice([-3, -1, 1, 3], count)
              for _ in range(2)]
    phase = np.exp(1j * np.cumsum(rng.normal(0.0, np.sqrt(2 * np.pi * linewidth / 25.6e9),
                                             count)))
    sigma = np.sqrt(10 * (level * scale) ** 2 / 10 ** (esn0_db / 10) / 2)
    mixed = np.sqrt(1 - share) * points[0] + np.sqrt(share) * np.exp(0.7j) * points[1]
    out = []
    for clean in (mixed, points[1]):
        received = clean * level * scale * phase + sigma * (
            rng.standard_normal(count) + 1j * rng.standard_normal(count))
        out.append((np.clip(np.rint(received.real), -512, 511)
                    + 1j * np.clip(np.rint(received.imag), -512, 511)).reshape(words, P))
    return out


def training_match(share, esn0_db, seed, level=35, scale=0.95):
    """Lag and match of the check at dt_cpr's output (dt_fsync section 4.8.6)
    on an X training that also carries share of the Y training's power."""
    from dtmodel.frame import Frame
    from dtmodel.fsync import lag_decision, lag_sums
    rng = np.random.default_rng(seed)
    frame = Frame(8192, 64, 32)
    known = [3 * training for training in frame.training]
    sigma = np.sqrt(10 * (level * scale) ** 2 / 10 ** (esn0_db / 10) / 2)
    clean = (np.sqrt(1 - share) * known[0] + np.sqrt(share) * np.exp(0.7j) * known[1])
    received = clean * level * scale + sigma * (rng.standard_normal(64)
                                                + 1j * rng.standard_normal(64))
    received = np.rint(received.real) + 1j * np.rint(received.imag)
    sums, amplitude = lag_sums(received, frame.training[0])
    return lag_decision(sums, amplitude)


# (share of the other polarization, Es/N0 dB, test passes in every window)
MIX_CASES = {"clean_operating": (0.0, QAM_OPERATING_DB, True),
             "clean_theory":    (0.0, QAM_THEORY_DB, True),
             "clean_12db":      (0.0, 12.0, True),
             "mixed_10":        (0.1, QAM_OPERATING_DB, False),
             "mixed_20":        (0.2, QAM_OPERATING_DB, False),
             "mixed_30":        (0.3, QAM_OPERATING_DB, False)}


@pytest.mark.parametrize("case", list(MIX_CASES))
def test_error_power_refuses_mixed_output(case):
    """DP-16QAM at 0.95 of the grid with 200 kHz linewidth through the dt_cpr
    model at P = 64, the X output carrying part of the other polarization.
    cpr_lock rises and holds and the training check of dt_fsync at dt_cpr's
    output matches at lag 0 in every case. Every window of the X power must
    pass the DD exit test of the dt_ctl section for the clean outputs down to
    12 dB and fail it for the mixed ones at the operating point."""
    from dtmodel.cpr import Cpr, error_power_changes
    from dtmodel.ctl import dd_error_passes
    share, esn0_db, passes = MIX_CASES[case]
    level = 35
    model = Cpr(MIX_P)
    words = mixed_words(share, esn0_db, 11)
    model.run(words[0], words[1], np.zeros(MIX_WORDS, dtype=np.int64),
              np.ones(MIX_WORDS, dtype=bool), lambda clock: 1, [], (9, 4), lambda clock: 1,
              lambda clock: level)
    locked = np.array([lock for _, _, lock in model.lock_words])
    changes = error_power_changes(model.eq_words, [(0, 1)], MIX_P)
    assert changes, "no decision-error power"
    late = [(x, y) for clock, x, y in changes if clock >= MIX_WORDS // 4]
    power_x = np.array([x for x, _ in late]) / level ** 2
    power_y = np.array([y for _, y in late]) / level ** 2
    tested = [dd_error_passes(x, y, level) for x, y in late]
    matches = [training_match(share, esn0_db, seed) for seed in range(20)]
    print("%s: cpr_lock %.3f of the late words, X %.3f L^2 (windows %.3f to %.3f), "
          "Y %.3f L^2 (windows %.3f to %.3f), %d windows, limit %.4f L^2, %d pass, "
          "training at lag 0 and matched in %d of 20"
          % (case, locked[MIX_WORDS // 4:].mean(), power_x.mean(), power_x.min(),
             power_x.max(), power_y.mean(), power_y.min(), power_y.max(), len(late),
             141 / 256.0, sum(tested), sum(m == (0, True) for m in matches)))
    assert len(late) >= 60
    assert locked[MIX_WORDS // 4:].all(), "cpr_lock fell"
    assert all(match == (0, True) for match in matches), matches
    assert all(result == passes for result in tested), "%d of %d windows pass" % (
        sum(tested), len(tested))


def direct_error_power(eq_words, low, P, symbols=2048):
    """The windows of the dt_cpr section written out clock by clock: low is the
    set of clocks with ctl_cpr_en low."""
    by_clock = {clock: errors for clock, _, errors in eq_words}
    last = max(by_clock) + 4
    stage1 = stage2 = None
    sums, count, value = [0, 0], 0, (65535, 65535)
    changes = []
    for clock in range(last):
        if clock in low:
            new_stage1, new_stage2 = None, None
            sums, count, new_value = [0, 0], 0, (65535, 65535)
        else:
            new_value = value
            if stage2 is not None:
                sums = [sums[pol] + stage2[pol] for pol in range(2)]
                count += 1
                if count == symbols // P:
                    new_value = tuple(min(65535, total >> 11) for total in sums)
                    sums, count = [0, 0], 0
            new_stage2 = stage1
            errors = by_clock.get(clock)
            new_stage1 = None if errors is None else [
                int(np.sum(np.asarray(errors[pol]).real.astype(np.int64) ** 2
                           + np.asarray(errors[pol]).imag.astype(np.int64) ** 2))
                for pol in range(2)]
        stage1, stage2 = new_stage1, new_stage2
        if new_value != value:
            changes.append((clock + 1, new_value[0], new_value[1]))
        value = new_value
    return changes


def test_error_power_windows_and_clear():
    """The model's decision-error power against the clock-by-clock rule, with
    words missing and ctl_cpr_en low for a few clocks in the middle of a
    window, at the end of a window and for one clock between words."""
    from dtmodel.cpr import error_power_changes
    rng = np.random.default_rng(9)
    eq_words = []
    for clock in range(20, 2600):
        if rng.random() < 0.1:
            continue
        errors = (rng.integers(-90, 90, (2, P)) + 1j * rng.integers(-90, 90, (2, P)))
        eq_words.append((clock, None, errors))
    enable = [(0, 0), (10, 1), (300, 0), (303, 1), (1040, 0), (1041, 1), (1500, 0), (1560, 1)]
    low = set(range(0, 10)) | set(range(300, 303)) | {1040} | set(range(1500, 1560))
    expected = direct_error_power(eq_words, low, P)
    got = error_power_changes(eq_words, enable, P)
    print("%d changes, first %s" % (len(got), got[:3]))
    assert len(expected) >= 12
    assert got == expected
