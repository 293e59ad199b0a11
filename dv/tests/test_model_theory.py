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


# ============================================================================
# Linear receivers behind PMD and PDL
# ============================================================================

def flat_channel(matrix):
    def channel(freq):
        return np.broadcast_to(matrix, (np.size(freq), 2, 2)).astype(complex)
    return channel


def test_jones_matrix_is_the_emulator_channel():
    sys.path.insert(0, os.path.join(os.path.dirname(__file__), ".."))
    from emu import channel
    rng = np.random.default_rng(4)
    freq = np.fft.fftfreq(4096, d=1.0 / 204.8e9)
    spectrum = rng.standard_normal((2, freq.size)) + 1j * rng.standard_normal((2, freq.size))
    settings = (25.0, 0.4, 3.0, 1.1)
    applied = channel.apply_static_polarization(spectrum, freq, *settings)
    matrices = channel.jones_matrix(freq, *settings)
    assert np.allclose(np.einsum("nij,jn->in", matrices, spectrum), applied, atol=1e-12)


def test_identity_channel_keeps_es_n0():
    gram = theory.folded_gram(flat_channel(np.eye(2)), 0.2)
    for kind in ("zf", "mmse"):
        assert theory.linear_receiver_snr_db(gram, 10.0, kind) == pytest.approx([10.0, 10.0])
    assert theory.reference_esn0(gram, 1e-3, False) == pytest.approx(
        theory.esn0_for_ber(1e-3, False), abs=1e-6)


def test_flat_pdl_closed_form():
    # PDL of 3 dB turned by 30 degrees: ZF noise gain is diag((H^H H)^-1)
    angle = np.pi / 6
    turn = np.array([[np.cos(angle), -np.sin(angle)], [np.sin(angle), np.cos(angle)]])
    matrix = turn @ np.diag([10 ** (3 / 40), 10 ** (-3 / 40)]) @ turn.T
    gram = theory.folded_gram(flat_channel(matrix), 0.2)
    gain = np.real(np.diag(np.linalg.inv(matrix.conj().T @ matrix)))
    assert theory.linear_receiver_snr_db(gram, 12.0, "zf") == pytest.approx(
        12.0 - 10 * np.log10(gain))
    mmse = theory.linear_receiver_snr_db(gram, 12.0, "mmse")
    assert np.all(mmse >= theory.linear_receiver_snr_db(gram, 12.0, "zf"))


def test_mmse_snr_against_monte_carlo():
    rng = np.random.default_rng(12)
    matrix = np.array([[1.2, 0.3 + 0.2j], [-0.1j, 0.7]])
    esn0_db = 8.0
    count = 200000
    symbols = (rng.choice([-1, 1], (2, count)) + 1j * rng.choice([-1, 1], (2, count))) / np.sqrt(2)
    sigma = np.sqrt(10 ** (-esn0_db / 10) / 2)
    received = matrix @ symbols + sigma * (rng.standard_normal((2, count))
                                           + 1j * rng.standard_normal((2, count)))
    esn0 = 10 ** (esn0_db / 10)
    weights = np.linalg.inv(matrix.conj().T @ matrix + np.eye(2) / esn0) @ matrix.conj().T
    estimate = weights @ received
    measured = []
    for pol in range(2):
        gain = np.vdot(symbols[pol], estimate[pol]) / count
        error = estimate[pol] - gain * symbols[pol]
        measured.append(10 * np.log10(np.abs(gain) ** 2 / np.mean(np.abs(error) ** 2)))
    gram = theory.folded_gram(flat_channel(matrix), 0.2)
    assert theory.linear_receiver_snr_db(gram, esn0_db, "mmse") == pytest.approx(measured,
                                                                                 abs=0.05)


def test_float_receiver_reaches_the_reference(tmp_path):
    """A data-aided 2x2 filter of dt_mimo's shape on an emulator field of the
    static PDL test, with CD and frequency offset removed exactly and no phase
    noise, must reach the MMSE reference of each polarization. The carrier
    loss of the float Viterbi-Viterbi window on the same channel with its
    linewidth is printed."""
    sys.path.insert(0, os.path.join(os.path.dirname(__file__), ".."))
    import emu
    from dtmodel import float_model
    from emu.transmitter import ROLL_OFF
    channel, esn0_db, seed = float_model.FIELD_CASES["pdl"]
    channel = dict(channel, linewidth_hz=0.0)
    still = emu.ChannelConfig(esn0_db=esn0_db, **channel)
    gram = theory.folded_gram(emu.channel.static_polarization(still), ROLL_OFF)
    reference = theory.linear_receiver_snr_db(gram, esn0_db)
    emu.generate(str(tmp_path / "still"), still, 32768, seed, start_symbol=0)
    samples, sent = float_model.ideal_front_end(str(tmp_path / "still"), channel["cd_ps_nm"],
                                                channel["freq_offset_hz"])
    weights, measured = float_model.least_squares_equalizer(samples, sent)
    print("MMSE reference %s dB, least-squares filter %s dB" % (reference, measured))
    assert np.allclose(measured, reference, atol=0.2)

    noisy = emu.ChannelConfig(esn0_db=esn0_db, **dict(channel, linewidth_hz=100e3))
    emu.generate(str(tmp_path / "noisy"), noisy, 32768, seed, start_symbol=0)
    samples, sent = float_model.ideal_front_end(str(tmp_path / "noisy"), channel["cd_ps_nm"],
                                                channel["freq_offset_hz"])
    carrier = float_model.carrier_float_loss(samples, sent, weights, False)
    loss = (theory.reference_esn0(gram, carrier["genie"], False)
            - theory.reference_esn0(gram, carrier["viterbi"], False))
    print("slicer BER with the genie phase %.3e, Viterbi-Viterbi %.3e, loss %.2f dB"
          % (carrier["genie"], carrier["viterbi"], loss))


def test_dd_error_limit_constant():
    """The limit of the DD exit test of the dt_ctl section, 141/256 of L^2, is
    the decision-error power of 16QAM 1 dB below the Es/N0 of BER 2e-2."""
    from dtmodel import ctl
    esn0_db = theory.esn0_for_ber(ctl.DD_LIMIT_BER, True) - ctl.DD_LIMIT_MARGIN_DB
    power = theory.decision_error_16qam(esn0_db)
    print("Es/N0 %.2f dB: decision-error power %.4f L^2" % (esn0_db, power))
    assert int(256 * power) == ctl.DD_LIMIT_NUM
    # The figures of the section at the operating and theory points
    assert theory.decision_error_16qam(13.51) == pytest.approx(0.411, abs=0.002)
    assert theory.decision_error_16qam(12.71) == pytest.approx(0.473, abs=0.002)
