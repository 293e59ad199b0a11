# ============================================================================
# test_model_backend.py : frame sync, carrier recovery and demapper models
# ============================================================================
import os
import shutil
import sys

import numpy as np
import pytest

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "model"))

from dtmodel import cpr, dmap, foe, frame, fsync, mimo  # noqa: E402
from dtmodel.check import FIRST_WORD, check_stages  # noqa: E402
from dtmodel.pack import int_to_hex, pack_cpx, pack_real  # noqa: E402
from dtmodel.params import Params  # noqa: E402
from dtmodel.record import Config, Signal, cfg_widths  # noqa: E402
from dtmodel.recwrite import write_cfg, write_events, write_stream  # noqa: E402

SIZES = (4, 256, 16, 8)
START = 10
FRAMES = 8
LEAD = 37
OFFSET = 0.004
AMPLITUDE = 90
LLR_ON = 290


def _signal(swap=False, conjugate=False, seed=1, noise=4.0):
    p = Params(*SIZES)
    layout = frame.Frame(*SIZES[1:])
    rng = np.random.default_rng(seed)
    pols = []
    bits = []
    for pol in range(2):
        payload = [rng.integers(0, 2, layout.bits_per_frame(False)) for _ in range(FRAMES)]
        bits.append(payload)
        pols.append(np.concatenate([layout.symbols(pol, b, False) for b in payload]))
    count = LEAD + FRAMES * layout.frame_len
    count -= count % p.P
    streams = []
    for pol in range(2):
        lead = frame.gray_map(rng.integers(0, 2, 2 * LEAD), False)
        streams.append(np.concatenate([lead, pols[pol]])[:count])
    if swap:
        streams = streams[::-1]
    if conjugate:
        streams = [np.conj(s) for s in streams]
    turn = np.exp(2j * np.pi * (OFFSET * np.arange(count) + 0.1))
    words = []
    for s in streams:
        received = AMPLITUDE * s * turn + noise * (rng.standard_normal(count)
                                                    + 1j * rng.standard_normal(count))
        received = np.clip(np.rint(received.real), -512, 511) + 1j * np.clip(np.rint(received.imag), -512, 511)
        words.append(received.reshape(-1, p.P))
    return p, words[0], words[1], bits


class Lookup:
    def __init__(self, changes):
        grouped = {}
        for cycle, name, value in sorted(changes):
            grouped.setdefault(name, ([], []))
            grouped[name][0].append(cycle)
            grouped[name][1].append(value)
        self.config = Config({name: (np.array(c), v) for name, (c, v) in grouped.items()})

    def signal(self, name):
        return Signal(self.config, name)


def build(rec_dir, swap=False, conjugate=False, llr_off=None):
    p, mimo_x, mimo_y, bits = _signal(swap, conjugate)
    layout = (p.DT_WIDX_W, p.DT_LANE_W)
    count = mimo_x.shape[0]
    cycles = START + np.arange(count)
    last = int(cycles[-1]) + 60
    config = {"ctl_fsync_en": 1, "ctl_quad_en": 1, "ctl_foe_en": 1, "ctl_foe_pll_en": 0,
              "ctl_mod16": 0,
              "ctl_foe_kp": 4, "ctl_foe_ki": 8, "ctl_cpr_en": 1,
              "ctl_llr_en": 0, "ctl_cd_applied": 1000, "ctl_eq_init": 0,
              "ctl_eq_dd_level": 91}
    changes = [(0, name, value) for name, value in config.items()]
    # LLRs are enabled only after frame lock, as the sequencer does
    changes += [(LLR_ON, "ctl_llr_en", 1)]
    if llr_off is not None:
        changes += [(llr_off, "ctl_llr_en", 0), (llr_off + 1, "ctl_llr_en", 1)]
    changes += [(c, "ctl_symtime", (p.P * c) % (1 << 42)) for c in range(last)]
    lookup = Lookup(changes)
    write_cfg(rec_dir, changes, cfg_widths(p))

    write_stream(rec_dir, "mimo", cycles, [pack_cpx(mimo_x.real, mimo_x.imag, 10),
                                           pack_cpx(mimo_y.real, mimo_y.imag, 10)])
    tr_cycles = cycles - p.DT_LAT_MIMO
    phase = (np.arange(count) % 7) - 3
    zeros = pack_cpx(np.zeros((count, 2 * p.P)), np.zeros((count, 2 * p.P)), 10)
    write_stream(rec_dir, "tr", tr_cycles, [zeros, zeros, pack_real(phase[:, None], 16)])
    spike = mimo.identity_taps()
    write_stream(rec_dir, "taps", [0], [pack_cpx(spike.real.reshape(1, -1),
                                                 spike.imag.reshape(1, -1), 12)])

    sync = fsync.Fsync(*SIZES)
    metrics = fsync.search_metrics(sync.fp, mimo_x, mimo_y)
    timeline = sync.frame_state(metrics, cycles, lookup.signal("ctl_fsync_en"))
    fs_x, fs_y, tag, swap_bits, conj_bits, found, lane, index = sync.inline(
        mimo_x, mimo_y, cycles, timeline)
    fs_cycles = cycles + 1
    write_stream(rec_dir, "fsync", fs_cycles,
                 [pack_cpx(fs_x.real, fs_x.imag, 10), pack_cpx(fs_y.real, fs_y.imag, 10),
                  [int_to_hex(int(t), p.DT_TAG_W) for t in tag],
                  [str(int(v)) for v in swap_bits], [str(int(v)) for v in conj_bits]])

    rotator = foe.Foe(*SIZES)
    raw = rotator.estimates(fs_x, fs_y, tag, fs_cycles, lookup.signal("ctl_foe_en"), layout)
    _, estimates = rotator.frequency(raw, [], lookup.signal("ctl_foe_en"),
                                     lookup.signal("ctl_foe_pll_en"), lookup.config.value)
    done_cycles = np.array([c for c, _ in estimates])

    def frequency(cycle):
        position = int(np.searchsorted(done_cycles, cycle, side="right")) - 1
        return estimates[position][1] if position >= 0 else 0
    fo_x, fo_y, e_real, e_imag = rotator.rotator(fs_x, fs_y, fs_cycles, frequency)
    fo_cycles = fs_cycles + p.DT_LAT_FOE
    write_stream(rec_dir, "foe", fo_cycles,
                 [pack_cpx(fo_x.real, fo_x.imag, 10), pack_cpx(fo_y.real, fo_y.imag, 10),
                  [int_to_hex(int(t), p.DT_TAG_W) for t in tag], pack_cpx(e_real, e_imag, 10)])

    phase_rec = cpr.Cpr(*SIZES)
    clocks = int(fo_cycles[-1]) + 1
    valid = np.zeros(clocks, dtype=bool)
    valid[fo_cycles] = True
    tags = np.zeros(clocks, dtype=np.int64)
    tags[fo_cycles] = tag
    x_in = np.zeros((clocks, p.P), dtype=complex)
    y_in = np.zeros((clocks, p.P), dtype=complex)
    x_in[fo_cycles], y_in[fo_cycles] = fo_x, fo_y
    enable = lookup.signal("ctl_cpr_en")
    quads = []
    for _ in range(2):
        cp_x, cp_y, pilot_errors = phase_rec.run(x_in, y_in, tags, valid, enable, quads, layout,
                                                 lookup.signal("ctl_mod16"),
                                                 lookup.signal("ctl_eq_dd_level"))
        cp_cycles = fo_cycles + p.DT_LAT_CPR
        quads = sync.quadrant_events(cp_x[fo_cycles], cp_y[fo_cycles], tag, cp_cycles, timeline,
                                     lookup.signal("ctl_quad_en"), layout)
    write_stream(rec_dir, "cpr", cp_cycles,
                 [pack_cpx(cp_x[fo_cycles].real, cp_x[fo_cycles].imag, 10),
                  pack_cpx(cp_y[fo_cycles].real, cp_y[fo_cycles].imag, 10),
                  [int_to_hex(int(t), p.DT_TAG_W) for t in tag]])

    write_stream(rec_dir, "cpr_eq", [cycle for cycle, _, _ in phase_rec.eq_words],
                 [[pack_real(phases.reshape(1, -1), p.DT_TPI_W)[0]
                   for _, phases, _ in phase_rec.eq_words],
                  [pack_cpx(errors.real.reshape(1, -1), errors.imag.reshape(1, -1), 10)[0]
                   for _, _, errors in phase_rec.eq_words]])

    starts = np.array([item[0] for item in timeline])

    def lock_at(cycle):
        return any(q <= cycle and all(item[1] for item in timeline[
            int(np.searchsorted(starts, q, side="right")) - 1:
            int(np.searchsorted(starts, cycle, side="right"))]) for q, _ in quads)

    def terms(cycle):
        return (p.P * cycle, int(phase[cycle - START]), 0, 1000, frequency(cycle), 0, 1, 1)
    terms.k0 = fsync.k0_constant(p)
    stamps = sync.timestamps(cycles, found, lane, index, conj_bits, lock_at, terms)

    demapper = dmap.Dmap(p)
    beats = demapper.run(cp_x[fo_cycles], cp_y[fo_cycles], tag, cp_cycles, layout,
                         lookup.signal("ctl_llr_en"), stamps, first_cycle=FIRST_WORD)
    write_stream(rec_dir, "axis", [b.cycle for b in beats],
                 [[pack_real(b.data.reshape(1, -1), 5)[0] for b in beats],
                  [int_to_hex(demapper.tuser(b), p.DT_TUSER_W) for b in beats],
                  [str(int(b.last)) for b in beats], ["1" for _ in beats]])

    events = [(c, "foe_coarse_done", [(f, 24)]) for c, f in estimates]
    events += [(c, "fsync_quad_valid", [(v, 4)]) for c, v in quads]
    events += [(c, "fsync_ts_valid", [(v, p.DT_TS_W)]) for c, v in stamps]
    for c, errors in pilot_errors.items():
        packed = 0
        for element, (e_i, e_q) in enumerate(errors):
            packed |= (((e_q & 0x3FF) << 10) | (e_i & 0x3FF)) << (20 * element)
        events.append((c + 3, "cpr_pilot_valid", [(packed, p.DT_PERR_BUS_W)]))
    events += [(c, "cpr_err_power", [(x, p.DT_CNT16_W), (y, p.DT_CNT16_W)])
               for c, x, y in cpr.error_power_changes(phase_rec.eq_words, [(0, 1)], p.P)]
    write_events(rec_dir, events, p)
    return {"timeline": timeline, "tag": tag, "swap": swap_bits, "conj": conj_bits,
            "estimates": estimates, "quads": quads, "stamps": stamps, "beats": beats,
            "params": p, "cycles": cycles, "bits": bits}


@pytest.fixture(scope="module")
def chain(tmp_path_factory):
    rec_dir = str(tmp_path_factory.mktemp("backend"))
    return rec_dir, build(rec_dir)


STAGES = ["fsync", "foe", "cpr", "dmap", "ctl"]


def test_backend_records_match_themselves(chain):
    rec_dir, _ = chain
    assert check_stages(rec_dir, *SIZES, stages=STAGES) == []


def test_frame_found_at_true_position(chain):
    _, result = chain
    p = result["params"]
    tag = result["tag"]
    valid = tag >> (p.DT_WIDX_W + p.DT_LANE_W)
    assert valid.any()
    first = int(np.argmax(valid))
    lane = (tag[first] >> p.DT_WIDX_W) & (p.P - 1)
    index = tag[first] & ((1 << p.DT_WIDX_W) - 1)
    # Symbol 0 of the first superframe sits at stream symbol LEAD
    number = (p.P * first + np.arange(p.P) - LEAD) % p.FRAME_LEN
    assert lane == LEAD % p.P
    assert (p.P * index + np.arange(p.P) - lane) % p.FRAME_LEN == pytest.approx(number)
    assert not result["swap"].any() and not result["conj"].any()


def test_coarse_estimate_near_offset(chain):
    _, result = chain
    assert result["estimates"]
    for _, value in result["estimates"]:
        assert abs(value / 2 ** 24 - OFFSET) < 0.0005


def test_quadrant_sent_once_and_stamps_follow(chain):
    _, result = chain
    assert len(result["quads"]) == 1
    assert len(result["stamps"]) >= 2
    gaps = np.diff([c for c, _ in result["stamps"]])
    assert np.all(gaps == result["params"].FRAME_LEN // result["params"].P)


def test_llrs_decode_payload(chain):
    _, result = chain
    p = result["params"]
    beats = [b for b in result["beats"] if not b.abort]
    for beat in beats:
        assert 0 < beat.count <= p.P
        assert np.all(beat.data[:, beat.count:] == 0)
        assert np.all(beat.data[:, :, 2:] == 0)
    complete = 0
    position = 0
    while position < len(beats):
        if not beats[position].sof:
            position += 1
            continue
        end = position
        while end < len(beats) and not beats[end].last:
            end += 1
        if end == len(beats):
            break
        group = beats[position:end + 1]
        for pol in range(2):
            llrs = np.concatenate([b.data[pol, :b.count, :2].reshape(-1) for b in group])
            decided = (llrs < 0).astype(np.int64)
            errors = min(np.count_nonzero(decided != sent) for sent in result["bits"][pol]
                         if sent.size == decided.size)
            assert errors == 0
        complete += 1
        position = end + 1
    assert complete >= 3


@pytest.mark.parametrize("swap,conjugate", [(True, False), (False, True), (True, True)])
def test_swap_and_conjugation_resolved(tmp_path, swap, conjugate):
    result = build(str(tmp_path), swap, conjugate)
    p = result["params"]
    tagged = (result["tag"] >> (p.DT_WIDX_W + p.DT_LANE_W)) == 1
    assert tagged.any()
    assert np.all(result["swap"][tagged] == int(swap))
    assert np.all(result["conj"][tagged] == int(conjugate))
    assert check_stages(str(tmp_path), *SIZES, stages=STAGES) == []


@pytest.mark.parametrize("name,stage,field", [("fsync", "fsync", 3), ("foe", "foe", 4),
                                               ("cpr", "cpr", 1), ("axis", "dmap", 1)])
def test_backend_bit_error_is_reported(chain, tmp_path, name, stage, field):
    rec_dir, _ = chain
    target = str(tmp_path / "bad")
    shutil.copytree(rec_dir, target)
    path = os.path.join(target, name + ".rec")
    lines = open(path).read().splitlines()
    row = len(lines) - 5
    tokens = lines[row].split()
    tokens[field] = tokens[field][:-1] + "%x" % (int(tokens[field][-1], 16) ^ 1)
    lines[row] = " ".join(tokens)
    open(path, "w").write("\n".join(lines) + "\n")
    found = check_stages(target, *SIZES, stages=[stage])
    assert found and found[0]["stage"] == stage


def test_enable_drop_closes_superframe(tmp_path):
    drop = 400
    result = build(str(tmp_path), llr_off=drop)
    beats = result["beats"]
    aborts = [b for b in beats if b.abort]
    assert len(aborts) == 1
    abort = aborts[0]
    assert abort.cycle == drop + 1 and abort.last and abort.count == 0
    assert not abort.data.any()
    following = [b for b in beats if b.cycle > abort.cycle]
    assert following and following[0].sof
    assert check_stages(str(tmp_path), *SIZES, stages=["dmap"]) == []


def test_time_base_step_error_is_reported(chain, tmp_path):
    rec_dir, _ = chain
    target = str(tmp_path / "time")
    shutil.copytree(rec_dir, target)
    path = os.path.join(target, "cfg.rec")
    lines = open(path).read().splitlines()
    rows = [k for k, line in enumerate(lines) if " ctl_symtime " in line]
    cycle, name, value = lines[rows[50]].split()
    lines[rows[50]] = "%s %s %011x" % (cycle, name, int(value, 16) + 1)
    open(path, "w").write("\n".join(lines) + "\n")
    found = check_stages(target, *SIZES, stages=["ctl"])
    assert found and found[0]["field"] == "ctl_symtime"


def test_16qam_llrs_follow_gray_bits_and_max_log():
    p = Params(*SIZES)
    demapper = dmap.Dmap(p)
    a = 300
    noise = 900
    pilots = demapper.n_estimate
    s1 = 2 * a * pilots
    s2 = (noise + 2 * a * a) * pilots
    scale, variance = demapper.scale(s1, s2)
    # The constant 1/NP is rounded to 2^-24, so the variance may be one off
    assert abs(variance - noise) <= 1
    inner = scale[1]
    levels = np.array([-3, -1, 1, 3])
    values = levels * inner
    llr0, llr1 = demapper.llr16(values, scale)
    bits = frame.gray_demap(levels + 1j * levels, True).reshape(-1, 4)
    assert np.array_equal(llr0 < 0, bits[:, 0] == 1)
    assert np.array_equal(llr1 < 0, bits[:, 1] == 1)
    # Max-log values 4dv/N, 8d(v - d sign v)/N and 4d(|v| - 2d)/N, before clamping
    v = np.arange(-5 * inner, 5 * inner, 7)
    llr0, llr1 = demapper.llr16(v, scale)
    d = inner
    ideal0 = np.where(np.abs(v) <= 2 * d, 4 * d * v / noise, 8 * d * (v - d * np.sign(v)) / noise)
    ideal1 = 4 * d * (np.abs(v) - 2 * d) / noise
    assert np.max(np.abs(llr0 - np.clip(ideal0, -15, 15))) <= 1.0
    assert np.max(np.abs(llr1 - np.clip(ideal1, -15, 15))) <= 1.0


def test_llr_keeps_sign_of_small_terms():
    """A nonzero term that rounds to zero gives +1 or -1 (section 4.11.4)."""
    demapper = dmap.Dmap(Params(*SIZES))
    values = np.array([1, -1, 0, 2, -2])
    assert list(demapper.llr(values, 100)) == [1, -1, 0, 1, -1]
    assert list(demapper.llr(values, 8192)) == [1, -1, 0, 1, -1]
    assert list(demapper.llr(np.array([3, -3]), 8192)) == [2, -1]


def _steps(name, points):
    cycles, values = zip(*points)
    return Signal(Config({name: (np.array(cycles), list(values))}), name)


def _level_steps(points):
    cycles = np.array([c for c, _ in points], dtype=np.int64)
    return lambda clock: points[int(np.searchsorted(cycles, clock, side="right")) - 1][1]


def test_16qam_start_values_follow_pilot_level():
    """d0, K0 and C0 of a pilot level step from V = 16000 to 6400, worked
    by hand from the rule (a0 = 250 and 100, d0 = 83 and 33)."""
    first = FIRST_WORD
    level = _level_steps([(0, 16000), (100, 6400)])
    start = dmap.Dmap.start_scale
    assert start(level, first, first) == (4096, 42, 1344, 112896)
    assert start(level, first, first + 1) == (4096, 83, 8001, 112896)
    assert start(level, first, first + 2) == (4096, 83, 15812, 2 * 83 * 8001)
    assert start(level, first, 100) == (4096, 83, 15812, 2624792)
    assert start(level, first, 101) == (4096, 33, 15812, 2624792)
    assert start(level, first, 102) == (4096, 33, 6286, 1043592)
    assert start(level, first, 103) == (4096, 33, 6286, 414876)


def test_16qam_start_values_held_while_llrs_enabled():
    """The scale loads the start registers at every clock after one with
    ctl_llr_en low, so it keeps those of the clock after the last low one."""
    demapper = dmap.Dmap(Params(*SIZES))

    # Last low clock 100 against the level step of the test above
    step = _level_steps([(0, 16000), (100, 6400)])
    early = _steps("ctl_llr_en", [(0, 0), (101, 1)])
    assert demapper.held_start(early, step, FIRST_WORD, 200) == (4096, 33, 15812, 2624792)

    level = _level_steps([(0, 16000), (290, 6400), (600, 7680)])
    enable = _steps("ctl_llr_en", [(0, 0), (302, 1), (700, 0), (800, 1)])
    assert demapper.held_start(enable, level, FIRST_WORD, 650) == (4096, 33, 6286, 414876)
    # V = 7680 gives a0 = 120 and d0 = 40
    assert demapper.held_start(enable, level, FIRST_WORD, 750) == (4096, 40, 7620, 609600)
    assert demapper.held_start(enable, level, FIRST_WORD, 900) == (4096, 40, 7620, 609600)
    always = _steps("ctl_llr_en", [(0, 1)])
    assert demapper.held_start(always, level, FIRST_WORD, 900) == (4096, 42, 1344, 112896)


def test_pilot_level_update_rule():
    """V moves by 1/32 of (U * 2^6 / (2 NS) - V) per word with pilots, at a+2,
    for each polarization on its own, and words without pilots leave it."""
    p = Params(*SIZES)
    demapper = dmap.Dmap(p)
    assert max(1, p.P // p.PILOT_GAP) == 1
    words = []
    pilot_word = p.TRAIN_LEN // p.P
    assert len(demapper.pilot_slots[pilot_word]) == 1
    assert not len(demapper.pilot_slots[pilot_word + 1])
    slot = int(demapper.pilot_slots[pilot_word][0])
    x = np.zeros(p.P, dtype=complex)
    y = np.zeros(p.P, dtype=complex)
    x[slot] = -60 + 40j
    y[slot] = 300 - 212j
    words.append((1000 + p.DT_LAT_DMAP, pilot_word, x, y))
    words.append((1001 + p.DT_LAT_DMAP, pilot_word + 1, x, y))
    levels = demapper.pilot_levels(words, 900)
    # U * 32 = 3200 and 16384, from V = 8064
    assert levels[0] == [(900, 8064), (1002, 8064 + ((3200 - 8064) >> 5))]
    assert levels[1] == [(900, 8064), (1002, 8064 + ((16384 - 8064) >> 5))]
    assert levels[0][1][1] == 7912 and levels[1][1][1] == 8324
