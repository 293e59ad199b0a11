# ============================================================================
# test_top_emulator.py : channel emulator physics and ADC model self-test
# ============================================================================
import os
import subprocess

import numpy as np
import pytest

import emu
import tbrun
from emu import channel, transmitter
from dtmodel import frame as model_frame

SAMPLE_RATE = 8 * emu.SYMBOL_RATE


def pulse(n_samples, center, width, carrier=0.0):
    time = np.arange(n_samples)
    envelope = np.exp(-0.5 * ((time - center) / width) ** 2)
    return envelope * np.exp(2j * np.pi * carrier * time / SAMPLE_RATE)


def centroid(field):
    power = np.abs(field) ** 2
    return np.sum(np.arange(field.size) * power) / np.sum(power)


def through(field, response):
    return np.fft.ifft(np.fft.fft(field) * response)


# ---- Transmitter ---------------------------------------------------------------

def test_known_symbols_match_model():
    """Training and pilots agree with the model's own generator."""
    layout = transmitter.FrameLayout(8192, 64, 32)
    reference = model_frame.Frame(8192, 64, 32)
    for mod16, scale in ((False, 1 / np.sqrt(2)), (True, 3 / np.sqrt(10))):
        known = layout.known_symbols(mod16)
        for pol in range(2):
            expected = reference.known_symbols(pol, mod16) / (3 if mod16 else 1) * scale
            assert np.allclose(known[pol], expected)
    assert layout.n_payload == 7874 and layout.n_pilot == 254


def test_gray_levels():
    bits = np.array([0, 0, 1, 0, 0, 1, 1, 1, 1, 1, 0, 0, 1, 0, 0, 1], dtype=np.uint8)
    points = transmitter.map_payload(bits, True) * np.sqrt(10)
    assert np.allclose(points, [3 - 3j, 1 - 1j, -1 + 3j, -3 + 1j])
    points = transmitter.map_payload(np.array([0, 1, 1, 0]), False) * np.sqrt(2)
    assert np.allclose(points, [1 - 1j, -1 + 1j])


def test_shaping_power_and_zero_isi():
    rng = np.random.default_rng(11)
    layout = transmitter.FrameLayout(256, 16, 8)
    symbols, _ = transmitter.build_symbols(layout, False, 16, rng)
    spectrum, freq = transmitter.shape_spectrum(symbols, 8)
    field = np.fft.ifft(spectrum, axis=1)
    power = np.mean(np.abs(field) ** 2, axis=1)
    assert np.allclose(power, 1.0, atol=0.02)
    matched = np.fft.ifft(spectrum * transmitter.rrc_response(freq), axis=1)[:, ::8]
    assert np.max(np.abs(matched - symbols)) < 1e-3


# ---- Channel -------------------------------------------------------------------

def test_cd_group_delay():
    """Group delay -lambda^2 D f / c, so a fiber of positive D delays a pulse
    below the carrier and advances one above it, and none at the carrier."""
    n_samples = 1 << 16
    freq = np.fft.fftfreq(n_samples, d=1 / SAMPLE_RATE)
    for carrier in (5e9, -5e9, 0.0):
        launch = pulse(n_samples, n_samples / 2, 400, carrier)
        for cd in (1000.0, -2500.0):
            out = through(launch, channel.cd_response(freq, cd))
            delay = (centroid(out) - centroid(launch)) / SAMPLE_RATE
            expected = -channel.WAVELENGTH ** 2 * cd * 1e-3 * carrier / channel.LIGHT_SPEED
            assert abs(delay - expected) < 0.5e-12, (carrier, cd, delay, expected)
            if cd > 0 and carrier:
                assert np.sign(delay) == -np.sign(carrier)


def test_pmd_and_pdl():
    n_samples = 1 << 14
    freq = np.fft.fftfreq(n_samples, d=1 / SAMPLE_RATE)
    launch = pulse(n_samples, n_samples / 2, 40)
    angle = 0.4
    for state, sign in ((0, -1), (1, +1)):
        jones = channel.rotation(angle)[:, state]
        field = np.outer(jones, launch)
        out = np.fft.ifft(channel.apply_static_polarization(
            np.fft.fft(field, axis=1), freq, 20.0, angle, 0.0, 0.0), axis=1)
        delay = (centroid(out[0] * 0 + np.sqrt(np.abs(out[0]) ** 2 + np.abs(out[1]) ** 2))
                 - centroid(launch)) / SAMPLE_RATE
        assert abs(delay - sign * 10e-12) < 0.2e-12
    field = np.stack([launch, np.zeros_like(launch)])
    out = channel.apply_static_polarization(field, freq, 0.0, 0.0, 3.0, 0.0)
    field = np.stack([np.zeros_like(launch), launch])
    out_other = channel.apply_static_polarization(field, freq, 0.0, 0.0, 3.0, 0.0)
    ratio = np.sum(np.abs(out) ** 2) / np.sum(np.abs(out_other) ** 2)
    assert abs(10 * np.log10(ratio) - 3.0) < 1e-9


def test_sop_rotation_rate():
    n_samples = 4096
    field = np.stack([np.ones(n_samples), np.zeros(n_samples)]).astype(complex)
    out = channel.apply_sop_rotation(field, SAMPLE_RATE, 5e8)
    angle = np.unwrap(np.arctan2(out[1].real, out[0].real))
    time = np.arange(n_samples) / SAMPLE_RATE
    assert np.allclose(angle, 0.5 * 5e8 * time, atol=1e-12)


def test_phase_noise_and_offset():
    rng = np.random.default_rng(5)
    n_samples = 1 << 20
    linewidth = 2e6
    phase = channel.oscillator_phase(n_samples, SAMPLE_RATE, 0.0, linewidth, rng)
    lag = 64
    increments = phase[lag:] - phase[:-lag]
    expected = 2 * np.pi * linewidth * lag / SAMPLE_RATE
    assert abs(np.var(increments) / expected - 1) < 0.05
    phase = channel.oscillator_phase(1000, SAMPLE_RATE, 1.5e9, 0.0, rng)
    assert np.allclose(np.diff(phase), 2 * np.pi * 1.5e9 / SAMPLE_RATE)


def test_noise_density_and_band():
    rng = np.random.default_rng(9)
    n_samples = 1 << 20
    noise, variance = channel.band_noise(n_samples, SAMPLE_RATE, 10.0, rng)
    assert abs(variance - 2 / 10.0) < 1e-12
    assert np.allclose(np.mean(np.abs(noise) ** 2, axis=1), variance, rtol=0.01)
    spectrum = np.abs(np.fft.fft(noise[0])) ** 2
    freq = np.fft.fftfreq(n_samples, d=1 / SAMPLE_RATE)
    assert np.max(spectrum[np.abs(freq) >= emu.SYMBOL_RATE]) < 1e-12 * np.max(spectrum)


def test_field_files_and_arrivals(tmp_path):
    config = emu.ChannelConfig(cd_ps_nm=0.0)
    info = emu.generate(str(tmp_path), config, 3 * 256, seed=4, frame_len=256, train_len=16,
                        pilot_gap=8, start_symbol=100)
    oversample, _, noise_var, lanes = emu.read_field(info.field_path)
    assert oversample == 8 and noise_var == 0.0
    field = lanes[:, 0] + 1j * lanes[:, 1]
    layout = transmitter.FrameLayout(256, 16, 8)
    known = layout.known_symbols(False)[0, :16]
    assert list(info.arrival_frames) == [1, 2, 3]

    # The matched filter at each arrival recovers the training sequence
    freq = np.fft.fftfreq(field.size, d=1 / SAMPLE_RATE)
    matched = np.fft.ifft(np.fft.fft(field) * transmitter.rrc_response(freq))
    for arrival in info.arrivals:
        start = int(arrival)
        symbols = matched[start:start + 16 * 8:8]
        assert np.max(np.abs(symbols - known)) < 1e-3


def test_garbled_training(tmp_path):
    """Only the training symbols off the pilot grid of the named superframes
    change, to QPSK points at the training's level, and the payload bits stay."""
    layout = transmitter.FrameLayout(256, 16, 8)
    plain = emu.ChannelConfig(cd_ps_nm=0.0)
    garbled = emu.ChannelConfig(cd_ps_nm=0.0, garbled_trainings=(2, 3))
    kept = emu.generate(str(tmp_path / "plain"), plain, 5 * 256, seed=6, frame_len=256,
                        train_len=16, pilot_gap=8, start_symbol=0)
    changed = emu.generate(str(tmp_path / "garbled"), garbled, 5 * 256, seed=6,
                           frame_len=256, train_len=16, pilot_gap=8, start_symbol=0)
    assert np.array_equal(kept.bits, changed.bits)
    before = np.load(os.path.join(kept.directory, "meta.npz"))["symbols"]
    after = np.load(os.path.join(changed.directory, "meta.npz"))["symbols"]

    offsets = np.flatnonzero(layout.is_training & (np.arange(256) % 8 != 0))
    allowed = np.zeros(before.shape[1], dtype=bool)
    for frame in (2, 3):
        allowed[frame * 256 + offsets] = True
    differs = np.any(before != after, axis=0)
    assert not np.any(differs & ~allowed)
    assert np.count_nonzero(differs) > offsets.size
    assert np.allclose(np.abs(after[:, allowed].real), np.sqrt(0.5), atol=1e-6)
    assert np.allclose(np.abs(after[:, allowed].imag), np.sqrt(0.5), atol=1e-6)


# ---- Blocked records -------------------------------------------------------------

def small_blocks(monkeypatch):
    monkeypatch.setattr(emu.field, "WHOLE_LIMIT", 0)
    monkeypatch.setattr(emu.field, "BLOCK_SAMPLES", 1 << 17)
    return emu.field.BLOCK_SAMPLES - 2 * emu.field.BLOCK_GUARD


def test_blocked_record_matches_whole(tmp_path, monkeypatch):
    """Without noise or linewidth, the overlap-save blocks give the periodic
    whole-record field to far below one ADC step (1/40 of unit amplitude)."""
    config = emu.ChannelConfig(cd_ps_nm=10000.0, dgd_ps=15.0, pmd_angle=0.4, pdl_db=3.0,
                               pdl_angle=1.0, sop_rad_s=500e3, sop_start=0.7,
                               freq_offset_hz=2.5e9, phase_jumps=((30000, 0.5),))
    whole = emu.generate(str(tmp_path / "whole"), config, 60000, seed=5)
    small_blocks(monkeypatch)
    blocked = emu.generate(str(tmp_path / "blocked"), config, 60000, seed=5)
    lanes_whole = emu.read_field(whole.field_path)[3]
    lanes_blocked = emu.read_field(blocked.field_path)[3]
    assert lanes_whole.shape == lanes_blocked.shape
    assert np.max(np.abs(lanes_whole - lanes_blocked)) < 1e-4
    assert np.array_equal(whole.bits, blocked.bits)
    assert np.array_equal(whole.arrivals, blocked.arrivals)


def test_blocked_noise_density_and_band(monkeypatch):
    length = small_blocks(monkeypatch)
    n_symbols = 1 << 16
    silent = np.zeros((2, n_symbols), dtype=complex)
    config = emu.ChannelConfig(esn0_db=10.0)
    noise = np.concatenate(list(emu.field._field_blocks(silent, config, 8, 3)), axis=1)
    variance = channel.noise_variance(10.0)
    assert np.allclose(np.mean(np.abs(noise) ** 2, axis=1), variance, rtol=0.02)
    joins = np.concatenate([np.arange(k * length - 256, k * length + 256)
                            for k in range(1, noise.shape[1] // length)])
    assert abs(np.mean(np.abs(noise[:, joins]) ** 2) / variance - 1) < 0.05
    spectrum = np.abs(np.fft.fft(noise[0])) ** 2
    freq = np.fft.fftfreq(noise.shape[1], d=1 / SAMPLE_RATE)
    inside = np.mean(spectrum[np.abs(freq) < 0.95 * emu.SYMBOL_RATE])
    outside = np.mean(spectrum[np.abs(freq) > 1.05 * emu.SYMBOL_RATE])
    assert outside < 1e-6 * inside


def test_blocked_phase_noise_continues(tmp_path, monkeypatch):
    """The Wiener phase runs on across block joins with the same increments."""
    length = small_blocks(monkeypatch)
    linewidth = 2e6
    config = emu.ChannelConfig(linewidth_hz=linewidth, pattern="constant")
    info = emu.generate(str(tmp_path), config, 1 << 16, seed=8, start_symbol=0)
    lanes = emu.read_field(info.field_path)[3].astype(float)
    point = (1.0 + 1.0j) / np.sqrt(2.0)
    phase = np.unwrap(np.angle((lanes[:, 0] + 1j * lanes[:, 1]) / point))
    lag = 64
    expected = 2 * np.pi * linewidth * lag / SAMPLE_RATE
    increments = phase[lag:] - phase[:-lag]
    assert abs(np.var(increments) / expected - 1) < 0.1
    across = np.array([phase[k * length + lag // 2] - phase[k * length - lag // 2]
                       for k in range(1, lanes.shape[0] // length)])
    assert np.max(np.abs(across)) < 6 * np.sqrt(expected)


# ---- ADC model -----------------------------------------------------------------

def test_adc_model_selftest(tmp_path):
    binary = str(tmp_path / "adc_test")
    sources = [os.path.join(tbrun.TB_DIR, "dt_adc_model_test.c"), tbrun.ADC_MODEL]
    subprocess.run(["gcc", "-O2", "-Wall", "-o", binary] + sources + ["-lm"], check=True)
    result = subprocess.run([binary, str(tmp_path)], stdout=subprocess.PIPE, text=True)
    print(result.stdout)
    assert result.returncode == 0 and result.stdout.strip().endswith("PASS")
