# ============================================================================
# test_model_theory.py : closed-form BER curves
# ============================================================================
import os
import sys

import numpy as np
import pytest

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "model"))

from dtmodel import frame as fr  # noqa: E402
from dtmodel import theory  # noqa: E402


def test_qpsk_textbook_points():
    # Eb/N0 of 9.59 dB gives 1e-5 and 6.79 dB gives 1e-3 for Gray QPSK
    assert theory.ber_qpsk(theory.esn0_from_ebn0(9.59, False)) == pytest.approx(1e-5, rel=0.02)
    assert theory.ber_qpsk(theory.esn0_from_ebn0(6.79, False)) == pytest.approx(1e-3, rel=0.02)


def test_16qam_textbook_points():
    # Gray 16QAM needs about 13.4 dB Eb/N0 for 1e-5
    assert theory.ber_16qam(theory.esn0_from_ebn0(13.43, True)) == pytest.approx(1e-5, rel=0.05)
    assert theory.ber_16qam(-50.0) == pytest.approx(0.5, abs=1e-3)


@pytest.mark.parametrize("mod16,target", [(False, 1e-3), (True, 2e-2), (True, 1e-4)])
def test_inverse(mod16, target):
    snr = theory.esn0_for_ber(target, mod16)
    assert theory.ber(snr, mod16) == pytest.approx(target, rel=1e-6)


def test_penalty_sign():
    snr = theory.esn0_for_ber(1e-3, False)
    assert theory.implementation_penalty(1e-3, snr + 0.5, False) == pytest.approx(0.5, abs=1e-6)


@pytest.mark.parametrize("mod16,esn0_db", [(False, 7.0), (True, 13.0)])
def test_monte_carlo_agrees(mod16, esn0_db):
    rng = np.random.default_rng(11)
    bits = rng.integers(0, 2, 400000 if mod16 else 200000)
    points = fr.gray_map(bits, mod16) * fr.unit_power_scale(mod16)
    sigma = np.sqrt(10 ** (-esn0_db / 10) / 2)
    noisy = points + sigma * (rng.standard_normal(points.size) + 1j * rng.standard_normal(points.size))
    decided = fr.slice_grid(noisy / fr.unit_power_scale(mod16), mod16)
    errors = np.count_nonzero(fr.gray_demap(decided, mod16) != bits)
    expected = theory.ber(esn0_db, mod16) * bits.size
    assert abs(errors - expected) < 5 * np.sqrt(expected) + 5
