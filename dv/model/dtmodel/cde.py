# ============================================================================
# cde.py : CD estimator model (clock-tone metric scan)
# ============================================================================
import numpy as np

from .edge import tone_products, tree_stages

RAMP_STEP      = 6884
COARSE_ROUNDS  = 26
REFINE_ROUNDS  = 6
COARSE_COUNT   = 101
REFINE_COUNT   = 21
PARALLEL       = 4
FLAT_SCALE     = 1616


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

    def __init__(self, P):
        self.P = P
        self.nedge = (3 * P) // 4
        self.tl = tree_stages(self.nedge)
        self.cos, self.sin = ramp_table()

    def phasors(self, n):
        j = np.arange(self.nedge)
        theta = (int(n) * (2 * j - self.nedge) * RAMP_STEP) % (1 << 24)
        index = ((theta + (1 << 15)) >> 16) % 256
        return self.cos[index], self.sin[index]

    def metric(self, s_real, s_imag, n):
        c, s = self.phasors(n)
        a_real = (s_real * c - s_imag * s).sum(axis=1)
        a_imag = (s_real * s + s_imag * c).sum(axis=1)
        a_real = (a_real + (1 << 13)) >> 14
        a_imag = (a_imag + (1 << 13)) >> 14
        q = (a_real * a_real + a_imag * a_imag + (1 << 15)) >> 16
        return int(q.sum())

    def _phase(self, s_real, s_imag, candidates):
        """Metrics of a phase's candidates over its blocks (one round per 4)."""
        blocks = s_real.shape[0] // len(range(0, len(candidates), PARALLEL))
        metrics = []
        for slot, n in enumerate(candidates):
            round_index = slot // PARALLEL
            rows = slice(round_index * blocks, (round_index + 1) * blocks)
            metrics.append(self.metric(s_real[rows], s_imag[rows], n))
        return metrics

    def scan(self, s_real, s_imag, cycles, t0, blocks_log2, ratio):
        """One scan from start clock t0. Returns (done cycle, fail, value, detail)
        or None when the record ends first."""
        per_round = 1 << blocks_log2
        after = np.nonzero(cycles > t0)[0]
        need = COARSE_ROUNDS * per_round
        if after.size < need:
            return None
        coarse_rows = after[:need]
        coarse_n = [(slot - 50) * 10 for slot in range(COARSE_COUNT)]
        metrics = self._phase(s_real[coarse_rows], s_imag[coarse_rows],
                              coarse_n + [0] * (COARSE_ROUNDS * PARALLEL - COARSE_COUNT))
        metrics = metrics[:COARSE_COUNT]
        peak = int(np.argmax(metrics))
        n_c = coarse_n[peak]
        t_c = int(cycles[coarse_rows[-1]])
        detail = {"coarse": metrics, "n_c": n_c}
        if FLAT_SCALE * metrics[peak] < ratio * sum(metrics):
            return t_c + 13 + self.tl, 1, cd_value(n_c, self.P), detail
        refine_start = t_c + 13 + self.tl
        later = np.nonzero(cycles >= refine_start)[0]
        need = REFINE_ROUNDS * per_round
        if later.size < need:
            return None
        refine_rows = later[:need]
        refine_n = [n_c + slot - 10 for slot in range(REFINE_COUNT)]
        refine = self._phase(s_real[refine_rows], s_imag[refine_rows],
                             refine_n + [0] * (REFINE_ROUNDS * PARALLEL - REFINE_COUNT))
        refine = refine[:REFINE_COUNT]
        n_f = refine_n[int(np.argmax(refine))]
        detail.update({"refine": refine, "n_f": n_f})
        t_f = int(cycles[refine_rows[-1]])
        return t_f + 12 + self.tl, 0, cd_value(n_f, self.P), detail

    def run(self, edges, cycles, starts, config):
        """starts: start pulse clocks. Returns list of (done cycle, fail, value)."""
        cycles = np.asarray(cycles, dtype=np.int64)
        s_real, s_imag = tone_products(edges)
        results = []
        starts = sorted(int(t) for t in starts)
        for index, t0 in enumerate(starts):
            blocks_log2 = int(config("ctl_cde_blocks", t0))
            ratio = int(config("ctl_cde_flat_ratio", t0))
            outcome = self.scan(s_real, s_imag, cycles, t0, blocks_log2, ratio)
            if outcome is None:
                continue
            done = outcome[0]
            if index + 1 < len(starts) and starts[index + 1] < done:
                continue
            results.append(outcome[:3])
        return results
