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


def esn0_from_ebn0(ebn0_db, mod16):
    return np.asarray(ebn0_db, dtype=float) + 10 * np.log10(4 if mod16 else 2)
