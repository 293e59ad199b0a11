# ============================================================================
# test_ctl_dgd_unit.py : delay and DGD engine, DGD monitor
# ============================================================================
import subprocess
import sys
from pathlib import Path

import numpy as np
import pytest

REPO = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPO / "dv" / "model"))
sys.path.insert(0, str(REPO / "dv"))

from dtmodel import eqfloat  # noqa: E402
import unitrun  # noqa: E402

# Two tests build the engine harness, so they share one worker
pytestmark = pytest.mark.xdist_group("ctl_dgd_unit")

BUILD = REPO / "build" / "ctl_dgd_unit"
INCLUDES = [REPO / "rtl" / "include" / name for name in ("dt_params.vh", "dt_ctl.vh", "dt_eq.vh")]
ENGINE = [REPO / "rtl" / "units" / "dt_eqa_det.v", REPO / "rtl" / "units" / "dt_eqa_det_cordic.v"]
NTAP = 15
SCALE = 1000.0

# Clocks from the start clock to the first clock with the new result, from
# the dt_eqa section of the specification (section 4.7.11)
DELAY_CLOCKS = 36
DGD_CLOCKS = 82


def build(name, top, sources):
    return unitrun.build(BUILD / name, top, sources, INCLUDES, timeout=900, x_initial=False)


# ==========================================================================
# Tap sets
# ==========================================================================
def pmd_taps(dgd_samples, theta, phi, window, delay=0.0, gains=(1.0, 1.0)):
    """Taps that undo first-order PMD: delays of delay +- dgd/2 samples on
    the principal states, made with a Gaussian-windowed sinc interpolator."""
    m = np.arange(NTAP) - NTAP // 2
    rot = np.array([[np.cos(theta), -np.sin(theta) * np.exp(1j * phi)],
                    [np.sin(theta) * np.exp(-1j * phi), np.cos(theta)]])

    def shifted(d):
        x = m - d
        return np.sinc(x) * np.exp(-0.5 * (x / window) ** 2)

    d1 = gains[0] * shifted(delay + dgd_samples / 2)
    d2 = gains[1] * shifted(delay - dgd_samples / 2)
    filters = np.zeros((4, NTAP), complex)
    for k in range(NTAP):
        h = rot @ np.diag([d1[k], d2[k]]) @ rot.conj().T
        filters[:, k] = [h[0, 0], h[0, 1], h[1, 0], h[1, 1]]
    return np.round(SCALE * filters)


def pack(filters):
    word = 0
    for f in range(4):
        for m in range(NTAP):
            element = f * NTAP + m
            word |= (int(filters[f, m].real) & 0xFFF) << (element * 2 * 12)
            word |= (int(filters[f, m].imag) & 0xFFF) << ((element * 2 + 1) * 12)
    return word


def run_sets(exe, tmp_path, sets, name, timeout):
    """Response rows of a tap-set harness, one list of integers per line."""
    stim = tmp_path / "taps.hex"
    resp = tmp_path / name
    stim.write_text("".join("%0360x\n" % pack(filters) for filters in sets))
    result = subprocess.run([str(exe), "+stim=%s" % stim, "+resp=%s" % resp,
                             "+count=%d" % len(sets)], capture_output=True, text=True, timeout=timeout)
    assert result.returncode == 0, result.stdout[-2000:] + result.stderr[-2000:]
    return [[int(x) for x in line.split()] for line in resp.read_text().split("\n") if line]


def run_engine(tmp_path, sets):
    exe = build("engine", "dt_eqa_det_tb", [REPO / "dv" / "unit" / "ctl" / "dt_eqa_det_tb.sv"]
                + ENGINE)
    rows = run_sets(exe, tmp_path, sets, "engine.txt", 300)
    assert len(rows) == len(sets), "engine rows %d for %d sets" % (len(rows), len(sets))
    return rows


# ==========================================================================
# Engine against the integer reference
# ==========================================================================
def test_engine_matches_reference(tmp_path):
    """Delay and DGD of the engine for PMD tap sets, random sets, sets at
    the rails and the zero set, against the integer reference written from
    the specification. Both results must come at their stated clock, from
    the taps of the start clock."""
    rng = np.random.default_rng(2024)
    sets = [pmd_taps(dgd, theta, phi, 2.0, delay, gains)
            for dgd, theta, phi, delay, gains in [
                (0.0, 0.3, 0.2, 0.0, (1, 1)), (0.77, 0.4, 0.5, 0.0, (1, 1)),
                (0.77, 0.9, 1.0, 0.35, (1.4, 0.7)), (1.0, 1.1, -0.7, -0.6, (1, 1)),
                (1.5, 0.6, 2.0, 0.2, (0.5, 1.2)), (0.2, 0.0, 0.0, 1.4, (1, 1)),
                (2.0, 0.2, 0.0, -1.1, (1, 1))]]
    for _ in range(24):
        scale = rng.choice([3.0, 60.0, 700.0])
        parts = np.clip(np.round(rng.normal(0, scale, (2, 4, NTAP))), -2048, 2047)
        sets.append(parts[0] + 1j * parts[1])
    rail = np.full((4, NTAP), 2047 - 2048j)
    rail[1::2] = -2048 + 2047j
    sets.append(rail)
    spike = np.zeros((4, NTAP), complex)
    spike[0, 8] = spike[3, 6] = 1024
    sets.append(spike)
    sets.append(np.zeros((4, NTAP), complex))

    rows = run_engine(tmp_path, sets)
    for index, (filters, row) in enumerate(zip(sets, rows)):
        delay, dgd, clocks_delay, clocks_dgd, busy_delay, busy_dgd = row[:6]
        expected = eqfloat.engine_reference(filters)
        assert (delay, dgd) == expected, "set %d: engine %s, reference %s" % (
            index, (delay, dgd), expected)
        assert clocks_delay == DELAY_CLOCKS and clocks_dgd == DGD_CLOCKS, \
            "set %d: results after %d and %d clocks" % (index, clocks_delay, clocks_dgd)
        assert busy_delay == 0 and busy_dgd == 0
    print("spike pair: delay %d, DGD %d" % tuple(rows[-2][:2]))
    assert rows[-1][:2] == [0, 0]


# ==========================================================================
# Against the channel
# ==========================================================================
CHANNEL_CASES = [(0.0, 0.0, 0.10), (5.0, 0.0, 0.0), (10.0, 0.0, 0.0), (15.0, 0.0, 0.0),
                 (15.0, 3.0, 0.0), (15.0, 6.0, 0.0), (15.0, 6.0, 0.30), (20.0, 6.0, -0.20),
                 (30.0, 3.0, 0.0)]
DGD_LIMIT_LSB = 51
DGD_LIMIT_FRACTION = 0.03
DELAY_LIMIT = 16


def converged_taps(dgd_ps, pdl_db, delay, seed=5):
    """Bus taps of the floating-point equalizer after CMA and DD with the
    out-of-band leak on DP-QPSK at Es/N0 10 dB through the emulator's PMD and
    PDL model, and the channel's true DGD and delay in 1/1024 symbol."""
    rng = np.random.default_rng(seed)
    P = 64
    symbols = eqfloat.transmit((2048 + 2048 + 64) * P + 64, False, rng)
    samples = eqfloat.receive(symbols, 10.0, dgd_ps, 0.4, pdl_db, 1.1, 0.0,
                              delay_samples=2 * delay, rng=rng)
    loop = eqfloat.Loop(samples, P)
    loop.run(2048, "cma", 7, False)
    loop.lock_reference(symbols)
    loop.run(2048, "dd", 6, False, leak=("oob4", 14 - 6))
    taps = loop.filters() * 1024
    taps = (np.clip(np.round(taps.real), -2048, 2047)
            + 1j * np.clip(np.round(taps.imag), -2048, 2047))
    return taps, dgd_ps / eqfloat.SYMBOL_PS * 1024, -delay * 1024


def test_engine_against_channel(tmp_path):
    """The engine on taps converged on a channel of known DGD, PDL and delay:
    the DGD within 3% plus 51/1024 symbol (2 ps) of the channel's, and the
    equalizer delay within 1/64 symbol of the mean arrival of the principal
    states, against the tap-energy centroid on the same taps."""
    cases = [converged_taps(*case) for case in CHANNEL_CASES]
    rows = run_engine(tmp_path, [taps for taps, _, _ in cases])
    problems = []
    for (dgd_ps, pdl_db, delay), (taps, dgd_truth, delay_truth), row in zip(CHANNEL_CASES, cases,
                                                                         rows):
        energy = np.sum(np.abs(taps) ** 2, axis=0)
        centroid = (np.sum(np.arange(NTAP) * energy) / np.sum(energy) - 7) * 512
        print("DGD %4.1f ps PDL %.0f dB delay %+.2f: DGD %4d for %4.0f, delay %+5d for %+5.0f "
              "(%+.2f/64), centroid %+6.1f (%+.2f/64)" % (
                  dgd_ps, pdl_db, delay, row[1], dgd_truth, row[0], delay_truth,
                  (row[0] - delay_truth) / 16, centroid, (centroid - delay_truth) / 16))
        if abs(row[1] - dgd_truth) > DGD_LIMIT_FRACTION * dgd_truth + DGD_LIMIT_LSB:
            problems.append("DGD %d for %.0f at %.1f ps" % (row[1], dgd_truth, dgd_ps))
        if abs(row[0] - delay_truth) > DELAY_LIMIT:
            problems.append("delay %d for %.0f at %.1f ps, %.0f dB" % (row[0], delay_truth,
                                                                      dgd_ps, pdl_db))
    assert not problems, problems


# ==========================================================================
# DGD monitor schedule
# ==========================================================================
def test_dgd_monitor_schedule(tmp_path):
    """dt_ctl_dgd shows the engine's DGD of the taps at clock 0 of its
    128-clock block from clock 83 on, and zero under the datapath reset."""
    exe = build("monitor", "dt_ctl_dgd_tb", [REPO / "dv" / "unit" / "ctl" / "dt_ctl_dgd_tb.sv",
                                             REPO / "rtl" / "units" / "dt_ctl_dgd.v"] + ENGINE)
    sets = [pmd_taps(dgd, 0.4, 0.3, 2.0) for dgd in (0.0, 0.4, 0.77, 1.2)]
    readings = run_sets(exe, tmp_path, sets, "dgd.txt", 120)
    assert len(readings) == len(sets)
    for filters, (dgd, in_reset) in zip(sets, readings):
        assert dgd == eqfloat.engine_reference(filters)[1]
        assert in_reset == 0
