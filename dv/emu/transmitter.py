# ============================================================================
# transmitter.py : superframe symbols and root-raised-cosine shaping
# ============================================================================
import numpy as np

SYMBOL_RATE = 25.6e9
ROLL_OFF    = 0.2

# ---- Sequence generators -----------------------------------------------------
#                 width  tap high  tap low  seed X   seed Y
TRAINING_PRBS = (15,    14,       13,      0x0001,  0x2AAB)
PILOT_PRBS    = (9,     8,        4,       0x1FF,   0x0AA)


def prbs(count, width, tap_high, tap_low, seed):
    state = seed
    mask = (1 << width) - 1
    out = np.empty(count, dtype=np.uint8)
    for index in range(count):
        bit = ((state >> tap_high) ^ (state >> tap_low)) & 1
        state = ((state << 1) | bit) & mask
        out[index] = bit
    return out


def qpsk_points(bits):
    return (1.0 - 2.0 * bits[0::2]) + 1j * (1.0 - 2.0 * bits[1::2])


def gray_levels(high, low):
    # 00 +3, 01 +1, 11 -1, 10 -3
    magnitude = np.where(low == 1, 1.0, 3.0)
    return np.where(high == 1, -magnitude, magnitude)


def map_payload(bits, mod16):
    bits = np.asarray(bits, dtype=np.uint8)
    if not mod16:
        return qpsk_points(bits) / np.sqrt(2.0)
    groups = bits.reshape(-1, 4)
    real = gray_levels(groups[:, 0], groups[:, 1])
    imag = gray_levels(groups[:, 2], groups[:, 3])
    return (real + 1j * imag) / np.sqrt(10.0)


class FrameLayout:

    def __init__(self, frame_len=8192, train_len=64, pilot_gap=32):
        self.frame_len = frame_len
        self.train_len = train_len
        self.pilot_gap = pilot_gap
        index = np.arange(frame_len)
        self.is_pilot = (index >= train_len) & (index % pilot_gap == 0)
        self.is_training = index < train_len
        self.is_payload = ~(self.is_pilot | self.is_training)
        self.n_pilot = int(self.is_pilot.sum())
        self.n_payload = int(self.is_payload.sum())

    def bits_per_pol(self, mod16):
        return self.n_payload * (4 if mod16 else 2)

    def known_symbols(self, mod16):
        """Training and pilot symbols of both polarizations at unit power scale."""
        scale = 3.0 / np.sqrt(10.0) if mod16 else 1.0 / np.sqrt(2.0)
        out = np.zeros((2, self.frame_len), dtype=complex)
        for pol in range(2):
            width, high, low = TRAINING_PRBS[:3]
            train = qpsk_points(prbs(2 * self.train_len, width, high, low,
                                     TRAINING_PRBS[3 + pol]))
            width, high, low = PILOT_PRBS[:3]
            pilot = qpsk_points(prbs(2 * self.n_pilot, width, high, low,
                                     PILOT_PRBS[3 + pol]))
            out[pol, self.is_training] = scale * train
            out[pol, self.is_pilot] = scale * pilot
        return out

    def word_counts(self, P):
        """Payload symbols per polarization in each P-symbol word of a superframe."""
        return self.is_payload.reshape(-1, P).sum(axis=1)


def build_symbols(layout, mod16, n_superframes, rng):
    """Superframes of both polarizations and their payload bits."""
    known = layout.known_symbols(mod16)
    bits = rng.integers(0, 2, size=(n_superframes, 2, layout.bits_per_pol(mod16)),
                        dtype=np.uint8)
    symbols = np.empty((2, n_superframes * layout.frame_len), dtype=complex)
    for frame in range(n_superframes):
        block = known.copy()
        for pol in range(2):
            block[pol, layout.is_payload] = map_payload(bits[frame, pol], mod16)
        symbols[:, frame * layout.frame_len:(frame + 1) * layout.frame_len] = block
    return symbols, bits


def garble_trainings(symbols, layout, mod16, frames, rng):
    """Send the training symbols off the pilot grid of the given superframes
    as random points of the training's own level. Symbols on the pilot grid
    are kept."""
    scale = 3.0 / np.sqrt(10.0) if mod16 else 1.0 / np.sqrt(2.0)
    offsets = np.flatnonzero(layout.is_training & (np.arange(layout.frame_len)
                                                   % layout.pilot_gap != 0))
    for frame in frames:
        for pol in range(2):
            bits = rng.integers(0, 2, size=2 * offsets.size, dtype=np.uint8)
            symbols[pol, frame * layout.frame_len + offsets] = scale * qpsk_points(bits)
    return symbols


def rrc_response(freq, symbol_rate=SYMBOL_RATE, roll_off=ROLL_OFF):
    """Root-raised-cosine amplitude, 1 in the passband."""
    edge_low = (1.0 - roll_off) * symbol_rate / 2.0
    edge_high = (1.0 + roll_off) * symbol_rate / 2.0
    magnitude = np.abs(freq)
    out = np.zeros_like(magnitude)
    out[magnitude <= edge_low] = 1.0
    band = (magnitude > edge_low) & (magnitude < edge_high)
    out[band] = np.sqrt(0.5 * (1.0 + np.cos(np.pi / (roll_off * symbol_rate)
                                            * (magnitude[band] - edge_low))))
    return out


def shape_spectrum(symbols, oversample):
    """Spectrum of the shaped, oversampled transmit field (circular record).

    Symbol n peaks at sample n * oversample. The RRC response is scaled by the
    oversampling factor, which gives unit average power for unit-power symbols.
    """
    n_pol, n_symbols = symbols.shape
    n_samples = n_symbols * oversample
    impulses = np.zeros((n_pol, n_samples), dtype=complex)
    impulses[:, ::oversample] = symbols
    freq = np.fft.fftfreq(n_samples, d=1.0 / (oversample * SYMBOL_RATE))
    return np.fft.fft(impulses, axis=1) * (oversample * rrc_response(freq)), freq
