# ============================================================================
# channel.py : fiber, polarization and receiver-oscillator impairments
# ============================================================================
import numpy as np

from .transmitter import SYMBOL_RATE

LIGHT_SPEED = 299792458.0
WAVELENGTH  = 1550e-9


def cd_response(freq, cd_ps_nm):
    """Field transfer of the accumulated dispersion, f relative to the transmit carrier.

    The baseband is exp(+j 2 pi f t), so the group delay is -lambda^2 D f / c
    and a positive D delays the lower frequencies.
    """
    dispersion = cd_ps_nm * 1e-3
    return np.exp(1j * np.pi * WAVELENGTH ** 2 * dispersion * freq ** 2 / LIGHT_SPEED)


def rotation(angle):
    cos, sin = np.cos(angle), np.sin(angle)
    return np.array([[cos, -sin], [sin, cos]])


def apply_static_polarization(spectrum, freq, dgd_ps, pmd_angle, pdl_db, pdl_angle):
    """First-order PMD then PDL, both in the frequency domain.

    The two principal states are delayed by -DGD/2 and +DGD/2, so the mean
    delay is zero and the arrival at the transmit carrier does not move.
    """
    out = spectrum
    if dgd_ps:
        half = 0.5 * dgd_ps * 1e-12
        delay = np.stack([np.exp(2j * np.pi * freq * half),
                          np.exp(-2j * np.pi * freq * half)])
        frame = rotation(pmd_angle)
        principal = frame.T @ out
        out = frame @ (principal * delay)
    if pdl_db:
        gain = np.array([10.0 ** (pdl_db / 40.0), 10.0 ** (-pdl_db / 40.0)])
        frame = rotation(pdl_angle)
        out = frame @ ((frame.T @ out) * gain[:, None])
    return out


def jones_matrix(freq, dgd_ps, pmd_angle, pdl_db, pdl_angle):
    """The matrices of apply_static_polarization, shape (n, 2, 2)."""
    freq = np.asarray(freq, dtype=float)
    half = 0.5 * dgd_ps * 1e-12
    delay = np.zeros((freq.size, 2, 2), dtype=complex)
    delay[:, 0, 0] = np.exp(2j * np.pi * freq * half)
    delay[:, 1, 1] = np.exp(-2j * np.pi * freq * half)
    pmd = rotation(pmd_angle)
    pdl = rotation(pdl_angle)
    gain = np.diag([10.0 ** (pdl_db / 40.0), 10.0 ** (-pdl_db / 40.0)])
    return (pdl @ gain @ pdl.T) @ (pmd @ delay @ pmd.T)


def static_polarization(config):
    """Jones matrices of the static PMD and PDL against frequency in symbol rates.

    CD and the SOP rotation are unitary and the noise is added after them,
    so they leave any receiver's SNR unchanged and are left out.
    """
    def channel(freq):
        return jones_matrix(np.asarray(freq) * SYMBOL_RATE, config.dgd_ps, config.pmd_angle,
                            config.pdl_db, config.pdl_angle)
    return channel


def apply_sop_rotation(field, sample_rate, sop_rad_s, start_angle=0.0, first_sample=0,
                       phase=0.0):
    """Jones rotation at half the given Stokes-space rate in rad/s.

    A nonzero phase turns the rotation into the general unitary
    [[c, -s e^-jp], [s e^jp, c]], which no real rotation reaches.
    """
    if not sop_rad_s and not start_angle:
        return field
    time = (first_sample + np.arange(field.shape[1])) / sample_rate
    angle = start_angle + 0.5 * sop_rad_s * time
    cos, sin = np.cos(angle), np.sin(angle)
    turn = np.exp(1j * phase)
    return np.stack([cos * field[0] - sin * np.conj(turn) * field[1],
                     sin * turn * field[0] + cos * field[1]])


def oscillator_phase(n_samples, sample_rate, freq_offset_hz, linewidth_hz, rng,
                     first_sample=0, start_phase=0.0):
    """Frequency offset plus a Wiener phase of the combined linewidth.

    A block that continues a record gives its first sample and the Wiener
    phase reached at the sample before it.
    """
    time = (first_sample + np.arange(n_samples)) / sample_rate
    phase = 2.0 * np.pi * freq_offset_hz * time
    if linewidth_hz:
        phase = phase + wiener_phase(n_samples, sample_rate, linewidth_hz, rng,
                                     first_sample, start_phase)
    return phase


def wiener_phase(n_samples, sample_rate, linewidth_hz, rng, first_sample=0, start_phase=0.0):
    sigma = np.sqrt(2.0 * np.pi * linewidth_hz / sample_rate)
    steps = rng.normal(0.0, sigma, n_samples)
    if first_sample == 0:
        steps[0] = 0.0
    return start_phase + np.cumsum(steps)


def noise_variance(esn0_db):
    """Complex noise variance of a unit-power symbol's sample at Es/N0."""
    return 2.0 / 10.0 ** (esn0_db / 10.0)


def white_noise(n_samples, sample_rate, esn0_db, rng):
    """Complex white noise of both polarizations at the density N0 of Es/N0."""
    oversample = sample_rate / SYMBOL_RATE
    esn0 = 10.0 ** (esn0_db / 10.0)
    white_var = oversample / esn0
    white = (rng.normal(size=(2, n_samples)) + 1j * rng.normal(size=(2, n_samples)))
    white *= np.sqrt(white_var / 2.0)
    return white


def band_limit(white, sample_rate):
    """White noise cut to |f| < symbol rate on the record's own frequency grid."""
    freq = np.fft.fftfreq(white.shape[1], d=1.0 / sample_rate)
    spectrum = np.fft.fft(white, axis=1)
    spectrum[:, np.abs(freq) >= SYMBOL_RATE] = 0.0
    return np.fft.ifft(spectrum, axis=1)


def band_noise(n_samples, sample_rate, esn0_db, rng):
    """Complex AWGN of both polarizations, flat over |f| < symbol rate.

    The density N0 follows from Es/N0 with Es the energy of a unit-power
    symbol, so the per-sample variance is 2/(Es/N0) inside the band that two
    samples per symbol can hold.
    """
    white = white_noise(n_samples, sample_rate, esn0_db, rng)
    return band_limit(white, sample_rate), noise_variance(esn0_db)
