# ============================================================================
# field.py : received field generation and the files the testbench reads
# ============================================================================
import dataclasses
import json
import os
import struct

import numpy as np

from . import channel
from .transmitter import (SYMBOL_RATE, FrameLayout, build_symbols, garble_trainings,
                          shape_spectrum)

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
    sop_phase: float = 0.0
    linewidth_hz: float = 0.0
    freq_offset_hz: float = 0.0
    carrier_phase: float = 0.0
    y_phase: float = 0.0
    phase_jumps: tuple = ()
    garbled_trainings: tuple = ()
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


# Records up to WHOLE_LIMIT samples are generated whole, as one periodic
# block. Longer ones go through overlap-save blocks of BLOCK_SAMPLES with
# BLOCK_GUARD samples either side, so that memory does not grow with the
# record. The guard holds the root-raised-cosine tails and a spread of 1,024
# symbols, far more than 10,000 ps/nm gives.
WHOLE_LIMIT   = 1 << 23
BLOCK_SAMPLES = 1 << 21
BLOCK_GUARD   = 1 << 13

# Stream numbers of the blocked record's own generators
WIENER_STREAM = 1
NOISE_STREAM  = 2
GARBLE_STREAM = 3


def generate(directory, config, n_symbols, seed, frame_len=8192, train_len=64,
             pilot_gap=32, oversample=8, start_symbol=None):
    """Write field.bin, arrivals.txt, meta.json and meta.npz into directory.

    The record starts at superframe symbol start_symbol. Each phase jump is a
    (symbol index in the record, radians) pair added to the oscillator phase.
    A garbled training is named by its superframe number, the number that
    arrivals.txt gives its arrival.
    """
    os.makedirs(directory, exist_ok=True)
    rng = np.random.default_rng(seed)
    layout = FrameLayout(frame_len, train_len, pilot_gap)
    if start_symbol is None:
        start_symbol = int(rng.integers(0, frame_len))

    # ---- Transmit symbols ----------------------------------------------------
    n_frames = (start_symbol + n_symbols + frame_len - 1) // frame_len
    symbols, bits = build_symbols(layout, config.mod16, n_frames, rng)
    if config.garbled_trainings:
        garble_trainings(symbols, layout, config.mod16, config.garbled_trainings,
                         np.random.default_rng((seed, GARBLE_STREAM)))
    symbols = symbols[:, start_symbol:start_symbol + n_symbols]
    symbols = transmit_pattern(symbols, config.pattern)

    # ---- Channel and field file ------------------------------------------------
    sample_rate = oversample * SYMBOL_RATE
    n_samples = n_symbols * oversample
    noise_var = 0.0 if config.esn0_db is None else channel.noise_variance(config.esn0_db)
    path = os.path.join(directory, "field.bin")
    with open(path, "wb") as handle:
        handle.write(struct.pack(FIELD_HEADER, FIELD_MAGIC, oversample, 0, n_samples,
                                 sample_rate, noise_var))
        if n_samples <= WHOLE_LIMIT:
            _write_lanes(handle, _whole_field(symbols, config, oversample, rng))
        else:
            for field in _field_blocks(symbols, config, oversample, seed):
                _write_lanes(handle, field)

    # ---- Training arrivals at the transmit carrier ---------------------------
    first = (start_symbol + frame_len - 1) // frame_len
    frames = np.arange(first, n_frames)
    arrivals = ((frames * frame_len - start_symbol) * oversample).astype(float)

    # ---- Description ------------------------------------------------------------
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


def _write_lanes(handle, field):
    lanes = np.empty((field.shape[1], 4), dtype=np.float32)
    lanes[:, 0] = field[0].real
    lanes[:, 1] = field[0].imag
    lanes[:, 2] = field[1].real
    lanes[:, 3] = field[1].imag
    handle.write(lanes.tobytes())


def _static_channel(symbols, config, oversample):
    """Shaping, CD, PMD and PDL of a periodic stretch of symbols."""
    spectrum, freq = shape_spectrum(symbols, oversample)
    if config.cd_ps_nm:
        spectrum *= channel.cd_response(freq, config.cd_ps_nm)
    spectrum = channel.apply_static_polarization(
        spectrum, freq, config.dgd_ps, config.pmd_angle, config.pdl_db, config.pdl_angle)
    return np.fft.ifft(spectrum, axis=1)


def _add_jumps(phase, config, oversample, first_sample):
    phase += config.carrier_phase
    for symbol_index, jump in config.phase_jumps:
        phase[max(0, int(symbol_index) * oversample - first_sample):] += jump


def _turn_y(field, config):
    """Phase of the received Y polarization alone, on top of the carrier."""
    if config.y_phase:
        field[1] *= np.exp(1j * config.y_phase)


def _whole_field(symbols, config, oversample, rng):
    sample_rate = oversample * SYMBOL_RATE
    field = _static_channel(symbols, config, oversample)
    n_samples = field.shape[1]
    field = channel.apply_sop_rotation(field, sample_rate, config.sop_rad_s, config.sop_start,
                                       phase=config.sop_phase)
    phase = channel.oscillator_phase(n_samples, sample_rate, config.freq_offset_hz,
                                     config.linewidth_hz, rng)
    _add_jumps(phase, config, oversample, 0)
    field *= np.exp(1j * phase)
    _turn_y(field, config)
    if config.esn0_db is not None:
        noise, _ = channel.band_noise(n_samples, sample_rate, config.esn0_db, rng)
        field += noise
    return field


class _NoiseSegments:
    """White noise of the blocked record, one generator per output block.

    The record is periodic, so a guard before the first block or past the
    last one reads the other end. The last three segments are kept, which
    covers the guards of one block.
    """

    def __init__(self, n_samples, length, sample_rate, esn0_db, seed):
        self.n_samples = n_samples
        self.length = length
        self.sample_rate = sample_rate
        self.esn0_db = esn0_db
        self.seed = seed
        self.count = (n_samples + length - 1) // length
        self.kept = {}

    def segment(self, index):
        index %= self.count
        if index not in self.kept:
            size = min(self.length, self.n_samples - index * self.length)
            rng = np.random.default_rng((self.seed, NOISE_STREAM, index))
            if len(self.kept) >= 3:
                del self.kept[next(iter(self.kept))]
            self.kept[index] = channel.white_noise(size, self.sample_rate, self.esn0_db, rng)
        return self.kept[index]

    def span(self, first, count):
        parts = []
        sample = first % self.n_samples
        while count > 0:
            index = sample // self.length
            offset = sample - index * self.length
            values = self.segment(index)[:, offset:offset + count]
            parts.append(values)
            count -= values.shape[1]
            sample = (sample + values.shape[1]) % self.n_samples
        return np.concatenate(parts, axis=1)


def _field_blocks(symbols, config, oversample, seed):
    """The received field in output blocks of BLOCK_SAMPLES less both guards."""
    sample_rate = oversample * SYMBOL_RATE
    n_symbols = symbols.shape[1]
    n_samples = n_symbols * oversample
    length = BLOCK_SAMPLES - 2 * BLOCK_GUARD
    noise = None
    if config.esn0_db is not None:
        noise = _NoiseSegments(n_samples, length, sample_rate, config.esn0_db, seed)
    wiener = 0.0

    for block, first in enumerate(range(0, n_samples, length)):
        count = min(length, n_samples - first)
        lead = (first - BLOCK_GUARD) // oversample
        taken = np.arange(lead, lead + BLOCK_SAMPLES // oversample) % n_symbols
        field = _static_channel(symbols[:, taken], config, oversample)
        field = field[:, BLOCK_GUARD:BLOCK_GUARD + count]
        field = channel.apply_sop_rotation(field, sample_rate, config.sop_rad_s,
                                           config.sop_start, first, config.sop_phase)

        phase = 2.0 * np.pi * config.freq_offset_hz * (first + np.arange(count)) / sample_rate
        if config.linewidth_hz:
            rng = np.random.default_rng((seed, WIENER_STREAM, block))
            walk = channel.wiener_phase(count, sample_rate, config.linewidth_hz, rng,
                                        first, wiener)
            wiener = walk[-1]
            phase += walk
        _add_jumps(phase, config, oversample, first)
        field *= np.exp(1j * phase)
        _turn_y(field, config)

        if noise is not None:
            white = noise.span(first - BLOCK_GUARD, BLOCK_SAMPLES)
            field += channel.band_limit(white, sample_rate)[:, BLOCK_GUARD:BLOCK_GUARD + count]
        yield field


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
