# ============================================================================
# test_cpr_unit.py : dt_cpr unit tests against the model
# ============================================================================
import os
import sys
from pathlib import Path

import numpy as np
import pytest

REPO = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPO / "dv" / "model"))

from dtmodel.cpr import Cpr  # noqa: E402
from dtmodel.fixed import sat  # noqa: E402
from dtmodel.frame import PILOT, TRAINING, Frame  # noqa: E402
from dtmodel.theory import esn0_for_ber  # noqa: E402
import unitrun  # noqa: E402
from unitrun import pack, unpack  # noqa: E402

# The harness builds of this file share folders, so one worker runs them all
pytestmark = pytest.mark.xdist_group("cpr_unit")

BUILD = Path(os.environ.get("DT_CPR_BUILD", REPO / "build" / "cpr_unit"))
UNIT = REPO / "dv" / "unit" / "cpr"
RTL = sorted((REPO / "rtl" / "units").glob("dt_cpr*.v"))
CHECKERS = [REPO / "dv" / "checkers" / "dt_cpr_chk.sv"]
INCLUDES = [REPO / "rtl" / "include" / name
            for name in ("dt_params.vh", "dt_cpr.vh", "dt_cpr_test.vh")]

RUN_TIMEOUT = 600
BUILD_TIMEOUT = 1800
FRAME_LEN = 8192
START_SYMBOL = 37
LEVEL_QPSK = 91
LEVEL_16QAM = 35


# ==========================================================================
# Build and run
# ==========================================================================
def build(P):
    return unitrun.build(BUILD / ("tb_cpr_p%d" % P), "tb_cpr", [UNIT / "tb_cpr.sv"] + RTL + CHECKERS,
                         INCLUDES, ["-GP=%d" % P], timeout=BUILD_TIMEOUT)


def run(exe, lines, tmp_path, name, seed=1):
    return unitrun.run(exe, lines, tmp_path, name, seed, RUN_TIMEOUT)


# ==========================================================================
# Phase packing
# ==========================================================================
def unpack_phases(text, count):
    word = int(text, 16)
    values = [(word >> (5 * k)) & 31 for k in range(count)]
    return np.array([v - 32 if v >= 16 else v for v in values])


# ==========================================================================
# Stimulus
# ==========================================================================
def stream_numbers(P, clocks, drop=None):
    """Superframe symbol number of every stream position."""
    n = np.arange(clocks * P)
    if drop is not None:
        n = np.where(n >= drop, n + 1, n)
    return (n - START_SYMBOL) % FRAME_LEN


class Stimulus:
    """Superframe-aligned QPSK then 16QAM words with a slow carrier walk,
    a quarter-turn jump, one pilot of both polarizations turned a quarter
    turn on its own, one gap and the dt_fsync quadrant pulse. With drop, the
    transmitted symbol at that stream position is lost and the tags follow
    from the next word on."""

    def __init__(self, P, clocks, seed, mode_switch, jump=None, spoil=None, quad=0,
                 noise_16qam=6.0, gain=1.0, walk=0.004, drop=None, noise_qpsk=14.0):
        rng = np.random.default_rng(seed)
        self.P = P
        self.clocks = clocks
        frame = Frame(FRAME_LEN)
        n = np.arange(clocks * P)
        number = stream_numbers(P, clocks, drop)
        kind = frame.kind[number]
        self.mod16 = np.arange(clocks) >= mode_switch
        self.level = np.where(self.mod16, LEVEL_16QAM, LEVEL_QPSK).astype(np.int64)
        sym_mod16 = np.repeat(self.mod16, P)
        amp = np.repeat(self.level, P)
        phase = 0.3 + np.cumsum(rng.normal(0, walk, n.size))
        if jump is not None:
            phase[jump:] += np.pi / 2
        self.words = []
        self.points = []
        for pol in range(2):
            qpsk = rng.choice([-1, 1], n.size) + 1j * rng.choice([-1, 1], n.size)
            qam = rng.choice([-3, -1, 1, 3], n.size) + 1j * rng.choice([-3, -1, 1, 3], n.size)
            points = np.where(sym_mod16, qam, qpsk)
            scale = np.where(sym_mod16, 3, 1)
            pilot_index = np.clip((number - frame.train_len) // frame.pilot_gap, 0,
                                  frame.n_pilot - 1)
            points = np.where(kind == PILOT, frame.pilots[pol][pilot_index] * scale, points)
            if spoil is not None:
                # A single pilot that looks like a slip, which the next pilot denies
                target = np.nonzero(kind == PILOT)[0]
                target = target[target >= spoil][0]
                points[target] *= 1j
            points = np.where(kind == TRAINING,
                              frame.training[pol][np.clip(number, 0, frame.train_len - 1)] * scale,
                              points)
            self.points.append((points * amp).reshape(clocks, P))
            noise = np.where(sym_mod16, noise_16qam, noise_qpsk)
            rx = points * amp * gain * np.exp(1j * phase) + noise * (rng.normal(size=n.size)
                                                               + 1j * rng.normal(size=n.size))
            rx = np.clip(np.floor(rx.real + 0.5), -512, 511) \
                + 1j * np.clip(np.floor(rx.imag + 0.5), -512, 511)
            self.words.append(rx.reshape(clocks, P))
        self.valid = np.ones(clocks, dtype=bool)
        self.valid[clocks // 5] = False
        self.quad_clock = clocks // 10
        self.quad = quad
        index_bits = int(np.log2(FRAME_LEN // P))
        lane_bits = int(np.log2(P))
        self.tag_layout = (index_bits, lane_bits)
        first = number[::P]
        start_lane = (-first) % P
        word_index = ((first + start_lane) // P) % (FRAME_LEN // P)
        self.tags = (1 << (index_bits + lane_bits)) | (start_lane << index_bits) | word_index

    def lines(self):
        out = []
        enable = getattr(self, "enable", np.ones(self.clocks, dtype=bool))
        for t in range(self.clocks):
            out.append("%d %s %s %x 0 %d %d %d %x 0" % (
                self.valid[t], pack(self.words[0][t]), pack(self.words[1][t]), self.tags[t],
                int(t == self.quad_clock), int(self.mod16[t]), int(enable[t]), self.level[t]))
            if t == self.quad_clock:
                fields = out[-1].split()
                fields[4] = "%x" % self.quad
                out[-1] = " ".join(fields)
        return out

    def model(self):
        cpr = Cpr(self.P, FRAME_LEN)
        valid = self.valid
        enable = getattr(self, "enable", np.ones(self.clocks, dtype=bool))
        out_x, out_y, pilot_errors = cpr.run(
            np.where(valid[:, None], self.words[0], 0), np.where(valid[:, None], self.words[1], 0),
            self.tags, valid, lambda t: bool(enable[t]), [(self.quad_clock, self.quad)],
            self.tag_layout,
            mod16=lambda t: self.mod16[t], level=lambda t: self.level[t])
        return cpr, out_x, out_y, pilot_errors


# ==========================================================================
# Estimate and decision error against the model
# ==========================================================================
@pytest.mark.parametrize("P", [8, 16, 64])
def test_estimate_and_decision_error(P, tmp_path):
    clocks = {8: 2400, 16: 1200, 64: 400}[P]
    stim = Stimulus(P, clocks, seed=11, mode_switch=clocks // 2)
    rows = run(build(P), stim.lines(), tmp_path, "estimate")
    cpr, _, _, _ = stim.model()

    expected = {clock: (phases, errors) for clock, phases, errors in cpr.eq_words}
    seen = [int(row[0]) for row in rows if row[5] == "1"]
    assert seen == sorted(c for c in expected if c < len(rows)), "cpr_eq_valid clocks differ"
    assert len(seen) > clocks // 2
    mismatches = []
    for clock in seen:
        row = rows[clock]
        phases = unpack_phases(row[6], 2 * P)
        errors = unpack(row[7], 10, 2 * P)
        want_phases, want_errors = expected[clock]
        if not (np.array_equal(phases, want_phases.reshape(-1))
                and np.array_equal(errors, want_errors.reshape(-1))):
            mismatches.append(clock)
    assert not mismatches, "%d of %d words differ, first at clock %d" % (
        len(mismatches), len(seen), mismatches[0])


# ==========================================================================
# Output symbols and pilot confirmation against the model
# ==========================================================================
@pytest.mark.parametrize("P", [8, 16, 64])
def test_output_with_quarter_turn(P, tmp_path):
    clocks = {8: 2400, 16: 1200, 64: 400}[P]
    jump = (clocks * 3 // 4) * P + 11
    spoil = (clocks * 3 // 8) * P
    stim = Stimulus(P, clocks, seed=12, mode_switch=clocks // 2, jump=jump, spoil=spoil, quad=6)
    rows = run(build(P), stim.lines(), tmp_path, "output")
    _, out_x, out_y, _ = stim.model()
    latency = 9 + max(4, -(-32 // P)) + (-(-16 // P))
    mismatches = []
    for t in np.nonzero(stim.valid)[0]:
        if t + latency >= len(rows):
            break
        row = rows[t + latency]
        assert row[1] == "1", "cpr_valid low at clock %d" % (t + latency)
        if not (np.array_equal(unpack(row[2], 10, P), out_x[t])
                and np.array_equal(unpack(row[3], 10, P), out_y[t])):
            mismatches.append(int(t))
    assert not mismatches, "%d words differ, first word at clock %d" % (
        len(mismatches), mismatches[0])



@pytest.mark.parametrize("P", [8, 16, 64])
def test_confirmation_across_a_lost_symbol(P, tmp_path):
    """A pilot turned on its own is the last before a lost symbol, so the
    next pilot sits one lane lower and does not deny the turn."""
    clocks = {8: 2400, 16: 1200, 64: 400}[P]
    drop = (clocks // 2) * P
    kinds = Frame(FRAME_LEN).kind[stream_numbers(P, clocks, drop)]
    spoil = int(np.nonzero(kinds[:drop] == PILOT)[0][-1])
    stim = Stimulus(P, clocks, seed=17, mode_switch=clocks, spoil=spoil, quad=6, drop=drop)
    rows = run(build(P), stim.lines(), tmp_path, "lost")
    _, out_x, out_y, _ = stim.model()
    latency = 9 + max(4, -(-32 // P)) + (-(-16 // P))
    mismatches = []
    for t in np.nonzero(stim.valid)[0]:
        if t + latency >= len(rows):
            break
        row = rows[t + latency]
        if not (np.array_equal(unpack(row[2], 10, P), out_x[t])
                and np.array_equal(unpack(row[3], 10, P), out_y[t])):
            mismatches.append(int(t))
    assert not mismatches, "%d words differ, first word at clock %d" % (
        len(mismatches), mismatches[0])

# ==========================================================================
# Every pilot of a word on cpr_pilot_err
# ==========================================================================
def pilot_error(symbol, known):
    p_i, p_q = int(known.real), int(known.imag)
    i, q = int(symbol.real), int(symbol.imag)
    return (int(sat((p_i * i + p_q * q + 1) >> 1, 10)), int(sat((p_i * q - p_q * i + 1) >> 1, 10)))


# Training symbols on the pilot grid are pilots with their training symbol
# as the known one
def known_symbol(frame, pol, number):
    if number < frame.train_len:
        return frame.training[pol][number]
    return frame.pilots[pol][(number - frame.train_len) // frame.pilot_gap]


@pytest.mark.parametrize("P", [8, 16, 64])
def test_pilot_errors(P, tmp_path):
    clocks = {8: 600, 16: 450, 64: 300}[P]
    stim = Stimulus(P, clocks, seed=13, mode_switch=clocks)
    rows = run(build(P), stim.lines(), tmp_path, "pilots")
    cpr, _, _, first_pilots = stim.model()
    number, pilot, tag_valid = cpr.lane_numbers(stim.tags, stim.tag_layout)
    slots = max(1, P // 32)
    compared = 0
    for t in range(clocks):
        has = stim.valid[t] and pilot[t].any()
        row = rows[t + 3] if t + 3 < len(rows) else None
        if row is None:
            break
        assert (row[8] == "1") == bool(has), "cpr_pilot_valid at clock %d" % (t + 3)
        if not has:
            continue
        got = unpack(row[9], 10, 2 * slots)
        # The lowest pilot is the model's own pilot error
        want_first = first_pilots[t]
        assert (got[0].real, got[0].imag) == want_first[0], "X pilot at clock %d" % t
        assert (got[1].real, got[1].imag) == want_first[1], "Y pilot at clock %d" % t
        lanes = np.nonzero(pilot[t])[0]
        for k, lane in enumerate(lanes):
            for pol in range(2):
                want = pilot_error(stim.words[pol][t, lane],
                                   known_symbol(cpr.frame, pol, int(number[t, lane])))
                assert (got[2 * k + pol].real, got[2 * k + pol].imag) == want, \
                    "pilot %d of pol %d at clock %d" % (k, pol, t)
        for k in range(len(lanes), slots):
            assert got[2 * k] == 0 and got[2 * k + 1] == 0, "unused slot at clock %d" % t
        compared += len(lanes)
    assert compared > 0


# ==========================================================================
# Slips against the transmitted symbols
# ==========================================================================
def longest_run(flags):
    best = current = 0
    for flag in flags:
        current = current + 1 if flag else 0
        best = max(best, current)
    return best


@pytest.mark.parametrize("place", ["middle", "last_pilot"])
@pytest.mark.parametrize("P", [8, 16, 64])
def test_slip_survives_no_pilot(P, place, tmp_path):
    """A quarter-turn jump of the carrier is wrong only up to the next pilot,
    and a single pilot that looks turned does not turn the stream. In the
    last_pilot case the jump falls just before the last pilot of a
    superframe, whose correction training symbol 0 of the next superframe
    confirms."""
    clocks = {8: 2400, 16: 1200, 64: 400}[P]
    if place == "middle":
        jump = (clocks * 3 // 4) * P + 11
    else:
        jump = START_SYMBOL + 2 * FRAME_LEN - 32 - 7
    spoil = (clocks * 3 // 8) * P
    stim = Stimulus(P, clocks, seed=14, mode_switch=clocks // 2, jump=jump, spoil=spoil, quad=6)
    rows = run(build(P), stim.lines(), tmp_path, "slip_" + place)
    latency = 9 + max(4, -(-32 // P)) + (-(-16 // P))
    start = clocks // 8
    turned = [[], []]
    for t in range(start, clocks - latency):
        if not stim.valid[t]:
            for pol in range(2):
                turned[pol].extend([False] * P)
            continue
        row = rows[t + latency]
        for pol in range(2):
            out = unpack(row[2 + pol], 10, P)
            quadrant = np.round(np.angle(out / stim.points[pol][t]) / (np.pi / 2)) % 4
            turned[pol].extend(list(quadrant != 0))
    kind = Frame(FRAME_LEN).kind[(np.arange(clocks * P) - START_SYMBOL) % FRAME_LEN]
    pilots = np.nonzero(kind == PILOT)[0]
    next_pilot = pilots[pilots >= jump][0]
    window = (jump - start * P, next_pilot - start * P)
    for pol in range(2):
        flags = np.array(turned[pol])
        inside = flags[window[0]:window[1]]
        outside = np.concatenate([flags[:window[0]], flags[window[1]:]])
        assert inside.mean() > 0.9, "the jump did not turn pol %d" % pol
        assert longest_run(outside) < 4, "pol %d turned outside the jump: run of %d" % (
            pol, longest_run(outside))
    # The dt_fsync quadrant of 2 and 1 quarter turns is corrected at the first
    # pilots and counts 2, the jump counts 2 more
    before = int(rows[jump // P - 1 + latency][11], 16)
    assert before == 2, "cpr_slip_count %d before the jump" % before
    assert int(rows[-1][11], 16) == 4, "cpr_slip_count %s at the end" % rows[-1][11]


# ==========================================================================
# Blind phase search against a reference of its own
# ==========================================================================
# The reference is written from the Blind phase search subsection of the
# Design Specification, apart from the model, with one window sum per test
# phase and symbol.
def search_sums(words, valid, level):
    """Window sums S_k of every symbol of one polarization, (clocks * P, 32)."""
    k = np.arange(-16, 16)
    cos = np.floor(64 * np.cos(2 * np.pi * k / 128) + 0.5).astype(np.int64)
    sin = np.floor(64 * np.sin(2 * np.pi * k / 128) + 0.5).astype(np.int64)
    coarse_i = (words.real.astype(np.int64) >> 2).reshape(-1, 1)
    coarse_q = (words.imag.astype(np.int64) >> 2).reshape(-1, 1)
    grid = np.repeat((31 * level.astype(np.int64) + 32) >> 6, words.shape[1])[:, None]

    def distance(r):
        nearest = np.where(np.abs(r) < 2 * grid, grid, 3 * grid)
        return np.minimum(np.abs(np.abs(r) - nearest), 31)

    r_i = (coarse_i * cos + coarse_q * sin + 16) >> 5
    r_q = (coarse_q * cos - coarse_i * sin + 16) >> 5
    d = distance(r_i) ** 2 + distance(r_q) ** 2
    d[~np.repeat(valid, words.shape[1])] = 0
    padded = np.vstack([np.zeros((16, 32), np.int64), d, np.zeros((16, 32), np.int64)])
    return sum(padded[m:m + d.shape[0]] for m in range(33))


def search_reference(words, valid, level):
    """tp of every symbol of one polarization, words (clocks, P) complex."""
    return (np.argmin(search_sums(words, valid, level), axis=1) - 16).reshape(words.shape)


def compare_search(stim, rows):
    """Mismatches of the 16QAM estimates against search_reference, and the
    number compared."""
    P = stim.P
    words = [np.where(stim.valid[:, None], w, 0) for w in stim.words]
    wanted = [search_reference(w, stim.valid, stim.level) for w in words]
    latency = 6 + -(-16 // P)
    compared = 0
    mismatches = []
    for t in range(stim.clocks):
        if not (stim.mod16[t] and stim.valid[t]) or t + latency >= len(rows):
            continue
        row = rows[t + latency]
        assert row[5] == "1", "cpr_eq_valid low at clock %d" % (t + latency)
        phases = unpack_phases(row[6], 2 * P).reshape(2, P)
        for pol in range(2):
            lanes = np.nonzero(phases[pol] != wanted[pol][t])[0]
            mismatches += [(t, pol, int(lane)) for lane in lanes]
        compared += 2 * P
    return mismatches, compared


def test_search_at_target_snr(tmp_path):
    """16QAM at the Es/N0 of BER 2e-2, where the window sums are flat and the
    search is most often decided by a few units."""
    P = 16
    esn0_db = esn0_for_ber(2e-2, True)
    sigma = np.sqrt(10 * LEVEL_16QAM ** 2 / 10 ** (esn0_db / 10) / 2)
    stim = Stimulus(P, 700, seed=16, mode_switch=100, noise_16qam=sigma, gain=0.97,
                    walk=np.sqrt(2 * np.pi * 200e3 / 25.6e9))
    rows = run(build(P), stim.lines(), tmp_path, "search")
    mismatches, compared = compare_search(stim, rows)
    assert compared > 1000
    assert not mismatches, "%d of %d estimates differ, first (word, pol, lane) %s" % (
        len(mismatches), compared, mismatches[0])


# Symbols of a few LSB on a grid of Lc = 2 give window sums in which several
# test phases often share the smallest value, anywhere in the range.
@pytest.mark.parametrize("P", [8, 16, 64])
def test_search_ties(P, tmp_path):
    clocks = {8: 800, 16: 400, 64: 120}[P]
    stim = Stimulus(P, clocks, seed=23, mode_switch=0)
    rng = np.random.default_rng(23)
    for pol in range(2):
        parts = rng.integers(-16, 16, size=(2, clocks, P))
        stim.words[pol] = (parts[0] + 1j * parts[1]).astype(complex)
    stim.level = np.full(clocks, 5, dtype=np.int64)

    # Ties away from the first test phase, counted on the reference sums
    ties = 0
    for pol in range(2):
        words = np.where(stim.valid[:, None], stim.words[pol], 0)
        sums = search_sums(words, stim.valid, stim.level)
        smallest = sums.min(axis=1)
        shared = (sums == smallest[:, None]).sum(axis=1) >= 2
        ties += int(np.sum(shared & (np.argmin(sums, axis=1) > 0)))
    assert ties > 1000, "only %d ties away from the first test phase" % ties

    rows = run(build(P), stim.lines(), tmp_path, "ties")
    mismatches, compared = compare_search(stim, rows)
    assert compared > 6000
    assert not mismatches, "%d of %d estimates differ, first (word, pol, lane) %s" % (
        len(mismatches), compared, mismatches[0])

# ==========================================================================
# Lock score of both modes
# ==========================================================================
def lock_reference(stim, cpr, full_windows=True):
    """cpr_lock after each word by the Lock subsection, from the model's
    estimates. The unwrap carry starts at 0 and every word is enabled. Without
    full_windows, a lane whose window holds a gap may be rough as well."""
    P = stim.P
    valid = stim.valid
    lanes = np.arange(P)
    words = np.nonzero(valid)[0]
    full = np.ones((words.size, P), dtype=bool)
    wait = -(-16 // P)
    if full_windows:
        for offset in range(-wait, wait + 1):
            inside = (offset >= np.floor_divide(lanes - 16, P)) \
                & (offset <= np.floor_divide(lanes + 16, P))
            neighbour = words + offset
            known = (neighbour >= 0) & (neighbour < stim.clocks)
            ok = np.zeros(words.size, dtype=bool)
            ok[known] = valid[neighbour[known]]
            full &= ~inside[None, :] | ok[:, None]
    steps = []
    for pol in range(2):
        tp, _, _ = cpr.estimates(np.where(valid[:, None], stim.words[pol], 0), valid,
                                 stim.mod16, stim.level)
        flat = tp[valid].reshape(-1)
        previous = np.concatenate([[0], flat[:-1]])
        wrapped = (flat - previous + 16) % 32 - 16
        rough = (np.abs(wrapped) >= 8).reshape(-1, P) & full
        steps.append(rough.sum(axis=1))
    need = np.where(stim.mod16[valid], max(1, 3 * P // 16), 1)
    rough = (steps[0] >= need) | (steps[1] >= need)
    penalty = np.where(stim.mod16[valid], 8, 32)
    lock = np.zeros(stim.clocks, dtype=bool)
    score, locked = 255, False
    for t, is_rough, up in zip(words, rough, penalty):
        score = min(255, score + up) if is_rough else max(0, score - 1)
        locked = True if score == 0 else (False if score >= 128 else locked)
        lock[t:] = locked
    return lock


@pytest.mark.parametrize("P", [16, 64])
def test_lock_score_both_modes(P, tmp_path):
    """QPSK words at about 6 dB, where single rough lanes delay lock, then
    16QAM words at the 16QAM target SNR with the signal under the grid, where
    a single rough lane would break lock."""
    # A word of 64 lanes is rough more often, so the QPSK noise is lower there
    clocks, switch, noise_qpsk = {16: (1600, 800, 45.0), 64: (1200, 800, 41.0)}[P]
    esn0_db = esn0_for_ber(2e-2, True)
    sigma = np.sqrt(10 * LEVEL_16QAM ** 2 / 10 ** (esn0_db / 10) / 2)
    stim = Stimulus(P, clocks, seed=18, mode_switch=switch, noise_16qam=sigma, gain=0.95,
                    walk=LINEWIDTH_WALK, noise_qpsk=noise_qpsk)
    rows = run(build(P), stim.lines(), tmp_path, "score")
    cpr, _, _, _ = stim.model()
    wanted = lock_reference(stim, cpr)
    # The score of a word is held at t + W + 6
    delay = -(-16 // P) + 6
    got = np.array([row[10] == "1" for row in rows])[delay:]
    count = min(got.size, clocks)
    differ = np.nonzero(got[:count] != wanted[:count])[0]
    assert wanted[switch - 1] and wanted[-1], "the reference never locks in one of the modes"
    assert not differ.size, "cpr_lock differs at %d words, first word at clock %d" % (
        differ.size, differ[0])

# ==========================================================================
# Lock in 16QAM at the target SNR
# ==========================================================================
# RDE leaves the output about 3% below the grid at this SNR, because the noise
# power adds to |y|^2. The phase walk is that of a 200 kHz linewidth.
LOCK_GAIN = 0.97
LOCK_CLOCKS = 1500
LINEWIDTH_WALK = np.sqrt(2 * np.pi * 200e3 / 25.6e9)


def lock_trace(P, tmp_path, name, gain):
    esn0_db = esn0_for_ber(2e-2, True)
    sigma = np.sqrt(10 * LEVEL_16QAM ** 2 / 10 ** (esn0_db / 10) / 2)
    stim = Stimulus(P, LOCK_CLOCKS, seed=15, mode_switch=0, noise_16qam=sigma, gain=gain,
                    walk=LINEWIDTH_WALK)
    rows = run(build(P), stim.lines(), tmp_path, name)
    return np.array([row[10] == "1" for row in rows])


def test_lock_16qam_at_target(tmp_path):
    """The search locks within half of the 3,000 clocks that acquisition
    gives the fine loop and phase lock, and holds lock."""
    lock = lock_trace(16, tmp_path, "lock", LOCK_GAIN)
    assert lock.any(), "cpr_lock never rose in %d clocks" % LOCK_CLOCKS
    first = int(np.argmax(lock))
    assert lock[first:].all(), "cpr_lock fell at clock %d after rising at %d" % (
        first + int(np.argmin(lock[first:])), first)


def test_no_lock_on_noise(tmp_path):
    lock = lock_trace(16, tmp_path, "noise", 0.0)
    assert not lock.any(), "cpr_lock rose at clock %d on noise" % int(np.argmax(lock))


# ==========================================================================
# Lock score around gaps
# ==========================================================================
@pytest.mark.parametrize("P", [8, 16])
def test_lock_ignores_part_windows(P, tmp_path):
    """Gaps with a 40 degree carrier step across each. Only lanes whose
    window holds a gap see the step, so the stream locks in both modes. A
    rough 16QAM word adds less, so the gaps come closer in 16QAM."""
    clocks = {8: 2400, 16: 1200}[P]
    half = clocks // 2
    stim = Stimulus(P, clocks, seed=18, mode_switch=half, walk=0.001)
    gaps = np.concatenate([np.arange(60, half, 24), np.arange(half + 12, clocks, 6)])
    stim.valid[gaps] = False
    step = np.zeros(clocks)
    for index, gap in enumerate(gaps):
        step[gap + 1:] += np.deg2rad(40) * (1 if index % 2 == 0 else -1)
    for pol in range(2):
        rx = stim.words[pol] * np.exp(1j * step)[:, None]
        stim.words[pol] = np.clip(np.floor(rx.real + 0.5), -512, 511) \
            + 1j * np.clip(np.floor(rx.imag + 0.5), -512, 511)
    cpr = stim.model()[0]
    wanted = lock_reference(stim, cpr)
    counted = lock_reference(stim, cpr, full_windows=False)

    # The stimulus must tell the rules apart, in 16QAM only where a single
    # rough lane counts
    assert wanted[half - 1] and wanted[-1], "the reference never locks"
    assert not counted[half // 2:half].any(), "the step across a gap is not rough in QPSK"
    if P <= 8:
        assert not counted[half + half // 2:].any(), "the step across a gap is not rough"

    rows = run(build(P), stim.lines(), tmp_path, "gaps")
    latency = 6 + -(-16 // P)
    mismatches = [t for t in range(clocks - latency)
                  if (rows[t + latency][10] == "1") != wanted[t]]
    assert not mismatches, "cpr_lock differs at %d words, first word %d" % (
        len(mismatches), mismatches[0])


# ==========================================================================
# Decision-error power against the model
# ==========================================================================
@pytest.mark.parametrize("P", [8, 16, 64])
def test_error_power(P, tmp_path):
    """cpr_err_power_x/y at every clock against the model, on QPSK and then
    16QAM words with one gap, with ctl_cpr_en low for one clock in the
    middle of a window and for a longer stretch, and 65535 from reset until
    the first whole window."""
    from dtmodel.cpr import ERR_POWER_NONE, error_power_changes
    clocks = {8: 3000, 16: 1600, 64: 500}[P]
    per_window = 2048 // P
    stim = Stimulus(P, clocks, seed=15, mode_switch=clocks // 2)
    stim.enable = np.ones(clocks, dtype=bool)
    stim.enable[:4] = False
    stim.enable[4 + per_window + per_window // 2] = False
    stim.enable[clocks * 3 // 4:clocks * 3 // 4 + per_window // 3] = False
    rows = run(build(P), stim.lines(), tmp_path, "power")
    cpr, _, _, _ = stim.model()
    changes = [(0, 0)] + [(t, int(stim.enable[t])) for t in range(1, clocks)
                          if stim.enable[t] != stim.enable[t - 1]]
    expected = error_power_changes(cpr.eq_words, changes, P)
    value = (ERR_POWER_NONE, ERR_POWER_NONE)
    pending = list(expected)
    mismatches = []
    for clock, row in enumerate(rows):
        while pending and pending[0][0] <= clock:
            value = pending.pop(0)[1:]
        got = (int(row[12], 16), int(row[13], 16))
        if got != value:
            mismatches.append((clock, value, got))
    print("%d changes, first %s; ctl_cpr_en low at clocks %s" % (
        len(expected), expected[:3], list(np.nonzero(~stim.enable)[0][:8])))
    assert len(expected) >= 4, expected
    assert not mismatches, "%d clocks differ, first %s" % (len(mismatches), mismatches[:4])
