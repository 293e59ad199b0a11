# ============================================================================
# field.py : received field generation and the files the testbench reads
# ============================================================================
import dataclasses
import json
import os
import struct

import numpy as np

from . import channel
from .transmitter import SYMBOL_RATE, FrameLayout, build_symbols, shape_spectrum

FIELD_MAGIC  = b"DTFIELD1"
FIELD_HEADER = "<8siiqdd"


@dataclasses.dataclass
class ChannelConfig:
    mod16: bool = False
    esn0_db: float = None
    cd_ps_nm: float = 0.0
    dgd_ps: float = 0.0
    pmd_angle: float = 0.0
    pdl_db: float = 0.0
    pdl_angle: float = 0.0
    sop_rad_s: float = 0.0
    sop_start: float = 0.0
    linewidth_hz: float = 0.0
    freq_offset_hz: float = 0.0
    phase_jumps: tuple = ()
    pattern: str = "frame"


@dataclasses.dataclass
class FieldInfo:
    directory: str
    oversample: int
    sample_rate: float
    n_samples: int
    noise_var: float
    start_symbol: int
    arrivals: np.ndarray
    arrival_frames: np.ndarray
    bits: np.ndarray
    layout: FrameLayout
    config: ChannelConfig

    @property
    def field_path(self):
        return os.path.join(self.directory, "field.bin")

    @property
    def arrivals_path(self):
        return os.path.join(self.directory, "arrivals.txt")


def transmit_pattern(symbols, pattern):
    """Replace the superframes by an unmodulated stream when asked.

    "constant" sends one QPSK point on both polarizations. "dotting" turns
    the point by a half turn per symbol on X and a quarter turn on Y, which
    keeps a clock tone and two independent polarizations, while every
    differential product of a polarization is the same. The random draws are
    made as for superframes, so the noise and oscillator of the same seed are
    unchanged.
    """
    point = (1.0 + 1.0j) / np.sqrt(2.0)
    if pattern == "frame":
        return symbols
    if pattern == "constant":
        return np.full_like(symbols, point)
    if pattern == "dotting":
        index = np.arange(symbols.shape[1])
        turns = np.stack([(-1.0) ** index, 1j ** index])
        return (point * turns).astype(symbols.dtype)
    raise ValueError("unknown transmit pattern %r" % pattern)


def generate(directory, config, n_symbols, seed, frame_len=8192, train_len=64,
             pilot_gap=32, oversample=8, start_symbol=None):
    """Write field.bin, arrivals.txt, meta.json and meta.npz into directory.

    The record starts at superframe symbol start_symbol. Each phase jump is a
    (symbol index in the record, radians) pair added to the oscillator phase.
    """
    os.makedirs(directory, exist_ok=True)
    rng = np.random.default_rng(seed)
    layout = FrameLayout(frame_len, train_len, pilot_gap)
    if start_symbol is None:
        start_symbol = int(rng.integers(0, frame_len))

    # ---- Transmit symbols ----------------------------------------------------
    n_frames = (start_symbol + n_symbols + frame_len - 1) // frame_len
    symbols, bits = build_symbols(layout, config.mod16, n_frames, rng)
    symbols = symbols[:, start_symbol:start_symbol + n_symbols]
    symbols = transmit_pattern(symbols, config.pattern)

    # ---- Static channel in the frequency domain ------------------------------
    sample_rate = oversample * SYMBOL_RATE
    spectrum, freq = shape_spectrum(symbols, oversample)
    if config.cd_ps_nm:
        spectrum *= channel.cd_response(freq, config.cd_ps_nm)
    spectrum = channel.apply_static_polarization(
        spectrum, freq, config.dgd_ps, config.pmd_angle, config.pdl_db, config.pdl_angle)
    field = np.fft.ifft(spectrum, axis=1)
    del spectrum

    # ---- Time-varying polarization and oscillator ----------------------------
    n_samples = field.shape[1]
    field = channel.apply_sop_rotation(field, sample_rate, config.sop_rad_s, config.sop_start)
    phase = channel.oscillator_phase(n_samples, sample_rate, config.freq_offset_hz,
                                     config.linewidth_hz, rng)
    for symbol_index, jump in config.phase_jumps:
        phase[int(symbol_index) * oversample:] += jump
    field *= np.exp(1j * phase)

    noise_var = 0.0
    if config.esn0_db is not None:
        noise, noise_var = channel.band_noise(n_samples, sample_rate, config.esn0_db, rng)
        field += noise

    # ---- Training arrivals at the transmit carrier ---------------------------
    first = (start_symbol + frame_len - 1) // frame_len
    frames = np.arange(first, n_frames)
    arrivals = ((frames * frame_len - start_symbol) * oversample).astype(float)

    # ---- Files ----------------------------------------------------------------
    path = os.path.join(directory, "field.bin")
    with open(path, "wb") as handle:
        handle.write(struct.pack(FIELD_HEADER, FIELD_MAGIC, oversample, 0, n_samples,
                                 sample_rate, noise_var))
        lanes = np.empty((n_samples, 4), dtype=np.float32)
        lanes[:, 0] = field[0].real
        lanes[:, 1] = field[0].imag
        lanes[:, 2] = field[1].real
        lanes[:, 3] = field[1].imag
        handle.write(lanes.tobytes())
    with open(os.path.join(directory, "arrivals.txt"), "w") as handle:
        for frame, arrival in zip(frames, arrivals):
            handle.write("%d %.6f\n" % (frame, arrival))
    description = dataclasses.asdict(config)
    description.update(seed=seed, n_symbols=n_symbols, frame_len=frame_len,
                       train_len=train_len, pilot_gap=pilot_gap, oversample=oversample,
                       sample_rate=sample_rate, noise_var=noise_var,
                       start_symbol=start_symbol)
    with open(os.path.join(directory, "meta.json"), "w") as handle:
        json.dump(description, handle, indent=1, default=float)
    np.savez_compressed(os.path.join(directory, "meta.npz"), bits=bits,
                        arrivals=arrivals, arrival_frames=frames,
                        symbols=symbols.astype(np.complex64))

    return FieldInfo(directory, oversample, sample_rate, n_samples, noise_var,
                     start_symbol, arrivals, frames, bits, layout, config)


def read_field(path):
    """Header values and the (n, 4) float32 lanes of a field file."""
    with open(path, "rb") as handle:
        header = handle.read(struct.calcsize(FIELD_HEADER))
        magic, oversample, _, n_samples, sample_rate, noise_var = struct.unpack(
            FIELD_HEADER, header)
        if magic != FIELD_MAGIC:
            raise ValueError("%s is not a field file" % path)
        lanes = np.fromfile(handle, dtype=np.float32, count=4 * n_samples)
    return oversample, sample_rate, noise_var, lanes.reshape(n_samples, 4)
