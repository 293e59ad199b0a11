# ============================================================================
# test_eq_unit.py : dt_mimo and dt_eqa unit tests
# ============================================================================
import os
import shutil
import subprocess
import sys
from pathlib import Path

import numpy as np
import pytest

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from dtmodel import eqa as eqa_model  # noqa: E402

# The harness builds of this file share folders, so one worker runs them all
pytestmark = pytest.mark.xdist_group("eq_unit")

P = 8
NTAP = 15
NFILT = 4
HIST = 13
SMP_W = 10
TAP_W = 12
CENT_LAT = 17
LOOP_MAX = 24
LAT_MIMO = 4
BUILD = ROOT / "build" / "eq" / "unit"

RTL = [
    "rtl/common/dt_ram_1r1w.v",
    "rtl/units/dt_mimo.v",
    "rtl/units/dt_eqa.v",
    "rtl/units/dt_eqa_cma.v",
    "rtl/units/dt_eqa_grad.v",
    "rtl/units/dt_eqa_tap.v",
    "rtl/units/dt_eqa_energy.v",
    "rtl/units/dt_eqa_upd.v",
    "rtl/units/dt_eqa_cent.v",
    "rtl/units/dt_eqa_sing.v",
    "rtl/units/dt_eqa_ctr.v",
    "rtl/units/dt_eqa_dd.v",
    "rtl/units/dt_eqa_det.v",
    "rtl/units/dt_eqa_det_cordic.v",
    "rtl/units/dt_cpr_phasor.v",
    "dv/checkers/dt_mimo_chk.sv",
    "dv/checkers/dt_eqa_chk.sv",
    "dv/unit/eq/tb_eq.sv",
]


# ============================================================================
# Packing
# ============================================================================
def pack(values, width):
    """Complex integers to a {Q, I} bus as hex, element 0 in the low bits."""
    mask = (1 << width) - 1
    word = 0
    for k, value in enumerate(values):
        real = int(value.real) & mask
        imag = int(value.imag) & mask
        word |= (real | (imag << width)) << (2 * width * k)
    digits = (2 * width * len(values) + 3) // 4
    return format(word, "0%dx" % digits)


def unpack(text, width, count):
    word = int(text, 16)
    mask = (1 << width) - 1
    out = np.empty(count, dtype=complex)
    for k in range(count):
        real = (word >> (2 * width * k)) & mask
        imag = (word >> (2 * width * k + width)) & mask
        real -= (real >> (width - 1)) << width
        imag -= (imag >> (width - 1)) << width
        out[k] = real + 1j * imag
    return out


def signed(value, width):
    value &= (1 << width) - 1
    return value - ((value >> (width - 1)) << width)


# ============================================================================
# Independent reference of the filter definition
# ============================================================================
def filter_reference(words_x, words_y, taps_per_word):
    """y_X[n] = sum_m h_xx[m] x[2n+1-m] + h_xy[m] y[2n+1-m], and likewise
    for Y, with history over valid words only, rounded and saturated."""
    outputs = []
    width = len(words_x[0]) // 2
    hist_x = [0j] * HIST
    hist_y = [0j] * HIST
    for word_x, word_y, taps in zip(words_x, words_y, taps_per_word):
        stream_x = hist_x + list(word_x)
        stream_y = hist_y + list(word_y)
        out = np.empty((2, width), dtype=complex)
        for pol in range(2):
            for n in range(width):
                acc_re = 0
                acc_im = 0
                for m in range(NTAP):
                    k = HIST + 2 * n + 1 - m
                    for src, stream in ((0, stream_x), (1, stream_y)):
                        h = taps[2 * pol + src][m]
                        s = stream[k]
                        acc_re += int(h.real) * int(s.real) - int(h.imag) * int(s.imag)
                        acc_im += int(h.real) * int(s.imag) + int(h.imag) * int(s.real)
                re = min(511, max(-512, (acc_re + 512) >> 10))
                im = min(511, max(-512, (acc_im + 512) >> 10))
                out[pol, n] = re + 1j * im
        outputs.append(out)
        hist_x = stream_x[-HIST:]
        hist_y = stream_y[-HIST:]
    return outputs


# ============================================================================
# Harness
# ============================================================================
_BUILT = {}


def build(width):
    """Builds the harness at P = width once per session."""
    if width in _BUILT:
        return _BUILT[width]
    if shutil.which("verilator") is None:
        pytest.fail("verilator is not on PATH")
    mdir = BUILD / ("p%d" % width)
    mdir.mkdir(parents=True, exist_ok=True)
    jobs = os.environ.get("DT_TB_BUILD_JOBS", "4")
    cmd = ["verilator", "--binary", "--timing", "--assert", "-j", jobs, "-Wno-fatal",
           "-Irtl/include", "-Irtl/common", "--top-module", "tb_eq",
           "-Mdir", str(mdir), "-o", "tb_eq", "-GP=%d" % width]
    # The product size is compiled unoptimized in small files, because its
    # C++ took over an hour at -Os and its runs are a few hundred clocks
    if width >= 64:
        cmd += ["--output-split", "20000", "-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"]
    cmd += RTL
    result = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        pytest.fail("harness build failed:\n" + result.stdout[-4000:] + result.stderr[-4000:])
    _BUILT[width] = mdir / "tb_eq"
    return _BUILT[width]


@pytest.fixture(scope="module")
def harness():
    return build(P)


# Inputs beyond the CMA ones, per row. The RDE and DD steps follow the CMA
# step unless a test sets them.
DD_DEFAULTS = {"rde_mu": None, "rde_avg": None, "dd_mu": None, "dd_avg": None, "limit": 255,
               "swap": 0, "conj": 0, "eq_valid": 0, "phasor": 0, "phase": 0, "err": 0}


def run(harness, name, rows, taps=None, resets=(), load=None, ack_delay=0, extra=None,
        trains=(), moves=()):
    """rows: list of (valid, init, mode, mu, avg, r2, words_x, words_y).
    resets: the rows in which rst_n is held low. extra: optional list of
    dicts, one per row, over DD_DEFAULTS; the buses phasor, phase and err
    are integers already packed. trains: the rows whose word dt_fsync tags
    as a training word. moves: (row, filter row, direction) of each
    fsync_move pulse."""
    work = BUILD / name
    work.mkdir(parents=True, exist_ok=True)
    stim = work / "stim.txt"
    out = work / "out.txt"
    with open(stim, "w") as handle:
        for index, (valid, init, mode, mu, avg, r2, word_x, word_y) in enumerate(rows):
            more = dict(DD_DEFAULTS)
            if extra is not None:
                more.update(extra[index])
            for key, base in (("rde_mu", mu), ("rde_avg", avg), ("dd_mu", mu), ("dd_avg", avg)):
                if more[key] is None:
                    more[key] = base
            handle.write("%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %s %s %x %x %x\n" % (
                index in resets, valid, init, mode, mu, avg, r2, more["rde_mu"],
                more["rde_avg"], more["dd_mu"], more["dd_avg"], more["limit"], more["swap"],
                more["conj"], more["eq_valid"], pack(word_x, SMP_W), pack(word_y, SMP_W),
                more["phasor"], more["phase"], more["err"]))
    args = [str(harness), "+stim=%s" % stim, "+out=%s" % out]
    if taps is not None:
        taps_file = work / "taps.txt"
        taps_file.write_text(pack(np.asarray(taps).reshape(-1), TAP_W) + "\n")
        args += ["+fixed_taps", "+taps=%s" % taps_file]
    if load is not None:
        load_row, load_taps = load
        load_file = work / "load.txt"
        load_file.write_text(pack_internal(load_taps) + "\n")
        args += ["+load=%s" % load_file, "+load_row=%d" % load_row]
    if ack_delay:
        args += ["+ack_delay=%d" % ack_delay]
    if trains:
        train_file = work / "train.txt"
        train_file.write_text("".join("%d\n" % row for row in trains))
        args += ["+train=%s" % train_file]
    if moves:
        move_file = work / "move.txt"
        move_file.write_text("".join("%d %d %d\n" % move for move in moves))
        args += ["+move=%s" % move_file]
    result = subprocess.run(args, capture_output=True, text=True, timeout=600)
    log = result.stdout + result.stderr
    assert result.returncode == 0 and "Assertion failed" not in log, log[-4000:]
    records = []
    for line in out.read_text().split("\n"):
        if not line.strip():
            continue
        fields = line.split()
        assert len(fields) == 15, "unparsed output line: %r" % line
        records.append(fields)
    assert len(records) == len(rows), "output rows %d for %d stimulus rows" % (
        len(records), len(rows))
    return records


def pack_internal(taps):
    """(4, 15) complex internal taps, 22 bits per part, to the h_all layout."""
    word = 0
    mask = (1 << 22) - 1
    for k, value in enumerate(np.asarray(taps).reshape(-1)):
        word |= ((int(value.real) & mask) | ((int(value.imag) & mask) << 22)) << (44 * k)
    return format(word, "0%dx" % ((44 * 60 + 3) // 4))


def decode(records, width=P):
    valid = np.array([int(r[1]) for r in records])
    mimo_x = [unpack(r[2], SMP_W, width) for r in records]
    mimo_y = [unpack(r[3], SMP_W, width) for r in records]
    taps = [unpack(r[4], TAP_W, NFILT * NTAP).reshape(NFILT, NTAP) for r in records]
    centroid = np.array([signed(int(r[5], 16), 16) for r in records])
    power = np.array([int(r[6], 16) for r in records])
    return valid, mimo_x, mimo_y, taps, centroid, power


def random_words(rng, count, scale, width=P):
    real = np.clip(np.round(rng.normal(0, scale, (count, 2 * width))), -512, 511)
    imag = np.clip(np.round(rng.normal(0, scale, (count, 2 * width))), -512, 511)
    return real + 1j * imag


def qpsk_channel(rng, count, width=P, amplitude=91, noise=6.0):
    """Two QPSK polarizations at two samples per symbol, mixed by a rotation
    and a short dispersive echo, quantized to the 10-bit sample range."""
    nsym = count * width + 8
    bits = rng.integers(0, 2, (2, nsym, 2))
    symbols = amplitude * ((1 - 2 * bits[..., 0]) + 1j * (1 - 2 * bits[..., 1]))
    up = np.zeros((2, 2 * nsym), dtype=complex)
    up[:, ::2] = symbols
    pulse = np.array([0.05, -0.1, 0.5, 1.0, 0.5, -0.1, 0.05])
    shaped = np.array([np.convolve(up[pol], pulse, mode="same") for pol in range(2)])
    theta = 0.5
    mix = np.array([[np.cos(theta), np.sin(theta) * np.exp(0.3j)],
                    [-np.sin(theta) * np.exp(-0.3j), np.cos(theta)]])
    mixed = mix @ shaped
    mixed[0] += 0.2 * np.roll(mixed[1], 1)
    mixed += rng.normal(0, noise, mixed.shape) + 1j * rng.normal(0, noise, mixed.shape)
    real = np.clip(np.round(mixed.real), -512, 511)
    imag = np.clip(np.round(mixed.imag), -512, 511)
    samples = (real + 1j * imag)[:, 16:16 + count * 2 * width]
    return samples[0].reshape(count, 2 * width), samples[1].reshape(count, 2 * width)


def tap_rows(records):
    return [unpack(r[4], TAP_W, NFILT * NTAP).reshape(NFILT, NTAP) for r in records]


# ============================================================================
# dt_mimo with fixed taps
# ============================================================================
@pytest.mark.parametrize("width,case", [(P, "moderate"), (P, "saturating"), (4, "moderate")])
def test_mimo_fixed_taps(width, case):
    harness = build(width)
    rng = np.random.default_rng(11 if case == "moderate" else 12)
    count = 240
    if case == "moderate":
        taps = np.round(rng.normal(0, 120, (NFILT, NTAP))) + 1j * np.round(
            rng.normal(0, 120, (NFILT, NTAP)))
        taps[0, 7] += 900
        taps[3, 7] += 900
        scale = 90
    else:
        taps = rng.integers(-2048, 2048, (NFILT, NTAP)) + 1j * rng.integers(
            -2048, 2048, (NFILT, NTAP))
        scale = 250
    words_x = random_words(rng, count, scale, width)
    words_y = random_words(rng, count, scale, width)
    valid = (rng.random(count) < 0.85).astype(int)
    rows = [(valid[k], 0, 0, 0, 0, 0, words_x[k], words_y[k]) for k in range(count)]
    rows += [(0, 0, 0, 0, 0, 0, np.zeros(2 * width), np.zeros(2 * width))] * 8
    records = run(harness, "mimo_%s_p%d" % (case, width), rows, taps=taps)
    out_valid, mimo_x, mimo_y, _, _, _ = decode(records, width)

    in_cycles = np.flatnonzero(valid)
    out_cycles = np.flatnonzero(out_valid)
    assert np.array_equal(out_cycles, in_cycles + 4), "mimo_valid is not tr_valid delayed by 4"

    expected = filter_reference(words_x[in_cycles], words_y[in_cycles], [taps] * len(in_cycles))
    saturated = 0
    for index, cycle in enumerate(out_cycles):
        assert np.array_equal(mimo_x[cycle], expected[index][0]), "X word %d differs" % index
        assert np.array_equal(mimo_y[cycle], expected[index][1]), "Y word %d differs" % index
        saturated += np.count_nonzero(np.abs(expected[index].real) >= 511)
    if case == "saturating":
        assert saturated > 0, "the saturating case did not reach the rails"


# ============================================================================
# dt_eqa with CMA in the closed loop
# ============================================================================
def cma_rows(rng, count):
    words_x, words_y = qpsk_channel(rng, count)
    rows = []
    for k in range(count):
        valid = 0 if 400 <= k < 403 else 1
        mode = 0 if k < 10 or 700 <= k < 740 else 1
        if k < 300:
            mu, avg = 9, 0
        elif k < 600:
            mu, avg = 10, 2
        else:
            mu, avg = 11, 7 if k < 900 else 4
        init = 1 if k in (520, 1000) else 0
        rows.append((valid, init, mode, mu, avg, 16384, words_x[k], words_y[k]))
    return rows


def config_from_rows(rows, extra=None):
    """The inputs of each clock as the harness drives them, with the RDE and
    DD fields of run()'s defaults where extra does not set them."""
    names = {"ctl_eq_init": 1, "ctl_eq_mode": 2, "ctl_eq_mu": 3, "ctl_eq_avg": 4,
             "ctl_eq_cma_r2": 5}
    more = {"ctl_eq_rde_mu": ("rde_mu", 3), "ctl_eq_rde_avg": ("rde_avg", 4),
            "ctl_eq_dd_mu": ("dd_mu", 3), "ctl_eq_dd_avg": ("dd_avg", 4),
            "ctl_eq_dd_limit": ("limit", None)}

    def config(name, cycle):
        cycle = min(max(int(cycle), 0), len(rows) - 1)
        if name in names:
            return rows[cycle][names[name]]
        key, base = more[name]
        value = extra[cycle].get(key) if extra is not None else None
        if value is None:
            value = rows[cycle][base] if base is not None else DD_DEFAULTS[key]
        return value
    return config


@pytest.fixture(scope="module")
def cma_run(harness):
    rng = np.random.default_rng(21)
    count = 1200
    rows = cma_rows(rng, count)
    records = run(harness, "eqa_cma", rows)
    out_valid, mimo_x, mimo_y, taps, centroid, power = decode(records)
    valid = np.array([row[0] for row in rows])
    in_cycles = np.flatnonzero(valid)
    in_cycles = in_cycles[in_cycles + 4 < count]
    out_cycles = np.flatnonzero(out_valid)
    assert np.array_equal(out_cycles, in_cycles + 4)
    return dict(rows=rows, count=count, in_cycles=in_cycles, out_cycles=out_cycles,
                mimo_x=mimo_x, mimo_y=mimo_y, taps=taps, centroid=centroid, power=power,
                words_x=np.array([rows[c][6] for c in in_cycles]),
                words_y=np.array([rows[c][7] for c in in_cycles]))


def replay(sim, model, row_moves=(), trains=()):
    init_cycles = [k for k, row in enumerate(sim["rows"]) if row[1]]
    out_cycles = sim["out_cycles"]
    starts = [k for k in trains if k not in init_cycles]
    reload = eqa_model.reload_function((), starts, init_cycles, P, first=0)
    return model.run(sim["words_x"], sim["words_y"],
                     np.array([sim["mimo_x"][c] for c in out_cycles]),
                     np.array([sim["mimo_y"][c] for c in out_cycles]), out_cycles,
                     config_from_rows(sim["rows"]), init_cycles=init_cycles,
                     row_moves=row_moves, reload=reload)


def taps_by_clock(timeline, count):
    """The model's tap set in force at each clock, from its change list."""
    taps = [None] * count
    for start, value in timeline:
        for k in range(start, count):
            taps[k] = value
    return taps


def power_series(power_changes, count):
    expected = np.zeros(count, dtype=np.int64)
    for cycle, value in power_changes:
        if cycle < count:
            expected[cycle:] = value
    return expected


def test_eqa_cma_against_model(cma_run):
    sim = cma_run
    count = sim["count"]
    taps = sim["taps"]

    # Closed-loop filter against the reference, with the taps each word met
    met = [taps[c + 1] for c in sim["in_cycles"]]
    expected = filter_reference(sim["words_x"], sim["words_y"], met)
    for index, cycle in enumerate(sim["out_cycles"]):
        assert np.array_equal(sim["mimo_x"][cycle], expected[index][0]), "X word %d" % index
        assert np.array_equal(sim["mimo_y"][cycle], expected[index][1]), "Y word %d" % index

    # Tap and power timelines against the model, replayed open loop
    timeline, power_changes = replay(sim, eqa_model.Eqa(P))
    expected_taps = taps_by_clock(timeline, count)
    mismatches = [k for k in range(count) if not np.array_equal(taps[k], expected_taps[k])]
    assert not mismatches, "eqa_taps differ from the model at clocks %s" % mismatches[:8]
    updates = sum(1 for k in range(1, count) if not np.array_equal(taps[k], taps[k - 1]))
    assert updates > 50, "too few tap updates to be a test (%d)" % updates

    bad = np.flatnonzero(sim["power"] != power_series(power_changes, count))
    assert bad.size == 0, "eqa_err_power differs at clocks %s" % bad[:8]

    # Centroid of the taps on the bus 17 clocks earlier
    for k in range(count):
        want = eqa_model.centroid(taps[k - CENT_LAT]) if k >= CENT_LAT else 0
        assert sim["centroid"][k] == want, "eqa_centroid at clock %d is %d, expected %d" % (
            k, sim["centroid"][k], want)

    power = sim["power"]
    print("CMA error power: first average %d, last %d, tap updates %d" % (
        power[power_changes[0][0]], power[-1], updates))


# ---- Row moves ------------------------------------------------------------------
# Each filter row moved both ways, one request in the clock of a ctl_eq_init
# pulse (row 1000 of cma_rows), which cancels it, and one while the mode is
# 0 (row 720). Reset and each pulse set eqa_reload, so a training follows
# each of them before the next request.
ROW_MOVES = ((250, 0, 1), (460, 1, 0), (720, 1, 1), (1000, 0, 0), (1100, 1, 1))
ROW_TRAINS = (200, 600, 1050)


def test_row_move_against_model(harness):
    rng = np.random.default_rng(23)
    count = 1200
    rows = cma_rows(rng, count)
    records = run(harness, "eqa_row_move", rows, moves=ROW_MOVES, trains=ROW_TRAINS)
    out_valid, mimo_x, mimo_y, taps, centroid, power = decode(records)
    valid = np.array([row[0] for row in rows])
    in_cycles = np.flatnonzero(valid)
    in_cycles = in_cycles[in_cycles + 4 < count]
    out_cycles = np.flatnonzero(out_valid)
    sim = dict(rows=rows, out_cycles=out_cycles, mimo_x=mimo_x, mimo_y=mimo_y,
               words_x=np.array([rows[c][6] for c in in_cycles]),
               words_y=np.array([rows[c][7] for c in in_cycles]))
    model = eqa_model.Eqa(P)
    timeline, power_changes = replay(sim, model, ROW_MOVES, ROW_TRAINS)
    expected_taps = taps_by_clock(timeline, count)
    mismatches = [k for k in range(count) if not np.array_equal(taps[k], expected_taps[k])]
    assert not mismatches, "eqa_taps differ from the model at clocks %s" % mismatches[:8]
    bad = np.flatnonzero(power != power_series(power_changes, count))
    assert bad.size == 0, "eqa_err_power differs at clocks %s" % bad[:8]

    # Every request but the one under the pulse moves its row by two taps at
    # once. The bus of the move's clock can lag the internal taps by one small
    # update, so both rows are held to it within two LSBs here. Their exact
    # values are the model's, compared above.
    applied = [move[0] for move in model.row_moves]
    assert applied == [250, 460, 720, 1100], "row moves applied at %s" % applied
    for at, row, direction in model.row_moves:
        before, after = taps[at].astype(complex), taps[at + 1].astype(complex)
        rows_moved = slice(2 * row, 2 * row + 2)
        held = slice(2 * (1 - row), 2 * (1 - row) + 2)
        assert np.max(np.abs(after[held] - before[held])) <= 2, "other row moved at %d" % at
        shifted = before[rows_moved][:, 2:] if direction else before[rows_moved][:, :-2]
        moved = after[rows_moved][:, :-2] if direction else after[rows_moved][:, 2:]
        assert np.max(np.abs(moved - shifted)) <= 2, "row %d not moved at %d" % (row, at)
        vacated = after[rows_moved][:, -2:] if direction else after[rows_moved][:, :2]
        assert not np.any(vacated), "vacated taps of row %d not cleared at %d" % (row, at)
    print("row moves applied at %s" % applied)


# ============================================================================
# Loop latency, measured at the ports
# ============================================================================
def model_loop(width):
    """Clocks from a block on tr_x to its update on eqa_taps, from the model:
    the update of word w is first used by word w + loop_words, which meets
    the taps one clock after it is on tr_x."""
    return eqa_model.Eqa(width).loop_words + 1


# The product size builds its own harness, which takes long enough that it
# runs with the release sweep
WIDTHS = [P, pytest.param(16, marks=pytest.mark.sweep), pytest.param(64, marks=pytest.mark.sweep)]


@pytest.mark.parametrize("width", WIDTHS)
@pytest.mark.parametrize("mode", [1, 2])
@pytest.mark.parametrize("avg", [0, 2])
def test_loop_latency(avg, mode, width):
    harness = build(width)
    rng = np.random.default_rng(31 + avg)
    count = 120
    # Averages start with word 0, so the impulse opens an average
    impulse = 42
    zero = np.zeros(2 * width, dtype=complex)
    words_x = random_words(rng, 1, 120, width)[0]
    words_y = random_words(rng, 1, 120, width)[0]
    rows = []
    for k in range(count):
        busy = impulse <= k <= impulse + avg
        rows.append((1, 0, mode, 0, avg, 16384, words_x if busy else zero,
                     words_y if busy else zero))
    records = run(harness, "loop_mode%d_avg%d_p%d" % (mode, avg, width), rows)
    taps = tap_rows(records)
    changes = [k for k in range(1, count) if not np.array_equal(taps[k], taps[k - 1])]
    assert changes, "no tap update followed the impulse"
    latency = changes[0] - (impulse + avg)
    print("%s loop latency at P = %d with %d-block average: %d clocks" % (
        "CMA" if mode == 1 else "RDE", width, avg + 1, latency))
    assert latency == model_loop(width)
    assert latency <= LOOP_MAX


# ============================================================================
# CMA convergence
# ============================================================================
def test_cma_converges(harness):
    """The closed loop must pull the modulus together on a mixed QPSK input.
    The error power of the last average must fall below a quarter of the
    first, and every tap set must still match the model."""
    rng = np.random.default_rng(41)
    count = 2500
    words_x, words_y = qpsk_channel(rng, count)
    rows = [(1, 0, 1, 6, 0, 16384, words_x[k], words_y[k]) for k in range(count)]
    records = run(harness, "cma_converge", rows)
    out_valid, mimo_x, mimo_y, taps, _, power = decode(records)
    out_cycles = np.flatnonzero(out_valid)
    timeline, power_changes = eqa_model.Eqa(P).run(
        words_x[:len(out_cycles)], words_y[:len(out_cycles)],
        np.array([mimo_x[c] for c in out_cycles]), np.array([mimo_y[c] for c in out_cycles]),
        out_cycles, config_from_rows(rows))
    expected = power_series(power_changes, count)
    assert np.array_equal(power, expected), "eqa_err_power differs from the model"
    last_taps = [value for cycle, value in timeline if cycle < count][-1]
    assert np.array_equal(taps[-1], last_taps), "final taps differ from the model"
    first = power_changes[0][1]
    print("CMA error power: first average %d, last %d" % (first, power[-1]))
    assert power[-1] * 4 < first


# ============================================================================
# Output power
# ============================================================================
def expected_out_power(valid, mimo_x, mimo_y, width=P):
    """eqa_out_power per clock from the recorded symbols, as the dt_eqa
    section gives it: windows of 2048 symbols, the mean of p shifted down by
    11 and saturated, present three clocks after the window's last word."""
    words = 2048 // (2 * width)
    expected = np.zeros(len(valid), dtype=np.int64)
    total = 0
    count = 0
    for cycle in np.flatnonzero(valid):
        symbols = np.concatenate([mimo_x[cycle], mimo_y[cycle]])
        total += int(np.sum(symbols.real.astype(np.int64) ** 2 + symbols.imag.astype(np.int64) ** 2))
        count += 1
        if count == words:
            expected[cycle + 3:] = min(65535, total >> 11)
            total = 0
            count = 0
    return expected


def test_out_power_windows(harness):
    """eqa_out_power against its definition on held taps, with gaps in the
    stream and one window loud enough to saturate."""
    rng = np.random.default_rng(47)
    count = 900
    scales = np.where(np.arange(count) < 300, 60.0, np.where(np.arange(count) < 560, 330.0, 110.0))
    words_x = [random_words(rng, 1, scale)[0] for scale in scales]
    words_y = [random_words(rng, 1, scale)[0] for scale in scales]
    valid = (rng.random(count) > 0.2).astype(int)
    rows = [(int(valid[k]), 0, 0, 6, 0, 16384, words_x[k], words_y[k]) for k in range(count)]
    records = run(harness, "out_power", rows)
    out_valid, mimo_x, mimo_y, _, _, _ = decode(records)
    power = np.array([int(r[10], 16) for r in records])
    expected = expected_out_power(out_valid, mimo_x, mimo_y)
    changes = sorted(set(expected.tolist()))
    print("window values %s" % changes)
    assert 65535 in changes and len(changes) >= 4, "stimulus did not reach the cases: %s" % changes
    bad = np.flatnonzero(power != expected)
    assert bad.size == 0, "eqa_out_power differs from clock %d: %d against %d" % (
        bad[0], power[bad[0]], expected[bad[0]])


# ============================================================================
# Reset in mid-traffic
# ============================================================================
def test_reset_mid_traffic(harness):
    """rst_n is pulled low for two clocks in the middle of CMA adaptation,
    and the clock after release carries a valid word and an init pulse. From
    the release on, the pair must behave exactly like a fresh unit."""
    rng = np.random.default_rng(51)
    count = 900
    release = 502
    words_x, words_y = qpsk_channel(rng, count)
    rows = []
    for k in range(count):
        init = 1 if k == release else 0
        rows.append((1, init, 1, 7, 1, 16384, words_x[k], words_y[k]))
    records = run(harness, "reset_mid", rows, resets=(release - 2, release - 1))
    out_valid, mimo_x, mimo_y, taps, centroid, power = decode(records)

    # Reset values in the clock after the reset edge
    spike = eqa_model.bus_from_internal(eqa_model.spike_taps())
    after = release - 1
    assert out_valid[after] == 0
    assert np.array_equal(taps[after], spike)
    assert power[after] == 0 and centroid[after] == 0
    assert not np.array_equal(taps[release - 3], spike), "no adaptation before the reset"

    # From the release on, against a fresh filter reference and model
    tail = rows[release:]
    tail_count = count - release
    out_cycles = np.flatnonzero(out_valid[release:])
    assert out_cycles[0] == 4
    in_count = len(out_cycles)
    met = [taps[release + c + 1] for c in range(in_count)]
    expected = filter_reference(words_x[release:release + in_count],
                                words_y[release:release + in_count], met)
    for index, cycle in enumerate(out_cycles):
        assert np.array_equal(mimo_x[release + cycle], expected[index][0]), "X %d" % index
        assert np.array_equal(mimo_y[release + cycle], expected[index][1]), "Y %d" % index

    timeline, power_changes = eqa_model.Eqa(P).run(
        words_x[release:release + in_count], words_y[release:release + in_count],
        np.array([mimo_x[release + c] for c in out_cycles]),
        np.array([mimo_y[release + c] for c in out_cycles]), out_cycles,
        config_from_rows(tail), init_cycles=[0])
    expected_taps = [None] * tail_count
    for start, value in timeline:
        for k in range(start, tail_count):
            expected_taps[k] = value
    bad = [k for k in range(tail_count) if not np.array_equal(taps[release + k], expected_taps[k])]
    assert not bad, "eqa_taps differ from the model at clocks %s after release" % bad[:8]
    assert np.array_equal(power[release:], power_series(power_changes, tail_count))


# ============================================================================
# Radius-directed error
# ============================================================================
RDE_K = (18213, 51224, 91624, 29789, 69508)


def rde_error(symbols, r2):
    """Radius-directed error for 16QAM, written from the target table."""
    real = np.asarray(symbols.real, dtype=np.int64)
    imag = np.asarray(symbols.imag, dtype=np.int64)
    r2 = np.asarray(r2, dtype=np.int64)
    if r2.ndim == 1:
        r2 = r2[:, None]
    ring1, ring2, ring3, thr12, thr23 = [(r2 * k) >> 16 for k in RDE_K]
    power = real * real + imag * imag
    target = np.where(power < thr12, ring1, np.where(power < thr23, ring2, ring3))
    distance = target - power
    err_real = np.clip((real * distance + (1 << 13)) >> 14, -512, 511)
    err_imag = np.clip((imag * distance + (1 << 13)) >> 14, -512, 511)
    return err_real + 1j * err_imag


def qam16_channel(rng, count, level=36, noise=3.0):
    nsym = count * P + 8
    values = np.array([-3, -1, 1, 3])
    symbols = level * (values[rng.integers(0, 4, (2, nsym))]
                       + 1j * values[rng.integers(0, 4, (2, nsym))])
    up = np.zeros((2, 2 * nsym), dtype=complex)
    up[:, ::2] = symbols
    pulse = np.array([0.05, -0.1, 0.5, 1.0, 0.5, -0.1, 0.05])
    shaped = np.array([np.convolve(up[pol], pulse, mode="same") for pol in range(2)])
    theta = 0.3
    mix = np.array([[np.cos(theta), np.sin(theta)], [-np.sin(theta), np.cos(theta)]])
    mixed = mix @ shaped
    mixed += rng.normal(0, noise, mixed.shape) + 1j * rng.normal(0, noise, mixed.shape)
    real = np.clip(np.round(mixed.real), -512, 511)
    imag = np.clip(np.round(mixed.imag), -512, 511)
    samples = (real + 1j * imag)[:, 16:16 + count * 2 * P]
    return samples[0].reshape(count, 2 * P), samples[1].reshape(count, 2 * P)


def test_rde_error_two_implementations():
    """The model's RDE error and rde_error above, written separately from
    the ring table, agree on random symbols and radii."""
    rng = np.random.default_rng(62)
    symbols = rng.integers(-512, 512, (200, 2 * P)) + 1j * rng.integers(-512, 512, (200, 2 * P))
    r2 = rng.integers(0, 65536, 200)
    rde = np.ones(200, dtype=bool)
    model = eqa_model.cma_error(symbols, r2, rde, r2)
    assert np.array_equal(model, rde_error(symbols, r2))


def test_rde_against_model(harness):
    """CMA on a 16QAM input, then RDE from clock SWITCH on, against the
    model. At the end the RDE error power must be below a quarter of the CMA
    error power before the switch, which a 16QAM input cannot reach with a
    single radius."""
    rng = np.random.default_rng(61)
    count = 3500
    switch = 1500
    r2 = round(1.32 * 10 * 36 * 36)
    words_x, words_y = qam16_channel(rng, count)
    rows = [(1, 0, 1 if k < switch else 2, 7, 0, r2, words_x[k], words_y[k])
            for k in range(count)]
    records = run(harness, "rde", rows)
    out_valid, mimo_x, mimo_y, taps, _, power = decode(records)
    out_cycles = np.flatnonzero(out_valid)
    timeline, power_changes = eqa_model.Eqa(P).run(
        words_x[:len(out_cycles)], words_y[:len(out_cycles)],
        np.array([mimo_x[c] for c in out_cycles]), np.array([mimo_y[c] for c in out_cycles]),
        out_cycles, config_from_rows(rows))

    expected_taps = taps_by_clock(timeline, count)
    bad = [k for k in range(count) if not np.array_equal(taps[k], expected_taps[k])]
    assert not bad, "eqa_taps differ at clocks %s" % bad[:8]
    assert np.array_equal(power, power_series(power_changes, count))

    cma_power = power[switch]
    print("error power: CMA before the switch %d, RDE at the end %d" % (cma_power, power[-1]))
    assert power[-1] * 4 < cma_power


# 16QAM grid level and CMA radius of the receiver, and the amplitude window
# inside which dt_cpr's blind phase search locks at the design SNR
QAM16_LEVEL = 35
QAM16_R2 = 16170
QAM16_ES_N0_DB = 12.7
QAM16_GAIN_LOW = 0.88
QAM16_GAIN_HIGH = 1.05


def rde_gain_force(gain, es_n0_db, rng, count=200000):
    """Mean of Re(e conj(y)) of the model's RDE error on 16QAM at the given
    gain over the noisy grid. Positive raises the gain."""
    values = np.array([-3, -1, 1, 3])
    symbols = QAM16_LEVEL * (values[rng.integers(0, 4, count)]
                             + 1j * values[rng.integers(0, 4, count)])
    sigma = QAM16_LEVEL * np.sqrt(10 / 10 ** (es_n0_db / 10) / 2)
    noisy = gain * (symbols + rng.normal(0, sigma, count) + 1j * rng.normal(0, sigma, count))
    output = np.round(noisy.real) + 1j * np.round(noisy.imag)
    error = eqa_model.cma_error(output[None, :], np.array([QAM16_R2]), np.array([True]),
                                np.array([QAM16_R2]))[0]
    return np.mean((error * np.conj(output)).real)


@pytest.mark.parametrize("es_n0_db", [11.5, QAM16_ES_N0_DB, 16.0])
def test_rde_stable_gain(es_n0_db):
    """The RDE error must raise the gain everywhere from 0.6 to the lower
    edge of dt_cpr's window and lower it from the upper edge to 1.2, so that
    its stable gain lies inside the window."""
    rng = np.random.default_rng(64)
    below = np.arange(0.60, QAM16_GAIN_LOW + 0.001, 0.02)
    above = np.arange(QAM16_GAIN_HIGH, 1.201, 0.02)
    rising = [rde_gain_force(g, es_n0_db, rng) for g in below]
    falling = [rde_gain_force(g, es_n0_db, rng) for g in above]

    low, high = QAM16_GAIN_LOW, QAM16_GAIN_HIGH
    for _ in range(8):
        middle = (low + high) / 2
        if rde_gain_force(middle, es_n0_db, rng) > 0:
            low = middle
        else:
            high = middle
    print("Es/N0 %.1f dB: stable gain %.3f, least force below %.1f, greatest above %.1f" % (
        es_n0_db, (low + high) / 2, min(rising), max(falling)))
    assert min(rising) > 0 and max(falling) < 0


def test_rde_holds_amplitude(harness):
    """CMA, then RDE for a long run on 16QAM at the design SNR. The output
    gain, taken as the RMS of mimo_x over the RMS of the noisy grid, must
    stay inside dt_cpr's window in every window of the RDE run, and must not
    drift by more than 0.02 over its second half."""
    rng = np.random.default_rng(63)
    count = 12000
    switch = 2000
    window = 1000
    pulse_energy = 1.525
    snr = 10 ** (QAM16_ES_N0_DB / 10)
    noise = np.sqrt(10 * 36 * 36 * pulse_energy / (2 * snr))
    words_x, words_y = qam16_channel(rng, count, level=36, noise=noise)
    rows = [(1, 0, 1 if k < switch else 2, 7, 0, QAM16_R2, words_x[k], words_y[k])
            for k in range(count)]
    records = run(harness, "rde_amplitude", rows)
    out_valid, mimo_x, _, _, _, _ = decode(records)

    grid_rms = QAM16_LEVEL * np.sqrt(10 * (1 + 1 / snr))
    gains = []
    for start in range(switch, count, window):
        symbols = np.concatenate([mimo_x[k] for k in range(start, start + window)
                                  if out_valid[k]])
        gains.append(np.sqrt(np.mean(np.abs(symbols) ** 2)) / grid_rms)
    print("RDE output gain per %d words: %s" % (window, " ".join("%.3f" % g for g in gains)))
    assert min(gains) >= QAM16_GAIN_LOW and max(gains) <= QAM16_GAIN_HIGH
    half = len(gains) // 2
    assert abs(gains[-1] - gains[half]) <= 0.02


# ============================================================================
# Decision-directed error
# ============================================================================
PHASE_W = 5
ERR_W = 10


def pack_phases(values):
    """2P test phases, two's complement, element pol*P + i."""
    word = 0
    for k, value in enumerate(values):
        word |= (int(value) & ((1 << PHASE_W) - 1)) << (PHASE_W * k)
    return word


def dd_stream(rng, count, width, outliers=0.02):
    """Random decision-error port values for every clock: dt_cpr's errors and
    test phases, dt_foe's NCO phasors (511 scale, as its table gives) and
    dt_fsync's flags, which change a few times."""
    dec_err = np.round(rng.normal(0, 18, (count, 2, width))) + \
        1j * np.round(rng.normal(0, 18, (count, 2, width)))
    wild = rng.random((count, 2, width)) < outliers
    dec_err[wild] = rng.integers(-512, 512, wild.sum()) + 1j * rng.integers(-512, 512, wild.sum())
    dec_err = np.clip(dec_err.real, -512, 511) + 1j * np.clip(dec_err.imag, -512, 511)
    test_phase = rng.integers(-16, 16, (count, 2, width))
    theta = rng.random((count, width)) * 2 * np.pi
    phasors = np.round(511 * np.cos(theta)) - 1j * np.round(511 * np.sin(theta))
    return dec_err, test_phase, phasors


def dd_extra(dec_err, test_phase, phasors, swap, conj, eq_valid, fields):
    """run() extras for each clock from the port values."""
    extra = []
    for k in range(len(swap)):
        item = {"swap": int(swap[k]), "conj": int(conj[k]), "eq_valid": int(eq_valid[k]),
                "phasor": int(pack(phasors[k], ERR_W), 16),
                "phase": pack_phases(test_phase[k].reshape(-1)),
                "err": int(pack(dec_err[k].reshape(-1), ERR_W), 16)}
        item.update(fields[k])
        extra.append(item)
    return extra


def dd_inputs(dec_err, test_phase, phasors, swap, conj, eq_valid):
    """The model's view of the same port values, each at its own clock."""
    count = len(swap)
    cpr_cycles = np.flatnonzero(eq_valid)
    clocks = np.arange(count)
    return eqa_model.DdInputs(cpr_cycles, dec_err[cpr_cycles], test_phase[cpr_cycles], clocks,
                              phasors, clocks, np.asarray(swap), np.asarray(conj))


def replay_dd(rows, extra, records, words_x, words_y, inputs, init_cycles=(), width=P):
    out_valid, mimo_x, mimo_y, taps, centroid, power = decode(records, width)
    out_cycles = np.flatnonzero(out_valid)
    timeline, power_changes = eqa_model.Eqa(width).run(
        words_x[:len(out_cycles)], words_y[:len(out_cycles)],
        np.array([mimo_x[c] for c in out_cycles]), np.array([mimo_y[c] for c in out_cycles]),
        out_cycles, config_from_rows(rows, extra), init_cycles=init_cycles, dd=inputs)
    count = len(rows)
    expected_taps = taps_by_clock(timeline, count)
    return taps, power, expected_taps, power_series(power_changes, count)


@pytest.mark.parametrize("width", [P, pytest.param(64, marks=pytest.mark.sweep)])
def test_dd_against_model(width):
    """CMA, then RDE, then DD with the modes switched in the middle of
    averages of different lengths, a hold, an init pulse in DD mode, words
    without cpr_eq_valid, dt_fsync's swap and conjugation changing between
    words and a decision-error limit that clips. dt_cpr, dt_foe and dt_fsync
    are replaced by random port values at their own clocks. Taps and error
    power must match the model clock for clock."""
    harness = build(width)
    rng = np.random.default_rng(101)
    count = 1500
    words_x, words_y = qpsk_channel(rng, count, width)
    dec_err, test_phase, phasors = dd_stream(rng, count, width)
    swap = np.zeros(count, dtype=int)
    conj = np.zeros(count, dtype=int)
    swap[650:950] = 1
    conj[800:1200] = 1
    conj[1300:] = 1
    eq_valid = (rng.random(count) > 0.05).astype(int)
    eq_valid[700:720] = 0
    rows, fields, init_cycles = [], [], []
    for k in range(count):
        if k < 301:
            mode = 1
        elif k < 602:
            mode = 2
        elif k < 1400:
            mode = 0 if 1100 <= k < 1120 else 3
        else:
            mode = 1
        init = 1 if k == 1000 else 0
        if init:
            init_cycles.append(k)
        rows.append((1, init, mode, 7, 2, 16384, words_x[k], words_y[k]))
        fields.append({"rde_mu": 8, "rde_avg": 1, "dd_mu": 4, "dd_avg": 3,
                       "limit": 255 if k < 900 else 30})
    extra = dd_extra(dec_err, test_phase, phasors, swap, conj, eq_valid, fields)
    records = run(harness, "dd_model_p%d" % width, rows, extra=extra)
    inputs = dd_inputs(dec_err, test_phase, phasors, swap, conj, eq_valid)
    taps, power, expected_taps, expected_power = replay_dd(
        rows, extra, records, words_x, words_y, inputs, init_cycles, width)
    bad = [k for k in range(count) if not np.array_equal(taps[k], expected_taps[k])]
    assert not bad, "eqa_taps differ from the model at clocks %s" % bad[:8]
    bad = np.flatnonzero(power != expected_power)
    assert bad.size == 0, "eqa_err_power differs from the model at clocks %s" % bad[:8]
    updates = sum(1 for k in range(620, 1400) if not np.array_equal(taps[k], taps[k - 1]))
    print("tap changes in DD mode: %d" % updates)
    assert updates > 50, "too few DD tap updates to be a test (%d)" % updates


@pytest.mark.parametrize("width", WIDTHS)
@pytest.mark.parametrize("avg", [0, 2])
def test_dd_loop_latency(avg, width):
    """In DD mode one word with nonzero samples and, at its S1 clock, a
    nonzero decision error, in an otherwise zero stream. The first change of
    eqa_taps after the last block of the average must come at the clock
    that the model gives, within the 24-clock limit."""
    harness = build(width)
    rng = np.random.default_rng(111 + avg)
    count = 120
    impulse = 42
    select = eqa_model.Eqa(width).select_at + LAT_MIMO
    zero = np.zeros(2 * width, dtype=complex)
    words_x = random_words(rng, 1, 120, width)[0]
    words_y = random_words(rng, 1, 120, width)[0]
    dec_err = np.zeros((count, 2, width), dtype=complex)
    test_phase = rng.integers(-16, 16, (count, 2, width))
    theta = rng.random((count, width)) * 2 * np.pi
    phasors = np.round(511 * np.cos(theta)) - 1j * np.round(511 * np.sin(theta))
    for k in range(impulse, impulse + avg + 1):
        dec_err[k + select] = rng.integers(-60, 60, (2, width)) + 1j * rng.integers(-60, 60, (2, width))
    swap = np.zeros(count, dtype=int)
    conj = np.zeros(count, dtype=int)
    # Only the impulse blocks adapt, because every DD update leaks the spike
    eq_valid = np.zeros(count, dtype=int)
    eq_valid[impulse + select:impulse + avg + 1 + select] = 1
    rows, fields = [], []
    for k in range(count):
        busy = impulse <= k <= impulse + avg
        rows.append((1, 0, 3, 0, 0, 16384, words_x if busy else zero, words_y if busy else zero))
        fields.append({"dd_mu": 0, "dd_avg": avg})
    extra = dd_extra(dec_err, test_phase, phasors, swap, conj, eq_valid, fields)
    records = run(harness, "dd_loop_avg%d_p%d" % (avg, width), rows, extra=extra)
    inputs = dd_inputs(dec_err, test_phase, phasors, swap, conj, eq_valid)
    stream_x = np.array([words_x if impulse <= k <= impulse + avg else zero for k in range(count)])
    stream_y = np.array([words_y if impulse <= k <= impulse + avg else zero for k in range(count)])
    taps, _, expected_taps, _ = replay_dd(rows, extra, records, stream_x, stream_y, inputs,
                                      width=width)
    changes = [k for k in range(1, count) if not np.array_equal(taps[k], taps[k - 1])]
    expected = [k for k in range(1, count)
                if not np.array_equal(expected_taps[k], expected_taps[k - 1])]
    assert changes, "no tap update followed the impulse"
    assert changes == expected, "tap changes at %s, the model has %s" % (changes, expected)
    latency = changes[0] - (impulse + avg)
    print("DD loop latency at P = %d with %d-block average: %d clocks" % (width, avg + 1, latency))
    assert latency == model_loop(width)
    assert latency <= LOOP_MAX


OOB_KERNEL = np.array([1, -8, 28, -56, 70, -56, 28, -8, 1], dtype=np.int64)


def oob_leak(h, width=P):
    """Out-of-band leak of section 4.7.5 for one part of the internal taps,
    shape (4, 15), written here from the rule."""
    total = (16 - 2) - int(np.log2(width)) + 8
    padded = np.zeros((h.shape[0], h.shape[1] + 8), dtype=np.int64)
    padded[:, 4:-4] = h
    high = sum(OOB_KERNEL[j] * padded[:, j:j + h.shape[1]] for j in range(9))
    return (high + (1 << (total - 1))) >> total


def dd_error_from_eps(eps):
    """The DD error of section 4.7.3 for a decision error eps with test
    phase 0, phasor 511 and no swap or conjugation, one part."""
    a = -np.clip(eps, -255, 255)
    b = np.clip((a * 511 + 256) >> 9, -512, 511)
    return np.clip((b * 511 + 256) >> 9, -512, 511)


def leak_run(harness, name):
    """The run of test_dd_leak: random internal taps loaded at reset release,
    then CMA, DD with a hold, words without cpr_eq_valid and a stretch of
    two-block averages, then RDE, all with zero samples and errors, so that
    only the leak can move the taps. From clock 700 the X input holds a
    constant sample and dt_cpr's X errors a constant value, so that every DD
    update adds a known step to every tap of the xx filter, which drives
    parts near both rails past them."""
    rng = np.random.default_rng(131)
    count = 900
    select = eqa_model.Eqa(P).select_at + LAT_MIMO
    average = eqa_model.Eqa(P).average_at + LAT_MIMO
    start = rng.integers(-(1 << 20), 1 << 20, (2, NFILT, NTAP))
    # Parts at and near both rails, in the filters that get the step
    start[0, 0, 3:6] = [(1 << 21) - 1, (1 << 21) - 40, (1 << 21) - 3000]
    start[1, 0, 9:12] = [-(1 << 21), -(1 << 21) + 40, -(1 << 21) + 3000]
    start[0, 2, 3:6] = [-(1 << 21), -(1 << 21) + 40, -(1 << 21) + 3000]
    start[1, 2, 9:12] = [(1 << 21) - 1, (1 << 21) - 40, (1 << 21) - 3000]
    start[:, 1, 1] = [-1, 1]
    taps_start = start[0] + 1j * start[1]

    def mode_at(k):
        if k < 100:
            return 1
        if k < 600:
            return 0 if 300 <= k < 320 else 3
        if k < 700:
            return 2
        return 3

    sample = 120 + 0j
    # The X row alone takes the step, real parts up and imaginary parts
    # down, so that the rows stay apart and the detector stays quiet
    eps_x, eps_y = -60 + 60j, 0j
    ramp = 700
    words = [np.full(2 * P, sample if k >= ramp else 0j) for k in range(count)]
    zero = np.zeros(2 * P, dtype=complex)
    dec_err = np.zeros((count, 2, P), dtype=complex)
    dec_err[ramp + select:, 0] = eps_x
    dec_err[ramp + select:, 1] = eps_y
    test_phase = np.zeros((count, 2, P), dtype=int)
    phasors = np.full((count, P), 511 + 0j)
    swap = np.zeros(count, dtype=int)
    conj = np.zeros(count, dtype=int)
    eq_valid = (rng.random(count) > 0.1).astype(int)
    rows, fields = [], []
    for k in range(count):
        rows.append((1, 0, mode_at(k), 5, 0, 16384, words[k], zero))
        fields.append({"rde_mu": 5, "rde_avg": 0, "dd_mu": 6,
                       "dd_avg": 1 if 400 <= k < 480 else 0})
    extra = dd_extra(dec_err, test_phase, phasors, swap, conj, eq_valid, fields)
    records = run(harness, name, rows, load=(0, taps_start), extra=extra)
    return dict(rows=rows, extra=extra, records=records, start=start, taps_start=taps_start,
                mode_at=mode_at, eq_valid=eq_valid, fields=fields, select=select,
                average=average, words=words, ramp=ramp, sample=sample, eps=(eps_x, eps_y),
                inputs=dd_inputs(dec_err, test_phase, phasors, swap, conj, eq_valid))


def test_dd_leak(harness):
    """The leak and the step of every DD update against the rule of section
    4.7.5, written here: each update adds the step, takes off the
    out-of-band leak formed from the taps of the clock before the update
    and saturates once, and no other update changes a tap. Until clock 700
    the gradients are zero and only the leak moves the taps. After it every
    DD update adds a nonzero step, which drives parts near both rails past
    them, so the order of step, leak and saturation shows. The bus taps are
    checked clock for clock."""
    run_data = leak_run(harness, "dd_leak")
    records, start = run_data["records"], run_data["start"]
    mode_at, eq_valid, fields = run_data["mode_at"], run_data["eq_valid"], run_data["fields"]
    select, average = run_data["select"], run_data["average"]
    count = len(records)
    loop = model_loop(P)
    assert all(int(r[7]) == 0 and int(r[8]) == 0 for r in records), \
        "a singular firing or a recentering request disturbed the leak"

    # Updates from the rule: one per DD average, visible loop clocks after
    # its last block, with the step of section 4.7.4 from the samples and
    # the DD error of section 4.7.3
    words, ramp = run_data["words"], run_data["ramp"]
    eps_x, eps_y = run_data["eps"]
    mu = 6
    lanes = np.arange(P)[:, None]
    offsets = HIST + 2 * lanes + 1 - np.arange(NTAP)[None, :]

    def block_step_sum(k):
        if k < ramp:
            return np.zeros((2, NFILT, NTAP), dtype=np.int64)
        previous = words[k - 1] if k > 0 else np.zeros(2 * P, dtype=complex)
        stream = np.concatenate([previous[-HIST:], words[k]])
        window = np.conj(stream[offsets])
        total = np.zeros((2, NFILT, NTAP), dtype=np.int64)
        for row, eps in ((0, eps_x), (1, eps_y)):
            e = dd_error_from_eps(int(eps.real)) + 1j * dd_error_from_eps(int(eps.imag))
            grad = np.sum(e * window, axis=0)
            total[0, 2 * row] = grad.real.astype(np.int64)
            total[1, 2 * row] = grad.imag.astype(np.int64)
        return total

    updates = []
    open_blocks = 0
    open_size = 0
    open_sum = None
    for k in range(count - average):
        s1 = k + select
        if mode_at(s1) != 3 or not eq_valid[s1]:
            open_blocks = 0
            continue
        if open_blocks == 0:
            open_size = fields[k + average]["dd_avg"] + 1
            open_sum = np.full((2, NFILT, NTAP), 1 << (mu - 1), dtype=np.int64)
        open_sum = open_sum + block_step_sum(k)
        open_blocks += 1
        if open_blocks == open_size:
            updates.append((k + loop, open_sum >> mu))
            open_blocks = 0

    h = start.astype(np.int64)
    history = [(-1, h.copy())]
    expected = []
    done = 0
    rail_hits = set()
    for k in range(count):
        while done < len(updates) and updates[done][0] <= k:
            visible, step = updates[done]
            # Taps held in the clock before the update clock
            before = [state for clock, state in history if clock <= visible - 2][-1]
            total = h + step - np.stack([oob_leak(before[0]), oob_leak(before[1])])
            h = np.clip(total, -(1 << 21), (1 << 21) - 1)
            rail_hits.update(np.flatnonzero((total != h).reshape(-1)).tolist())
            history.append((visible, h.copy()))
            done += 1
        bus_real = np.clip((h[0] + 512) >> 10, -2048, 2047)
        bus_imag = np.clip((h[1] + 512) >> 10, -2048, 2047)
        expected.append(bus_real + 1j * bus_imag)
    checked = len(expected)
    taps = tap_rows(records)
    bad = [k for k in range(1, checked) if not np.array_equal(taps[k], expected[k])]
    assert not bad, "eqa_taps differ from the leak rule at clocks %s" % bad[:8]
    changes = sum(1 for k in range(1, checked) if not np.array_equal(taps[k], taps[k - 1]))
    stepped = sum(1 for visible, step in updates if np.any(step != 0))
    print("DD leak: %d updates checked, %d bus changes, %d updates with a step, "
          "%d parts saturated, clocks checked %d" % (done, changes, stepped, len(rail_hits),
                                                   checked))
    assert done > 300 and changes > 50, "too few leak updates to be a test"
    assert stepped > 100, "too few updates with a step near the rails"
    assert len(rail_hits) >= 4, "the steps did not reach the rails"


def test_dd_leak_against_model(harness):
    """The run of test_dd_leak against the model, clock for clock."""
    run_data = leak_run(harness, "dd_leak_model")
    records = run_data["records"]
    count = len(records)
    model = eqa_model.Eqa(P)
    model.h_int = run_data["taps_start"].copy()
    out_valid, mimo_x, mimo_y, _, _, _ = decode(records)
    out_cycles = np.flatnonzero(out_valid)
    words = np.array(run_data["words"])
    timeline, _ = model.run(
        words[:len(out_cycles)], np.zeros((len(out_cycles), 2 * P), dtype=complex),
        np.array([mimo_x[c] for c in out_cycles]), np.array([mimo_y[c] for c in out_cycles]),
        out_cycles, config_from_rows(run_data["rows"], run_data["extra"]), end=count,
        dd=run_data["inputs"])
    expected_taps = taps_by_clock(timeline, count)
    taps = tap_rows(records)
    bad = [k for k in range(1, count) if not np.array_equal(taps[k], expected_taps[k])]
    assert not bad, "eqa_taps differ from the model at clocks %s" % bad[:8]


# ============================================================================
# Singularity
# ============================================================================
# Copies every 16 clocks from the first clock after reset, which is the
# clock before row 0, each verdict on the flag from 20 clocks after its
# copy until the next (section 4.7.8)
SING_CYCLE = 16
SING_VERDICT = 20
SING_HOLD = 63
SING_SHIFTS = tuple(range(-14, 15, 2))


def shift_hit(taps, shift):
    """4 (cr^2 + ci^2) > 3 ex ey for X tap m + shift against Y tap m,
    written from the rule."""
    real = taps.real.astype(np.int64)
    imag = taps.imag.astype(np.int64)
    e_x = int(np.sum(real[0:2] ** 2 + imag[0:2] ** 2))
    e_y = int(np.sum(real[2:4] ** 2 + imag[2:4] ** 2))
    c_re = c_im = 0
    for m in range(NTAP):
        if 0 <= m + shift < NTAP:
            for x, y in ((0, 2), (1, 3)):
                c_re += int(real[x, m + shift] * real[y, m] + imag[x, m + shift] * imag[y, m])
                c_im += int(imag[x, m + shift] * real[y, m] - real[x, m + shift] * imag[y, m])
    ex, ey = e_x >> 12, e_y >> 12
    cr, ci = c_re >> 12, c_im >> 12
    return ex >= 16 and ey >= 16 and 4 * (cr * cr + ci * ci) > 3 * ex * ey


def smoothed(taps):
    """Each part of the four bus filters smoothed by (1, 2, 1) / 4 along the
    filter, zero outside taps 0 to 14, rounded half up."""
    out = np.zeros((NFILT, NTAP), dtype=complex)
    for filt in range(NFILT):
        for m in range(NTAP):
            value = []
            for part in (np.real, np.imag):
                def tap(k):
                    return int(part(taps[filt, k])) if 0 <= k < NTAP else 0
                value.append((tap(m - 1) + 2 * tap(m) + tap(m + 1) + 2) // 4)
            out[filt, m] = value[0] + 1j * value[1]
    return out


def delay_sums(taps):
    """ex', nx', ey' and ny' of the delay test, the smoothed row energies and
    first moments with their low 8 bits dropped."""
    smooth = smoothed(taps)
    energy = smooth.real.astype(np.int64) ** 2 + smooth.imag.astype(np.int64) ** 2
    index = np.arange(NTAP)
    rows = (energy[0] + energy[1], energy[2] + energy[3])
    e_x, e_y = (int(row.sum()) for row in rows)
    n_x, n_y = (int((row * index).sum()) for row in rows)
    return e_x >> 8, n_x >> 8, e_y >> 8, n_y >> 8


def delay_hit(taps):
    """Smoothed row centroids more than 2.5 taps apart, both rows at the floor."""
    ex, nx, ey, ny = delay_sums(taps)
    return ex >= 256 and ey >= 256 and 2 * abs(nx * ey - ny * ex) > 5 * ex * ey


def parallel_flag(taps):
    return any(shift_hit(taps, shift) for shift in SING_SHIFTS)


def singular_flag(taps):
    return parallel_flag(taps) or delay_hit(taps)


def copy_clock(k):
    """Clock of the copy whose verdict is on the flag at clock k, with no
    init or move since reset. The copy before row 0 holds the reset spike,
    which is never singular."""
    copy = SING_CYCLE * ((k + 1 - SING_VERDICT) // SING_CYCLE) - 1
    return copy if copy >= 0 else None


def double_centre(taps):
    """Twice the smoothed X row's energy centroid, rounded half down: the
    smallest integer not below 2 nx' / ex' - 1/2, within 0 to 28."""
    ex, nx, _, _ = delay_sums(taps)
    if ex == 0:
        return 2 * NTAP - 2 if nx > 0 else 0
    return min(2 * NTAP - 2, max(0, -((ex - 4 * nx) // (2 * ex))))


def smoothed_centroids(taps):
    """Float centroids of the smoothed X and Y rows, in taps."""
    smooth = np.abs(smoothed(taps)) ** 2
    rows = (smooth[0] + smooth[1], smooth[2] + smooth[3])
    return [float((row * np.arange(NTAP)).sum() / row.sum()) for row in rows]


def reversed_pair(taps, centre):
    """The Y filters reversed about half the double centre, from the X bus taps."""
    pair = np.zeros((2, NTAP), dtype=complex)
    for m in range(NTAP):
        if 0 <= centre - m < NTAP:
            pair[0, m] = -np.conj(taps[1, centre - m])
            pair[1, m] = np.conj(taps[0, centre - m])
    return pair


def parallel_taps(rng):
    """X rows with a strong centre tap and Y rows parallel to them."""
    base = np.round(rng.normal(0, 40000, (2, NTAP))) + 1j * np.round(rng.normal(0, 40000, (2, NTAP)))
    base[0, 7] += 1 << 20
    parallel = np.zeros((NFILT, NTAP), dtype=complex)
    parallel[0:2] = base
    parallel[2:4] = np.round(base * 0.8j)
    return parallel


def expected_firings(taps, rows, count):
    """eqa_singular by the rule and its hold-off, from the bus taps."""
    expected = np.zeros(count, dtype=int)
    hold = 0
    for k in range(count):
        copy = copy_clock(k)
        fire = (copy is not None and singular_flag(taps[copy]) and hold == 0
                and rows[k][2] in (1, 2, 3))
        if fire:
            hold = SING_HOLD
            if k + 1 < count:
                expected[k + 1] = 1
        elif hold:
            hold -= 1
    return expected


def test_singularity(harness):
    """Parallel rows are loaded into the internal taps through the harness
    backdoor at reset release, and CMA runs. eqa_singular must follow the
    rule and the hold-off clock for clock, the Y bus taps must become the
    orthogonal pair of the X taps within the one-LSB rounding of the bus,
    and the taps, firings and error power must match the model replayed
    from the same taps."""
    rng = np.random.default_rng(71)
    count = 400
    words_x, words_y = qpsk_channel(rng, count)
    rows = []
    for k in range(count):
        mode = 0 if 240 <= k < 250 else 1
        rows.append((1, 0, mode, 15, 0, 16384, words_x[k], words_y[k]))
    parallel = parallel_taps(rng)
    records = run(harness, "sing_parallel", rows, load=(0, parallel))
    out_valid, mimo_x, mimo_y, taps, _, power = decode(records)
    singular = np.array([int(r[7]) for r in records])

    expected = expected_firings(taps, rows, count)
    assert expected.sum() >= 1, "the loaded rows did not reach the threshold"
    bad = np.flatnonzero(singular != expected)
    assert bad.size == 0, "eqa_singular differs at clocks %s" % bad[:8]

    for k in np.flatnonzero(singular):
        before = taps[k]
        after = taps[k + 1]
        pair = reversed_pair(before, double_centre(taps[copy_clock(k - 1)]))
        assert np.max(np.abs(after[2] - pair[0])) <= np.sqrt(2), "h_yx is not the pair"
        assert np.max(np.abs(after[3] - pair[1])) <= np.sqrt(2), "h_yy is not the pair"
        assert np.array_equal(after[0:2], before[0:2]), "the X row changed at the reinit"
        assert not singular_flag(after), "the pair is still singular"

    # The model replayed from the same loaded taps
    model = eqa_model.Eqa(P)
    model.h_int = parallel.copy()
    out_cycles = np.flatnonzero(out_valid)
    timeline, power_changes = model.run(
        words_x[:len(out_cycles)], words_y[:len(out_cycles)],
        np.array([mimo_x[c] for c in out_cycles]), np.array([mimo_y[c] for c in out_cycles]),
        out_cycles, config_from_rows(rows), end=count)
    assert [k + 1 for k in model.singular_cycles if k + 1 < count] == list(np.flatnonzero(singular))
    expected_taps = taps_by_clock(timeline, count)
    bad = [k for k in range(count) if not np.array_equal(taps[k], expected_taps[k])]
    assert not bad, "eqa_taps differ from the model at clocks %s" % bad[:8]
    assert np.array_equal(power, power_series(power_changes, count))


def test_singularity_dd(harness):
    """Parallel rows loaded at reset release as in test_singularity, with the
    equalizer in DD mode on random decision-error port values, as after a
    PDL change in lock. The detector must fire in mode 3 by the same rule,
    the Y row must take the orthogonal pair, and the blocks in the window
    after the firing must not adapt, so taps and error power match the model
    clock for clock."""
    rng = np.random.default_rng(72)
    count = 400
    words_x, words_y = qpsk_channel(rng, count)
    dec_err, test_phase, phasors = dd_stream(rng, count, P)
    swap = np.zeros(count, dtype=int)
    conj = np.zeros(count, dtype=int)
    eq_valid = np.ones(count, dtype=int)
    rows, fields = [], []
    for k in range(count):
        mode = 0 if 240 <= k < 250 else 3
        rows.append((1, 0, mode, 15, 0, 16384, words_x[k], words_y[k]))
        fields.append({"dd_mu": 9, "dd_avg": 0})
    extra = dd_extra(dec_err, test_phase, phasors, swap, conj, eq_valid, fields)
    parallel = parallel_taps(rng)
    records = run(harness, "sing_dd", rows, load=(0, parallel), extra=extra)
    out_valid, mimo_x, mimo_y, taps, _, power = decode(records)
    singular = np.array([int(r[7]) for r in records])

    expected = expected_firings(taps, rows, count)
    assert expected.sum() >= 1, "the loaded rows did not reach the threshold"
    bad = np.flatnonzero(singular != expected)
    assert bad.size == 0, "eqa_singular differs at clocks %s" % bad[:8]
    for k in np.flatnonzero(singular):
        before = taps[k]
        after = taps[k + 1]
        pair = reversed_pair(before, double_centre(taps[copy_clock(k - 1)]))
        assert np.max(np.abs(after[2] - pair[0])) <= np.sqrt(2), "h_yx is not the pair"
        assert np.max(np.abs(after[3] - pair[1])) <= np.sqrt(2), "h_yy is not the pair"
        assert not singular_flag(after), "the pair is still singular"

    model = eqa_model.Eqa(P)
    model.h_int = parallel.copy()
    out_cycles = np.flatnonzero(out_valid)
    inputs = dd_inputs(dec_err, test_phase, phasors, swap, conj, eq_valid)
    timeline, power_changes = model.run(
        words_x[:len(out_cycles)], words_y[:len(out_cycles)],
        np.array([mimo_x[c] for c in out_cycles]), np.array([mimo_y[c] for c in out_cycles]),
        out_cycles, config_from_rows(rows, extra), end=count, dd=inputs)
    assert [k + 1 for k in model.singular_cycles if k + 1 < count] == list(np.flatnonzero(singular))
    expected_taps = taps_by_clock(timeline, count)
    bad = [k for k in range(count) if not np.array_equal(taps[k], expected_taps[k])]
    assert not bad, "eqa_taps differ from the model at clocks %s" % bad[:8]
    assert np.array_equal(power, power_series(power_changes, count))
    updates = sum(1 for k in range(1, count) if not np.array_equal(taps[k], taps[k - 1]))
    print("singular firings in DD mode at %s, %d tap changes" % (
        list(np.flatnonzero(singular)), updates))
    assert updates > 20, "too few DD tap updates to be a test (%d)" % updates


def moved_row(row, taps):
    """A row moved up by the given count of taps, zeros shifted in."""
    out = np.zeros_like(row)
    if taps >= 0:
        out[:, taps:] = row[:, :NTAP - taps]
    else:
        out[:, :taps] = row[:, -taps:]
    return out


def apart_case(harness, shift):
    """Both rows carry one polarization shift / 2 symbols apart: the Y row
    is the X row moved by shift taps, and the pair sits one tap off centre.
    No shift nearer zero sees it. eqa_singular must follow the rule at all
    shifts, the Y row must be reloaded about the X row's centroid, and the
    taps must match the model."""
    rng = np.random.default_rng(73 + shift)
    count = 300
    words_x, words_y = qpsk_channel(rng, count)
    rows = [(1, 0, 1, 15, 0, 16384, words_x[k], words_y[k]) for k in range(count)]
    row = np.round(rng.normal(0, 30000, (2, NTAP))) + 1j * np.round(rng.normal(0, 30000, (2, NTAP)))
    row[0, 7] += 1 << 20
    row[1, 6] += 3 << 18
    h_int = np.zeros((NFILT, NTAP), dtype=complex)
    h_int[0:2] = moved_row(row, 1 + shift // 2)
    h_int[2:4] = np.round(moved_row(row, 1 - shift // 2) * (0.6 - 0.5j))
    bus = np.round(h_int / 1024.0)
    for near in range(-abs(shift) + 2, abs(shift) - 1, 2):
        assert not shift_hit(bus, near), "the pair is seen at shift %d" % near
    assert shift_hit(bus, shift), "the pair is not seen at its shift"

    records = run(harness, "sing_apart_%d" % (shift + 8), rows, load=(0, h_int))
    out_valid, mimo_x, mimo_y, taps, _, power = decode(records)
    singular = np.array([int(r[7]) for r in records])
    expected = expected_firings(taps, rows, count)
    assert expected.sum() >= 1, "the loaded rows did not reach the threshold"
    bad = np.flatnonzero(singular != expected)
    assert bad.size == 0, "eqa_singular differs at clocks %s" % bad[:8]
    first = int(np.flatnonzero(singular)[0])
    flagged = taps[copy_clock(first - 1)]
    centre = double_centre(flagged)
    assert abs(centre - 2 * smoothed_centroids(flagged)[0]) <= 0.5 + 30.0 / delay_sums(flagged)[0]
    assert centre != NTAP - 1, "the reload is about tap 7"
    pair = reversed_pair(taps[first], centre)
    after = taps[first + 1]
    assert np.max(np.abs(after[2] - pair[0])) <= np.sqrt(2), "h_yx is not the pair"
    assert np.max(np.abs(after[3] - pair[1])) <= np.sqrt(2), "h_yy is not the pair"
    assert not singular_flag(after), "the pair is still singular"

    model = eqa_model.Eqa(P)
    model.h_int = h_int.copy()
    out_cycles = np.flatnonzero(out_valid)
    timeline, power_changes = model.run(
        words_x[:len(out_cycles)], words_y[:len(out_cycles)],
        np.array([mimo_x[c] for c in out_cycles]), np.array([mimo_y[c] for c in out_cycles]),
        out_cycles, config_from_rows(rows), end=count)
    assert [k + 1 for k in model.singular_cycles if k + 1 < count] == list(np.flatnonzero(singular))
    expected_taps = taps_by_clock(timeline, count)
    bad = [k for k in range(count) if not np.array_equal(taps[k], expected_taps[k])]
    assert not bad, "eqa_taps differ from the model at clocks %s" % bad[:8]
    assert np.array_equal(power, power_series(power_changes, count))


@pytest.mark.parametrize("shift", [2, -2])
def test_singularity_one_symbol_apart(harness, shift):
    apart_case(harness, shift)


@pytest.mark.parametrize("shift", [4, -4, 6, -6])
def test_singularity_symbols_apart(harness, shift):
    apart_case(harness, shift)


# ============================================================================
# Row delay test
# ============================================================================
def band_row(delay, cutoff=0.3, half=8.0):
    """A 15-tap filter passing below cutoff cycles per sample, its peak at a
    tap position that may be fractional, under a raised-cosine window."""
    offset = np.arange(NTAP) - delay
    window = np.where(np.abs(offset) < half, np.cos(np.pi * offset / (2 * half)) ** 2, 0.0)
    return 2 * cutoff * np.sinc(2 * cutoff * offset) * window


def spike_residue(cutoff=0.3):
    """The part of the centre spike above cutoff cycles per sample, which CMA
    cannot remove on a noise-free input."""
    offset = np.arange(NTAP) - 7.0
    return (offset == 0).astype(float) - 2 * cutoff * np.sinc(2 * cutoff * offset)


def internal_taps(filters, scale=1.0):
    """Float filters, 1.0 for the spike, to the 22-bit internal taps."""
    values = np.asarray(filters) * scale * (1 << 20)
    return np.round(values.real) + 1j * np.round(values.imag)


def two_polarization_taps(delay_x, delay_y, scale=1.0):
    """X row on one polarization and Y row on the orthogonal one, each a band
    filter at its own delay. The rows are orthogonal at every shift."""
    a, b = 0.8, 0.6 * np.exp(0.7j)
    filters = np.zeros((NFILT, NTAP), dtype=complex)
    filters[0] = a * band_row(delay_x)
    filters[1] = b * band_row(delay_x)
    filters[2] = -np.conj(b) * band_row(delay_y)
    filters[3] = np.conj(a) * band_row(delay_y)
    return internal_taps(filters, scale)


def raw_double_centre(taps):
    energy = np.abs(taps[0]) ** 2 + np.abs(taps[1]) ** 2
    return int(np.floor(2 * (energy * np.arange(NTAP)).sum() / energy.sum() + 0.5))


def raw_centroids(taps):
    energy = np.abs(taps) ** 2
    rows = (energy[0] + energy[1], energy[2] + energy[3])
    return [float((row * np.arange(NTAP)).sum() / row.sum()) for row in rows]


def delay_run(harness, name, h_int, seed, valid=1, count=300):
    """CMA at the slowest step from loaded taps. eqa_singular must follow the
    rule of both tests and the hold-off at every clock."""
    rng = np.random.default_rng(seed)
    words_x, words_y = qpsk_channel(rng, count)
    rows = [(valid, 0, 1, 15, 0, 16384, words_x[k], words_y[k]) for k in range(count)]
    records = run(harness, name, rows, load=(0, h_int))
    taps = decode(records)[3]
    singular = np.array([int(r[7]) for r in records])
    expected = expected_firings(taps, rows, count)
    bad = np.flatnonzero(singular != expected)
    assert bad.size == 0, "eqa_singular differs at clocks %s" % bad[:8]
    return taps, singular


def check_delay_reload(taps, singular):
    """The first firing came from the delay test alone, and the Y row took the
    pair of the X row reversed about the smoothed X centroid."""
    assert singular.sum() >= 1, "the delay test did not fire"
    first = int(np.flatnonzero(singular)[0])
    flagged = taps[copy_clock(first - 1)]
    assert not parallel_flag(flagged), "the parallel test fired on the pair"
    assert delay_hit(flagged)
    centre = double_centre(flagged)
    ex = delay_sums(flagged)[0]
    assert abs(centre - 2 * smoothed_centroids(flagged)[0]) <= 0.5 + 30.0 / ex
    pair = reversed_pair(taps[first], centre)
    after = taps[first + 1]
    assert np.max(np.abs(after[2] - pair[0])) <= np.sqrt(2), "h_yx is not the pair"
    assert np.max(np.abs(after[3] - pair[1])) <= np.sqrt(2), "h_yy is not the pair"
    assert np.array_equal(after[0:2], taps[first][0:2]), "the X row changed at the reload"
    assert not singular_flag(after), "the reloaded pair is still singular"
    centre_x, centre_y = smoothed_centroids(after)
    assert abs(centre_x - centre_y) <= 1.0, "the reloaded rows lie %.2f taps apart" % (
        centre_x - centre_y)
    return first, flagged, centre


@pytest.mark.parametrize("delays", [(9, 5), (5, 9), (11, 3), (3, 11)],
                         ids=["x_late_2", "x_early_2", "x_late_4", "x_early_4"])
def test_delay_two_polarizations_apart(harness, delays):
    """The two outputs carry the two polarizations two or four symbols apart,
    which the parallel test cannot see at any shift. The delay test must fire
    and reload Y about the smoothed X centroid."""
    h_int = two_polarization_taps(*delays)
    bus = np.round(h_int / 1024.0)
    assert not parallel_flag(bus) and delay_hit(bus)
    taps, singular = delay_run(harness, "delay_pol_%d_%d" % delays, h_int, 91 + delays[0])
    first, _, centre = check_delay_reload(taps, singular)
    assert abs(centre - 2 * delays[0]) <= 1
    print("fired at %d, r %d" % (first, centre))


@pytest.mark.parametrize("delays", [(9, 5), (5, 9)], ids=["x_late", "x_early"])
def test_delay_one_signal_with_spike_residue(harness, delays):
    """Both outputs carry one signal two symbols apart, and the out-of-band
    part of the start spike stays in h_xx and h_yy. The residue holds the
    parallel score under 3/4 and pulls the raw centroids under 3 taps apart.
    The smoothed rows must fire the delay test, and r must come from the
    smoothed X row, away from the raw one."""
    a, b = 0.8, 0.6 * np.exp(0.7j)
    filters = np.zeros((NFILT, NTAP), dtype=complex)
    filters[0] = a * band_row(delays[0]) + spike_residue()
    filters[1] = b * band_row(delays[0])
    filters[2] = 0.9j * a * band_row(delays[1])
    filters[3] = 0.9j * b * band_row(delays[1]) + spike_residue()
    h_int = internal_taps(filters)
    bus = np.round(h_int / 1024.0)
    centre_x, centre_y = raw_centroids(bus)
    assert not parallel_flag(bus) and abs(centre_x - centre_y) < 3 and delay_hit(bus)
    taps, singular = delay_run(harness, "delay_residue_%d_%d" % delays, h_int, 95 + delays[0])
    first, flagged, centre = check_delay_reload(taps, singular)
    assert centre != raw_double_centre(flagged), "r equals the raw centroid"
    print("fired at %d, r %d against %d from the raw row" % (
        first, centre, raw_double_centre(flagged)))


@pytest.mark.parametrize("angle", [0.0, 0.5])
def test_delay_healthy_dgd_pair(harness, angle):
    """The inverse of 30 ps DGD (1.54 taps) with the principal states along
    the axes and turned by the given angle, with 3 dB between the rows. No
    tap set of the run may fire either test, and eqa_singular stays low."""
    spread = 30e-12 * 25.6e9 * 2
    filters = np.zeros((NFILT, NTAP), dtype=complex)
    filters[0] = np.cos(angle) * band_row(7 + spread / 2)
    filters[1] = np.sin(angle) * band_row(7 + spread / 2)
    filters[2] = -np.sin(angle) * band_row(7 - spread / 2) * 0.7
    filters[3] = np.cos(angle) * band_row(7 - spread / 2) * 0.7
    h_int = internal_taps(filters)
    taps, singular = delay_run(harness, "delay_dgd_%d" % int(angle * 10), h_int, 97)
    assert singular.sum() == 0, "a healthy pair fired"
    spreads = [abs(np.subtract(*smoothed_centroids(t))) for t in taps[::16]]
    assert 1.3 < min(spreads) and max(spreads) < 1.8, "spread %.2f to %.2f" % (
        min(spreads), max(spreads))


@pytest.mark.parametrize("delays", [(8, 6), (6, 8)], ids=["x_late", "x_early"])
def test_delay_one_symbol_pair(harness, delays):
    """Two polarizations one symbol apart without DGD, a lag that the lag
    check of dt_fsync corrects. Neither test may fire."""
    h_int = two_polarization_taps(*delays)
    bus = np.round(h_int / 1024.0)
    assert not parallel_flag(bus) and not delay_hit(bus)
    taps, singular = delay_run(harness, "delay_one_symbol_%d_%d" % delays, h_int, 89 + delays[0])
    assert singular.sum() == 0, "a one-symbol pair fired"
    spreads = [abs(np.subtract(*smoothed_centroids(t))) for t in taps[::16]]
    assert 1.7 < min(spreads) and max(spreads) < 2.3, "spread %.2f to %.2f" % (
        min(spreads), max(spreads))


def margin_taps(apart, scale):
    """Two-polarization taps whose smoothed centroids lie about the given
    count of taps apart about tap 7."""
    return two_polarization_taps(7 + apart / 2, 7 - apart / 2, scale)


def delay_margin(taps):
    """2 |nx' ey' - ny' ex'| - 5 ex' ey', positive when the rows are apart."""
    ex, nx, ey, ny = delay_sums(taps)
    return 2 * abs(nx * ey - ny * ex) - 5 * ex * ey


def closest(candidates, key):
    return min(candidates, key=key)


def test_delay_threshold_and_floor(harness):
    """Held taps (no valid words) at the edges of the rule: the smallest
    positive and the largest negative margin of the distance comparison
    found on a grid of distances near 2.5 taps, and the energies just at and
    just below the floor of 256. Each run must follow the rule."""
    grid = [margin_taps(2.5 + step / 2000.0, 1.0) for step in range(-40, 41)]
    buses = [np.round(h / 1024.0) for h in grid]
    above = closest([k for k in range(len(grid)) if delay_margin(buses[k]) > 0],
                    lambda k: delay_margin(buses[k]))
    below = closest([k for k in range(len(grid)) if delay_margin(buses[k]) <= 0],
                    lambda k: -delay_margin(buses[k]))
    scales = [margin_taps(4, 0.40 + step / 2000.0) for step in range(0, 200)]
    levels = [delay_sums(np.round(h / 1024.0)) for h in scales]
    at_floor = closest([k for k in range(len(scales)) if min(levels[k][0], levels[k][2]) >= 256],
                       lambda k: min(levels[k][0], levels[k][2]))
    under = closest([k for k in range(len(scales)) if min(levels[k][0], levels[k][2]) < 256],
                    lambda k: -min(levels[k][0], levels[k][2]))
    cases = [("above", grid[above], True), ("below", grid[below], False),
             ("floor", scales[at_floor], True), ("under", scales[under], False)]
    for name, h_int, fires in cases:
        bus = np.round(h_int / 1024.0)
        assert not parallel_flag(bus) and delay_hit(bus) == fires
        taps, singular = delay_run(harness, "delay_edge_%s" % name, h_int, 99, valid=0,
                                   count=120)
        assert all(np.array_equal(t, bus) for t in taps[:SING_VERDICT]), "the held taps moved"
        assert bool(singular.any()) == fires, "case %s" % name
        print("%s: margin %d, ex' %d, ey' %d, fired %s" % (
            name, delay_margin(bus), delay_sums(bus)[0], delay_sums(bus)[2], fires))


# ============================================================================
# Delay held after a singular reload
# ============================================================================
# Clocks from a training word to its delay on eqa_delay, and the reload
# hold, from the dt_eqa section (section 4.7.11)
DELAY_LAT = 37 + 17
CURV_LAT = 37 + 3
RELOAD_HOLD = 16384 // P


def reload_scenario(harness, flight=None):
    """Nearly parallel rows loaded at reset release and held in mode 0
    while a training starts the delay engine, then CMA fires the detector.
    Trainings are placed before the firing, inside the reload hold and
    after it, and with flight given one more that many rows before the
    firing. Returns the records, the firing clock, the training clocks
    and the row count."""
    rng = np.random.default_rng(73)
    hold_until = 120
    count = hold_until + RELOAD_HOLD + 260
    words_x, words_y = qpsk_channel(rng, count)
    rows = [(1, 0, 0 if k < hold_until else 1, 15, 0, 16384, words_x[k], words_y[k])
            for k in range(count)]
    base = np.round(rng.normal(0, 40000, (2, NTAP))) + 1j * np.round(rng.normal(0, 40000, (2, NTAP)))
    base[0, 8] += 1 << 20
    loaded = np.zeros((NFILT, NTAP), dtype=complex)
    loaded[0:2] = base
    loaded[2:4] = np.round(base * 0.8j)
    loaded[3, 5] += 1 << 18

    # The firing does not depend on the trainings, so a first run finds it
    # and the second places the trainings around its hold
    probe = run(harness, "reload_hold_probe", rows, load=(0, loaded))
    fired = [k - 1 for k, r in enumerate(probe) if int(r[7])]
    assert fired, "the loaded rows did not fire the detector"
    fire = fired[0]
    before = 10
    inside = [fire + 2, fire + 700, fire + 1400, fire + RELOAD_HOLD - 16]
    after = fire + RELOAD_HOLD + 60
    assert after + DELAY_LAT + 20 < count
    trains = [before] + inside + [after]
    name = "reload_hold"
    if flight is not None:
        trains = sorted(trains + [fire - flight])
        name = "reload_hold_flight"
    records = run(harness, name, rows, load=(0, loaded), trains=trains)
    singular = [k - 1 for k, r in enumerate(records) if int(r[7])]
    assert singular[:1] == [fire], "the trainings moved the firing"
    assert fire > before + DELAY_LAT, "the detector fired before the first delay"
    return records, fire, before, inside, after, count


def test_delay_held_after_singular_reload(harness):
    """Trainings during the reload hold after a singular firing must start
    nothing, so eqa_delay keeps the figure from before the reload (there
    are no moves), although the reloaded taps have a different delay. The
    first training after the hold must bring the delay of its own taps.
    Expected delays come from the integer engine reference of the
    specification."""
    from dtmodel import eqfloat

    records, fire, before, inside, after, count = reload_scenario(harness)
    taps = tap_rows(records)
    delay = np.array([signed(int(r[11], 16), 16) for r in records])

    held = eqfloat.engine_reference(taps[before])[0]
    inside_refs = [eqfloat.engine_reference(taps[k])[0] for k in inside]
    new = eqfloat.engine_reference(taps[after])[0]
    print("delay %d before the firing at clock %d, reloaded taps %s inside the hold, "
          "%d after it" % (held, fire, inside_refs, new))
    assert held != 0 and new != held, "the delays do not tell the cases apart"
    assert any(value != held for value in inside_refs), \
        "the reloaded taps have the held delay, so the hold cannot be seen"

    # One clock on either side of each stated arrival is left to
    # test_delay_arrival_after_training
    expected = np.zeros(count, dtype=int)
    expected[before + DELAY_LAT:] = held
    expected[after + DELAY_LAT:] = new
    checked = np.ones(count, dtype=bool)
    for clock in (before + DELAY_LAT, after + DELAY_LAT):
        checked[clock - 1:clock + 2] = False
    bad = np.flatnonzero((delay != expected) & checked)
    assert bad.size == 0, "eqa_delay differs at clocks %s: %s for %s" % (
        bad[:6], delay[bad[:6]], expected[bad[:6]])


def curvature_records(records):
    curv = np.array([signed(int(r[12], 16), 16) for r in records])
    valid = np.array([int(r[13]) for r in records])
    return curv, valid


def check_curvature(curv, valid, expected, expected_valid, arrivals):
    """One clock on either side of each stated arrival is left out, as for
    the delay above."""
    checked = np.ones(len(curv), dtype=bool)
    for clock in arrivals:
        checked[clock - 1:clock + 2] = False
    bad = np.flatnonzero(((curv != expected) | (valid != expected_valid)) & checked)
    assert bad.size == 0, "eqa_curv, valid differ at clocks %s: %s, %s for %s, %s" % (
        bad[:6], curv[bad[:6]], valid[bad[:6]], expected[bad[:6]], expected_valid[bad[:6]])


def test_curvature_filter_across_singular_reload(harness):
    """eqa_curv and eqa_curv_valid over the reload scenario. The first
    result loads the filter, a singular firing clears the filter and its
    valid bit in the next clock, the trainings inside the reload hold add
    nothing, and the first result after the hold loads the filter again.
    Expected values come from the model's engine curvature and filter."""
    from dtmodel import eqdet

    records, fire, before, inside, after, count = reload_scenario(harness)
    taps = tap_rows(records)
    curv, valid = curvature_records(records)

    bend_before = eqdet.curvature(taps[before])
    bend_after = eqdet.curvature(taps[after])
    state = eqdet.CurvatureFilter()
    first = state.take(bend_before)
    kept = state.take(bend_after)
    state.clear()
    second = state.take(bend_after)
    print("b %d before the firing at clock %d and %d after the hold, eqa_curv %d then %d "
          "(%d with the replaced taps' result kept)" % (bend_before, fire, bend_after, first,
                                                         second, kept))
    assert first != second and kept != second, "the results do not tell the filter steps apart"

    expected = np.zeros(count, dtype=int)
    expected_valid = np.zeros(count, dtype=int)
    expected[before + CURV_LAT:fire + 1] = first
    expected_valid[before + CURV_LAT:fire + 1] = 1
    expected[after + CURV_LAT:] = second
    expected_valid[after + CURV_LAT:] = 1
    check_curvature(curv, valid, expected, expected_valid,
                    (before + CURV_LAT, fire + 1, after + CURV_LAT))


def test_curvature_drops_run_across_singular_firing(harness):
    """A run that starts 10 rows before a singular firing and is ready
    after it measured the replaced taps, so it must not enter the filter
    that the firing restarted. eqa_curv_valid stays low from the firing to
    the first result after the reload hold, which loads the filter alone.
    Expected values come from the model's engine curvature and filter."""
    from dtmodel import eqdet

    flight = 10
    records, fire, before, inside, after, count = reload_scenario(harness, flight)
    taps = tap_rows(records)
    curv, valid = curvature_records(records)
    assert fire - flight + CURV_LAT > fire + 2, "the run is not in flight at the firing"

    state = eqdet.CurvatureFilter()
    first = state.take(eqdet.curvature(taps[before]))
    state.clear()
    second = state.take(eqdet.curvature(taps[after]))
    print("eqa_curv %d before the firing at clock %d, run from row %d dropped, %d after "
          "the hold" % (first, fire, fire - flight, second))

    expected = np.zeros(count, dtype=int)
    expected_valid = np.zeros(count, dtype=int)
    expected[before + CURV_LAT:fire + 1] = first
    expected_valid[before + CURV_LAT:fire + 1] = 1
    expected[after + CURV_LAT:] = second
    expected_valid[after + CURV_LAT:] = 1
    check_curvature(curv, valid, expected, expected_valid,
                    (before + CURV_LAT, fire + 1, after + CURV_LAT))


def test_delay_arrival_after_training(harness):
    """The delay of a training reaches D_now 37 clocks after the training
    word's clock and eqa_delay 17 clocks after that. One training on held
    taps, checked clock for clock against the integer engine reference."""
    from dtmodel import eqfloat

    rng = np.random.default_rng(74)
    count = 160
    words_x, words_y = qpsk_channel(rng, count)
    rows = [(1, 0, 0, 15, 0, 16384, words_x[k], words_y[k]) for k in range(count)]
    late = np.zeros((NFILT, NTAP), dtype=complex)
    late[0, 9] = late[3, 9] = 1 << 20
    late[1, 6] = 1 << 17
    train = 20
    records = run(harness, "delay_arrival", rows, load=(0, late), trains=[train])
    taps = tap_rows(records)
    delay = np.array([signed(int(r[11], 16), 16) for r in records])
    value = eqfloat.engine_reference(taps[train])[0]
    assert value != 0, "the loaded taps have no delay to see"
    expected = np.zeros(count, dtype=int)
    expected[train + DELAY_LAT:] = value
    changes = [k for k in range(1, count) if delay[k] != delay[k - 1]]
    print("eqa_delay %d for %d, changes at %s, %s clocks after the training" % (
        delay[-1], value, changes, [k - train for k in changes]))
    bad = np.flatnonzero(delay != expected)
    assert bad.size == 0, "eqa_delay differs at clocks %s: %s for %s" % (
        bad[:6], delay[bad[:6]], expected[bad[:6]])


# ---- Delay across a row move ------------------------------------------------------
def fractional_row(delay, peak):
    """Hann-windowed sinc row of 15 taps at delay samples from the centre
    tap, its largest part peak, as internal 22-bit taps."""
    index = np.arange(NTAP) - 7
    row = np.sinc(index - delay) * np.hanning(NTAP + 2)[1:-1]
    row = np.round(row / np.max(np.abs(row)) * peak)
    return row * 1024 + 0j


def test_delay_follows_row_move_past_one_symbol(harness):
    """A lagged Y row is moved onto an X row that sits 2.2 samples late with
    a quarter of the tap energy, so the pair ends 1.1 symbols from the
    centre tap, beyond the +-1 symbol that one engine result reads. The taps
    hold in mode 0, so no recentering follows. The expected delays are
    those that the rows were built with, 1.2 samples (the mean of 2.2 and
    0.2) before the move and 2.2 samples after it."""
    rng = np.random.default_rng(75)
    count = 260
    words_x, words_y = qpsk_channel(rng, count)
    rows = [(1, 0, 0, 15, 0, 16384, words_x[k], words_y[k]) for k in range(count)]
    share = 0.25
    loaded = np.zeros((NFILT, NTAP), dtype=complex)
    loaded[0] = fractional_row(2.2, round(1024 * np.sqrt(share / (1 - share))))
    loaded[3] = fractional_row(0.2, 1024)
    first, move, second = 20, 90, 150
    records = run(harness, "delay_row_move", rows, load=(0, loaded), trains=[first, second],
                  moves=[(move, 1, 0)])
    taps = tap_rows(records)
    delay = np.array([signed(int(r[11], 16), 16) for r in records])
    centroid = np.array([signed(int(r[5], 16), 16) for r in records])
    assert np.array_equal(taps[move + 1][3, 2:], taps[move][3, :-2]), "Y row not moved"

    before = round(1.2 * 512)
    after = round(2.2 * 512)
    print("eqa_delay %d after the first training (rows %d), %d after the move, %d after "
          "the second training (rows %d), centroid %d" % (
              delay[first + DELAY_LAT + 1], before, delay[move + 20],
              delay[second + DELAY_LAT + 1], after, centroid[second]))
    assert abs(delay[first + DELAY_LAT + 1] - before) <= 8
    assert abs(delay[second + DELAY_LAT + 1] - after) <= 8, \
        "eqa_delay %d after the move, the rows are at %d" % (delay[second + DELAY_LAT + 1], after)


# ---- Row move after ctl_eq_init ------------------------------------------------------
def test_row_move_dropped_after_init(harness):
    """A ctl_eq_init sets eqa_reload until the engine next starts on a
    training filtered with the spike, so a row move measured before the
    pulse is not applied to the spike. A start within the first four
    clocks after the pulse does not count. A move after a later start is
    applied. The expected taps follow the move rule of the dt_eqa section."""
    rng = np.random.default_rng(76)
    count = 400
    words_x, words_y = qpsk_channel(rng, count)
    init = 40
    rows = [(1, int(k == init), 0, 15, 0, 16384, words_x[k], words_y[k]) for k in range(count)]
    early = init + 2
    late = 200
    moves = [(20, 1, 1), (80, 1, 0), (150, 1, 0), (300, 1, 0)]
    records = run(harness, "row_move_init", rows, trains=[10, early, late], moves=moves)
    taps = tap_rows(records)
    spike = np.zeros((NFILT, NTAP), dtype=int)
    spike[0, 7] = spike[3, 7] = 1024
    moved = spike.copy()
    moved[3, 7], moved[3, 9] = 0, 1024

    # The training at 10 starts the engine after reset, so the move at 20 is
    # applied, and the pulse then loads the spike again
    assert taps[21][3, 5] == 1024, "the move after the first start was not applied"
    for clock in (81, 151, 299):
        assert np.array_equal(taps[clock], spike), "a row move reached the spike at %d" % clock
    assert np.array_equal(taps[301], moved), "the move after the late start was not applied"


# ---- Valid bit of the delay ---------------------------------------------------------
def delay_valid_expected(count, rises, falls):
    """eqa_delay_valid by clock from the clocks at which it rises and falls."""
    expected = np.zeros(count, dtype=int)
    events = sorted([(clock, 1) for clock in rises] + [(clock, 0) for clock in falls])
    for clock, value in events:
        expected[clock:] = value
    return expected


def test_delay_valid_after_singular_reload(harness):
    """eqa_delay_valid rises 54 clocks after the first training, falls 18
    clocks after the singular firing, stays low through the trainings of
    the reload hold and rises 54 clocks after the first training after it,
    as the valid bit of the dt_eqa section gives. The model's delay
    timeline must agree."""
    from dtmodel import eqdet

    records, fire, before, inside, after, count = reload_scenario(harness)
    valid = np.array([int(r[14]) for r in records])
    expected = delay_valid_expected(count, [before + DELAY_LAT, after + DELAY_LAT], [fire + 18])
    bad = np.flatnonzero(valid != expected)
    assert bad.size == 0, "eqa_delay_valid differs at clocks %s: %s for %s" % (
        bad[:6], valid[bad[:6]], expected[bad[:6]])
    timeline = eqdet.DelayTimeline(np.arange(count), tap_rows(records), starts=[before, after],
                                   moves=[], inits=[], first=0, replacements=[fire])
    model = np.array([timeline.valid(clock) for clock in range(count)])
    assert np.array_equal(model, expected), "the model's eqa_delay_valid differs"


def test_delay_valid_after_init_and_row_move(harness):
    """A ctl_eq_init aborts the first run, a start two clocks after it does
    not count, a later start does, a row move clears the bit, a start three
    clocks after the move does not count and a later one does. Expected
    clocks follow the valid bit of the dt_eqa section, and the model's
    delay timeline must agree."""
    from dtmodel import eqdet

    rng = np.random.default_rng(77)
    count = 330
    words_x, words_y = qpsk_channel(rng, count)
    init = 40
    rows = [(1, int(k == init), 0, 15, 0, 16384, words_x[k], words_y[k]) for k in range(count)]
    move = 150
    trains = [10, init + 2, 100, move + 3, 220]
    records = run(harness, "delay_valid_init_move", rows, trains=trains, moves=[(move, 1, 0)])
    taps = tap_rows(records)
    assert np.array_equal(taps[move + 1][3, 2:], taps[move][3, :-2]), "Y row not moved"
    valid = np.array([int(r[14]) for r in records])
    expected = delay_valid_expected(count, [100 + DELAY_LAT, 220 + DELAY_LAT], [move + 18])
    bad = np.flatnonzero(valid != expected)
    assert bad.size == 0, "eqa_delay_valid differs at clocks %s: %s for %s" % (
        bad[:6], valid[bad[:6]], expected[bad[:6]])
    timeline = eqdet.DelayTimeline(np.arange(count), taps, starts=trains, moves=[(move, 0)],
                                   inits=[init], first=0, replacements=[move])
    model = np.array([timeline.valid(clock) for clock in range(count)])
    assert np.array_equal(model, expected), "the model's eqa_delay_valid differs"


# ============================================================================
# Recentering
# ============================================================================
CTR_LIMIT = 384
CTR_SETTLE = 255
ACK_DELAY = 7


def test_recentering(harness):
    """Taps with their energy two samples late are loaded through the
    backdoor at reset release, and the harness acknowledges every request
    after ACK_DELAY clocks as dt_tr does with words on every clock. The input samples are
    not moved, so this checks the handshake, the move at the meeting clock
    and the settle time, not the data across the move. Requests must follow
    the centroid rule clock for clock, and every move must turn the taps on
    the bus exactly one position. Taps, requests and error power must match
    the model replayed from the same taps and acknowledges."""
    rng = np.random.default_rng(81)
    count = 900
    words_x, words_y = qpsk_channel(rng, count)
    rows = [(1, 0, 1, 15, 0, 16384, words_x[k], words_y[k]) for k in range(count)]
    late = np.zeros((NFILT, NTAP), dtype=complex)
    late[0, 9] = late[3, 9] = 1 << 20
    late[0, 8] = late[3, 8] = 1 << 17
    records = run(harness, "recenter", rows, load=(0, late), ack_delay=ACK_DELAY)
    out_valid, mimo_x, mimo_y, taps, centroid, power = decode(records)
    req = np.array([int(r[8]) for r in records])
    direction = np.array([int(r[9]) for r in records])

    expected = np.zeros(count, dtype=int)
    pending = False
    settle = 0
    ack = -1
    moves_at = []
    for k in range(count):
        applied = k == ack and pending
        decide = (not pending and not expected[k] and settle == 0
                  and abs(int(centroid[k])) > CTR_LIMIT and rows[k][2] in (1, 2, 3))
        if expected[k]:
            pending = True
            ack = k + ACK_DELAY
        if applied:
            pending = False
            settle = CTR_SETTLE
            # The move is of the rounded internal taps, which the ports do
            # not show, so the set itself is checked against the model below
            # and here only the vacated end
            after = taps[k + 1]
            edge = after[:, -1] if direction[k] else after[:, 0]
            assert not edge.any(), "the vacated tap at clock %d is not zero" % (k + 1)
            moves_at.append(k)
        elif settle:
            settle -= 1
        if decide and k + 1 < count:
            expected[k + 1] = 1
            assert direction[k + 1] == (1 if centroid[k] > 0 else 0)
    bad = np.flatnonzero(req != expected)
    assert bad.size == 0, "eqa_shift_req differs at clocks %s" % bad[:8]
    moves = int(expected.sum())
    print("recentering moves: %d, final centroid %d" % (moves, centroid[-1]))
    assert moves == 2, "expected two moves from two samples late"
    assert abs(int(centroid[-1])) <= CTR_LIMIT

    # The model replayed from the same loaded taps and acknowledges
    model = eqa_model.Eqa(P)
    model.h_int = late.copy()
    out_cycles = np.flatnonzero(out_valid)
    acks = [k + ACK_DELAY for k in np.flatnonzero(req)]
    timeline, power_changes = model.run(
        words_x[:len(out_cycles)], words_y[:len(out_cycles)],
        np.array([mimo_x[c] for c in out_cycles]), np.array([mimo_y[c] for c in out_cycles]),
        out_cycles, config_from_rows(rows), end=count, acks=acks)
    assert [k for k, _ in model.requests] == list(np.flatnonzero(req))
    assert [d for _, d in model.requests] == [int(direction[k]) for k in np.flatnonzero(req)]
    assert len(moves_at) == moves
    expected_taps = taps_by_clock(timeline, count)
    bad = [k for k in range(count) if not np.array_equal(taps[k], expected_taps[k])]
    assert not bad, "eqa_taps differ from the model at clocks %s" % bad[:8]
    assert np.array_equal(power, power_series(power_changes, count))


def test_init_meets_acknowledge(harness):
    """ctl_eq_init in the clock of dt_tr's acknowledge: the init wins, the
    spike is on the bus in the next clock without a move, the request is no
    longer pending, and the taps, requests and error power then follow the
    model replayed with the same pulse and acknowledge."""
    rng = np.random.default_rng(83)
    count = 700
    words_x, words_y = qpsk_channel(rng, count)
    late = np.zeros((NFILT, NTAP), dtype=complex)
    late[0, 9] = late[3, 9] = 1 << 20
    late[0, 8] = late[3, 8] = 1 << 17

    # The request clock does not depend on what follows it, so a first run
    # finds it and the second places the init on the acknowledge
    rows = [(1, 0, 1, 15, 0, 16384, words_x[k], words_y[k]) for k in range(count)]
    probe = run(harness, "init_ack_probe", rows, load=(0, late), ack_delay=ACK_DELAY)
    first = [k for k, r in enumerate(probe) if int(r[8])][0]
    ack = first + ACK_DELAY
    rows = [(1, 1 if k == ack else 0, 1, 15, 0, 16384, words_x[k], words_y[k])
            for k in range(count)]
    records = run(harness, "init_ack", rows, load=(0, late), ack_delay=ACK_DELAY)
    out_valid, mimo_x, mimo_y, taps, centroid, power = decode(records)
    req = np.array([int(r[8]) for r in records])
    assert req[first] == 1 and req[:first].sum() == 0

    spike = eqa_model.bus_from_internal(eqa_model.spike_taps())
    assert np.array_equal(taps[ack + 1], spike), "the init did not win over the move"

    model = eqa_model.Eqa(P)
    model.h_int = late.copy()
    out_cycles = np.flatnonzero(out_valid)
    acks = [k + ACK_DELAY for k in np.flatnonzero(req)]
    timeline, power_changes = model.run(
        words_x[:len(out_cycles)], words_y[:len(out_cycles)],
        np.array([mimo_x[c] for c in out_cycles]), np.array([mimo_y[c] for c in out_cycles]),
        out_cycles, config_from_rows(rows), init_cycles=[ack], end=count, acks=acks)
    assert [k for k, _ in model.requests] == list(np.flatnonzero(req))
    expected_taps = taps_by_clock(timeline, count)
    bad = [k for k in range(count) if not np.array_equal(taps[k], expected_taps[k])]
    assert not bad, "eqa_taps differ from the model at clocks %s" % bad[:8]
    assert np.array_equal(power, power_series(power_changes, count))


def test_init_pulses_back_to_back(harness):
    """ctl_eq_init in two successive clocks, as when an EQ_CFG.INIT write
    and the first clock of FLUSH fall next to each other. Each pulse loads
    the spike, so the spike is on the bus after either, and the taps and
    error power then follow the model replayed with both pulses."""
    rng = np.random.default_rng(84)
    count = 500
    words_x, words_y = qpsk_channel(rng, count)
    pulses = (240, 241)
    rows = [(1, 1 if k in pulses else 0, 1, 9, 0, 16384, words_x[k], words_y[k])
            for k in range(count)]
    late = np.zeros((NFILT, NTAP), dtype=complex)
    late[0, 9] = late[3, 9] = 1 << 20
    late[0, 8] = late[3, 8] = 1 << 17
    records = run(harness, "init_twice", rows, load=(0, late))
    out_valid, mimo_x, mimo_y, taps, centroid, power = decode(records)

    spike = eqa_model.bus_from_internal(eqa_model.spike_taps())
    assert not np.array_equal(taps[pulses[0]], spike), "the taps were a spike already"
    for k in (pulses[0] + 1, pulses[1] + 1):
        assert np.array_equal(taps[k], spike), "no spike on the bus at clock %d" % k

    model = eqa_model.Eqa(P)
    model.h_int = late.copy()
    out_cycles = np.flatnonzero(out_valid)
    timeline, power_changes = model.run(
        words_x[:len(out_cycles)], words_y[:len(out_cycles)],
        np.array([mimo_x[c] for c in out_cycles]), np.array([mimo_y[c] for c in out_cycles]),
        out_cycles, config_from_rows(rows), init_cycles=list(pulses), end=count)
    expected_taps = [None] * count
    for start, value in timeline:
        for k in range(start, count):
            expected_taps[k] = value
    bad = [k for k in range(count) if not np.array_equal(taps[k], expected_taps[k])]
    assert not bad, "eqa_taps differ from the model at clocks %s" % bad[:8]
    assert np.array_equal(power, power_series(power_changes, count))
    updates = sum(1 for k in range(pulses[1] + 2, count) if not np.array_equal(taps[k], taps[k - 1]))
    assert updates > 10, "too few updates after the pulses to be a test (%d)" % updates


# ============================================================================
# Wider build
# ============================================================================
@pytest.mark.parametrize("width", [4, pytest.param(16, marks=pytest.mark.sweep),
                                   pytest.param(64, marks=pytest.mark.sweep)])
def test_cma_model_width(width):
    """A short CMA run against the model and the filter reference at P = 4,
    where the 13-sample history spans two words, and at P = 16 and 64, where
    the block sum has more groups. The P = 16 and 64 builds take several
    minutes, so those cases run with the release sweep."""
    harness = build(width)
    rng = np.random.default_rng(91)
    count = 300
    words_x, words_y = qpsk_channel(rng, count, width)
    rows = [(1, 0, 1, 8, 1 if k >= 150 else 0, 16384, words_x[k], words_y[k])
            for k in range(count)]
    records = run(harness, "cma_p%d" % width, rows)
    out_valid, mimo_x, mimo_y, taps, centroid, power = decode(records, width)
    out_cycles = np.flatnonzero(out_valid)
    met = [taps[c + 1] for c in range(len(out_cycles))]
    expected = filter_reference(words_x[:len(out_cycles)], words_y[:len(out_cycles)], met)
    for index, cycle in enumerate(out_cycles):
        assert np.array_equal(mimo_x[cycle], expected[index][0]), "X word %d" % index
        assert np.array_equal(mimo_y[cycle], expected[index][1]), "Y word %d" % index
    timeline, power_changes = eqa_model.Eqa(width).run(
        words_x[:len(out_cycles)], words_y[:len(out_cycles)],
        np.array([mimo_x[c] for c in out_cycles]), np.array([mimo_y[c] for c in out_cycles]),
        out_cycles, config_from_rows(rows))
    expected_taps = taps_by_clock(timeline, count)
    bad = [k for k in range(count) if not np.array_equal(taps[k], expected_taps[k])]
    assert not bad, "eqa_taps differ at clocks %s" % bad[:8]
    assert np.array_equal(power, power_series(power_changes, count))
    updates = sum(1 for k in range(1, count) if not np.array_equal(taps[k], taps[k - 1]))
    assert updates > 50
