# ============================================================================
# test_tr_unit.py : dt_tr unit tests against the model
# ============================================================================
import os
import sys
from pathlib import Path

import numpy as np
import pytest

REPO = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPO / "dv" / "model"))

from dtmodel import tr as tr_model  # noqa: E402
from dtmodel.pack import pack_cpx, unpack_cpx, unpack_real  # noqa: E402
import unitrun  # noqa: E402

# The harness builds of this file share folders, so one worker runs them all
pytestmark = pytest.mark.xdist_group("tr_unit")

BUILD = Path(os.environ.get("DT_TR_BUILD", REPO / "build" / "tr_unit"))
UNIT = REPO / "dv" / "unit" / "tr"
RTL = sorted((REPO / "rtl" / "units").glob("dt_tr*.v")) + [REPO / "rtl" / "units" / "dt_cde_tree.v"]
CHECKERS = [REPO / "dv" / "checkers" / "dt_tr_chk.sv", REPO / "dv" / "checkers" / "dt_tr_sat_chk.sv"]
INCLUDES = [REPO / "rtl" / "include" / name
            for name in ("dt_params.vh", "dt_cdc.vh", "dt_tr.vh")]

P = 4
NEDGE = (3 * P) // 4
SMP_W = 10
BIN_W = 16
SYNTH_W = 24
TPHASE_W = 16
LAT_TR = 6
BUILD_TIMEOUT = 1800
RUN_TIMEOUT = 600

# TR_CFG and TR_RAIL reset values
KP_RESET = 4
KI_RESET = 8
LAT_RESET = 16
RAIL_RESET = tr_model.RAIL_RESET

# Bin level of the tone, which puts |K| near 2^14 and |d| near 2^20
BIN_LEVEL = 2000
SAMPLE_LEVEL = 300
HALF_SYMBOL = 1 << 17
RHO_MAX = 1024
WORD_MAX = (1 << (SYNTH_W - 1)) - 1


# ==========================================================================
# Build and run
# ==========================================================================
def build():
    return unitrun.build(BUILD / ("tb_tr_p%d" % P), "tb_tr", [UNIT / "tb_tr.sv"] + RTL + CHECKERS,
                         INCLUDES, ["-GP=%d" % P], timeout=BUILD_TIMEOUT)


# ==========================================================================
# Stimulus
# ==========================================================================
class Stimulus:
    """Per-clock inputs of dt_tr. The band-edge blocks carry one tone per
    polarization on separate bins, so the tone matrix is diagonal and the
    determinant's angle sets the measured phase (2^-18 symbol). A dark block
    has every bin at 0, so its determinant is 0 and the block is weak."""

    def __init__(self, clocks, seed):
        rng = np.random.default_rng(seed)
        self.clocks = clocks
        shape = (clocks, 2 * P)
        self.x = (rng.integers(-SAMPLE_LEVEL, SAMPLE_LEVEL + 1, shape)
                  + 1j * rng.integers(-SAMPLE_LEVEL, SAMPLE_LEVEL + 1, shape))
        self.y = (rng.integers(-SAMPLE_LEVEL, SAMPLE_LEVEL + 1, shape)
                  + 1j * rng.integers(-SAMPLE_LEVEL, SAMPLE_LEVEL + 1, shape))
        self.valid = np.ones(clocks, dtype=bool)
        self.edge_valid = np.ones(clocks, dtype=bool)
        self.phase = np.zeros(clocks)
        self.dark = np.zeros(clocks, dtype=bool)
        self.base = np.zeros(clocks, dtype=np.int64)
        self.loop_en = np.zeros(clocks, dtype=np.int64)
        self.kp = np.full(clocks, KP_RESET, dtype=np.int64)
        self.ki = np.full(clocks, KI_RESET, dtype=np.int64)
        self.lat = np.full(clocks, LAT_RESET, dtype=np.int64)
        self.rail = np.full(clocks, RAIL_RESET, dtype=np.int64)
        self.req = np.zeros(clocks, dtype=bool)
        self.dir = np.zeros(clocks, dtype=np.int64)

    def request(self, clock, direction):
        self.req[clock] = True
        self.dir[clock] = direction

    def edges(self):
        """(clocks, 2 pols, 2 edges, NEDGE) bins, upper edge first."""
        bins = np.zeros((self.clocks, 2, 2, NEDGE), dtype=complex)
        angle = -2 * np.pi * self.phase / HALF_SYMBOL
        upper = np.round(BIN_LEVEL * np.cos(angle)) + 1j * np.round(BIN_LEVEL * np.sin(angle))
        lit = ~self.dark
        bins[lit, 0, 0, 0] = upper[lit]
        bins[lit, 0, 1, 0] = BIN_LEVEL
        bins[lit, 1, 0, 1] = BIN_LEVEL
        bins[lit, 1, 1, 1] = BIN_LEVEL
        return bins

    def lines(self):
        x = pack_cpx(self.x.real, self.x.imag, SMP_W)
        y = pack_cpx(self.y.real, self.y.imag, SMP_W)
        bins = self.edges().reshape(self.clocks, -1)
        edge = pack_cpx(bins.real, bins.imag, BIN_W)
        base = self.base & ((1 << SYNTH_W) - 1)
        return ["%x %s %s %x %s %x %x %x %x %x %x %x %x" % (
            int(self.valid[c]), x[c], y[c], int(self.edge_valid[c]), edge[c], int(base[c]),
            int(self.loop_en[c]), int(self.kp[c]), int(self.ki[c]), int(self.lat[c]),
            int(self.rail[c]), int(self.req[c]), int(self.dir[c]))
            for c in range(self.clocks)]

    def config(self, name, clock):
        values = {"ctl_tr_loop_en": self.loop_en, "ctl_synth_base": self.base & ((1 << SYNTH_W) - 1),
                  "ctl_tr_kp": self.kp, "ctl_tr_ki": self.ki, "ctl_tr_synth_lat": self.lat,
                  "ctl_tr_rail": self.rail}[name]
        return int(values[clock])


# ==========================================================================
# Model and comparison
# ==========================================================================
class Expected:
    def __init__(self, stim):
        self.model = tr_model.Tr(P)
        self.words = np.nonzero(stim.valid)[0]
        blocks = np.nonzero(stim.edge_valid)[0]
        shifts = [(int(c), int(stim.dir[c])) for c in np.nonzero(stim.req)[0]]
        self.x, self.y, self.rho, self.ack = self.model.run(
            stim.x[self.words], stim.y[self.words], self.words, stim.edges()[blocks], blocks,
            shifts, stim.config, stim.clocks - 1, 0)
        self.walk = self.model.walk


def simulate(stim, tmp_path, name, seed=1):
    exe = build()
    rows = unitrun.run(exe, stim.lines(), tmp_path, name, seed, RUN_TIMEOUT)
    columns = list(zip(*rows))
    return {
        "cycle": np.array([int(v) for v in columns[0]]),
        "valid": np.array([int(v, 16) for v in columns[1]], dtype=bool),
        "x": columns[2],
        "y": columns[3],
        "phase": unpack_real(columns[4], TPHASE_W, 1)[:, 0],
        "ack": np.array([int(v, 16) for v in columns[5]], dtype=bool),
        "dir": np.array([int(v, 16) for v in columns[6]]),
        "seam_x": columns[7],
        "seam_y": columns[8],
        "lock": np.array([int(v, 16) for v in columns[9]]),
        "synth": unpack_real(columns[10], SYNTH_W, 1)[:, 0],
    }


def mismatches(stim, got, want):
    """Every output against the model, as a list of readable differences."""
    found = []
    assert list(got["cycle"]) == list(range(stim.clocks)), "harness cycles out of order"
    out = want.words + LAT_TR
    inside = out < stim.clocks
    words, out = want.words[inside], out[inside]
    expected_valid = np.zeros(stim.clocks, dtype=bool)
    expected_valid[out] = True
    for clock in np.nonzero(expected_valid != got["valid"])[0][:5]:
        found.append("clock %d tr_valid %d, model %d" % (clock, got["valid"][clock],
                                                         expected_valid[clock]))

    got_x = np.array(unpack_cpx([got["x"][c] for c in out], SMP_W, 2 * P))
    got_y = np.array(unpack_cpx([got["y"][c] for c in out], SMP_W, 2 * P))
    for index, clock in enumerate(out):
        if got["phase"][clock] != want.rho[index]:
            found.append("clock %d tr_phase %d, model %d" % (clock, got["phase"][clock],
                                                             want.rho[index]))
        for name, parts, model in (("tr_x", got_x, want.x), ("tr_y", got_y, want.y)):
            value = parts[0][index] + 1j * parts[1][index]
            if not np.array_equal(value, model[index]):
                found.append("clock %d %s differs from the model" % (clock, name))
        if got["ack"][clock] != want.ack[index]:
            found.append("clock %d tr_shift_ack %d, model %d" % (clock, got["ack"][clock],
                                                                 want.ack[index]))
        if want.ack[index]:
            if got["dir"][clock] != want.model.direction[index]:
                found.append("clock %d tr_shift_dir %d, model %d" % (
                    clock, got["dir"][clock], want.model.direction[index]))
            for name, model in (("seam_x", want.model.seam_x), ("seam_y", want.model.seam_y)):
                real, imag = unpack_cpx([got[name][clock]], SMP_W, 1)
                if real[0, 0] + 1j * imag[0, 0] != model[index]:
                    found.append("clock %d tr_%s %s, model %s" % (
                        clock, name, real[0, 0] + 1j * imag[0, 0], model[index]))
        if len(found) > 20:
            break

    lock = want.walk.lock[:stim.clocks]
    for clock in np.nonzero(lock != got["lock"])[0][:5]:
        found.append("clock %d tr_lock %d, model %d" % (clock, got["lock"][clock], lock[clock]))
    synth = want.walk.synth[:stim.clocks]
    synth = np.where(synth >= 1 << (SYNTH_W - 1), synth - (1 << SYNTH_W), synth)
    for clock in np.nonzero(synth != got["synth"])[0][:5]:
        found.append("clock %d synth_freq %d, model %d" % (clock, got["synth"][clock],
                                                           synth[clock]))
    return found


def check_against_model(stim, tmp_path, name, seed=1):
    want = Expected(stim)
    got = simulate(stim, tmp_path, name, seed)
    found = mismatches(stim, got, want)
    assert not found, "dt_tr differs from the model:\n" + "\n".join(found[:20])
    return want, got


def flat_runs(values, first, last):
    """Lengths of the runs of equal values within [first, last)."""
    segment = values[first:last]
    edges = np.nonzero(np.diff(segment))[0]
    bounds = np.concatenate([[-1], edges, [segment.size - 1]])
    return np.diff(bounds)


# ==========================================================================
# Tests
# ==========================================================================
def test_weak_blocks_hold_integrator(tmp_path):
    """Dark blocks are weak. A weak block leaves the integrator and sends no
    proportional part, a window with 16 weak blocks holds the integrator
    through the next window, a window with 48 drops the lock, and a clock
    without a block makes no loop update."""
    stim = Stimulus(1500, seed=11)
    stim.loop_en[:] = 1
    stim.phase[:] = 4000
    stim.edge_valid[300:310] = False
    stim.dark[600:630] = True
    stim.dark[900:980] = True
    want, got = check_against_model(stim, tmp_path, "weak")

    walk = want.walk
    assert walk.lock[:600].max() == 1, "no lock before the first dark stretch"
    assert walk.lock[1000:1100].min() == 0, "lock not lost over 80 dark blocks"
    assert walk.lock[1400:1500].max() == 1, "no relock after the dark"

    # The integrator holds through the weak blocks, and again through the
    # whole window after the one that held them
    delay = want.model.update_delay
    runs = flat_runs(walk.integrator, 600 + delay, 760 + delay)
    assert runs.max() >= 64 and np.sum(runs >= 30) >= 2, "integrator held for %s" % runs[runs > 2]

    # The word carries the integrator alone through the dark stretch
    clocks = np.arange(600 + delay + 4, 630 + delay)
    prop = got["synth"][clocks] - (walk.integrator[clocks - 1] >> 16)
    assert np.all(prop == 0), "proportional part sent during weak blocks"


def test_integrator_rails_and_word_clamp(tmp_path):
    """The integrator stops at the lower rail, then at the upper rail. With
    the reset rail, the fastest integral gain and a slow proportional gain
    it reaches the top of the word, so the loop word clamps, and with the
    fastest proportional gain and a base word near the top the proportional
    part and synth_freq clamp as well."""
    rail = 50000
    stim = Stimulus(2800, seed=12)
    stim.loop_en[:] = 1
    stim.base[:1400] = 1 << 20
    stim.base[2100:] = WORD_MAX - (1 << 12)
    stim.rail[:1400] = rail
    stim.phase[:700] = 20000
    stim.phase[700:] = -20000
    stim.kp[1400:2100] = 15
    stim.ki[1400:2100] = 0
    stim.kp[2100:] = 0
    stim.loop_en[1395:1400] = 0
    want, got = check_against_model(stim, tmp_path, "rails")

    integrator = want.walk.integrator
    assert integrator[:700].min() == -rail << 16, "lower rail not reached"
    assert integrator[700:1395].max() == rail << 16, "upper rail not reached"
    assert integrator[1400:2100].max() == RAIL_RESET << 16, "reset rail not reached"
    assert got["synth"][1400:2100].max() == WORD_MAX, "loop word never at the top of its range"
    assert got["synth"][2100:].max() == WORD_MAX, "synth_freq never at the top of its range"


def test_centre_follows_target_and_holds_request(tmp_path):
    """A move is taken at once, a second one the same way waits until the
    centre is within 768 of the new target, and the centre steps toward the
    target once per 64 loop updates, up and then down."""
    stim = Stimulus(19600, seed=13)
    stim.loop_en[:] = 1
    stim.request(200, 1)
    stim.request(300, 1)
    stim.request(17200, 0)
    stim.request(17300, 0)
    stim.request(17400, 0)
    want, got = check_against_model(stim, tmp_path, "centre")

    walk = want.walk
    taken = [clock for clock, _ in walk.taken]
    assert len(taken) == 5, "requests taken at %s" % taken
    assert taken[0] == 200, "first move taken at %d" % taken[0]
    assert taken[1] > 300 + 250 * 64, "second move taken at %d" % taken[1]
    assert walk.centre[taken[1]] == 256, "centre %d at the second move" % walk.centre[taken[1]]
    assert taken[4] > 17400, "last move back taken at once"
    assert walk.centre[-1] < walk.centre.max() - 10, "centre did not turn back"
    assert got["ack"].sum() == 5
    assert np.any(want.rho <= -RHO_MAX // 2 - 1), "no word two samples early"


def test_residual_beyond_interpolator_range(tmp_path):
    """With the target a sample away and the phase stepping past half a
    symbol, the residual leaves the range of ±1024, the word is clamped and
    tr_lock falls at once, also on clocks without a phase update."""
    stim = Stimulus(3800, seed=14)
    stim.edge_valid[1::2] = False
    for clock, phase in ((0, -60000), (600, -120000), (1300, -180000), (1800, 10000),
                         (2300, 65000), (2800, 120000), (3300, 180000)):
        stim.phase[clock:] = phase
    stim.request(400, 1)
    stim.request(1700, 0)
    stim.request(1710, 0)
    want, got = check_against_model(stim, tmp_path, "clamp")

    walk = want.walk
    low = [c for c in walk.clamps if c < 1700]
    high = [c for c in walk.clamps if c >= 1700]
    assert low and high, "clamps at %s" % walk.clamps
    assert walk.lock[low[0]] == 1, "not locked before the first clamp"
    assert all(walk.lock[c + 1] == 0 for c in walk.clamps)
    assert want.rho.min() == -RHO_MAX and want.rho.max() == RHO_MAX
    assert any(c + 1 in walk.clamps for c in walk.clamps), "no clamp outside a phase update"


# The bound checker holds s within half a symbol, plus one step, of the
# loop centre on every clock, but a loop disable returns the centre to 0 at
# once, and the smoothing takes the half symbol off only at the next block.
CENTRE_RESET_ISSUE = ("a_smooth_reach of dt_tr_chk fires in the clock after the loop is "
                      "disabled with s 134,981 units from the new centre of 0, one block "
                      "before the smoothing takes half a symbol off (Verification Plan, "
                      "section 12)")


@pytest.mark.xfail(reason=CENTRE_RESET_ISSUE, strict=False)
def test_loop_disable_with_centre_moved(tmp_path):
    """With the centre moved toward a target one sample away and s near
    half a symbol above it, the loop is disabled. The centre returns to 0
    at once and the next block takes half a symbol off s."""
    stim = Stimulus(3000, seed=15)
    stim.loop_en[:2500] = 1
    stim.request(200, 1)
    stim.phase[1500:2100] = np.arange(600) * 225
    stim.phase[2100:] = 135000
    want, got = check_against_model(stim, tmp_path, "disable")

    walk = want.walk
    assert walk.centre[2500] > 30 and walk.centre[2501] == 0
    assert walk.wraps and walk.wraps[0] > 2500, "half symbol taken off at %s" % walk.wraps
