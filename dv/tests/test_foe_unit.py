# ============================================================================
# test_foe_unit.py : dt_foe coarse loading and lagged trainings
# ============================================================================
import os
import shutil
import subprocess
import sys
from pathlib import Path

import numpy as np
import pytest

REPO = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPO / "dv" / "model"))
from dtmodel import foe  # noqa: E402
from dtmodel.frame import Frame  # noqa: E402
from dtmodel.pack import pack_cpx  # noqa: E402

# The runs of this file share the harness builds, so one worker runs them all
pytestmark = pytest.mark.xdist_group("foe_unit")

BUILD = REPO / "build" / "foe_unit"
UNIT = REPO / "dv" / "unit" / "foe"
RTL = ["dt_foe.v", "dt_foe_coarse.v", "dt_foe_fine.v", "dt_foe_lanes.v", "dt_foe_sincos_rom.v"]
CHECKER = REPO / "dv" / "checkers" / "dt_foe_chk.sv"
INCLUDES = [REPO / "rtl" / "include" / name for name in ("dt_params.vh", "dt_fsync.vh")]
P             = 4
FRAME_LEN     = 256
TRAIN_LEN     = 16
PILOT_GAP     = 8
RUN_TIMEOUT   = 120
BUILD_TIMEOUT = 1200

# ---- Stream layout --------------------------------------------------------------
DEPTH       = -(-(TRAIN_LEN - 1) // P)
FRAME_WORDS = FRAME_LEN // P
INDEX_BITS  = (FRAME_WORDS - 1).bit_length()
LANE_BITS   = (P - 1).bit_length()
ENABLE_AT   = 10
FIRST_WORD  = 20
DONE_DELAY  = 27
LAG_DELAY   = 4 + LANE_BITS
LOCK_TOL    = 1 << 16
OFFSET      = 0.010
WILD_OFFSET = -0.080


def signed24(value):
    value &= (1 << 24) - 1
    return value - (1 << 24) if value >= 1 << 23 else value


# ==========================================================================
# Build and run
# ==========================================================================
def build(rtl_dir, name):
    build_dir = BUILD / name
    exe = build_dir / "tb"
    inputs = [UNIT / "tb_foe.sv", CHECKER] + [rtl_dir / f for f in RTL] + INCLUDES
    if exe.exists() and exe.stat().st_mtime > max(path.stat().st_mtime for path in inputs):
        return exe
    if shutil.which("verilator") is None:
        pytest.fail("verilator is not on PATH")
    build_dir.mkdir(parents=True, exist_ok=True)
    jobs = os.environ.get("DT_TB_BUILD_JOBS", "2")
    cmd = ["verilator", "--binary", "--timing", "--assert", "-j", jobs, "-Wno-fatal",
           "-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0", "--x-initial", "unique",
           "-I%s" % (REPO / "rtl" / "include"), "--top-module", "tb_foe", "-Mdir",
           str(build_dir), "-o", "tb"]
    cmd += [str(path) for path in [UNIT / "tb_foe.sv"] + [rtl_dir / f for f in RTL] + [CHECKER]]
    result = subprocess.run(cmd, capture_output=True, text=True, timeout=BUILD_TIMEOUT)
    assert result.returncode == 0, result.stderr[-4000:]
    return exe


def run(exe, lines, tmp_path, name, errors=1):
    stim = tmp_path / ("%s.in" % name)
    resp = tmp_path / ("%s.out" % name)
    stim.write_text("\n".join(lines) + "\n")
    result = subprocess.run([str(exe), "+in=%s" % stim, "+out=%s" % resp,
                             "+verilator+rand+reset+2", "+verilator+seed+1",
                             "+verilator+error+limit+%d" % errors],
                            capture_output=True, text=True, timeout=RUN_TIMEOUT)
    log = result.stdout + result.stderr
    rows = []
    if resp.exists():
        for text in resp.read_text().splitlines():
            fields = text.split()
            assert len(fields) == 4, "unparsed output line: %r" % text
            rows.append(dict(cycle=int(fields[0]), done=int(fields[1], 16),
                             lock=int(fields[2], 16), freq=signed24(int(fields[3], 16))))
    return result.returncode, log, rows


# ==========================================================================
# Stimulus
# ==========================================================================
# Each frame carries one training. The mode gives fsync_lagged for it:
# clear 0, lagged 1 from its search check on, load_only 1 only in the clock
# before foe_coarse_done would rise, and all_but_load 1 except in that clock.
# Lagged trainings are sent at a far offset, so that an estimate taken from
# them would move C and clear foe_lock.
MODES = ["lagged", "clear", "clear", "lagged", "clear", "load_only", "clear", "all_but_load",
         "lagged", "lagged", "clear", "clear", "lagged", "clear"]
PLL_FROM = 11


def stimulus(seed=3):
    rng = np.random.default_rng(seed)
    frame = Frame(FRAME_LEN, TRAIN_LEN, PILOT_GAP)
    clocks = FIRST_WORD + FRAME_WORDS * len(MODES) + 2 * DONE_DELAY
    valid = np.zeros(clocks, dtype=np.int64)
    tags = np.zeros(clocks, dtype=np.int64)
    words = [np.zeros((clocks, P), dtype=complex) for _ in range(2)]
    lagged = np.zeros(clocks, dtype=np.int64)
    enable = (np.arange(clocks) >= ENABLE_AT).astype(np.int64)
    pll = np.zeros(clocks, dtype=np.int64)
    trainings = []
    for index, mode in enumerate(MODES):
        first = FIRST_WORD + index * FRAME_WORDS
        lane = int(rng.integers(0, P))
        offset = WILD_OFFSET if mode in ("lagged", "load_only") else \
            OFFSET + rng.uniform(-0.001, 0.001)
        position = np.arange(FRAME_LEN) + first * P
        turn = np.exp(2j * np.pi * offset * position)
        for pol in range(2):
            symbols = (rng.choice([-1, 1], FRAME_LEN) + 1j * rng.choice([-1, 1], FRAME_LEN))
            symbols[lane:lane + TRAIN_LEN] = frame.training[pol]
            noisy = 90 * symbols * turn + rng.normal(0, 3, FRAME_LEN) + \
                1j * rng.normal(0, 3, FRAME_LEN)
            flat = np.clip(np.round(noisy.real), -512, 511) + \
                1j * np.clip(np.round(noisy.imag), -512, 511)
            words[pol][first:first + FRAME_WORDS] = flat.reshape(FRAME_WORDS, P)
        valid[first:first + FRAME_WORDS] = 1
        tags[first:first + FRAME_WORDS] = (1 << (INDEX_BITS + LANE_BITS)) | \
            (lane << INDEX_BITS) | np.arange(FRAME_WORDS)
        last = first + DEPTH
        load = last + DONE_DELAY - 1
        lagged[:] = np.where(np.arange(clocks) >= last + LAG_DELAY,
                             1 if mode in ("lagged", "all_but_load") else 0, lagged)
        if mode == "load_only":
            lagged[load] = 1
        if mode == "all_but_load":
            lagged[load] = 0
        if index >= PLL_FROM:
            pll[first:] = 1
        trainings.append(dict(mode=mode, rows=list(range(first, last + 1)), lane=lane,
                              load=load))

    lines = []
    for clock in range(clocks):
        x = pack_cpx(words[0][clock:clock + 1].real, words[0][clock:clock + 1].imag, 10)[0]
        y = pack_cpx(words[1][clock:clock + 1].real, words[1][clock:clock + 1].imag, 10)[0]
        lines.append("%x %x %x %x %x %s %s" % (valid[clock], lagged[clock], enable[clock],
                                                 pll[clock], tags[clock], x, y))
    return lines, words, lagged, pll, trainings


def expected(words, lagged, pll, trainings, clocks):
    """foe_coarse_done clocks and the C and foe_lock of every clock, from the
    estimates of the model and the loading rules of the Design
    Specification, sections 4.9.4 and 4.9.6."""
    model = foe.Foe(P, FRAME_LEN, TRAIN_LEN, PILOT_GAP)
    coarse = np.zeros(clocks, dtype=np.int64)
    lock = np.zeros(clocks, dtype=np.int64)
    done = []
    word = 0
    previous = None
    for training in trainings:
        rows = training["rows"]
        estimate = foe.coarse_angle(*model.differential_sum(words[0][rows], words[1][rows],
                                                            training["lane"]))
        training["estimate"] = estimate
        if lagged[training["load"]]:
            continue
        if previous is None:
            word, locked = estimate, 0
        else:
            if not pll[training["load"] - 1]:
                word = signed24(word + (signed24(estimate - word) >> 2))
            locked = int(abs(signed24(estimate - previous)) <= LOCK_TOL)
        previous = estimate
        at = training["load"] + 1
        done.append(at)
        coarse[at:] = word
        lock[at:] = locked
    return done, coarse, lock


# ==========================================================================
# Tests
# ==========================================================================
def test_lagged_estimates_discarded(tmp_path):
    """Estimates with fsync_lagged high in the clock before foe_coarse_done
    would rise leave C, the estimate history and foe_lock as they were, and
    every other estimate loads as before. The bound checker runs alongside."""
    exe = build(REPO / "rtl" / "units", "design")
    lines, words, lagged, pll, trainings = stimulus()
    code, log, rows = run(exe, lines, tmp_path, "lagged")
    assert code == 0, log[-4000:]
    assert "%Error" not in log and "Assertion failed" not in log, log[-4000:]
    assert len(rows) == len(lines), "harness stopped after %d of %d clocks" % (len(rows),
                                                                            len(lines))
    want_done, want_coarse, want_lock = expected(words, lagged, pll, trainings, len(lines))

    # The stream must hold every case the rule separates
    loaded = {t["mode"] for t in trainings if not lagged[t["load"]]}
    dropped = {t["mode"] for t in trainings if lagged[t["load"]]}
    assert loaded == {"clear", "all_but_load"} and dropped == {"lagged", "load_only"}
    wild = [t["estimate"] for t in trainings if t["mode"] in ("lagged", "load_only")]
    calm = [t["estimate"] for t in trainings if t["mode"] == "clear"]
    assert min(abs(signed24(a - b)) for a in wild for b in calm) > 4 * LOCK_TOL
    assert sum(want_lock) > 0

    got_done = [row["cycle"] for row in rows if row["done"]]
    assert got_done == want_done
    for row in rows:
        clock = row["cycle"]
        assert row["freq"] == want_coarse[clock], "foe_nco_freq at clock %d" % clock
        assert row["lock"] == want_lock[clock], "foe_lock at clock %d" % clock


def test_checker_catches_ungated_load(tmp_path):
    """A copy of dt_foe that loads every estimate, a deliberate test bug, makes
    the lagged-training assertion of the bound checker fail."""
    copy = tmp_path / "rtl"
    copy.mkdir()
    for name in RTL:
        shutil.copy(REPO / "rtl" / "units" / name, copy / name)
    source = (copy / "dt_foe.v").read_text()
    gate = "wire                 load = done_next & ~fsync_lagged;"
    assert source.count(gate) == 1, "the load gate of dt_foe.v was not found"
    (copy / "dt_foe.v").write_text(source.replace(
        gate, "wire                 load = done_next | (fsync_lagged & 1'b0);"))
    exe = build(copy, "ungated")
    lines = stimulus()[0]
    code, log, _ = run(exe, lines, tmp_path, "ungated", errors=100)
    assert "a_lagged_dropped" in log, log[-4000:]
