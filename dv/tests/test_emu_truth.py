# ============================================================================
# test_emu_truth.py : emulator PMD against the testbench arrival truth
# ============================================================================
import numpy as np
import pytest

import emu
from emu import channel
from emu.transmitter import SYMBOL_RATE, rrc_response

OVERSAMPLE = 8
GROUP_BINS = 4
DELAY_LIMIT = 0.02e-12                   # s


def channel_response(field, symbols, freq):
    """2x2 response of the field to the sent symbols, one matrix per group of
    GROUP_BINS bins inside the signal band, by least squares."""
    n_samples = field.shape[1]
    impulses = np.zeros((2, n_samples), dtype=complex)
    impulses[:, ::OVERSAMPLE] = symbols
    sent = np.fft.fft(impulses, axis=1) * (OVERSAMPLE * rrc_response(freq))
    received = np.fft.fft(field, axis=1)
    order = np.argsort(freq)
    inside = order[np.abs(freq[order]) < 0.45 * SYMBOL_RATE]
    centers, matrices = [], []
    for first in range(0, inside.size - GROUP_BINS + 1, GROUP_BINS):
        bins = inside[first:first + GROUP_BINS]
        s, r = sent[:, bins], received[:, bins]
        matrices.append(r @ s.conj().T @ np.linalg.inv(s @ s.conj().T))
        centers.append(freq[bins].mean())
    return np.array(centers), np.array(matrices)


def principal_delays(centers, matrices, span=2e9):
    """Delays of the two principal states at the carrier, from the eigenvalues
    of H(+span) H(-span)^-1, and the mean delay from the phase slope of det H."""
    upper = int(np.argmin(np.abs(centers - span)))
    lower = int(np.argmin(np.abs(centers + span)))
    turn = matrices[upper] @ np.linalg.inv(matrices[lower])
    omega = 2 * np.pi * (centers[upper] - centers[lower])
    states = np.sort(-np.angle(np.linalg.eigvals(turn)) / omega)
    phase = np.unwrap(np.angle(np.linalg.det(matrices)))
    mean = -np.polyfit(2 * np.pi * centers, phase, 1)[0] / 2.0
    return states, mean


@pytest.mark.parametrize("dgd_ps, pdl_db", [(15.0, 0.0), (15.0, 3.0), (15.0, 6.0),
                                            (20.0, 6.0)])
def test_truth_is_mean_of_principal_states(tmp_path, dgd_ps, pdl_db):
    """The arrival that the ADC model turns into the testbench truth is the
    mean arrival of the two principal states at the transmit carrier, with
    PDL on other axes, CD and a static SOP in the field."""
    config = emu.ChannelConfig(cd_ps_nm=1500.0, dgd_ps=dgd_ps, pmd_angle=0.4, pdl_db=pdl_db,
                               pdl_angle=1.1, sop_start=0.7)
    info = emu.generate(str(tmp_path), config, 4 * 1024, seed=31, frame_len=1024,
                        train_len=64, pilot_gap=32, start_symbol=300,
                        oversample=OVERSAMPLE)
    symbols = np.load(str(tmp_path / "meta.npz"))["symbols"].astype(complex)
    _, sample_rate, _, lanes = emu.read_field(info.field_path)
    field = np.stack([lanes[:, 0] + 1j * lanes[:, 1], lanes[:, 2] + 1j * lanes[:, 3]])
    freq = np.fft.fftfreq(field.shape[1], d=1.0 / sample_rate)

    # CD is a scalar with no delay at the carrier, so it is taken off exactly
    field = np.fft.ifft(np.fft.fft(field, axis=1) / channel.cd_response(freq, 1500.0), axis=1)
    centers, matrices = channel_response(field, symbols, freq)
    states, mean = principal_delays(centers, matrices)
    print("DGD %.1f ps, PDL %.1f dB: principal states %.4f and %.4f ps, det mean %.4f ps"
          % (dgd_ps, pdl_db, states[0] * 1e12, states[1] * 1e12, mean * 1e12))

    # Arrivals are the sample of training symbol 0 with no delay
    expected = [(frame * 1024 - 300) * OVERSAMPLE for frame in info.arrival_frames]
    assert np.allclose(info.arrivals, expected)
    assert abs(states[1] - states[0] - dgd_ps * 1e-12) < DELAY_LIMIT, states
    assert abs(states.mean()) < DELAY_LIMIT, states
    assert abs(mean) < DELAY_LIMIT, mean

    # PDL is in the field, as the ratio of the response's singular values
    gains = np.linalg.svd(matrices[int(np.argmin(np.abs(centers)))], compute_uv=False)
    assert abs(20 * np.log10(gains[0] / gains[1]) - pdl_db) < 0.01, gains


@pytest.mark.parametrize("cd_ps_nm", [-4000.0, 4000.0])
def test_cd_delay_about_transmit_carrier(tmp_path, cd_ps_nm):
    """With the carrier 1.5 GHz above the oscillator, the fitted response
    about the transmit carrier has no group delay at the carrier and the
    slope -lambda^2 D / c, so a positive dispersion delays the lower
    frequencies. The arrivals are those of the transmit carrier."""
    offset = 1.5e9
    config = emu.ChannelConfig(cd_ps_nm=cd_ps_nm, freq_offset_hz=offset)
    info = emu.generate(str(tmp_path), config, 4 * 1024, seed=37, frame_len=1024,
                        train_len=64, pilot_gap=32, start_symbol=500,
                        oversample=OVERSAMPLE)
    symbols = np.load(str(tmp_path / "meta.npz"))["symbols"].astype(complex)
    _, sample_rate, _, lanes = emu.read_field(info.field_path)
    field = np.stack([lanes[:, 0] + 1j * lanes[:, 1], lanes[:, 2] + 1j * lanes[:, 3]])
    freq = np.fft.fftfreq(field.shape[1], d=1.0 / sample_rate)

    # Back to the transmit carrier before the fit
    time = np.arange(field.shape[1]) / sample_rate
    field = field * np.exp(-2j * np.pi * offset * time)
    centers, matrices = channel_response(field, symbols, freq)
    phase = np.unwrap(np.angle(np.linalg.det(matrices))) / 2.0
    curvature, slope, _ = np.polyfit(centers, phase, 2)
    carrier_delay = -slope / (2 * np.pi)
    expected = -channel.WAVELENGTH ** 2 * cd_ps_nm * 1e-3 / channel.LIGHT_SPEED
    delay_slope = -curvature / np.pi
    print("CD %+.0f ps/nm: delay at the carrier %.4f ps, delay slope %.4e s/Hz (expected %.4e)"
          % (cd_ps_nm, carrier_delay * 1e12, delay_slope, expected))

    expected_arrivals = [(frame * 1024 - 500) * OVERSAMPLE for frame in info.arrival_frames]
    assert np.allclose(info.arrivals, expected_arrivals)
    assert abs(carrier_delay) < DELAY_LIMIT, carrier_delay
    assert abs(delay_slope / expected - 1.0) < 0.01, delay_slope
    below = -(phase[centers < 0][-1] - phase[centers < 0][0]) / (
        2 * np.pi * (centers[centers < 0][-1] - centers[centers < 0][0]))
    above = -(phase[centers > 0][-1] - phase[centers > 0][0]) / (
        2 * np.pi * (centers[centers > 0][-1] - centers[centers > 0][0]))
    assert np.sign(below - above) == np.sign(cd_ps_nm), (below, above)


def test_y_phase_turns_y_alone(tmp_path):
    """A Y turn multiplies the received Y field by its phasor and leaves X."""
    turn = 2.262
    common = dict(sop_start=2.14, sop_phase=-2.86, carrier_phase=0.3, freq_offset_hz=0.4e9)
    plain = emu.generate(str(tmp_path / "plain"), emu.ChannelConfig(**common), 4096, 11,
                         frame_len=1024, train_len=64, pilot_gap=32, start_symbol=0)
    turned = emu.generate(str(tmp_path / "turned"), emu.ChannelConfig(y_phase=turn, **common),
                          4096, 11, frame_len=1024, train_len=64, pilot_gap=32, start_symbol=0)
    _, _, _, before = emu.read_field(plain.field_path)
    _, _, _, after = emu.read_field(turned.field_path)
    x_before = before[:, 0] + 1j * before[:, 1]
    y_before = before[:, 2] + 1j * before[:, 3]
    x_after = after[:, 0] + 1j * after[:, 1]
    y_after = after[:, 2] + 1j * after[:, 3]
    assert np.allclose(x_after, x_before, atol=1e-5)
    assert np.allclose(y_after, y_before * np.exp(1j * turn), atol=1e-5)
