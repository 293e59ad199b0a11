#!/usr/bin/env python3
# ============================================================================
# rde_targets.py : RDE target constants of dt_eqa and their stable gain
# ============================================================================
"""Print the five RDE constants K of dt_eqa, each a fraction K / 65536 of
ctl_eq_cma_r2, and the gain at which the RDE error of those constants is
zero on 16QAM with complex Gaussian noise, for a few values of Es/N0."""
import numpy as np
from scipy import optimize, stats

ES_N0_DB = 12.7
THRESH_K = (29789, 69508)
SNR_LIST = (10.5, 11.5, 12.7, 14.0, 16.0, 20.0)

# Grid in units of L, mean power 10 and R2 = 13.2
LEVELS = np.array([-3, -1, 1, 3])
R2 = 13.2
POINTS = np.array([i * i + q * q for i in LEVELS for q in LEVELS], dtype=float)
POWER_MAX = 80.0
STEPS = 5001


def density(es_n0_db):
    """Density of |s + n|^2, averaged over the 16 points."""
    scale = 10 / 10 ** (es_n0_db / 10) / 2
    laws = [stats.ncx2(2, point / scale, scale=scale) for point in POINTS]
    return lambda power: np.mean([law.pdf(power) for law in laws], axis=0)


def region_moments(gain, pdf, thresholds):
    """E[p 1(region)] and E[p^2 1(region)] for p = gain^2 |s + n|^2. Each
    region is integrated on a grid of its own, so that no step straddles a
    threshold."""
    edges = [0.0] + [k / 65536 * R2 / gain ** 2 for k in thresholds] + [POWER_MAX]
    first, second = [], []
    for low, high in zip(edges[:-1], edges[1:]):
        grid = np.linspace(low, high, STEPS)
        power = gain * gain * grid
        weight = pdf(grid)
        first.append(np.trapezoid(power * weight, grid))
        second.append(np.trapezoid(power * power * weight, grid))
    return np.array(first), np.array(second)


def targets(es_n0_db=ES_N0_DB):
    """K of each target, E[p^2] / E[p] over its region at the MMSE gain."""
    snr = 10 ** (es_n0_db / 10)
    first, second = region_moments(snr / (1 + snr), density(es_n0_db), THRESH_K)
    return [round(65536 * value / R2) for value in second / first]


def force(gain, pdf, ring_k):
    """Mean of p (T - p), in units of L^4; positive raises the gain."""
    first, second = region_moments(gain, pdf, THRESH_K)
    return float(np.sum(np.array(ring_k) / 65536 * R2 * first - second))


def stable_gain(es_n0_db, ring_k):
    pdf = density(es_n0_db)
    gains = np.arange(0.60, 1.20, 0.02)
    values = [force(g, pdf, ring_k) for g in gains]
    crossings = [k for k in range(len(gains) - 1) if values[k] > 0 >= values[k + 1]]
    if not crossings:
        return None, min(values[:15])
    top = crossings[-1]
    gain = optimize.brentq(force, gains[top], gains[top + 1], args=(pdf, ring_k))
    return gain, min(values[:top + 1])


def main():
    ring_k = targets()
    for name, value in zip(["target 1", "target 2", "target 3", "thr12", "thr23"],
                           ring_k + list(THRESH_K)):
        print("%-9s K = %6d  %.5f of R2" % (name, value, value / 65536))

    print("Es/N0 dB  stable gain  least force from 0.6 up")
    for es_n0_db in SNR_LIST:
        gain, least = stable_gain(es_n0_db, ring_k)
        print("%8.1f  %11s  %+.3f" % (es_n0_db, "none" if gain is None else "%.3f" % gain, least))


if __name__ == "__main__":
    main()
