# ============================================================================
# test_ctl_dgd_unit.py : DGD monitor against the interface formula
# ============================================================================
import math
import os
import subprocess
from pathlib import Path

import numpy as np
import pytest

REPO = Path(__file__).resolve().parents[2]
BUILD = REPO / "build" / "ctl_dgd_unit"
SOURCES = [REPO / "dv" / "unit" / "ctl" / "dt_ctl_dgd_tb.sv", REPO / "rtl" / "units" / "dt_ctl_dgd.v"]
INCLUDES = [REPO / "rtl" / "include" / name for name in ("dt_params.vh", "dt_ctl.vh")]
NTAP = 15
SCALE = 1000.0


def build():
    exe = BUILD / "tb"
    inputs = SOURCES + INCLUDES
    if exe.exists() and exe.stat().st_mtime > max(path.stat().st_mtime for path in inputs):
        return exe
    BUILD.mkdir(parents=True, exist_ok=True)
    jobs = os.environ.get("DT_TB_BUILD_JOBS", "2")
    cmd = ["verilator", "--binary", "--timing", "--assert", "-j", jobs, "-Wno-fatal",
           "-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0",
           "-I%s" % (REPO / "rtl" / "include"), "--top-module", "dt_ctl_dgd_tb",
           "-Mdir", str(BUILD), "-o", "tb"] + [str(path) for path in SOURCES]
    result = subprocess.run(cmd, capture_output=True, text=True, timeout=900)
    assert result.returncode == 0, result.stderr[-4000:]
    return exe


# ==========================================================================
# Tap sets and the Interface Specification formula, section 4.9
# ==========================================================================
def pmd_taps(dgd_samples, theta, phi, window):
    """Taps that undo first-order PMD: delays of +-dgd/2 samples on the
    principal states, made with a Gaussian-windowed sinc interpolator."""
    m = np.arange(NTAP) - NTAP // 2
    rot = np.array([[np.cos(theta), -np.sin(theta) * np.exp(1j * phi)],
                    [np.sin(theta) * np.exp(-1j * phi), np.cos(theta)]])

    def delay(d):
        x = m - d
        return np.sinc(x) * np.exp(-0.5 * (x / window) ** 2)

    d1, d2 = delay(dgd_samples / 2), delay(-dgd_samples / 2)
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


def expected(filters):
    k = np.arange(NTAP) - NTAP // 2
    a = [complex(int(filters[f].real.sum()), int(filters[f].imag.sum())) for f in range(4)]
    b = [complex(int((k * filters[f].real).sum()), int((k * filters[f].imag).sum())) for f in range(4)]
    w0 = [[a[0], a[1]], [a[2], a[3]]]
    w1 = [[b[0], b[1]], [b[2], b[3]]]
    m = [[sum(w1[r][j] * w0[c][j].conjugate() for j in range(2)) for c in range(2)] for r in range(2)]
    u = int(m[0][0].real - m[1][1].real) >> 8
    v = int(m[0][1].real + m[1][0].real) >> 8
    w = int(m[0][1].imag - m[1][0].imag) >> 8
    root = math.isqrt(u * u + v * v + w * w)
    power = sum(int(x.real) ** 2 + int(x.imag) ** 2 for x in a)
    if power == 0:
        return 0
    return min(((root << 18) + (power >> 1)) // power, 65535)


def run(tmp_path, sets):
    exe = build()
    stim = tmp_path / "taps.hex"
    resp = tmp_path / "dgd.txt"
    stim.write_text("".join("%0360x\n" % pack(filters) for filters in sets))
    result = subprocess.run([str(exe), "+stim=%s" % stim, "+resp=%s" % resp, "+count=%d" % len(sets)],
                            capture_output=True, text=True, timeout=120)
    assert result.returncode == 0, result.stdout[-2000:] + result.stderr[-2000:]
    return [tuple(int(x) for x in line.split()) for line in resp.read_text().split("\n") if line]


CASES = [(0.0, 0.3, 0.2), (0.2, 0.4, 0.5), (0.77, 0.0, 0.0), (0.77, np.pi / 4, 1.0),
         (1.0, 1.1, -0.7), (1.5, 0.6, 2.0), (2.0, 0.2, 0.0), (3.0, 0.9, -2.5)]


def test_dgd_matches_formula_and_channel(tmp_path):
    sets = [pmd_taps(dgd, theta, phi, 2.0) for dgd, theta, phi in CASES]

    # Integer delays of one sample each way, without windowing, read exactly
    # one symbol
    spike = np.zeros((4, NTAP), complex)
    spike[0, NTAP // 2 + 1] = 1024
    spike[3, NTAP // 2 - 1] = 1024
    sets.append(spike)
    sets.append(np.zeros((4, NTAP), complex))

    readings = run(tmp_path, sets)
    assert len(readings) == len(sets)
    for filters, (dgd, in_reset) in zip(sets, readings):
        assert dgd == expected(filters)
        assert in_reset == 0
    assert readings[-2][0] == 1024
    assert readings[-1][0] == 0

    # The windowed interpolator realizes the delays smoothly, so the reading
    # is the channel's DGD in 1/1024 symbol within one percent plus 8 LSB.
    # The 8 LSB are three standard deviations of the first moments after the
    # taps are rounded to integers at a gain of 1000 (about 2.5 LSB each).
    for (dgd, _, _), (reading, _) in zip(CASES, readings):
        truth = dgd / 2 * 1024
        assert abs(reading - truth) <= 0.01 * truth + 8, (dgd, reading, truth)
