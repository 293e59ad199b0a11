# ============================================================================
# eqfloat.py : floating-point equalizer loop, leak, RDE and delay studies
# ============================================================================
import argparse
import copy
import math

import numpy as np

from . import theory

ROLL_OFF   = 0.2
SYMBOL_PS  = 1e12 / 25.6e9
N_TAP      = 15
CENTER     = 7
QAM_LEVELS = np.array([-3.0, -1.0, 1.0, 3.0]) / np.sqrt(10.0)

# 16QAM radius-directed targets and thresholds as fractions of R2
RDE_TARGETS    = np.array([18213, 51224, 91624]) / 65536.0
RDE_THRESHOLDS = np.array([29789, 69508]) / 65536.0

# High-pass kernels of the out-of-band leak, ((1 - cos w) / 2)^n at T/2
LEAK_KERNELS = {
    "oob2": np.array([1.0, -4.0, 6.0, -4.0, 1.0]) / 16.0,
    "oob4": np.array([1.0, -8.0, 28.0, -56.0, 70.0, -56.0, 28.0, -8.0, 1.0]) / 256.0,
}


# ==========================================================================
# Channel
# ==========================================================================
def transmit(count, mod16, rng):
    if mod16:
        index = rng.integers(0, 4, size=(2, count, 2))
        return QAM_LEVELS[index[..., 0]] + 1j * QAM_LEVELS[index[..., 1]]
    bits = rng.integers(0, 2, size=(2, count, 2))
    return ((2 * bits[..., 0] - 1) + 1j * (2 * bits[..., 1] - 1)) / np.sqrt(2.0)


def jones(freq_symbol, dgd_ps, pmd_angle, pdl_db, pdl_angle):
    """The channel emulator's Jones matrices, shape (n, 2, 2), at frequencies
    in symbol rates."""
    from emu.channel import jones_matrix
    freq = np.asarray(freq_symbol, dtype=float) * 1e12 / SYMBOL_PS
    return jones_matrix(freq, dgd_ps, pmd_angle, pdl_db, pdl_angle)


def receive(symbols, esn0_db, dgd_ps=0.0, pmd_angle=0.4, pdl_db=0.0, pdl_angle=1.1,
            sop_rad_s=0.0, delay_samples=0.0, rng=None):
    """T/2 samples of both polarizations with the RRC pulse, first-order PMD,
    PDL, a SOP rotation and AWGN flat over the T/2 band. The pulse has unit
    energy per symbol and the noise variance per sample is 1 / (Es/N0)."""
    count = symbols.shape[1]
    up = np.zeros((2, 2 * count), dtype=complex)
    up[:, ::2] = symbols
    freq = np.fft.fftfreq(2 * count, d=0.5)
    shape = np.sqrt(2.0 * theory.raised_cosine(freq, ROLL_OFF))
    shape = shape * np.exp(-2j * np.pi * freq * delay_samples / 2.0)
    spectrum = np.fft.fft(up, axis=1) * shape
    matrix = jones(freq, dgd_ps, pmd_angle, pdl_db, pdl_angle)
    spectrum = np.einsum("nij,jn->in", matrix, spectrum)
    field = np.fft.ifft(spectrum, axis=1)
    if sop_rad_s:
        angle = 0.5 * sop_rad_s * np.arange(2 * count) * SYMBOL_PS * 1e-12 / 2.0
        cos, sin = np.cos(angle), np.sin(angle)
        field = np.stack([cos * field[0] - sin * field[1], sin * field[0] + cos * field[1]])
    sigma = np.sqrt(0.5 / 10.0 ** (esn0_db / 10.0))
    field = field + sigma * (rng.normal(size=field.shape) + 1j * rng.normal(size=field.shape))
    return field / np.sqrt(np.mean(np.abs(field) ** 2, axis=1, keepdims=True))


def channel_gram(dgd_ps, pmd_angle, pdl_db, pdl_angle):
    return theory.folded_gram(lambda f: jones(f, dgd_ps, pmd_angle, pdl_db, pdl_angle), ROLL_OFF)


# ==========================================================================
# Equalizer loop
# ==========================================================================
def slicer(values, mod16):
    if mod16:
        def part(v):
            return np.clip(2 * np.floor(v * np.sqrt(10.0) / 2) + 1, -3, 3) / np.sqrt(10.0)
        return part(values.real) + 1j * part(values.imag)
    return (np.sign(values.real) + 1j * np.sign(values.imag)) / np.sqrt(2.0)


def blind_error(y, mod16, rde):
    power = np.abs(y) ** 2
    r2 = 1.32 if mod16 else 1.0
    if rde:
        region = np.searchsorted(RDE_THRESHOLDS * r2, power)
        target = RDE_TARGETS[region] * r2
    else:
        target = r2
    return y * (target - power)


def oob_part(taps, kind="oob4"):
    """High-pass of every filter with a leak kernel, zeros outside the taps."""
    return np.stack([np.convolve(row, LEAK_KERNELS[kind], mode="same") for row in taps])


class Loop:
    """2x2 T/2 equalizer adapted once per block of P symbols, with the update
    of block b first used for block b + delay."""

    def __init__(self, samples, P=64, delay=22):
        self.samples = samples
        self.P = P
        self.delay = delay
        self.windows = [np.lib.stride_tricks.sliding_window_view(samples[pol], N_TAP)[:, ::-1]
                        for pol in range(2)]
        self.taps = np.zeros((2, 2 * N_TAP), dtype=complex)
        self.taps[0, CENTER] = self.taps[1, N_TAP + CENTER] = 1.0
        self.pending = []
        self.used = self.taps.copy()
        self.block_index = 0
        self.reference = None

    def rows(self, first):
        start = 2 * first + 1 - (N_TAP - 1)
        stop = start + 2 * self.P
        return np.concatenate([self.windows[pol][start:stop:2] for pol in range(2)], axis=1)

    def run(self, blocks, mode, mu, mod16, leak=None, leak_age=4, record=None, average=1):
        """Adapts for the given count of blocks. mode is cma, rde or dd, leak
        is None, ("uniform", shift) or ("oob", shift) per update. In DD the
        decision is taken after the carrier phase of the block, which is
        taken from the sent symbols in self.reference as an ideal phase
        recovery would, and the error is turned back. With average above 1
        the block gradients are summed and the taps update once per that
        many blocks, without division, as dt_eqa does."""
        step = 2.0 ** -(mu + 6)
        history = [self.taps.copy()] * (leak_age + 1)
        gradient = np.zeros_like(self.taps)
        summed = 0
        for _ in range(blocks):
            first = CENTER + self.block_index * self.P
            rows = self.rows(first)
            while self.pending and self.pending[0][0] <= self.block_index:
                self.used = self.pending.pop(0)[1]
            y = rows @ self.used.T
            turn = np.ones(2, dtype=complex)
            if self.reference is not None:
                sent = self.reference[:, first:first + self.P].T
                turn = np.exp(1j * np.angle(np.sum(y * np.conj(sent), axis=0)))
            if mode == "dd":
                turned = y / turn
                error = (slicer(turned, mod16) - turned) * turn
            else:
                error = blind_error(y, mod16, mode == "rde")
            if record is not None:
                record.append(y / turn)
            gradient = gradient + error.T @ rows.conj()
            summed += 1
            if summed < average:
                self.block_index += 1
                continue
            self.taps = self.taps + step * gradient
            gradient = np.zeros_like(self.taps)
            summed = 0
            if leak is not None:
                kind, shift = leak
                old = history[0].reshape(4, N_TAP)
                part = old if kind == "uniform" else oob_part(old, kind)
                self.taps = self.taps - 2.0 ** -shift * part.reshape(2, 2 * N_TAP)
            history = history[1:] + [self.taps.copy()]
            self.pending.append((self.block_index + self.delay, self.taps.copy()))
            self.block_index += 1

    def lock_reference(self, symbols, blocks=None):
        """Finds the sent symbol and polarization of every output after
        blind adaptation and keeps them as self.reference."""
        blocks = blocks or 8192 // self.P
        record = []
        saved = (self.taps.copy(), self.used.copy(), list(self.pending), self.block_index)
        self.run(blocks, "cma", 40, False, record=record)
        self.taps, self.used, self.pending, self.block_index = saved
        outputs = np.concatenate(record, axis=0).T
        base = CENTER + self.block_index * self.P
        lag, order = align(outputs, symbols[:, base - 16:])
        shift = lag - 16
        pols = [order, 1 - order]
        self.reference = np.zeros((2, symbols.shape[1]), dtype=complex)
        for out in range(2):
            source = symbols[pols[out]]
            index = np.arange(symbols.shape[1]) + shift
            valid = (index >= 0) & (index < symbols.shape[1])
            self.reference[out, valid] = source[index[valid]]

    def filters(self):
        """The four filters xx, xy, yx, yy, shape (4, 15)."""
        return self.taps.reshape(4, N_TAP)


def align(outputs, symbols):
    """Index offset and output order that match outputs to the sent symbols."""
    best = None
    for out in range(2):
        for pol in range(2):
            for lag in range(-32, 33):
                ref = symbols[pol, 1000 + lag:1000 + lag + 4000]
                val = outputs[out, 1000:5000]
                score = abs(np.vdot(ref, val))
                if best is None or score > best[0]:
                    best = (score, out, pol, lag)
    _, out, pol, lag = best
    return lag, (pol if out == 0 else 1 - pol)


def measure(outputs, sent, mod16):
    """BER with decisions on the fixed grid, gain against the grid and the
    SNR with the gain removed, per output. The outputs are turned by the
    carrier phase of their block."""
    result = []
    for out in range(2):
        y, s = outputs[out], sent[out]
        gain = np.vdot(s, y) / np.vdot(s, s)
        noise = np.mean(np.abs(y / gain - s) ** 2)
        decided = slicer(y, mod16)
        if mod16:
            def bits(v):
                level = np.clip(np.rint((v * np.sqrt(10.0) + 3) / 2), 0, 3).astype(int)
                gray = level ^ (level >> 1)
                return np.stack([gray & 1, gray >> 1])
            wrong = (np.sum(bits(decided.real) != bits(s.real))
                     + np.sum(bits(decided.imag) != bits(s.imag)))
            total = 4 * y.size
        else:
            wrong = (np.sum(np.sign(decided.real) != np.sign(s.real))
                     + np.sum(np.sign(decided.imag) != np.sign(s.imag)))
            total = 2 * y.size
        result.append(dict(ber=wrong / total, gain=abs(gain), snr_db=-10 * np.log10(noise)))
    return result


# ==========================================================================
# Leak study
# ==========================================================================
CASES = {
    "nominal": dict(dgd_ps=15.0, pdl_db=0.0),
    "pdl6": dict(dgd_ps=15.0, pdl_db=6.0),
}

def variants(P):
    """Leak shifts are per update of P symbols."""
    log2p = int(np.log2(P))
    out = [("no leak", dict(leak=None)),
           ("uniform leak 2^-16 per symbol", dict(leak=("uniform", 16 - log2p))),
           ("DD step gear, mu 4 for 32,768 symbols", dict(gear=(4, 32768 // P))),
           ("DD step gear, mu 5 for 65,536 symbols", dict(gear=(5, 65536 // P)))]
    for kind, order in (("oob2", 2), ("oob4", 4)):
        for rate in (12, 13, 14, 15):
            out.append(("%s leak 2^-%d per symbol" % (kind, rate),
                        dict(leak=(kind, rate - log2p))))
    return out


def leak_study(mod16, case, chosen, dd_symbols, seed, P=64, sop_rad_s=0.0, windows=None):
    """Runs CMA, RDE (16QAM) and DD at the register defaults and returns, per
    variant, the measures in each window of DD symbols."""
    rng = np.random.default_rng(seed)
    target = 2e-2 if mod16 else 1e-3
    cfg = CASES[case]
    gram = channel_gram(cfg["dgd_ps"], 0.4, cfg["pdl_db"], 1.1)
    esn0 = theory.reference_esn0(gram, target, mod16)
    cma_blocks, rde_blocks = 4096, (2048 + 512 if mod16 else 0)
    blocks = cma_blocks + rde_blocks + dd_symbols // P + 32
    symbols = transmit(blocks * P + 64, mod16, rng)
    samples = receive(symbols, esn0, cfg["dgd_ps"], 0.4, cfg["pdl_db"], 1.1, sop_rad_s, rng=rng)
    start = Loop(samples, P)
    start.run(cma_blocks, "cma", 7, mod16)
    start.lock_reference(symbols)
    start.run(rde_blocks, "rde", 7, mod16)
    first_dd = CENTER + start.block_index * P
    out = {}
    for name, options in chosen:
        loop = Loop(samples, P)
        loop.taps, loop.block_index = start.taps.copy(), start.block_index
        loop.pending, loop.used = list(start.pending), start.used.copy()
        loop.reference = start.reference
        record = []
        gear = options.get("gear")
        done = 0
        if gear:
            loop.run(gear[1], "dd", gear[0], mod16, record=record)
            done = gear[1]
        chunk = 8192 // P
        energy = [oob_error(loop.filters())]
        left = dd_symbols // P - done
        while left > 0:
            loop.run(min(chunk, left), "dd", 6, mod16, leak=options.get("leak"), record=record)
            left -= chunk
            energy.append(oob_error(loop.filters()))
        outputs = np.concatenate(record, axis=0).T
        rows = []
        for low, high in windows:
            found = measure(outputs[:, low:high],
                            start.reference[:, first_dd + low:first_dd + high], mod16)
            ber = np.mean([f["ber"] for f in found])
            rows.append(dict(window=(low, high), ber=ber,
                             penalty=(theory.reference_penalty(ber, esn0, gram, mod16) if 1e-9 < ber < 0.2
                                      else float("nan")),
                             gain=[f["gain"] for f in found],
                             ber_each=[f["ber"] for f in found],
                             snr=[f["snr_db"] for f in found]))
        energy = np.array(energy)
        floor = np.mean(energy[-16:])
        above = np.nonzero(energy - floor < (energy[0] - floor) / np.e)[0]
        constant = (above[0] * 8192 + done * P) if above.size and energy[0] > floor else 0
        out[name] = dict(rows=rows, taps=loop.filters().copy(), oob_start=energy[0],
                         oob_end=floor, constant=constant)
    return out, esn0


def oob_error(taps):
    """Mean power response of the four filters beyond 0.6 of the symbol rate,
    where the input holds noise alone."""
    freq = np.concatenate([np.linspace(0.6, 1.0, 21), -np.linspace(0.6, 1.0, 21)])
    grid = np.exp(-1j * np.pi * np.outer(freq, np.arange(N_TAP)))
    return float(np.mean(np.abs(taps @ grid.T) ** 2))


# ==========================================================================
# RDE step against a rotating SOP
# ==========================================================================
RDE_STEPS = (7, 6, 5, 4)
RDE_SOP_RATES = (0.0, 500e3)
RDE_SEEDS = (3, 11)


def clone(loop):
    twin = copy.copy(loop)
    twin.taps = loop.taps.copy()
    twin.used = loop.used.copy()
    twin.pending = list(loop.pending)
    return twin


def crosstalk(outputs, reference):
    """Power share of the other polarization's sent symbols in each output."""
    share = []
    for out in range(2):
        own = abs(np.vdot(reference[out], outputs[out])) ** 2 / np.vdot(reference[out],
                                                                        reference[out]).real
        other = abs(np.vdot(reference[1 - out], outputs[out])) ** 2 / np.vdot(
            reference[1 - out], reference[1 - out]).real
        share.append(other / (own + other))
    return float(np.mean(share))


def crosstalk_time(loop, mode, mu, angle=0.3, blocks=3072, chunk=8):
    """Symbols until the crosstalk of rows turned by angle falls to 1/e of its
    start above the floor that the loop holds."""
    loop = clone(loop)
    cos, sin = np.cos(angle), np.sin(angle)
    first, second = loop.taps[0].copy(), loop.taps[1].copy()
    loop.taps[0] = cos * first - sin * second
    loop.taps[1] = sin * first + cos * second
    loop.used, loop.pending = loop.taps.copy(), []
    shares = []
    for _ in range(blocks // chunk):
        start = CENTER + loop.block_index * loop.P
        record = []
        loop.run(chunk, mode, mu, True, record=record)
        outputs = np.concatenate(record, axis=0).T
        shares.append(crosstalk(outputs, loop.reference[:, start:start + chunk * loop.P]))
    shares = np.array(shares)
    floor = np.mean(shares[-32:])
    below = np.nonzero(shares - floor < (shares[0] - floor) / np.e)[0]
    return int(below[0] * chunk * loop.P) if below.size else None


def rde_study(seed, P=64, cma_blocks=4096, rde_blocks=4096, dd_symbols=131072, dgd_ps=15.0):
    """DP-16QAM through CMA, RDE at each step and DD at the register defaults
    with the out-of-band leak, with and without the SOP rotation, and the
    crosstalk time of each blind step on the static channel."""
    gram = channel_gram(dgd_ps, 0.4, 0.0, 1.1)
    esn0 = theory.reference_esn0(gram, 2e-2, True)
    leak = ("oob4", 14 - int(np.log2(P)))
    penalty = {}
    times = {}
    for sop_rad_s in RDE_SOP_RATES:
        rng = np.random.default_rng(seed)
        blocks = cma_blocks + rde_blocks + dd_symbols // P + 64
        symbols = transmit(blocks * P + 64, True, rng)
        samples = receive(symbols, esn0, dgd_ps, 0.4, 0.0, 1.1, sop_rad_s, rng=rng)
        start = Loop(samples, P)
        start.run(cma_blocks, "cma", 7, True)
        start.lock_reference(symbols)
        for mu in RDE_STEPS:
            loop = clone(start)
            loop.run(rde_blocks, "rde", mu, True)
            first = CENTER + loop.block_index * P
            record = []
            loop.run(dd_symbols // P, "dd", 6, True, leak=leak, record=record)
            outputs = np.concatenate(record, axis=0).T
            found = measure(outputs, loop.reference[:, first:first + dd_symbols], True)
            ber = float(np.mean([f["ber"] for f in found]))
            penalty[mu, sop_rad_s] = dict(
                ber=ber, gain=[f["gain"] for f in found],
                penalty=(theory.reference_penalty(ber, esn0, gram, True) if 1e-9 < ber < 0.2
                         else float("nan")))
        if not sop_rad_s:
            settled = clone(start)
            settled.run(2048, "rde", 7, True)
            times["cma", 7] = crosstalk_time(settled, "cma", 7)
            for mu in RDE_STEPS:
                times["rde", mu] = crosstalk_time(settled, "rde", mu)
    return penalty, times, esn0


# ==========================================================================
# RDE and DD settings on the requirements' DP-16QAM channel
# ==========================================================================
# (RDE mu, RDE blocks per average, DD mu, DD blocks per average)
TRACK_VARIANTS = ((7, 1, 6, 1), (6, 1, 6, 1), (5, 1, 6, 1), (4, 1, 6, 1), (6, 2, 6, 1),
                  (6, 1, 5, 1), (6, 1, 7, 1), (6, 1, 6, 2))
TRACK_SEEDS    = (3, 11, 21, 22, 23, 24)
TRACK_HIGH_SNR = (16.0, 20.0, 22.0, 25.0)
TRACK_MARGIN   = 0.8


def window_amplitudes(record, reference, first, P, span=2048):
    """Per window of span symbols, the RMS amplitude of each output against
    the unit grid and the gain of its own sent symbols."""
    outputs = np.concatenate(record, axis=0).T
    rows = []
    for low in range(0, outputs.shape[1] - span + 1, span):
        y = outputs[:, low:low + span]
        s = reference[:, first + low:first + low + span]
        rms = np.sqrt(np.mean(np.abs(y) ** 2, axis=1))
        gain = np.abs(np.sum(y * np.conj(s), axis=1)) / np.sum(np.abs(s) ** 2, axis=1)
        rows.append((rms, gain))
    return rows


def track_study(seed, variants=TRACK_VARIANTS, P=64, esn0_db=None, sop_rad_s=500e3,
                cma_blocks=4096, rde_blocks=4096, dd_symbols=1 << 19, dgd_ps=15.0):
    """DP-16QAM through CMA at mu 7, RDE and DD at each setting, on the
    requirements' PMD and SOP rotation. Returns per variant the lowest,
    highest and last RDE amplitude and the lowest and last gain over windows
    of 2,048 symbols in the second half of the RDE dwell (where the sequencer
    is in FRAME_SRCH to CARRIER), and the DD penalty over 131,072 symbols from DD entry, from 65,536
    symbols after it (1,024 clocks at P = 64, about where LOCKED starts) and
    at the end of the run."""
    gram = channel_gram(dgd_ps, 0.4, 0.0, 1.1)
    reference = theory.reference_esn0(gram, 2e-2, True)
    esn0 = reference if esn0_db is None else esn0_db
    leak = ("oob4", 14 - int(np.log2(P)))
    rng = np.random.default_rng(seed)
    blocks = cma_blocks + rde_blocks + dd_symbols // P + 64
    symbols = transmit(blocks * P + 64, True, rng)
    samples = receive(symbols, esn0, dgd_ps, 0.4, 0.0, 1.1, sop_rad_s, rng=rng)
    start = Loop(samples, P)
    start.run(cma_blocks, "cma", 7, True)
    start.lock_reference(symbols)
    out = {}
    window = 131072
    for variant in variants:
        rde_mu, rde_avg, dd_mu, dd_avg = variant
        loop = clone(start)
        first = CENTER + loop.block_index * P
        record = []
        loop.run(rde_blocks, "rde", rde_mu, True, record=record, average=rde_avg)
        found = window_amplitudes(record, loop.reference, first, P)
        late = found[len(found) // 2:]
        rde = dict(rms_low=min(float(min(r)) for r, _ in late),
                   rms_high=max(float(max(r)) for r, _ in late),
                   gain_low=min(float(min(g)) for _, g in late),
                   rms_last=float(np.mean(late[-1][0])), gain_last=float(np.mean(late[-1][1])))
        first = CENTER + loop.block_index * P
        record = []
        if dd_symbols:
            loop.run(dd_symbols // P, "dd", dd_mu, True, leak=leak, record=record,
                     average=dd_avg)
        outputs = np.concatenate(record, axis=0).T if record else None
        rows = []
        for low in ((0, 65536, dd_symbols - window) if dd_symbols else ()):
            found = measure(outputs[:, low:low + window],
                            loop.reference[:, first + low:first + low + window], True)
            ber = float(np.mean([f["ber"] for f in found]))
            rows.append(dict(ber=ber, gain=float(np.mean([f["gain"] for f in found])),
                             penalty=(theory.reference_penalty(ber, esn0, gram, True)
                                      if 1e-9 < ber < 0.2 else float("nan"))))
        out[variant] = dict(rde=rde, dd=rows)
    return out, esn0


def _track_job(job):
    seed, options = job
    return seed, options, track_study(seed, **options)


def track_report(P=64, jobs=3):
    """Prints the tracking study: every variant on the seeds at the
    reference Es/N0 and 0.8 dB above it, the static channel, and RDE alone
    at higher Es/N0 with and without the rotation."""
    from concurrent.futures import ProcessPoolExecutor
    reference = theory.reference_esn0(channel_gram(15.0, 0.4, 0.0, 1.1), 2e-2, True)
    rde_only = TRACK_VARIANTS[:4]
    work = [(seed, dict(P=P, esn0_db=reference + margin))
            for margin in (TRACK_MARGIN, 0.0) for seed in TRACK_SEEDS]
    work += [(seed, dict(P=P, sop_rad_s=0.0, variants=rde_only)) for seed in TRACK_SEEDS[:2]]
    work += [(seed, dict(P=P, esn0_db=esn0, sop_rad_s=sop, dd_symbols=0, variants=rde_only))
             for esn0 in TRACK_HIGH_SNR for sop in (500e3, 0.0) for seed in TRACK_SEEDS[2:]]
    with ProcessPoolExecutor(jobs) as pool:
        for seed, options, (found, esn0) in pool.map(_track_job, work):
            sop = options.get("sop_rad_s", 500e3)
            for (rde_mu, rde_avg, dd_mu, dd_avg), row in found.items():
                rde = row["rde"]
                text = ("P %d seed %2d Es/N0 %5.2f dB SOP %3.0f krad/s  RDE mu %d avg %d  "
                        "DD mu %d avg %d  RDE rms low %.3f high %.3f last %.3f gain low %.3f "
                        "last %.3f"
                        % (P, seed, esn0, sop / 1e3, rde_mu, rde_avg - 1, dd_mu, dd_avg - 1,
                           rde["rms_low"], rde["rms_high"], rde["rms_last"], rde["gain_low"],
                           rde["gain_last"]))
                for name, dd in zip(("entry", "lock", "steady"), row["dd"]):
                    text += "  %s BER %.3e penalty %.2f dB gain %.3f" % (
                        name, dd["ber"], dd["penalty"], dd["gain"])
                print(text, flush=True)


# ==========================================================================
# Equalizer delay and DGD from the taps
# ==========================================================================
def response(taps, freq_symbol):
    """W(f) of the four filters at frequencies in symbol rates, shape (n, 2, 2)."""
    grid = np.exp(-1j * np.pi * np.outer(freq_symbol, np.arange(N_TAP) - CENTER))
    values = taps @ grid.T
    return np.moveaxis(values.reshape(2, 2, -1), 2, 0)


def det_delay(taps, points=8, span=0.25):
    """Equalizer delay in symbols, half the phase slope of det W(f) taken as
    the sum of the phase steps between adjacent frequencies in +-span."""
    freq = np.linspace(-span, span, points)
    det = np.linalg.det(response(taps, freq))
    steps = np.angle(det[1:] * np.conj(det[:-1]))
    slope = np.sum(steps) / (freq[-1] - freq[0])
    return -slope / (2 * 2 * np.pi)


def pair_delay(taps, freq=1.0 / 8):
    """Equalizer delay in symbols from det W at +freq and -freq alone."""
    det = np.linalg.det(response(taps, [-freq, freq]))
    return -np.angle(det[1] * np.conj(det[0])) / (2 * 2 * np.pi * 2 * freq)


def pair_dgd(taps, freq=1.0 / 8):
    """DGD in symbols from Q = W(+f) adj W(-f): sin^2(theta/2) is
    (4 det Q - tr Q^2) / (4 det Q), theta = 2 pi (2 f) DGD, with theta/2
    taken from its sine."""
    upper = response(taps, [freq])[0]
    lower = response(taps, [-freq])[0]
    adjugate = np.array([[lower[1, 1], -lower[0, 1]], [-lower[1, 0], lower[0, 0]]])
    product = upper @ adjugate
    trace, det = np.trace(product), np.linalg.det(product)
    ratio = abs(4 * det - trace ** 2) / (4 * abs(det))
    return 2 * np.arcsin(np.sqrt(min(ratio, 1.0))) / (2 * np.pi * 2 * freq)


def centroid_delay(taps):
    energy = np.sum(np.abs(taps) ** 2, axis=0)
    return (np.sum(np.arange(N_TAP) * energy) / np.sum(energy) - CENTER) / 2.0


def principal_delays(taps, freq=0.0, delta=0.125):
    """Group delays of the two principal states of W at freq, in symbols,
    from the eigenvalues of W(f + d) adj W(f - d)."""
    upper = response(taps, [freq + delta])[0]
    lower = response(taps, [freq - delta])[0]
    adjugate = np.array([[lower[1, 1], -lower[0, 1]], [-lower[1, 0], lower[0, 0]]])
    product = upper @ adjugate
    eig = np.linalg.eigvals(product)
    return -np.angle(eig) / (2 * np.pi * 2 * delta)


def dgd_from_taps(taps, points=(-0.25, 0.0, 0.25), delta=0.125):
    """DGD in symbols, the spread of the principal states' delays averaged
    over frequencies in the band."""
    spreads = []
    for freq in points:
        upper = response(taps, [freq + delta])[0]
        lower = response(taps, [freq - delta])[0]
        adjugate = np.array([[lower[1, 1], -lower[0, 1]], [-lower[1, 0], lower[0, 0]]])
        product = upper @ adjugate
        trace, det = np.trace(product), np.linalg.det(product)
        ratio = trace ** 2 / det
        cosine = np.clip(np.real(ratio) / 2.0 - 1.0, -1.0, 1.0)
        spreads.append(np.arccos(cosine) / (2 * np.pi * 2 * delta))
    return float(np.mean(spreads))


def interface_dgd(taps):
    """The moment formula of the DGD monitor in floating point, in symbols."""
    k = np.arange(N_TAP) - CENTER
    a = taps.sum(axis=1).reshape(2, 2)
    b = (taps * k).sum(axis=1).reshape(2, 2)
    m = b @ a.conj().T
    u = (m[0, 0] - m[1, 1]).real
    v = (m[0, 1] + m[1, 0]).real
    w = (m[0, 1] - m[1, 0]).imag
    g = np.sum(np.abs(a) ** 2)
    return 2 * np.sqrt(u * u + v * v + w * w) / g / 2.0


def delay_study(seed, cases, esn0_db=10.0, dd_symbols=262144, P=64):
    """Equalizer delay and DGD read from DP-QPSK taps converged by CMA and DD
    with the out-of-band leak, against the channel. The true delay is that of
    the mean of the principal states, which the channel model keeps at the
    pulse delay, and the equalizer's delay is minus the arrival delay."""
    rows = []
    for dgd, pdl, delay in cases:
        rng = np.random.default_rng(seed)
        blocks = 4096 + dd_symbols // P + 64
        symbols = transmit(blocks * P + 64, False, rng)
        samples = receive(symbols, esn0_db, dgd, 0.4, pdl, 1.1, 0.0, delay_samples=2 * delay,
                          rng=rng)
        loop = Loop(samples, P)
        loop.run(4096, "cma", 7, False)
        loop.lock_reference(symbols)
        loop.run(dd_symbols // P, "dd", 6, False, leak=("oob4", 13 - int(np.log2(P))))
        taps = loop.filters()
        bus = np.round(taps * 1024) / 1024
        rows.append(dict(dgd_ps=dgd, pdl_db=pdl, delay=delay, det=-det_delay(taps),
                         pair=-pair_delay(bus), pair_dgd=pair_dgd(bus),
                         centroid=-centroid_delay(taps), dgd_taps=dgd_from_taps(taps),
                         dgd_moment=interface_dgd(taps), dgd_truth=dgd / SYMBOL_PS))
    return rows


DELAY_CASES = [(15.0, 0.0, 0.0), (15.0, 3.0, 0.0), (15.0, 6.0, 0.0), (15.0, 6.0, 0.3),
               (15.0, 6.0, -0.2), (0.0, 0.0, 0.1), (10.0, 0.0, 0.0), (10.0, 3.0, 0.0),
               (20.0, 0.0, 0.0), (20.0, 6.0, 0.0), (5.0, 0.0, 0.0), (30.0, 0.0, 0.0)]


# ==========================================================================
# Delay and DGD engine in integers
# ==========================================================================
ENGINE_COS = [-946, -724, -392, 0, 392, 724, 946, 1024, 946, 724, 392, 0, -392, -724, -946]
ENGINE_SIN = [-392, -724, -946, -1024, -946, -724, -392, 0, 392, 724, 946, 1024, 946, 724, 392]
ENGINE_ATAN = [8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1]


def _bit_length(values):
    longest = 0
    for v in values:
        y = v if v >= 0 else -v - 1
        longest = max(longest, y.bit_length())
    return longest


def _normalize(values, limit=14):
    e = max(0, _bit_length(values) - limit)
    return [v >> e for v in values]


def _cordic(x, y, iterations=14):
    z = 0
    if x < 0:
        x, y, z = -x, -y, 32768
    for i in range(iterations):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + ENGINE_ATAN[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - ENGINE_ATAN[i]
    return z % 65536, x


def _cmul(a, b):
    return (a[0] * b[0] - a[1] * b[1], a[0] * b[1] + a[1] * b[0])


def _csub(a, b):
    return (a[0] - b[0], a[1] - b[1])


def engine_reference(taps):
    """The delay and DGD engine in integers, written from the dt_eqa section
    of the specification. taps: (4, 15) complex integers of the tap bus,
    filters xx, xy, yx, yy. Returns the delay and the DGD in 1/1024 symbol."""
    taps = np.asarray(taps)
    wide = []
    for side in (+1, -1):
        for f in range(4):
            hr = [int(v) for v in taps[f].real]
            hi = [int(v) for v in taps[f].imag]
            ar = sum(h * c for h, c in zip(hr, ENGINE_COS))
            ai = sum(h * c for h, c in zip(hi, ENGINE_COS))
            br = sum(h * s for h, s in zip(hr, ENGINE_SIN))
            bi = sum(h * s for h, s in zip(hi, ENGINE_SIN))
            if side > 0:
                wide += [ar + bi, ai - br]
            else:
                wide += [ar - bi, ai + br]
    w = _normalize(wide)
    u = [(w[2 * e], w[2 * e + 1]) for e in range(4)]
    v = [(w[8 + 2 * e], w[8 + 2 * e + 1]) for e in range(4)]
    det_plus = _csub(_cmul(u[0], u[3]), _cmul(u[1], u[2]))
    det_minus = _csub(_cmul(v[0], v[3]), _cmul(v[1], v[2]))
    zp, _ = _cordic(*det_plus)
    zm, _ = _cordic(*det_minus)
    a = (zp - zm) % 65536
    a = a - 65536 if a >= 32768 else a
    delay = -((a + 16) >> 5)

    q = [_csub(_cmul(u[0], v[3]), _cmul(u[1], v[2])), _csub(_cmul(u[1], v[0]), _cmul(u[0], v[1])),
         _csub(_cmul(u[2], v[3]), _cmul(u[3], v[2])), _csub(_cmul(u[3], v[0]), _cmul(u[2], v[1]))]
    flat = _normalize([part for entry in q for part in entry])
    q = [(flat[2 * e], flat[2 * e + 1]) for e in range(4)]
    t = ((q[0][0] - q[3][0]) >> 1, (q[0][1] - q[3][1]) >> 1)
    bc = _cmul(q[1], q[2])
    tsq = (t[0] * t[0] - t[1] * t[1], 2 * (t[0] * t[1]))
    trace = (tsq[0] + bc[0], tsq[1] + bc[1])
    deter = _csub(_cmul(q[0], q[3]), bc)
    _, mag_t = _cordic(*trace)
    _, mag_d = _cordic(*deter)
    if mag_d == 0:
        ratio = 0
    elif mag_t >= mag_d:
        ratio = (1 << 24) - 1
    else:
        ratio = (mag_t << 24) // mag_d
    y = math.isqrt(ratio)
    y_sq = (y * y) >> 12
    y_cube = (y_sq * y) >> 12
    arc = y + ((y_cube * 683) >> 12)
    dgd = (arc * 1304 + 2048) >> 12
    return delay, dgd


# ==========================================================================
# Singularity at a shift
# ==========================================================================
SINGULAR_CASES = [
    # name, DGD ps, PMD angle, PDL dB, PDL angle, SOP ahead of the PDL
    ("15 ps", 15.0, 0.4, 0.0, 1.1, 0.0),
    ("15 ps 3 dB", 15.0, 0.4, 3.0, 1.1, 0.0),
    ("15 ps 6 dB", 15.0, 0.4, 6.0, 1.1, 0.0),
    ("15 ps 6 dB at 0.3", 15.0, 0.4, 6.0, 0.3, 0.0),
    ("30 ps 6 dB", 30.0, 0.4, 6.0, 1.1, 0.0),
    ("15 ps along the axes", 15.0, 0.0, 0.0, 1.1, 0.0),
    ("30 ps along the axes", 30.0, 0.0, 0.0, 1.1, 0.0),
    ("30 ps 6 dB along the axes", 30.0, 0.0, 6.0, 1.1, 0.0),
    ("9 dB behind 45 degrees", 0.0, 0.0, 9.0, 0.0, np.pi / 4),
    ("15 ps 9 dB behind 45 degrees", 15.0, 0.4, 9.0, 0.0, np.pi / 4),
]
SINGULAR_STUDY_SHIFTS = tuple(range(-14, 15, 2))
SINGULAR_PAIR_SHIFTS = (2, -2, 4, -4, 6, -6, 8, -8, 10, -10, 12, -12, 14, -14)
SINGULAR_SEEDS = (1, 2, 3)
SINGULAR_DELAYS = (0.0, 0.25, 0.5, 0.75, 1.0, 1.25)
LAGGED_DISTANCES = (1, 2, 3, 4)
LAGGED_CASES = ("15 ps", "15 ps along the axes", "30 ps along the axes")
RESIDUE_DISTANCES = (0, 1, 2, 3)
NOISE_FREE_DB = 80.0
WEAK_SHARE = 1e-2


def bus_filters(loop):
    """The four filters rounded to the 12-bit bus, 1.0 = 1024."""
    taps = loop.filters() * 1024.0
    real = np.clip(np.round(taps.real), -2048, 2047)
    imag = np.clip(np.round(taps.imag), -2048, 2047)
    return real + 1j * imag


def shift_scores(bus):
    """Squared normalized correlation of the rows at every study shift."""
    from .eqa import row_correlation
    energy = np.abs(bus) ** 2
    e_x = energy[:2].sum()
    e_y = energy[2:].sum()
    scores = {}
    for shift in SINGULAR_STUDY_SHIFTS:
        c_real, c_imag = row_correlation(bus, shift)
        scores[shift] = (c_real ** 2 + c_imag ** 2) / max(e_x * e_y, 1.0)
    return scores


def smoothed(filters):
    """Every filter smoothed by (1, 2, 1) / 4, zeros outside the taps."""
    padded = np.pad(filters, ((0, 0), (1, 1)))
    return (padded[:, :-2] + 2.0 * padded[:, 1:-1] + padded[:, 2:]) / 4.0


def row_centroids(filters):
    """Energy centroids of the X and Y rows of the smoothed filters, in taps."""
    energy = np.abs(smoothed(filters)) ** 2
    found = []
    for row in (energy[:2], energy[2:]):
        total = row.sum(axis=0)
        found.append(float((total * np.arange(N_TAP)).sum() / max(total.sum(), 1e-30)))
    return found


def raw_gap(filters):
    """X row centroid less Y row centroid on the filters as they are."""
    energy = np.abs(filters) ** 2
    x_row, y_row = energy[:2].sum(axis=0), energy[2:].sum(axis=0)
    index = np.arange(N_TAP)
    return float((x_row * index).sum() / x_row.sum() - (y_row * index).sum() / y_row.sum())


def weak_part(loop, filters):
    """The part of every filter in the tap directions where the input holds
    less than WEAK_SHARE of its largest power. CMA moves a filter there
    only that much slower, so on a noise-free input this part of the start
    spike stays."""
    windows = loop.windows[0][:200000]
    power = windows.conj().T @ windows / len(windows)
    values, vectors = np.linalg.eigh(power)
    weak = vectors[:, values < WEAK_SHARE * values.max()]
    return filters @ (weak @ weak.conj().T).T


def noise_free_pair(loop, later, single):
    """The pair of a noise-free loop with the Y output later symbols more
    behind the X output. The band part of each row moves and the weak part
    of the start spike stays in h_xx and h_yy. With single set the Y row is
    taken from the X row, so both outputs carry one signal."""
    filters = loop.filters()
    weak = weak_part(loop, filters)
    band = filters - weak
    x_move = -2 * (later // 2)
    pair = np.zeros_like(filters)
    pair[:2] = moved(band[:2], x_move)
    pair[2:] = moved(band[:2] if single else band[2:], x_move + 2 * later)
    pair[0] += weak[0]
    pair[3] += weak[3]
    return pair


def centroid_gap(filters):
    """X row centroid less Y row centroid on the smoothed filters, in taps."""
    x_row, y_row = row_centroids(filters)
    return x_row - y_row


def float_reinit(loop, shift=None, double_centre=None):
    """Y row from the X row, reversed about 7 + shift / 2 or about the given
    double centre."""
    filters = loop.filters().copy()
    if double_centre is None:
        double_centre = N_TAP - 1 + shift
    source = double_centre - np.arange(N_TAP)
    inside = (source >= 0) & (source < N_TAP)
    index = np.clip(source, 0, N_TAP - 1)
    filters[2] = np.where(inside, -np.conj(filters[1, index]), 0)
    filters[3] = np.where(inside, np.conj(filters[0, index]), 0)
    loop.taps = filters.reshape(2, 2 * N_TAP)
    loop.used = loop.taps.copy()
    loop.pending = []


def run_watched(loop, blocks, mu, first_scored, watch=True, holdoff=64):
    """CMA with the singularity rule on the bus taps after every block.
    Returns the firings (block, shift, delay test), the largest and
    smallest score per shift over the blocks from first_scored on, away
    from a firing, and the largest centroid gap of the smoothed rows over
    all blocks and over those from first_scored on."""
    from .eqa import reload_centre, singular_verdict
    fires = []
    worst = {shift: 0.0 for shift in SINGULAR_STUDY_SHIFTS}
    least = {shift: 1.0 for shift in SINGULAR_STUDY_SHIFTS}
    gaps = dict(all=0.0, late=0.0)
    hold = 0
    for block in range(blocks):
        loop.run(1, "cma", mu, False)
        bus = bus_filters(loop)
        shift, delayed = singular_verdict(bus) if watch else (None, False)
        if hold:
            hold -= 1
        elif shift is not None or delayed:
            fires.append((block, shift, delayed))
            float_reinit(loop, double_centre=reload_centre(bus))
            hold = holdoff
            continue
        gap = abs(centroid_gap(bus))
        gaps["all"] = max(gaps["all"], gap)
        if block >= first_scored and (not fires or block > fires[-1][0] + 512):
            gaps["late"] = max(gaps["late"], gap)
            for key, value in shift_scores(bus).items():
                worst[key] = max(worst[key], value)
                least[key] = min(least[key], value)
    return fires, worst, least, gaps


def output_symbols(loop, blocks, mu):
    record = []
    loop.run(blocks, "cma", mu, False, record=record)
    return np.concatenate(record, axis=0).T


def locate(outputs, symbols, first):
    """Sent polarization and symbol lag of each output."""
    found = []
    for out in range(2):
        best = None
        for pol in range(2):
            for lag in range(-48, 49):
                ref = symbols[pol, first + lag:first + lag + 4000]
                score = abs(np.vdot(ref, outputs[out, :4000])) / 4000
                if best is None or score > best[0]:
                    best = (score, pol, lag)
        found.append(best)
    return found


def moved(filters, taps):
    """Filters moved up by the given count of taps, zeros shifted in."""
    out = np.zeros_like(filters)
    if taps >= 0:
        out[:, taps:] = filters[:, :N_TAP - taps]
    else:
        out[:, :taps] = filters[:, -taps:]
    return out


def channel_samples(case, seed, count, esn0_db=10.3, delay_samples=0.0):
    _, dgd_ps, pmd_angle, pdl_db, pdl_angle, sop = case
    rng = np.random.default_rng(seed)
    symbols = transmit(count, False, rng)
    turned = np.stack([np.cos(sop) * symbols[0] - np.sin(sop) * symbols[1],
                       np.sin(sop) * symbols[0] + np.cos(sop) * symbols[1]])
    samples = receive(turned, esn0_db, dgd_ps, pmd_angle, pdl_db, pdl_angle,
                      delay_samples=delay_samples, rng=rng)
    return symbols, samples


def lagged_pair(filters, later, offset=0):
    """The pair with the Y output later symbols more behind the X output,
    placed offset symbols off the centre. Every row moves by whole symbols
    (two taps), because a row moved by one tap is sampled between symbols
    and CMA then takes either neighbour."""
    centre = _pair_centre(filters)
    move = 2 * int(round((CENTER - centre) / 2)) + 2 * offset
    x_move = -2 * (later // 2)
    pair = np.zeros_like(filters)
    pair[:2] = moved(filters[:2], move + x_move)
    pair[2:] = moved(filters[2:], move + x_move + 2 * later)
    return pair


def _healthy_job(job):
    case, seed, P, mu, blocks, esn0_db = job
    _, samples = channel_samples(case, seed, blocks * P + 4096, esn0_db=esn0_db)
    loop = Loop(samples, P)
    fires, worst, _, gaps = run_watched(loop, blocks, mu, blocks // 2)
    return case[0], seed, fires, worst, gaps, esn0_db


def _with_taps(base, filters):
    loop = clone(base)
    loop.taps = filters.reshape(2, 2 * N_TAP)
    loop.used = loop.taps.copy()
    loop.pending = []
    return loop


def _pair_centre(filters):
    energy = np.abs(filters) ** 2
    return float((energy.sum(axis=0) * np.arange(N_TAP)).sum() / energy.sum())


def _reloaded_outputs(loop, symbols, mu):
    """Reload about the detector's r, then (score, polarization, lag) of
    each output after 2,048 blocks."""
    from .eqa import reload_centre
    float_reinit(loop, double_centre=reload_centre(bus_filters(loop)))
    loop.run(2048, "cma", mu, False)
    first = CENTER + loop.block_index * loop.P
    return locate(output_symbols(loop, 64, mu), symbols, first)


def _own_lag(loop, symbols, mu):
    """Symbols by which the Y output lies behind the X output."""
    first = CENTER + loop.block_index * loop.P
    found = locate(output_symbols(clone(loop), 64, mu), symbols, first)
    return found[0][2] - found[1][2]


def _base(name, seed, delay, P, mu, blocks, esn0_db=10.3):
    case = [case for case in SINGULAR_CASES if case[0] == name][0]
    symbols, samples = channel_samples(case, seed, (blocks // 2 + 3200) * P + 4096,
                                       esn0_db=esn0_db, delay_samples=delay)
    base = Loop(samples, P)
    base.run(blocks // 2, "cma", mu, False)
    return symbols, base


def _watch_pair(base, pair, symbols, mu):
    """512 blocks of CMA without the detector on a built pair: the smallest
    raw gap, the smallest and largest smoothed gap and the one at the end,
    the largest parallel score, the first block on which the delay test
    fires, the blocks on which the parallel test fires, both verdicts at
    the end, the lag of Y behind X at the end, and (score, polarization,
    lag) of each output 2,048 blocks after the reload."""
    from .eqa import singular_verdict
    loop = _with_taps(base, pair)
    found = dict(raw=np.inf, low=np.inf, high=0.0, score=0.0, first=None, parallel=0)
    for block in range(512):
        loop.run(1, "cma", mu, False)
        bus = bus_filters(loop)
        gap = abs(centroid_gap(bus))
        found["raw"] = min(found["raw"], abs(raw_gap(bus)))
        found["low"], found["high"] = min(found["low"], gap), max(found["high"], gap)
        found["score"] = max(found["score"], max(shift_scores(bus).values()))
        shift, delayed = singular_verdict(bus)
        found["parallel"] += shift is not None
        if delayed and found["first"] is None:
            found["first"] = block
    found["end"] = gap
    found["shift"], found["delayed"] = singular_verdict(bus)
    found["later"] = _own_lag(loop, symbols, mu)
    found["reload"] = _reloaded_outputs(loop, symbols, mu)
    return found


def _pairs_job(job):
    """Pairs of both polarizations one to four symbols apart, built from one
    converged healthy pair, and with single set pairs on one polarization
    at every shift."""
    from .eqa import singular_shift
    name, seed, delay, P, mu, blocks, with_single = job
    symbols, base = _base(name, seed, delay, P, mu, blocks)
    filters = base.filters()
    single, lagged = [], []

    # One polarization, Y row at 0.8 of the X row
    centre = _pair_centre(filters[:2])
    for shift in SINGULAR_PAIR_SHIFTS if with_single else ():
        for offset in (0, 1, -1):
            move = int(round(CENTER - centre)) + offset
            pair = np.zeros_like(filters)
            pair[:2] = moved(filters[:2], shift // 2 + move)
            pair[2:] = 0.8 * moved(filters[:2], -shift // 2 + move)
            loop = _with_taps(base, pair)
            own, other = 1.0, 0.0
            for _ in range(512):
                loop.run(1, "cma", mu, False)
                scores = shift_scores(bus_filters(loop))
                own = min(own, scores[shift])
                other = max(other, max(v for k, v in scores.items() if k != shift))
            bus = bus_filters(loop)
            fired = singular_shift(bus)
            pair_centre = _pair_centre(loop.filters()) - CENTER
            found = _reloaded_outputs(loop, symbols, mu)
            single.append((seed, shift, pair_centre, own, other, fired, found))

    # Both polarizations, the Y output later by distance symbols for sign
    # +1. CMA can leave the healthy pair itself a symbol apart, so its own
    # lag is measured and taken off.
    later = _own_lag(base, symbols, mu)
    for distance in LAGGED_DISTANCES:
        for sign in (1, -1):
            for offset in (0, 1, -1):
                pair = lagged_pair(filters, sign * distance - later, offset)
                found = _watch_pair(base, pair, symbols, mu)
                found.update(name=name, seed=seed, delay=delay, d=sign * distance,
                             input="noisy", kind="two polarizations")
                lagged.append(found)
    return single, lagged, (name, "noisy", seed, delay, later, centroid_gap(bus_filters(base)))


def _noise_free_job(job):
    """Pairs of one signal one to three symbols apart and of both
    polarizations one to four symbols apart on a noise-free input."""
    name, seed, delay, P, mu, blocks = job
    symbols, base = _base(name, seed, delay, P, mu, blocks, esn0_db=NOISE_FREE_DB)
    later = _own_lag(base, symbols, mu)
    share = float(np.sum(np.abs(weak_part(base, base.filters())[0]) ** 2))
    pairs = []
    for kind, distances, own in (("one signal", RESIDUE_DISTANCES, 0),
                                 ("two polarizations", LAGGED_DISTANCES, later)):
        for distance in distances:
            for sign in (1, -1) if distance else (1,):
                pair = noise_free_pair(base, sign * distance - own, kind == "one signal")
                found = _watch_pair(base, pair, symbols, mu)
                found.update(name=name, seed=seed, delay=delay, d=sign * distance,
                             input="noise-free", kind=kind, weak=share)
                pairs.append(found)
    return pairs, (name, "noise-free", seed, delay, later, centroid_gap(bus_filters(base)))


def singular_study(P=64, mu=7, blocks=6144, jobs=3):
    """Scores and centroid gaps of healthy pairs, pairs on one polarization
    one to seven symbols apart, and pairs of one signal or of both
    polarizations a few symbols apart, each reloaded about the detector's r."""
    from concurrent.futures import ProcessPoolExecutor
    healthy = [(case, seed, P, mu, blocks, 10.3) for case in SINGULAR_CASES
               for seed in SINGULAR_SEEDS]
    healthy += [(case, seed, P, mu, blocks, NOISE_FREE_DB) for case in SINGULAR_CASES
                for seed in SINGULAR_SEEDS if case[0] in LAGGED_CASES]
    bases = list(zip(SINGULAR_SEEDS * 2, SINGULAR_DELAYS))
    noisy = [(name, seed, delay, P, mu, blocks, name == LAGGED_CASES[0])
             for name in LAGGED_CASES for seed, delay in bases]
    quiet = [(name, seed, delay, P, mu, blocks) for name in LAGGED_CASES for seed, delay in bases]
    with ProcessPoolExecutor(jobs) as pool:
        rows = list(pool.map(_healthy_job, healthy))
        found = list(pool.map(_pairs_job, noisy))
        clean = list(pool.map(_noise_free_job, quiet))
    single = [pair for part, _, _ in found for pair in part]
    lagged = [pair for _, part, _ in found for pair in part]
    lagged += [pair for part, _ in clean for pair in part]
    return rows, single, lagged, [base for _, _, base in found] + [base for _, base in clean]


def singular_report(rows, pairs, lagged, bases):
    print("healthy pairs, QPSK at 10.30 dB or noise-free, CMA mu 7: largest score at "
          "shifts 0, +-2 and +-4 to +-14 over the second half, largest centroid gap of the "
          "smoothed rows in taps over the second half and over the whole run, firings "
          "(block, shift, delay test)")
    for name, seed, fires, worst, gaps, esn0_db in rows:
        wide = max(worst[s] for s in SINGULAR_STUDY_SHIFTS if abs(s) >= 4)
        print("%-30s %5.1f dB seed %d  %.3f %.3f %.3f  gap %.2f %.2f  firings %s" % (
            name, esn0_db, seed, worst[0], max(worst[-2], worst[2]), wide, gaps["late"],
            gaps["all"], fires))
    print("summary by case: largest score at 0, +-2, +-4 to +-14, largest gap over the "
          "second half and the whole run, runs that fired, firings by the delay test")
    for name, esn0_db in sorted({(row[0], row[5]) for row in rows},
                                key=lambda key: (key[1], [c[0] for c in SINGULAR_CASES].index(
                                    key[0]))):
        group = [row for row in rows if row[0] == name and row[5] == esn0_db]
        print("%-30s %5.1f dB  %.3f %.3f %.3f  gap %.2f %.2f  fired %d of %d  delay firings "
              "%d" % (
                  name, esn0_db, max(r[3][0] for r in group),
                  max(max(r[3][-2], r[3][2]) for r in group),
                  max(max(r[3][s] for s in SINGULAR_STUDY_SHIFTS if abs(s) >= 4) for r in group),
                  max(r[4]["late"] for r in group), max(r[4]["all"] for r in group),
                  sum(bool(r[2]) for r in group), len(group),
                  sum(fire[2] for r in group for fire in r[2])))
    print("pairs on one polarization at shift s, Y row at 0.8 of the X row: pair centroid "
          "less tap 7, smallest score at s and largest elsewhere over 512 blocks, shift "
          "that fires, then (score, polarization, lag) of each output 2048 blocks after "
          "the reload")
    for seed, shift, centre, own, other, fired, found in pairs:
        print("seed %d s %+d centroid %+.2f  %.3f %.3f  fires %s  X (%.2f, pol %d, lag %+d)  "
              "Y (%.2f, pol %d, lag %+d)  Y less X %+d"
              % (seed, shift, centre, own, other, fired, *found[0], *found[1],
                 found[1][2] - found[0][2]))
    print("summary by |s|: pairs, smallest score at s, largest elsewhere, fired at s, Y on "
          "the other polarization, Y at the symbol of X")
    for size in sorted({abs(p[1]) for p in pairs}):
        group = [p for p in pairs if abs(p[1]) == size]
        print("|s| %d  %d  %.3f %.3f  %d  %d  %d" % (
            size, len(group), min(p[3] for p in group), max(p[4] for p in group),
            sum(p[5] == p[1] for p in group), sum(p[6][0][1] != p[6][1][1] for p in group),
            sum(p[6][1][2] == p[6][0][2] for p in group)))
    print("healthy pairs that the pairs below are built from, after 3072 blocks: case, "
          "input, seed, sampling delay in samples, Y output later than X in symbols, "
          "centroid gap of the smoothed rows in taps")
    for name, source, seed, delay, later, gap in bases:
        print("%-24s %-10s seed %d delay %.2f  Y later by %+d  gap %+.2f"
              % (name, source, seed, delay, later, gap))
    print("built pairs, Y output d symbols after X: Y lag behind X measured at the end of "
          "512 blocks of CMA, smallest raw gap, smallest and largest smoothed gap over the "
          "blocks and at the end (taps), largest parallel score, first block on which the "
          "delay test fires, delay test and parallel shift at the end, blocks on which the "
          "parallel test fires, then (score, polarization, lag) of each output 2048 blocks "
          "after the reload")
    for p in lagged:
        found = p["reload"]
        print("%-24s %-10s %-17s seed %d delay %.2f d %+d measured %+d  raw %.2f  gap %.2f "
              "%.2f end %.2f  score %.3f  first firing %s  delay %d  shift %s  parallel blocks "
              "%d  X (%.2f, pol %d, lag %+d)  Y (%.2f, pol %d, lag %+d)"
              % (p["name"], p["input"], p["kind"], p["seed"], p["delay"], p["d"], p["later"],
                 p["raw"], p["low"], p["high"], p["end"], p["score"], p["first"],
                 p["delayed"], p["shift"], p["parallel"], *found[0], *found[1]))
    print("summary by input, kind, case and the measured |d|: pairs, smallest raw gap, "
          "smallest and largest smoothed gap over the blocks, smallest at the end, largest "
          "parallel score, fired by the delay test within 512 blocks, delay test at the end, "
          "pairs the parallel test fired on, Y on the other polarization, Y at the symbol "
          "of X")
    keys = sorted({(p["input"], p["kind"], p["name"], abs(p["later"])) for p in lagged},
                  key=lambda key: (key[0], key[1], LAGGED_CASES.index(key[2]), key[3]))
    for source, kind, name, size in keys:
        group = [p for p in lagged if (p["input"], p["kind"], p["name"], abs(p["later"]))
                 == (source, kind, name, size)]
        print("%-10s %-17s %-24s |d| %d  %2d  raw %.2f  gap %.2f %.2f end %.2f  score %.3f  "
              "%2d %2d %2d  %2d %2d" % (
                  source, kind, name, size, len(group), min(p["raw"] for p in group),
                  min(p["low"] for p in group), max(p["high"] for p in group),
                  min(p["end"] for p in group), max(p["score"] for p in group),
                  sum(p["first"] is not None for p in group), sum(bool(p["delayed"]) for p in group),
                  sum(p["parallel"] > 0 for p in group),
                  sum(p["reload"][0][1] != p["reload"][1][1] for p in group),
                  sum(p["reload"][1][2] == p["reload"][0][2] for p in group)))


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m dtmodel.eqfloat")
    parser.add_argument("--study", choices=("leak", "delay", "rde", "track", "singular"),
                        default="leak")
    parser.add_argument("--mod", choices=("qpsk", "16qam"), default="16qam")
    parser.add_argument("--case", choices=sorted(CASES), default="nominal")
    parser.add_argument("--dd-symbols", type=int, default=1 << 21)
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--variants", default="")
    parser.add_argument("--P", type=int, default=64)
    parser.add_argument("--jobs", type=int, default=3)
    args = parser.parse_args(argv)
    if args.study == "track":
        track_report(P=args.P, jobs=args.jobs)
        return 0
    if args.study == "leak":
        chosen = [v for v in variants(args.P)
                  if not args.variants or v[0] in args.variants.split(";")]
        windows = [(0, 131072), (args.dd_symbols - 262144, args.dd_symbols)]
        out, esn0 = leak_study(args.mod == "16qam", args.case, chosen, args.dd_symbols,
                               args.seed, P=args.P, windows=windows)
        print("%s %s P %d Es/N0 %.2f dB" % (args.mod, args.case, args.P, esn0))
        for name, found in out.items():
            print("%-40s out-of-band power %.4f at DD entry, %.4f at the end, time constant "
                  "%d symbols" % (name, found["oob_start"], found["oob_end"], found["constant"]))
            for row in found["rows"]:
                print("%-40s symbols %8d-%8d  BER %.3e  penalty %.3f dB  gain %.3f %.3f  "
                      "BER each %.3e %.3e  SNR %.2f %.2f dB"
                      % (name, *row["window"], row["ber"], row["penalty"], *row["gain"],
                         *row["ber_each"], *row["snr"]))
        return 0
    if args.study == "singular":
        singular_report(*singular_study(P=args.P, jobs=args.jobs))
        return 0
    if args.study == "rde":
        for seed in RDE_SEEDS:
            penalty, times, esn0 = rde_study(seed, P=args.P)
            print("16qam nominal P %d Es/N0 %.2f dB seed %d" % (args.P, esn0, seed))
            for (mode, mu), symbols in times.items():
                print("%s mu %d: crosstalk 1/e time %s symbols" % (mode, mu, symbols))
            for (mu, sop_rad_s), row in penalty.items():
                print("rde mu %d SOP %3.0f krad/s: DD BER %.3e penalty %.2f dB gain %.3f %.3f"
                      % (mu, sop_rad_s / 1e3, row["ber"], row["penalty"], *row["gain"]))
        return 0
    for row in delay_study(args.seed, DELAY_CASES):
        print("DGD %4.1f ps PDL %3.1f dB delay %+.3f T  det %+.4f T (error %+.2f/64)  centroid "
              "%+.4f T (error %+.2f/64)  DGD truth %.4f T  principal states %.4f T  "
              "moments %.4f T"
              % (row["dgd_ps"], row["pdl_db"], row["delay"], row["det"],
                 64 * (row["det"] - row["delay"]), row["centroid"],
                 64 * (row["centroid"] - row["delay"]), row["dgd_truth"], row["dgd_taps"],
                 row["dgd_moment"]))
        print("    pair at 1/8: delay %+.4f T (error %+.2f/64)  DGD %.4f T (error %+.1f/1024)"
              % (row["pair"], 64 * (row["pair"] - row["delay"]), row["pair_dgd"],
                 1024 * (row["pair_dgd"] - row["dgd_truth"])))
    return 0


if __name__ == "__main__":
    raise SystemExit(main())
