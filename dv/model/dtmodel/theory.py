# ============================================================================
# theory.py : closed-form Gray-mapped BER over AWGN
# ============================================================================
# SNR is Es/N0 per polarization: the mean symbol energy of one polarization
# over the complex noise power of that polarization, in dB.
import numpy as np
from scipy.optimize import brentq
from scipy.special import erfc


def qfunc(x):
    return 0.5 * erfc(np.asarray(x, dtype=float) / np.sqrt(2.0))


def ber_qpsk(esn0_db):
    esn0 = 10.0 ** (np.asarray(esn0_db, dtype=float) / 10.0)
    return qfunc(np.sqrt(esn0))


def ber_16qam(esn0_db):
    esn0 = 10.0 ** (np.asarray(esn0_db, dtype=float) / 10.0)
    a = np.sqrt(esn0 / 5.0)
    return (3 * qfunc(a) + 2 * qfunc(3 * a) - qfunc(5 * a)) / 4.0


def ber(esn0_db, mod16):
    return ber_16qam(esn0_db) if mod16 else ber_qpsk(esn0_db)


def esn0_for_ber(target, mod16):
    """Es/N0 in dB at which the closed-form BER equals target."""
    def gap(snr):
        return float(np.log(max(float(ber(snr, mod16)), 1e-300)) - np.log(target))
    return brentq(gap, -10.0, 30.0, xtol=1e-9)


def implementation_penalty(measured_ber, esn0_db, mod16):
    """Penalty in dB of a BER measured at a given Es/N0 against theory."""
    return esn0_db - esn0_for_ber(measured_ber, mod16)


def decision_error_16qam(esn0_db, points=20001):
    """Mean |y - dec(y)|^2 of 16QAM on the grid of level 1 (points at -3, -1, 1
    and 3 per part, decisions split at 0 and +-2) with Gaussian noise, in
    units of L^2, by integration of the noise density over a fine grid."""
    sigma = np.sqrt(10.0 / (2.0 * 10.0 ** (esn0_db / 10.0)))
    noise = np.linspace(-12.0 * sigma, 12.0 * sigma, points)
    density = np.exp(-0.5 * (noise / sigma) ** 2) / (sigma * np.sqrt(2.0 * np.pi))
    total = 0.0
    for level in (1.0, 3.0):
        value = level + noise
        decided = np.sign(value) * np.where(np.abs(value) < 2.0, 1.0, 3.0)
        total += 0.5 * np.trapezoid((value - decided) ** 2 * density, noise)
    return 2.0 * total


def esn0_from_ebn0(ebn0_db, mod16):
    return np.asarray(ebn0_db, dtype=float) + 10 * np.log10(4 if mod16 else 2)


# ============================================================================
# Linear receivers on a 2x2 channel
# ============================================================================
# A channel is a function of frequency in symbol rates that returns the 2x2
# Jones matrices of the static polarization effects, shape (n, 2, 2). Noise
# is white and enters after the channel, and symbols have unit power.

def raised_cosine(freq, roll_off):
    """Power response of the matched RRC pair, 1 in the passband."""
    magnitude = np.abs(np.asarray(freq, dtype=float))
    low, high = (1.0 - roll_off) / 2.0, (1.0 + roll_off) / 2.0
    band = 0.5 * (1.0 + np.cos(np.pi / roll_off * (magnitude - low)))
    return np.where(magnitude <= low, 1.0, np.where(magnitude < high, band, 0.0))


def folded_gram(channel, roll_off, points=512):
    """Matched-filter Gram matrix H^H H folded to one symbol-rate period."""
    freq = (np.arange(points) + 0.5) / points - 0.5
    gram = np.zeros((points, 2, 2), dtype=complex)
    for alias in (-1, 0, 1):
        shifted = freq + alias
        matrix = channel(shifted)
        weight = raised_cosine(shifted, roll_off)[:, None, None]
        gram += weight * (np.conj(np.swapaxes(matrix, 1, 2)) @ matrix)
    return gram


def linear_receiver_snr_db(gram, esn0_db, kind="mmse"):
    """SNR per polarization of an unconstrained linear equalizer with the
    channel known, zero-forcing or unbiased MMSE, in dB."""
    esn0 = 10.0 ** (esn0_db / 10.0)
    if kind == "zf":
        gain = np.real(np.diagonal(np.linalg.inv(gram), axis1=1, axis2=2)).mean(axis=0)
        return 10 * np.log10(esn0 / gain)
    if kind != "mmse":
        raise ValueError("unknown receiver %r" % kind)
    error = np.linalg.inv(np.eye(2)[None] + esn0 * gram)
    mse = np.real(np.diagonal(error, axis1=1, axis2=2)).mean(axis=0)
    return 10 * np.log10(1.0 / mse - 1.0)


def reference_ber(gram, esn0_db, mod16, kind="mmse"):
    """Mean BER of both polarizations at the linear receiver's SNR."""
    return float(np.mean(ber(linear_receiver_snr_db(gram, esn0_db, kind), mod16)))


def reference_esn0(gram, target, mod16, kind="mmse"):
    """Es/N0 at which the linear receiver reaches the target BER."""
    def gap(snr):
        return float(np.log(max(reference_ber(gram, snr, mod16, kind), 1e-300))
                     - np.log(target))
    return brentq(gap, -10.0, 40.0, xtol=1e-9)


def reference_penalty(measured_ber, esn0_db, gram, mod16, kind="mmse"):
    """Penalty of a measured BER against the linear receiver on the channel."""
    return esn0_db - reference_esn0(gram, measured_ber, mod16, kind)
