# ============================================================================
# cde.py : CD estimator model (clock-tone metric scan)
# ============================================================================
import os
import re

import numpy as np

from .edge import tone_matrix, tree_stages
from .params import INCLUDE_DIR

RAMP_STEP      = 6884
COARSE_ROUNDS  = 26
REFINE_ROUNDS  = 6
COARSE_COUNT   = 101
REFINE_COUNT   = 21
PARALLEL       = 4
FLAT_SCALE     = 1616
FLAT_FLOOR     = 1 << 13
STORE_LOG2     = 6
BIAS_FILE      = "dt_cde_bias.vh"


def bias_table(P, include_dir=INCLUDE_DIR):
    """Refine peak |n_f| to dispersion for size P, from the generated table."""
    with open(os.path.join(include_dir, BIAS_FILE)) as handle:
        text = handle.read()
    blocks = re.split(r"^\s*(\d+):\s*$", text, flags=re.M)
    for size, body in zip(blocks[1::2], blocks[2::2]):
        if int(size) == P:
            entries = dict((int(peak), int(value)) for peak, value in
                           re.findall(r"^\s*(\d+):\s*dt_cde_bias\s*=\s*\d+'d(\d+);", body,
                                      flags=re.M))
            return [entries[peak] for peak in range(max(entries) + 1)]
    raise ValueError("%s holds no table for P = %d" % (BIAS_FILE, P))


def ramp_table():
    angle = 2 * np.pi * np.arange(256) / 256
    return (np.floor(2047 * np.cos(angle) + 0.5).astype(np.int64),
            np.floor(2047 * np.sin(angle) + 0.5).astype(np.int64))


def ramp_constant(P=64):
    """h in turns from the physical constants, for the test of RAMP_STEP."""
    wavelength = 1550e-9
    light = 299792458.0
    fs = 51.2e9
    k_p = wavelength ** 2 * (fs / (4 * P)) ** 2 * 1e-3 / (2 * light)
    return k_p * 2 * P * 20 * P / 64


def cd_value(n, P):
    return (5 * P * n + 8) >> 4


class Cde:
    """Scan model of dt_cde driven by the edge blocks and start pulses."""

    def __init__(self, P, include_dir=INCLUDE_DIR):
        self.P = P
        self.nedge = (3 * P) // 4
        self.tl = tree_stages(self.nedge)
        self.cos, self.sin = ramp_table()
        self.bias = bias_table(P, include_dir)

    def phasors(self, n):
        j = np.arange(self.nedge)
        theta = (int(n) * (self.nedge - 2 * j) * RAMP_STEP) % (1 << 24)
        index = ((theta + (1 << 15)) >> 16) % 256
        return self.cos[index], self.sin[index]

    def metric(self, w_real, w_imag, n):
        """M(n) over the stored blocks of tone matrices (blocks, 4, NEDGE)."""
        c, s = self.phasors(n)
        a_real = (w_real * c - w_imag * s).sum(axis=2)
        a_imag = (w_real * s + w_imag * c).sum(axis=2)
        a_real = (a_real + (1 << 13)) >> 14
        a_imag = (a_imag + (1 << 13)) >> 14
        q = ((a_real * a_real + a_imag * a_imag).sum(axis=1) + (1 << 7)) >> 8
        return int(q.sum())

    def _phase(self, w_real, w_imag, candidates):
        """Metrics of a phase's candidates, every one over the stored blocks."""
        return [self.metric(w_real, w_imag, n) for n in candidates]

    def corrected(self, n_f):
        magnitude = self.bias[abs(n_f)]
        return -magnitude if n_f < 0 else magnitude

    def scan(self, w_real, w_imag, cycles, t0, blocks_log2, ratio, last_cycle=None):
        """One scan from start clock t0 on the tone matrices of tone_matrix().
        Returns (done cycle, fail, value, detail) or None when the record ends
        first."""
        per_round = 1 << min(blocks_log2, STORE_LOG2)
        after = np.nonzero(cycles > t0)[0]
        if after.size < per_round:
            return None
        rows = after[:per_round]
        stored_real, stored_imag = w_real[rows], w_imag[rows]
        t_l = int(cycles[rows[-1]])
        t_c = t_l + 1 + (COARSE_ROUNDS - 1) * per_round

        coarse_n = [(slot - 50) * 10 for slot in range(COARSE_COUNT)]
        metrics = self._phase(stored_real, stored_imag, coarse_n)
        peak = int(np.argmax(metrics))
        n_c = coarse_n[peak]
        detail = {"coarse": metrics, "n_c": n_c}
        total = sum(metrics)
        if ratio and (FLAT_SCALE * metrics[peak] < ratio * total or total < FLAT_FLOOR):
            done = t_c + 13 + self.tl
            if last_cycle is not None and done > last_cycle:
                return None
            return done, 1, cd_value(n_c, self.P), detail

        refine_n = [n_c + slot - 10 for slot in range(REFINE_COUNT)]
        refine = self._phase(stored_real, stored_imag, refine_n)
        n_f = refine_n[int(np.argmax(refine))]
        n = self.corrected(n_f)
        detail.update({"refine": refine, "n_f": n_f, "n": n})
        t_f = t_c + 12 + self.tl + REFINE_ROUNDS * per_round
        done = t_f + 13 + self.tl
        if last_cycle is not None and done > last_cycle:
            return None
        return done, 0, cd_value(n, self.P), detail

    def run(self, edges, cycles, starts, config, last_cycle=None):
        """starts: start pulse clocks. Returns list of (done cycle, fail, value)."""
        cycles = np.asarray(cycles, dtype=np.int64)
        w_real, w_imag = tone_matrix(edges)
        results = []
        starts = sorted(int(t) for t in starts)
        for index, t0 in enumerate(starts):
            blocks_log2 = int(config("ctl_cde_blocks", t0))
            ratio = int(config("ctl_cde_flat_ratio", t0))
            outcome = self.scan(w_real, w_imag, cycles, t0, blocks_log2, ratio, last_cycle)
            if outcome is None:
                continue
            done = outcome[0]
            if index + 1 < len(starts) and starts[index + 1] < done:
                continue
            results.append(outcome[:3])
        return results
