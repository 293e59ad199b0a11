# ============================================================================
# frame.py : superframe layout, PRBS sequences and Gray mapping
# ============================================================================
import numpy as np

TRAIN_SEEDS = (0x0001, 0x2AAB)
PILOT_SEEDS = (0x1FF, 0x0AA)

PAYLOAD  = 0
TRAINING = 1
PILOT    = 2


def prbs_bits(length, seed, width, tap_high, tap_low):
    """Fibonacci generator: new bit s[tap_high] ^ s[tap_low] enters at bit 0."""
    mask = (1 << width) - 1
    state = seed & mask
    bits = np.empty(length, dtype=np.int64)
    for index in range(length):
        bit = ((state >> tap_high) ^ (state >> tap_low)) & 1
        state = ((state << 1) | bit) & mask
        bits[index] = bit
    return bits


def qpsk_from_bits(bits):
    b0 = bits[0::2]
    b1 = bits[1::2]
    return (1 - 2 * b0) + 1j * (1 - 2 * b1)


# ---- Gray mapping per dimension ---------------------------------------------
PAM4_LEVEL = np.array([3, 1, -3, -1])


def gray_map(bits, mod16):
    """Bits (flat, in transmit order) to grid points: QPSK +-1, 16QAM +-1/+-3."""
    bits = np.asarray(bits, dtype=np.int64)
    if not mod16:
        return qpsk_from_bits(bits)
    groups = bits.reshape(-1, 4)
    level_i = PAM4_LEVEL[groups[:, 0] * 2 + groups[:, 1]]
    level_q = PAM4_LEVEL[groups[:, 2] * 2 + groups[:, 3]]
    return level_i + 1j * level_q


def _pam4_bits(level):
    high = (level < 0).astype(np.int64)
    low = (np.abs(level) < 2).astype(np.int64)
    return high, low


def gray_demap(points, mod16):
    """Hard decisions of grid-scaled points back to bits in transmit order."""
    points = np.asarray(points)
    if not mod16:
        out = np.empty((points.size, 2), dtype=np.int64)
        out[:, 0] = points.real < 0
        out[:, 1] = points.imag < 0
        return out.reshape(-1)
    out = np.empty((points.size, 4), dtype=np.int64)
    out[:, 0], out[:, 1] = _pam4_bits(points.real)
    out[:, 2], out[:, 3] = _pam4_bits(points.imag)
    return out.reshape(-1)


def slice_grid(points, mod16):
    """Nearest grid point of grid-scaled complex points."""
    if not mod16:
        return np.where(points.real < 0, -1, 1) + 1j * np.where(points.imag < 0, -1, 1)

    def pam(values):
        return np.clip(2 * np.floor(values / 2) + 1, -3, 3)
    return pam(points.real) + 1j * pam(points.imag)


# ---- Superframe --------------------------------------------------------------
class Frame:
    def __init__(self, frame_len=8192, train_len=64, pilot_gap=32):
        self.frame_len = frame_len
        self.train_len = train_len
        self.pilot_gap = pilot_gap

        index = np.arange(frame_len)
        self.kind = np.full(frame_len, PAYLOAD, dtype=np.int64)
        self.kind[(index >= train_len) & (index % pilot_gap == 0)] = PILOT
        self.kind[index < train_len] = TRAINING
        self.pilot_positions = np.nonzero(self.kind == PILOT)[0]
        self.payload_positions = np.nonzero(self.kind == PAYLOAD)[0]
        self.n_pilot = self.pilot_positions.size
        self.n_payload = self.payload_positions.size

        self.training = [
            qpsk_from_bits(prbs_bits(2 * train_len, seed, 15, 14, 13))
            for seed in TRAIN_SEEDS]
        self.pilots = [
            qpsk_from_bits(prbs_bits(2 * self.n_pilot, seed, 9, 8, 4))
            for seed in PILOT_SEEDS]

    def pilot_position(self, pilot_index):
        return self.train_len + pilot_index * self.pilot_gap

    def bits_per_frame(self, mod16):
        return self.n_payload * (4 if mod16 else 2)

    def known_symbols(self, pol, mod16):
        """Training and pilots on the grid, zero at payload positions."""
        scale = 3 if mod16 else 1
        out = np.zeros(self.frame_len, dtype=complex)
        out[:self.train_len] = scale * self.training[pol]
        out[self.pilot_positions] = scale * self.pilots[pol]
        return out

    def symbols(self, pol, payload_bits, mod16):
        """One superframe of grid points for one polarization."""
        out = self.known_symbols(pol, mod16)
        out[self.payload_positions] = gray_map(payload_bits, mod16)
        return out

    def symbol_kind(self, word_index, start_lane, P):
        """Kinds of the P lanes of a tagged word (frame tag, spec 3.3)."""
        number = (P * word_index + np.arange(P) - start_lane) % self.frame_len
        return self.kind[number], number


def unit_power_scale(mod16):
    return 1 / np.sqrt(10.0) if mod16 else 1 / np.sqrt(2.0)
