# ============================================================================
# float_model.py : floating-point twin of the datapath units
# ============================================================================
import argparse

import numpy as np
from scipy.special import i0

from . import cdc as cdc_fixed
from . import cdg as cdg_fixed
from . import cpr as cpr_fixed
from . import fe as fe_fixed
from . import foe as foe_fixed
from . import mimo as mimo_fixed
from . import tr as tr_fixed
from .fixed import sat as fixed_sat
from .frame import gray_demap, gray_map, slice_grid, unit_power_scale
from .pack import unpack_cpx


QPSK_REFERENCE_ESN0 = 9.8

# dt_fe's loop state is fitted per block, which needs loops this slow or slower
FE_SLOW_SHIFT = 6


# ---- Units in floating point --------------------------------------------------------
def interpolator_weights(phase):
    t = np.arange(8) - 3 - phase / 64
    window = i0(5.0 * np.sqrt(np.maximum(0.0, 1 - (t / 4) ** 2))) / i0(5.0)
    weights = np.sinc(t) * window
    return weights / weights.sum()


def fe_float(adc_words, skews=(0, 0, 0, 0)):
    """Skew interpolation only (loops at their reset values), output in fe LSB."""
    adc_words = np.asarray(adc_words, dtype=float)
    count, _, nsmp = adc_words.shape
    lanes = []
    for lane in range(4):
        stream = np.concatenate([np.zeros(16), adc_words[:, lane].reshape(-1)])
        integer, phase = skews[lane] >> 6, skews[lane] & 63
        weights = interpolator_weights(phase)
        sample = 16 + np.arange(count * nsmp)
        out = sum(weights[j] * stream[sample - 11 + integer + j] for j in range(8))
        lanes.append(4 * out.reshape(count, nsmp))
    return lanes[0] + 1j * lanes[1], lanes[2] + 1j * lanes[3]


def fe_loop_fit(floated, fixed, block=64):
    """Float twin of dt_fe with its loops running: the DC, gain and
    Gram-Schmidt state is fitted by least squares in blocks of words, as
    I' = a I + c and Q' = b Q + d I + e. Returns the fitted twin and the
    fixed output over the same words. The first block is left out because
    the loops are still settling there."""
    twins, outputs = [], []
    for start in range(block, floated.shape[0] - block + 1, block):
        part = slice(start, start + block)
        real = floated[part].real.reshape(-1)
        imag = floated[part].imag.reshape(-1)
        ones = np.ones_like(real)
        out_real = fixed[part].real.reshape(-1).astype(float)
        out_imag = fixed[part].imag.reshape(-1).astype(float)
        basis_i = np.stack([real, ones], axis=1)
        basis_q = np.stack([imag, real, ones], axis=1)
        fit_i = basis_i @ np.linalg.lstsq(basis_i, out_real, rcond=None)[0]
        fit_q = basis_q @ np.linalg.lstsq(basis_q, out_imag, rcond=None)[0]
        twins.append((fit_i + 1j * fit_q).reshape(fixed[part].shape))
        outputs.append(fixed[part])
    return np.concatenate(twins), np.concatenate(outputs)


def cd_bank(P, cd_value):
    """Ideal bank by natural bin, exp(-j 2 pi K_P D f^2)."""
    N = 4 * P
    k = np.arange(N)
    f = np.where(k < 2 * P, k, k - N)
    return np.exp(-2j * np.pi * cdg_fixed.k_turns(P) * cd_value * f * f)


def cdc_float(fe_x, fe_y, bank):
    P = fe_x.shape[1] // 2
    out = []
    for words in (fe_x, fe_y):
        previous = np.concatenate([np.zeros((1, 2 * P)), words[:-1]])
        window = np.concatenate([previous, words], axis=1)
        spectrum = np.fft.fft(window, axis=1) * bank[None, :]
        out.append(np.fft.ifft(spectrum, axis=1)[:, P:3 * P])
    return out[0], out[1]


def lagrange(mu):
    v = mu / 512.0
    return np.array([-v * (v - 1) * (v - 2) / 6, (v + 1) * (v - 1) * (v - 2) / 2,
                     -(v + 1) * v * (v - 2) / 2, (v + 1) * v * (v - 1) / 6])


def tr_float(words_x, words_y, rho):
    count, nsmp = words_x.shape
    rho = np.asarray(rho, dtype=np.int64)
    out = []
    for words in (words_x, words_y):
        stream = np.concatenate([np.zeros(8), words.reshape(-1)])
        result = np.zeros((count, nsmp), dtype=complex)
        for index in range(count):
            a = rho[index] >> 9
            weights = lagrange(rho[index] - 512 * a)
            base = 8 + index * nsmp + np.arange(nsmp) - 4 + a
            result[index] = sum(weights[q + 1] * stream[base + q] for q in range(-1, 3))
        out.append(result)
    return out[0], out[1]


def mimo_float(tr_x, tr_y, taps):
    """taps: (4, 15) complex, 1.0 = unity."""
    count, nsmp = tr_x.shape
    P = nsmp // 2
    streams = [np.concatenate([np.zeros(13), w.reshape(-1)]) for w in (tr_x, tr_y)]
    index = 13 + nsmp * np.arange(count)[:, None, None] + 2 * np.arange(P)[None, :, None] \
        + 1 - np.arange(15)[None, None, :]
    windows = [s[index] for s in streams]
    out_x = np.sum(taps[0] * windows[0] + taps[1] * windows[1], axis=2)
    out_y = np.sum(taps[2] * windows[0] + taps[3] * windows[1], axis=2)
    return out_x, out_y


def foe_float(words, freq, P):
    """Rotation by the NCO phase of every lane, freq per word in 2^-24 turn."""
    freq = np.asarray(freq, dtype=float) / 2 ** 24
    phase = np.concatenate([[0.0], np.cumsum(P * freq[:-1])])
    theta = phase[:, None] + np.arange(P)[None, :] * freq[:, None]
    return words * np.exp(-2j * np.pi * theta)


def cpr_float(words):
    """Viterbi-Viterbi over 33 symbols with the exact angle, sequential unwrap."""
    flat = words.reshape(-1)
    fourth = flat ** 4
    window = np.convolve(fourth, np.ones(33), mode="same")
    estimate = (np.angle(-window) / 4)
    unwrapped = np.unwrap(estimate * 4) / 4
    return (flat * np.exp(-1j * unwrapped)).reshape(words.shape)


def bps_float(values, window=33, phases=32, grid=1.0):
    """Blind phase search over a quarter turn with the exact distance to the
    16QAM grid of unit power scaled by grid, sequential unwrap."""
    flat = np.asarray(values).reshape(-1)
    level = grid / np.sqrt(10.0)
    tests = np.arange(-(phases // 2), phases // 2) * (np.pi / 2) / phases
    sums = np.empty((phases, flat.size))
    kernel = np.ones(window)
    for k, angle in enumerate(tests):
        turned = flat * np.exp(-1j * angle)
        nearest = slice_grid(turned / level, True) * level
        sums[k] = np.convolve(np.abs(turned - nearest) ** 2, kernel, mode="same")
    estimate = tests[np.argmin(sums, axis=0)]
    unwrapped = np.unwrap(estimate * 4) / 4
    return (flat * np.exp(-1j * unwrapped)).reshape(np.shape(values))


# ---- Comparison --------------------------------------------------------------------------
def snr_db(reference, test):
    reference = np.asarray(reference).reshape(-1)
    test = np.asarray(test).reshape(-1)
    noise = np.mean(np.abs(test - reference) ** 2)
    power = np.mean(np.abs(reference) ** 2)
    return float("inf") if noise == 0 else 10 * np.log10(power / noise)


def penalty_db(quantization_snr_db, esn0_db):
    """SNR loss when noise at the given quantization SNR adds to the channel's."""
    return 10 * np.log10(1 + 10 ** ((esn0_db - quantization_snr_db) / 10))


def synthetic_adc(P, words, cd_value, esn0_db, mod16=False, seed=1, scale=40.0):
    """Two samples per symbol, RRC 0.2, dispersion D applied, 8-bit lanes."""
    rng = np.random.default_rng(seed)
    symbols_count = words * P + 64
    bits = rng.integers(0, 2, (2, symbols_count * (4 if mod16 else 2)))
    symbols = [gray_map(b, mod16) * unit_power_scale(mod16) for b in bits]
    fine = 2 * symbols_count
    freq = np.fft.fftfreq(fine, d=0.5)
    rolloff = 0.2
    magnitude = np.where(np.abs(freq) <= (1 - rolloff) / 2, 1.0,
                         np.where(np.abs(freq) <= (1 + rolloff) / 2,
                                  np.sqrt(0.5 * (1 + np.cos(np.pi / rolloff
                                                            * (np.abs(freq) - (1 - rolloff) / 2)))),
                                  0.0))
    bins = np.fft.fftfreq(fine) * fine / (fine / (4 * P))
    dispersion = np.exp(2j * np.pi * cdg_fixed.k_turns(P) * cd_value * bins ** 2)
    lanes = []
    sigma = np.sqrt(10 ** (-esn0_db / 10) / 2)
    for pol in range(2):
        upsampled = np.zeros(fine, dtype=complex)
        upsampled[::2] = symbols[pol]
        spectrum = np.fft.fft(upsampled) * magnitude * dispersion
        signal = np.fft.ifft(spectrum)
        signal /= np.sqrt(np.mean(np.abs(signal) ** 2))
        signal += sigma * np.sqrt(2) * (rng.standard_normal(fine) + 1j * rng.standard_normal(fine))
        lanes += [signal.real, signal.imag]
    samples = np.stack(lanes)[:, 64:64 + words * 2 * P] * scale
    samples = np.clip(np.floor(samples + 0.5), -128, 127).astype(np.int64)
    return samples.reshape(4, words, 2 * P).transpose(1, 0, 2), symbols


def compare_datapath(P=16, words=400, cd_value=None, esn0_db=30.0, seed=1):
    """Fixed and float chains from the same ADC words, with the same control
    values (bank, timing phase, taps). Returns the SNR of fixed against float
    at each stage output, in dB."""
    if cd_value is None:
        cd_value = 1000 * P // 64
    adc, _ = synthetic_adc(P, words, cd_value, esn0_db, seed=seed)
    result = {}

    skews = (0, 17, 64 + 40, (-100) & 0x1FF)
    skew_word = sum(value << (9 * lane) for lane, value in enumerate(skews))
    fe_x, fe_y = fe_fixed.Fe(P).step(adc, config=fe_fixed.FeConfig(skew=skew_word))
    fl_x, fl_y = fe_float(adc, [value - 512 if value >= 256 else value for value in skews])
    result["fe"] = snr_db(np.concatenate([fl_x, fl_y]), np.concatenate([fe_x, fe_y]))

    bank = cdg_fixed.Cdg(P)
    writes, requests = bank.run([(0, cd_value)])
    timeline = cdc_fixed.BankTimeline(4 * P, writes, requests)
    cycles = np.arange(words) + 400
    cd_x, cd_y, _, _ = cdc_fixed.Cdc(P).step(fe_x, fe_y, cycles, timeline)
    fc_x, fc_y = cdc_float(fl_x, fl_y, cd_bank(P, cd_value))
    result["cdc"] = snr_db(np.concatenate([fc_x, fc_y]), np.concatenate([cd_x, cd_y]))

    rho = np.full(words, 200)
    timing = tr_fixed.Tr(P)
    tr_x, tr_y = timing.interpolate(cd_x, cd_y, rho)
    ft_x, ft_y = tr_float(fc_x, fc_y, rho)
    result["tr"] = snr_db(np.concatenate([ft_x, ft_y]), np.concatenate([tr_x, tr_y]))

    taps = mimo_fixed.identity_taps()
    taps[0, 6] = 100 + 30j
    taps[1, 7] = -60 + 20j
    taps[2, 8] = 50 - 10j
    taps[3, 6] = -90j
    mi_x, mi_y = mimo_fixed.Mimo(P).step(tr_x, tr_y, taps)
    fm_x, fm_y = mimo_float(ft_x, ft_y, taps / 1024)
    result["mimo"] = snr_db(np.concatenate([fm_x, fm_y]), np.concatenate([mi_x, mi_y]))

    freq = np.full(words, 30000)
    rotator = foe_fixed.Foe(P)
    fo_x, fo_y, _, _ = rotator.rotator(mi_x, mi_y, np.arange(words) + 10,
                                       lambda cycle: 30000)
    ff_x = foe_float(fm_x, freq, P)
    ff_y = foe_float(fm_y, freq, P)
    result["foe"] = snr_db(np.concatenate([ff_x, ff_y]), np.concatenate([fo_x, fo_y]))
    return result


def compare_phase_recovery(P=16, words=400, esn0_db=12.0, seed=2):
    """Symbol error rate of the fixed and the float phase estimator on one
    QPSK polarization with a slow phase drift."""
    rng = np.random.default_rng(seed)
    count = words * P
    bits = rng.integers(0, 2, 2 * count)
    symbols = gray_map(bits, False)
    drift = np.cumsum(rng.standard_normal(count) * 0.01) + 0.3
    sigma = np.sqrt(10 ** (-esn0_db / 10) / 2)
    received = symbols / np.sqrt(2) * np.exp(1j * drift) + sigma * (
        rng.standard_normal(count) + 1j * rng.standard_normal(count))
    scaled = np.clip(np.rint(128 * received.real), -512, 511) + 1j * np.clip(
        np.rint(128 * received.imag), -512, 511)
    words_x = scaled.reshape(words, P)
    fixed = cpr_fixed.Cpr(P, 256 * P, 16, 8)
    valid = np.ones(words, dtype=bool)

    class Always:
        def __call__(self, cycle):
            return 1
    out_x, _, _ = fixed.run(words_x, words_x, np.zeros(words, dtype=np.int64), valid,
                            Always(), [], (8, 4))
    floated = cpr_float(words_x.astype(complex))

    def errors(values):
        decided = np.sign(values.real) + 1j * np.sign(values.imag)
        best = min(np.count_nonzero(decided.reshape(-1)[64:-64] != (1j ** k * symbols)[64:-64])
                   for k in range(4))
        return best / (count - 128)
    return {"ser_fixed": errors(out_x), "ser_float": errors(floated)}


def compare_records(rec_dir, P, frame_len=8192, train_len=64, pilot_gap=32):
    """Float twins driven by a run's recorded stage inputs, each against the
    recorded stage output. Returns the SNR of each stage in dB."""
    from .check import Context, FIRST_WORD
    from .params import Params
    from .pack import signed_int, unpack_real
    from .record import RecordError

    params = Params(P, frame_len, train_len, pilot_gap)
    ctx = Context(rec_dir, params).window(FIRST_WORD, 1 << 62)

    def words(name, field, count):
        stream = ctx.stream(name)
        real, imag = unpack_cpx(stream.fields[field], 10, count)
        return stream, real + 1j * imag

    result = {}
    adc = ctx.stream("adc")
    fe = ctx.stream("fe")
    lanes = unpack_real(adc.fields["adc_data"], 8, 8 * P).reshape(-1, 4, 2 * P)
    skew_word = int(ctx.config("ctl_fe_skew", int(adc.cycles[0])))
    skews = [signed_int(skew_word >> (9 * lane), 9) for lane in range(4)]
    if not int(ctx.config("ctl_fe_loop_en", int(adc.cycles[0]))):
        fl_x, fl_y = fe_float(lanes, skews)
        _, fe_x = words("fe", "fe_x", 2 * P)
        count = min(len(fe), fl_x.shape[0])
        result["fe"] = snr_db(fl_x[:count], fe_x[:count])
    elif min((int(ctx.config("ctl_fe_loop_shift", int(adc.cycles[0]))) >> (4 * k)) & 15
             for k in range(3)) < FE_SLOW_SHIFT:
        result["fe"] = ("skipped, a loop step above 2^-%d moves the state within a fitted block"
                        % FE_SLOW_SHIFT)
    else:
        fl_x, fl_y = fe_float(lanes, skews)
        _, fe_x = words("fe", "fe_x", 2 * P)
        _, fe_y = words("fe", "fe_y", 2 * P)
        count = min(len(fe), fl_x.shape[0])
        fitted = [fe_loop_fit(fl_x[:count], fe_x[:count]), fe_loop_fit(fl_y[:count], fe_y[:count])]
        result["fe"] = snr_db(np.concatenate([f for f, _ in fitted]),
                              np.concatenate([f for _, f in fitted]))

    loads = ctx.events.of("ctl_cd_load")
    fe_stream, fe_x = words("fe", "fe_x", 2 * P)
    _, fe_y = words("fe", "fe_y", 2 * P)
    cdc_stream, cdc_x = words("cdc", "cdc_x", 2 * P)
    if loads:
        acks = ctx.events.cycles("cdc_swap_ack")
        geometry_f = cdc_fixed.Geometry(P).F
        after = fe_stream.cycles + geometry_f >= (acks[0] if acks.size else 1 << 62)
        value = signed_int(loads[0][1][0], 16)
        fc_x, _ = cdc_float(fe_x, fe_y, cd_bank(P, value))
        rows = np.nonzero(after)[0][2:]
        rows = rows[rows < len(cdc_stream)]
        result["cdc"] = snr_db(fc_x[rows], cdc_x[rows])
    else:
        result["cdc"] = "skipped, no bank was loaded"

    tr_stream, tr_x = words("tr", "tr_x", 2 * P)
    _, cdc_y = words("cdc", "cdc_y", 2 * P)
    rho = unpack_real(tr_stream.fields["tr_phase"], 16, 1)[:, 0]
    count = min(len(tr_stream), cdc_x.shape[0])
    ft_x, _ = tr_float(cdc_x[:count], cdc_y[:count], rho[:count])
    result["tr"] = snr_db(ft_x[1:count], tr_x[1:count])

    mimo_stream, mimo_x = words("mimo", "mimo_x", P)
    _, tr_y = words("tr", "tr_y", 2 * P)
    taps_stream = ctx.stream("taps")
    tap_values = mimo_fixed.unpack_taps(taps_stream.fields["eqa_taps"])
    position = np.searchsorted(taps_stream.cycles, tr_stream.cycles + 1, side="right") - 1
    count = min(len(mimo_stream), tr_x.shape[0])
    float_x = np.zeros((count, P), dtype=complex)
    back = -(-13 // (2 * P))
    for index in range(count):
        first = max(0, index - back)
        fx, _ = mimo_float(tr_x[first:index + 1], tr_y[first:index + 1],
                           tap_values[position[index]] / 1024)
        float_x[index] = fx[-1]
    result["mimo"] = snr_db(float_x[back:], mimo_x[back:count])

    try:
        result.update(_carrier_twins(ctx, words, params, P))
    except RecordError as error:
        result["foe"] = result["cpr"] = "skipped, %s" % error
    return result


def _carrier_twins(ctx, words, params, P):
    """dt_foe and dt_cpr float twins on their recorded inputs."""
    result = {}
    fsync_stream, fsync_x = words("fsync", "fsync_x", P)
    foe_stream, foe_x = words("foe", "foe_x", P)
    phasor_real, phasor_imag = unpack_cpx(foe_stream.fields["foe_phasor"], 10, P)
    count = min(len(fsync_stream), len(foe_stream))
    result["foe"] = snr_db(foe_float_recorded(fsync_x[:count], phasor_real[:count],
                                              phasor_imag[:count]), foe_x[:count])

    cpr_stream, cpr_x = words("cpr", "cpr_x", P)
    enabled = np.array([int(ctx.config("ctl_cpr_en", int(cycle))) for cycle in
                        foe_stream.cycles], dtype=bool)
    rows = np.nonzero(enabled)[0]
    count = min(rows.size, len(cpr_stream))
    if count > 64:
        rows = rows[:count]
        offset = int(np.searchsorted(cpr_stream.cycles,
                                     foe_stream.cycles[rows[0]] + params.DT_LAT_CPR))
        fixed = cpr_x[offset:offset + count]
        inputs = foe_x[rows[:fixed.shape[0]]]
        first = int(foe_stream.cycles[rows[0]])
        if int(ctx.config("ctl_mod16", first)):
            # 16QAM search at the grid of section 4.10.4, 0.97 of L
            scale = int(ctx.config("ctl_eq_dd_level", first)) * np.sqrt(10.0)
            floated = bps_float(inputs / scale, 33, 32, 0.97) * scale
        else:
            floated = cpr_float(inputs)
        floated = align_quadrants(floated, fixed)
        result["cpr"] = snr_db(floated[2:], fixed[2:])
    else:
        result["cpr"] = "skipped, dt_cpr was never enabled"
    return result


def foe_float_recorded(words, phasor_real, phasor_imag):
    """Rotation by the exact unit phasor at the angle of each recorded lane phasor."""
    return words * np.exp(1j * np.angle(phasor_real + 1j * phasor_imag))


def align_quadrants(floated, fixed):
    """Turn each float symbol by the quarter turn nearest to the fixed one.

    This removes the free quadrant of the unwrap and any quadrant that the
    two estimators settle differently, so only the continuous phase and the
    rounding remain. Slips are charged by chain_losses instead.
    """
    turns = np.stack([floated * 1j ** k for k in range(4)])
    best = np.argmin(np.abs(turns - fixed[None]), axis=0)
    return np.take_along_axis(turns, best[None], axis=0)[0]


# ---- Data-aided loss along the chain -------------------------------------------------
def symbol_positions(tags, P, tag_layout, frame_len):
    """Superframe symbol of every lane and a running superframe count."""
    index_bits, lane_bits = tag_layout
    word = tags & ((1 << index_bits) - 1)
    start = (tags >> index_bits) & ((1 << lane_bits) - 1)
    valid = ((tags >> (index_bits + lane_bits)) & 1).astype(bool)
    number = P * word[:, None] + np.arange(P)[None, :] - start[:, None]
    # Lanes below the start lane of word 0 still belong to the superframe before
    frame = np.cumsum(np.concatenate([[0], (word[1:] < word[:-1]).astype(np.int64)]))
    frame = frame[:, None] + np.floor_divide(number, frame_len)
    return np.mod(number, frame_len), frame, valid


class ChainReference:
    """Transmitted symbols of an emulator record, looked up by superframe symbol."""

    def __init__(self, field_dir):
        import json
        import os
        with open(os.path.join(field_dir, "meta.json")) as handle:
            meta = json.load(handle)
        data = np.load(os.path.join(field_dir, "meta.npz"))
        self.symbols = data["symbols"].astype(complex)
        self.start = int(meta["start_symbol"])
        self.frame_len = int(meta["frame_len"])
        self.mod16 = bool(meta["mod16"])

    def lookup(self, pol, absolute):
        index = np.asarray(absolute) - self.start
        inside = (index >= 0) & (index < self.symbols.shape[1])
        out = np.full(index.shape, np.nan + 0j)
        out[inside] = self.symbols[pol, index[inside]]
        return out

    def match_frame(self, decided, number, frame, pol):
        """Absolute number of superframe count 0, from the hard decisions."""
        best, best_score = 0, -1
        count = self.symbols.shape[1] // self.frame_len + 2
        for first in range(count):
            sent = self.lookup(pol, (first + frame) * self.frame_len + number)
            usable = ~np.isnan(sent)
            if usable.sum() < 64:
                continue
            score = np.mean(np.sign(sent[usable].real) == np.sign(decided[usable].real))
            if score > best_score:
                best, best_score = first, score
        return best


def moving_mean(values, window):
    kernel = np.ones(window) / window
    return np.convolve(values, kernel, mode="same")


def effective_snr(received, sent):
    """SNR of received against sent after one least-squares complex gain."""
    gain = np.vdot(sent, received) / np.vdot(sent, sent)
    noise = np.mean(np.abs(received - gain * sent) ** 2)
    return 10 * np.log10(np.abs(gain) ** 2 * np.mean(np.abs(sent) ** 2) / noise), gain


def slicer_ber(received, sent, gain, mod16, level=1.0):
    """Bit errors of a slicer on the gain-corrected symbols, with the 16QAM
    level threshold at 2 level times the grid point."""
    scale = np.sqrt(10.0) if mod16 else np.sqrt(2.0)
    decided = gray_demap(slice_grid(received / gain * scale / level, mod16), mod16)
    truth = gray_demap(slice_grid(sent * scale, mod16), mod16)
    return int(np.count_nonzero(decided != truth)), int(truth.size)


def chain_losses(rec_dir, field_dir, P, first_cycle, frame_len=8192, train_len=64,
                 pilot_gap=32, window=129, superframes=None):
    """Data-aided SNR and slicer BER of the payload at dt_foe's output with a
    genie phase, and at dt_cpr's output, both polarizations, from first_cycle.

    The genie phase is the angle of the moving mean over window symbols of the
    received symbol times the conjugate of the sent one. superframes limits
    the payload to those absolute superframe numbers of the record.
    """
    from .check import Context, FIRST_WORD
    from .params import Params

    params = Params(P, frame_len, train_len, pilot_gap)
    ctx = Context(rec_dir, params).window(FIRST_WORD, 1 << 62)
    reference = ChainReference(field_dir)
    layout = (params.DT_WIDX_W, params.DT_LANE_W)
    result = {}
    for name in ("cpr", "foe"):
        stream = ctx.stream(name)
        # Both streams start with the same words, so their superframe counts agree
        start = first_cycle + (params.DT_LAT_CPR if name == "cpr" else 0)
        keep = stream.cycles >= start
        tags = np.array([int(tag, 16) for tag in stream.fields[name + "_tag"]],
                        dtype=np.int64)[keep]
        number, frame, valid = symbol_positions(tags, P, layout, frame_len)
        kinds = np.zeros(frame_len, dtype=bool)
        positions = np.arange(frame_len)
        kinds[(positions >= train_len) & (positions % pilot_gap != 0)] = True
        stage = {}
        for pol, field in enumerate((name + "_x", name + "_y")):
            real, imag = unpack_cpx(stream.fields[field], 10, P)
            values = (real + 1j * imag)[keep]
            rows = valid[:, None] & np.ones((1, P), dtype=bool)
            flat_values = values[rows]
            flat_number = number[rows]
            flat_frame = frame[rows]
            if name == "cpr":
                first = reference.match_frame(flat_values, flat_number, flat_frame, pol)
            else:
                first = result["cpr_first"][pol]
            sent = reference.lookup(pol, (first + flat_frame) * frame_len + flat_number)
            usable = ~np.isnan(sent)
            if superframes is not None:
                usable &= np.isin(first + flat_frame, list(superframes))
            flat_values, sent = flat_values[usable], sent[usable]
            payload = kinds[flat_number[usable]]
            if name == "foe":
                product = flat_values * np.conj(sent)
                flat_values = flat_values * np.exp(-1j * np.angle(moving_mean(product, window)))
            snr, gain = effective_snr(flat_values[payload], sent[payload])
            errors, bits = slicer_ber(flat_values[payload], sent[payload], gain,
                                      reference.mod16)
            stage[pol] = {"snr_db": snr, "errors": errors, "bits": bits, "first": first}
        if name == "cpr":
            result["cpr_first"] = [stage[0]["first"], stage[1]["first"]]
        errors = stage[0]["errors"] + stage[1]["errors"]
        bits = stage[0]["bits"] + stage[1]["bits"]
        result[name] = {"snr_db": [stage[0]["snr_db"], stage[1]["snr_db"]],
                        "ber": errors / bits if bits else float("nan"), "bits": bits}
    return result


def equalizer_bound(rec_dir, field_dir, P, first_cycle, superframes, frame_len=8192,
                    train_len=64, pilot_gap=32, window=129, pol=0, chain=None):
    """Data-aided SNR of the least-squares 2x2 equalizer of dt_mimo's shape on
    the recorded dt_tr output, against the SNR of the recorded taps.

    The target of each symbol is the sent symbol turned by the phase that the
    recorded stream carries at dt_mimo's output: the genie phase at dt_foe's
    output less the NCO phasor's angle. The filter is fitted on the first
    half of the words and both SNRs are taken on the second half, on the
    payload of the given superframes, of one output polarization.
    """
    from .check import Context, FIRST_WORD
    from .params import Params

    params = Params(P, frame_len, train_len, pilot_gap)
    ctx = Context(rec_dir, params).window(FIRST_WORD, 1 << 62)
    reference = ChainReference(field_dir)
    layout = (params.DT_WIDX_W, params.DT_LANE_W)
    latency_foe = params.DT_LAT_FSYNC + params.DT_LAT_FOE

    foe = ctx.stream("foe")
    mimo = ctx.stream("mimo")
    tr = ctx.stream("tr")
    keep = foe.cycles >= first_cycle
    cycles = foe.cycles[keep]
    tags = np.array([int(tag, 16) for tag in foe.fields["foe_tag"]], dtype=np.int64)[keep]
    number, frame, valid = symbol_positions(tags, P, layout, frame_len)
    real, imag = unpack_cpx(foe.fields["foe_" + "xy"[pol]], 10, P)
    foe_out = (real + 1j * imag)[keep]

    # dt_mimo's output that carries this polarization after dt_fsync
    fsync = ctx.stream("fsync")
    after = fsync.cycles >= first_cycle - params.DT_LAT_FOE
    swaps = {int(value, 16) for value in np.asarray(fsync.fields["fsync_swap"])[after]}
    conjugates = {int(value, 16) for value in np.asarray(fsync.fields["fsync_conj"])[after]}
    if len(swaps) != 1 or conjugates != {0}:
        raise ValueError("the bound needs a fixed swap and no conjugation after lock, "
                         "found swap %s and conjugation %s" % (sorted(swaps), sorted(conjugates)))
    output = "xy"[pol ^ swaps.pop()]
    real, imag = unpack_cpx(foe.fields["foe_phasor"], 10, P)
    phasor = (real + 1j * imag)[keep]

    # Superframe numbers from dt_cpr's matched count, carried over by clock
    if chain is None:
        chain = chain_losses(rec_dir, field_dir, P, first_cycle, frame_len, train_len,
                             pilot_gap, window)
    first = chain["cpr_first"][pol]
    sent = reference.lookup(pol, (first + frame) * frame_len + number)
    product = foe_out * np.conj(sent)
    flat = product.reshape(-1)
    usable = ~np.isnan(flat)
    smoothed = np.zeros(flat.shape, dtype=complex)
    smoothed[usable] = moving_mean(flat[usable], window)
    phase = np.angle(smoothed).reshape(product.shape) - np.angle(phasor)
    target = sent * np.exp(1j * phase)

    # Input samples of each symbol, as dt_mimo forms them
    mimo_index = np.searchsorted(mimo.cycles, cycles - latency_foe)
    tr_index = np.searchsorted(tr.cycles, cycles - latency_foe - params.DT_LAT_MIMO)
    assert np.all(mimo.cycles[mimo_index] == cycles - latency_foe)
    assert np.all(tr.cycles[tr_index] == cycles - latency_foe - params.DT_LAT_MIMO)
    streams = []
    for field in ("tr_x", "tr_y"):
        real, imag = unpack_cpx(tr.fields[field], 10, 2 * P)
        streams.append((real + 1j * imag).reshape(-1))
    base = 2 * P * tr_index[:, None] + 2 * np.arange(P)[None, :] + 1
    taps = np.arange(15)
    rows = np.concatenate([streams[pol][np.clip(base[..., None] - taps, 0, None)]
                           for pol in range(2)], axis=2)
    real, imag = unpack_cpx(mimo.fields["mimo_" + output], 10, P)
    mimo_out = (real + 1j * imag)[mimo_index]

    kinds = np.zeros(frame_len, dtype=bool)
    positions = np.arange(frame_len)
    kinds[(positions >= train_len) & (positions % pilot_gap != 0)] = True
    payload = valid[:, None] & kinds[number] & ~np.isnan(target) & \
        np.isin(first + frame, list(superframes))
    half = payload.shape[0] // 2
    fit = payload.copy()
    fit[half:] = False
    test = payload.copy()
    test[:half] = False
    solution = np.linalg.lstsq(rows[fit], target[fit], rcond=None)[0]
    equalized = rows[test] @ solution
    derotate = np.exp(-1j * phase[test])
    best, _ = effective_snr(equalized * derotate, sent[test])
    recorded, _ = effective_snr(mimo_out[test] * derotate, sent[test])
    return {"least_squares_snr_db": best, "recorded_taps_snr_db": recorded,
            "symbols": int(test.sum())}


# ---- Floating-point receiver on an emulator field ------------------------------------
def ideal_front_end(field_dir, cd_ps_nm, freq_offset_hz):
    """Two samples per symbol of a field, with the CD and the frequency offset
    removed exactly, and the sent symbols. Symbol n lies at sample 2n."""
    import emu
    from emu.channel import cd_response
    oversample, sample_rate, _, lanes = emu.read_field(f"{field_dir}/field.bin")
    field = np.stack([lanes[:, 0] + 1j * lanes[:, 1], lanes[:, 2] + 1j * lanes[:, 3]])
    freq = np.fft.fftfreq(field.shape[1], d=1.0 / sample_rate)
    spectrum = np.fft.fft(field, axis=1) * np.conj(cd_response(freq, cd_ps_nm))
    field = np.fft.ifft(spectrum, axis=1)
    time = np.arange(field.shape[1]) / sample_rate
    field *= np.exp(-2j * np.pi * freq_offset_hz * time)
    symbols = np.load(f"{field_dir}/meta.npz")["symbols"].astype(complex)
    return field[:, ::oversample // 2], symbols


def equalizer_rows(samples, count, taps=15):
    """Inputs of a 2x2 T/2 filter for symbols 0..count-1, centered on 2n."""
    padded = np.pad(samples, ((0, 0), (taps, taps)))
    index = taps + 2 * np.arange(count)[:, None] + taps // 2 - np.arange(taps)[None, :]
    return np.concatenate([padded[pol][index] for pol in range(2)], axis=1)


def payload_mask(count, frame_len=8192, train_len=64, pilot_gap=32):
    """Payload symbols of a field that starts at superframe symbol 0."""
    position = np.arange(count) % frame_len
    return (position >= train_len) & (position % pilot_gap != 0)


def least_squares_equalizer(samples, sent, taps=15, margin=64):
    """Data-aided 2x2 T/2 filter fitted on the first half of the symbols.
    Returns the filter (2, 2 taps) and the SNR of each output on the payload
    of the second half, in dB."""
    count = sent.shape[1]
    rows = equalizer_rows(samples, count, taps)
    half = count // 2
    fit = slice(margin, half)
    test = np.arange(half, count - margin)
    test = test[payload_mask(count)[test]]
    weights, snrs = [], []
    for pol in range(2):
        solution = np.linalg.lstsq(rows[fit], sent[pol, fit], rcond=None)[0]
        snr, _ = effective_snr(rows[test] @ solution, sent[pol, test])
        weights.append(solution)
        snrs.append(snr)
    return np.array(weights), snrs


def pilot_quadrant(floated, truth, pilot_gap=32):
    """Quarter turn of each pilot interval set from the sent symbols, as the
    pilots would set it."""
    blocks = np.arange(truth.size) // pilot_gap
    turns = np.stack([floated * 1j ** k for k in range(4)])
    distance = np.stack([np.bincount(blocks, np.abs(turn - truth) ** 2) for turn in turns])
    return np.take_along_axis(turns, np.argmin(distance, axis=0)[blocks][None], 0)[0]


def genie_phase(out, truth, window=129):
    return out * np.exp(-1j * np.angle(moving_mean(out * np.conj(truth), window)))


def carrier_float_loss(samples, sent, weights, mod16, pilot_gap=32, window=129, margin=64):
    """Slicer BER of the filtered symbols with the genie phase and with the
    33-symbol Viterbi-Viterbi estimate."""
    count = sent.shape[1]
    rows = equalizer_rows(samples, count, weights.shape[1] // 2)
    result = {"genie": [0, 0], "viterbi": [0, 0]}
    keep = slice(margin, count - margin)
    for pol in range(2):
        out = (rows @ weights[pol])[keep]
        truth = sent[pol, keep]
        genie = genie_phase(out, truth, window)
        floated = pilot_quadrant(cpr_float(out), truth, pilot_gap)
        for name, values in (("genie", genie), ("viterbi", floated)):
            _, gain = effective_snr(values, truth)
            errors, bits = slicer_ber(values, truth, gain, mod16)
            result[name][0] += errors
            result[name][1] += bits
    return {name: errors / bits for name, (errors, bits) in result.items()}


# ---- 16QAM carrier and slicer variants ---------------------------------------------
# A search is (window, test phases, grid as a fraction of the unit-power
# grid), run on the filter output at its MMSE gain, where RDE leaves it. A
# level threshold of None follows the signal, as the pilot estimate does, and
# a number puts it at twice that fraction of the unit-power grid point.
INITIAL_INNER = 42 / 35
QAM16_VARIANTS = {
    "genie phase":                      (None,           None),
    "search 33, 32 phases, grid 0.97":  ((33, 32, 0.97), None),
    "search 33, 32 phases, grid 1.00":  ((33, 32, 1.0),  None),
    "search 33, 32 phases, grid 0.93":  ((33, 32, 0.93), None),
    "search 33, 64 phases, grid 0.97":  ((33, 64, 0.97), None),
    "search 33, 16 phases, grid 0.97":  ((33, 16, 0.97), None),
    "search 17, 32 phases, grid 0.97":  ((17, 32, 0.97), None),
    "search 49, 32 phases, grid 0.97":  ((49, 32, 0.97), None),
    "search 65, 32 phases, grid 0.97":  ((65, 32, 0.97), None),
    "genie phase, initial d":           (None,           INITIAL_INNER),
    "search 33, initial d":             ((33, 32, 0.97), INITIAL_INNER),
    "search 33, d = 33":                ((33, 32, 0.97), 33 / 35),
    "search 33, d = 34":                ((33, 32, 0.97), 34 / 35),
}


def qam16_carrier_loss(samples, sent, weights, pilot_gap=32, window=129, margin=64,
                       variants=QAM16_VARIANTS):
    """Slicer BER of each variant on the filtered symbols of both polarizations."""
    count = sent.shape[1]
    rows = equalizer_rows(samples, count, weights.shape[1] // 2)
    keep = slice(margin, count - margin)
    counts = {name: [0, 0] for name in variants}
    for pol in range(2):
        out = (rows @ weights[pol])[keep]
        truth = sent[pol, keep]
        searched = {}
        for name, (search, threshold) in variants.items():
            if search is None:
                values = genie_phase(out, truth, window)
            else:
                if search not in searched:
                    searched[search] = pilot_quadrant(bps_float(out, *search), truth, pilot_gap)
                values = searched[search]
            gain = abs(np.vdot(truth, values) / np.vdot(truth, truth))
            level = 1.0 if threshold is None else threshold / gain
            errors, bits = slicer_ber(values, truth, gain, True, level)
            counts[name][0] += errors
            counts[name][1] += bits
    return {name: errors / bits for name, (errors, bits) in counts.items()}


def search_phase(values, window=33, phases=32, grid=0.97):
    """Blind phase search estimate of every symbol, modulo a quarter turn."""
    level = grid / np.sqrt(10.0)
    tests = np.arange(-(phases // 2), phases // 2) * (np.pi / 2) / phases
    sums = np.empty((phases, values.size))
    for k, angle in enumerate(tests):
        turned = values * np.exp(-1j * angle)
        nearest = slice_grid(turned / level, True) * level
        full = np.convolve(np.abs(turned - nearest) ** 2, np.ones(window))
        sums[k] = full[window // 2:window // 2 + values.size]
    return tests[np.argmin(sums, axis=0)]


def dd_float(samples, sent, weights, mu, block=16, delay=23, margin=64, search=None):
    """Float DD-LMS of dt_eqa's structure.

    The taps start from the given filter. The gradient of each block
    of symbols is summed and applied delay blocks later with the step
    2^-(mu + 6) on unit-power samples. The error is the output, turned by the
    phase of a blind phase search of the given (window, phases, grid) or by
    none, less the nearest point of the fixed unit-power grid, turned back.
    Returns the slicer BER after the same phase and the SNR over the second
    half.
    """
    count = sent.shape[1]
    rows = equalizer_rows(samples, count, weights.shape[1] // 2)
    taps = weights.T.copy()
    step = 2.0 ** -(mu + 6) / np.mean(np.abs(samples) ** 2)
    scale = np.sqrt(10.0)
    pending = []
    out = np.zeros((count, 2), dtype=complex)
    phases = np.zeros((count, 2))
    blocks = range(0, count - block + 1, block)
    for start in blocks:
        out[start:start + block] = rows[start:start + block] @ taps
        # The search of a block needs the next block's symbols
        current = start - block
        if current < 0:
            continue
        inputs = rows[current:current + block]
        if search is not None:
            low = max(0, current - block)
            for pol in range(2):
                phase = search_phase(out[low:start + block, pol], *search)
                phases[current:current + block, pol] = phase[current - low:current - low + block]
        turn = np.exp(1j * phases[current:current + block])
        turned = out[current:current + block] / turn
        error = (turned - slice_grid(turned * scale, True) / scale) * turn
        pending.append(np.conj(inputs).T @ error)
        if len(pending) > delay:
            taps = taps - step * pending.pop(0)
    test = np.arange(count // 2, count - margin - 2 * block)
    test = test[payload_mask(count)[test]]
    errors = bits = 0
    snrs = []
    for pol in range(2):
        unwrapped = np.unwrap(phases[:, pol] * 4) / 4
        values = pilot_quadrant(out[test, pol] * np.exp(-1j * unwrapped[test]), sent[pol, test])
        snr, gain = effective_snr(values, sent[pol, test])
        wrong, total = slicer_ber(values, sent[pol, test], gain, True)
        errors += wrong
        bits += total
        snrs.append(snr)
    return errors / bits, snrs


# Channels, Es/N0 and seeds of the penalty split runs
QAM16_ESN0 = 12.71
FIELD_CASES = {
    "pdl":   (dict(cd_ps_nm=2000.0, dgd_ps=15.0, pmd_angle=0.4, pdl_db=2.0, pdl_angle=1.0,
                   sop_start=0.7, freq_offset_hz=0.6e9, linewidth_hz=100e3), 9.9, 1101),
    "cd":    (dict(cd_ps_nm=2300.0, freq_offset_hz=-0.3e9, linewidth_hz=100e3), 10.0, 1304),
    "qam16": (dict(mod16=True, cd_ps_nm=1800.0, freq_offset_hz=1.5e9, linewidth_hz=200e3),
              QAM16_ESN0, 2101),
}


def field_split(case, symbols, work):
    """Equalizer and carrier losses of the float receiver against the linear
    MMSE reference, on emulator fields of one penalty case. The equalizer is
    fitted on a field without phase noise and reused on the field with it."""
    import os
    import emu
    from emu.transmitter import ROLL_OFF
    from . import theory
    channel, esn0_db, seed = FIELD_CASES[case]
    config = emu.ChannelConfig(esn0_db=esn0_db, **channel)
    mod16 = config.mod16
    gram = theory.folded_gram(emu.channel.static_polarization(config), ROLL_OFF)
    reference = theory.linear_receiver_snr_db(gram, esn0_db)
    fields = {}
    for name, linewidth in (("still", 0.0), ("noisy", channel["linewidth_hz"])):
        directory = os.path.join(work, "%s_%s" % (case, name))
        emu.generate(directory, emu.ChannelConfig(esn0_db=esn0_db, **dict(
            channel, linewidth_hz=linewidth)), symbols, seed, start_symbol=0)
        fields[name] = ideal_front_end(directory, channel["cd_ps_nm"],
                                       channel["freq_offset_hz"])
    weights, filtered = least_squares_equalizer(*fields["still"])
    target = 2e-2 if mod16 else 1e-3
    result = {"reference SNR, dB": np.round(reference, 3),
              "least-squares SNR, dB": np.round(filtered, 3),
              "equalizer loss, dB": round(float(np.mean(reference) - np.mean(filtered)), 3)}

    def equivalent(ber):
        return theory.reference_esn0(gram, max(ber, 1e-9), mod16)

    if mod16:
        noisy = qam16_carrier_loss(*fields["noisy"], weights)
        still = qam16_carrier_loss(*fields["still"], weights, variants={
            name: QAM16_VARIANTS[name] for name in ("genie phase",
                                                    "search 33, 32 phases, grid 0.97")})
        genie = equivalent(noisy["genie phase"])
        for mu in (5, 6, 7):
            ber, _ = dd_float(*fields["still"], weights, mu)
            result["DD-LMS mu %d, no linewidth" % mu] = "BER %.3e, loss %.3f dB" % (
                ber, equivalent(still["genie phase"]) - equivalent(ber))
        ber, _ = dd_float(*fields["noisy"], weights, 6, search=(33, 32, 0.97))
        result["DD-LMS mu 6 behind search 33"] = "BER %.3e, loss %.3f dB" % (
            ber, genie - equivalent(ber))
        result["genie BER, no linewidth"] = "%.3e" % still["genie phase"]
        result["search BER, no linewidth"] = "%.3e" % still["search 33, 32 phases, grid 0.97"]
        result["search loss, no linewidth, dB"] = round(
            equivalent(still["genie phase"])
            - equivalent(still["search 33, 32 phases, grid 0.97"]), 3)
        for name, ber in noisy.items():
            result[name] = "BER %.3e, loss %.3f dB" % (ber, genie - equivalent(ber))
    else:
        carrier = carrier_float_loss(*fields["noisy"], weights, mod16)
        result["genie BER"] = "%.3e" % carrier["genie"]
        result["Viterbi-Viterbi BER"] = "%.3e" % carrier["viterbi"]
        result["carrier loss, dB"] = round(equivalent(carrier["genie"])
                                           - equivalent(carrier["viterbi"]), 3)
    plain = theory.esn0_for_ber(target, mod16)
    result["channel loss at %.0e, dB" % target] = round(equivalent(target) - plain, 3)
    return result


# ---- Closed decision-directed loop on a record -----------------------------------
class LoopRecord:
    """Streams of a testbench record that the DD loop of dt_mimo, dt_cpr and
    dt_eqa needs, and the sent symbol of every dt_foe lane after first_cycle."""

    def __init__(self, rec_dir, field_dir, P, first_cycle):
        from .check import Context, FIRST_WORD, _cpx, _hex_ints
        from .params import Params
        self.P = P
        self.rec_dir = rec_dir
        params = Params(P, 8192, 64, 32)
        self.ctx = Context(rec_dir, params).window(FIRST_WORD, 1 << 62)
        tr, mimo = self.ctx.stream("tr"), self.ctx.stream("mimo")
        self.tr_cycles = tr.cycles
        self.tr = [_cpx(tr, field, 10, 2 * P) for field in ("tr_x", "tr_y")]
        self.mimo_cycles = mimo.cycles
        self.mimo = [_cpx(mimo, field, 10, P) for field in ("mimo_x", "mimo_y")]
        self.taps = self.ctx.stream("taps")
        fsync = self.ctx.stream("fsync")
        self.fsync = {int(c): i for i, c in enumerate(fsync.cycles)}
        self.swap = _hex_ints(fsync.fields["fsync_swap"])
        self.conj = _hex_ints(fsync.fields["fsync_conj"])
        foe = self.ctx.stream("foe")
        self.foe = {int(c): i for i, c in enumerate(foe.cycles)}
        real, imag = unpack_cpx(foe.fields["foe_phasor"], 10, P)
        self.phasor = real + 1j * imag
        self.foe_out = [_cpx(foe, field, 10, P) for field in ("foe_x", "foe_y")]

        # Superframe count from first_cycle, as chain_losses takes it
        keep = foe.cycles >= first_cycle
        tags = np.array([int(tag, 16) for tag in foe.fields["foe_tag"]], dtype=np.int64)
        number, frame, valid = symbol_positions(tags[keep], P, (params.DT_WIDX_W,
                                                                params.DT_LANE_W), 8192)
        chain = chain_losses(rec_dir, field_dir, P, first_cycle)
        reference = ChainReference(field_dir)
        kinds = np.zeros(8192, dtype=bool)
        positions = np.arange(8192)
        kinds[(positions >= 64) & (positions % 32 != 0)] = True
        self.sent, self.superframe = [], []
        for pol in range(2):
            sent = np.full((len(foe), P), np.nan + 0j)
            sent[keep] = reference.lookup(pol, (chain["cpr_first"][pol] + frame) * 8192 + number)
            self.sent.append(sent)
            superframe = np.full((len(foe), P), -1)
            superframe[keep] = chain["cpr_first"][pol] + frame
            self.superframe.append(superframe)
        self.payload = np.zeros((len(foe), P), dtype=bool)
        self.payload[keep] = valid[:, None] & kinds[number]

    def foe_index(self, mimo_index):
        return np.array([self.foe[int(c) + 3] for c in self.mimo_cycles[mimo_index]])


def _filter_word(mimo, words, taps, exact):
    from .mimo import HISTORY, N_TAP
    streams = [np.concatenate([mimo.history[pol], words[pol].reshape(-1)]) for pol in range(2)]
    index = HISTORY + 2 * np.arange(mimo.P)[:, None] + 1 - np.arange(N_TAP)[None, :]
    out = []
    for row in range(2):
        total = sum(streams[pol][index] @ taps[2 * row + pol] for pol in range(2)) / 1024
        if not exact:
            total = (fixed_sat(np.floor(total.real + 0.5), 10)
                     + 1j * fixed_sat(np.floor(total.imag + 0.5), 10))
        out.append(total)
    for pol in range(2):
        mimo.history[pol] = streams[pol][-HISTORY:]
    return out


def dd_closed_loop(record, start_cycle, exact=False, start="recorded", mu=None, leak=None):
    """dt_mimo output of a DD loop run on the record's dt_tr stream from the
    word at start_cycle on dt_mimo's output.

    The loop holds the dt_mimo and dt_eqa models and dt_cpr's search and
    decision error, with the recorded NCO phasors and dt_fsync flags. With
    exact false and start "recorded" it reproduces the recorded words.
    exact replaces every rounding of the DD path by exact arithmetic,
    start "least_squares" starts from the data-aided filter of the record's
    second half, mu overrides DD_MU, and leak overrides the DD leak shift
    (0 for none, the design before the leak). Returns the dt_foe words (2, words, P) and the count of
    words that differ from the record.
    """
    import copy
    from . import eqa as eqa_fixed
    from .check import _dd_inputs, _pulse_cycles, _taps_at
    from .mimo import HISTORY, Mimo
    P = record.P
    cfg = record.ctx.config
    first = int(np.searchsorted(record.mimo_cycles, start_cycle))
    words = len(record.mimo_cycles) - first - 4
    cycles = record.mimo_cycles
    model = eqa_fixed.Eqa(P)
    if leak is not None:
        model.leak = leak or None
    model.run(record.tr[0][:first], record.tr[1][:first], record.mimo[0][:first],
              record.mimo[1][:first], cycles[:first], cfg, _pulse_cycles(record.ctx, "ctl_eq_init"),
              end=int(cycles[first - 1]) + model.visible_at + 1,
              acks=record.ctx.events.cycles("tr_shift_ack"), dd=_dd_inputs(record.ctx))
    if start == "least_squares":
        model.h_int = least_squares_taps(record, first, words)
    if np.any(np.diff(cycles[first:first + words]) != 1):
        raise ValueError("the loop needs words without gaps")
    mimo = Mimo(P)
    for pol in range(2):
        mimo.history[pol] = record.tr[pol][:first].reshape(-1)[-HISTORY:]
    cpr = cpr_fixed.Cpr(P)
    table = cpr_fixed.phasor_table()
    recorded_taps = _taps_at(record.taps, record.tr_cycles[first:first + model.loop_words] + 1)
    h_exact = model.h_int / 2.0 ** 20
    foe_out = np.zeros((2, words + 1, P), dtype=complex)
    previous = record.foe_index(np.array([first - 1]))[0]
    foe_out[:, 0] = [record.foe_out[pol][previous] for pol in range(2)]
    pending, taps, differ = [], None, 0

    def bus():
        return h_exact * 1024 if exact else eqa_fixed.bus_from_internal(model.h_int)

    for k in range(words + 1):
        if k < words:
            word = first + k
            while pending and pending[0][0] <= k:
                taps = pending.pop(0)[1]
            use = recorded_taps[k] if k < model.loop_words and start == "recorded" else None
            if use is None:
                taps = bus() if taps is None else taps
                use = taps
            out = _filter_word(mimo, [record.tr[0][word:word + 1], record.tr[1][word:word + 1]],
                               use, exact)
            differ += int(any(np.any(out[pol] != record.mimo[pol][word]) for pol in range(2)))
            flags = record.fsync[int(cycles[word]) + 1]
            pair = out[::-1] if record.swap[flags] else out
            if record.conj[flags]:
                pair = [np.conj(value) for value in pair]
            phasor = record.phasor[record.foe[int(cycles[word]) + 3]]
            for pol in range(2):
                foe_out[pol, k + 1] = (pair[pol] * phasor / 512 if exact else
                                       foe_fixed.rotate(pair[pol], phasor.real.astype(np.int64),
                                                        phasor.imag.astype(np.int64)))
        if k == 0:
            continue

        # Decision error of the word before, whose window needs this word
        word = first + k - 1
        cycle = int(cycles[word])
        level = int(cfg("ctl_eq_dd_level", cycle + 3))
        errors, phases = [], []
        for pol in range(2):
            block = foe_out[pol, k - 1:k + 2]
            rounded = np.floor(block.real + 0.5) + 1j * np.floor(block.imag + 0.5)
            ones = np.ones(block.shape[0], dtype=bool)
            tp, y_real, y_imag = cpr.estimates(rounded, ones, ones,
                                               np.full(block.shape[0], level))
            if exact:
                turned = block[1] * np.exp(-2j * np.pi * tp[1] / 128) * 511 / 512
                y_real, y_imag = turned.real, turned.imag
                magnitude_real, magnitude_imag = np.abs(y_real), np.abs(y_imag)
                near_real = np.where(magnitude_real >= 2 * level, 3 * level, level)
                near_imag = np.where(magnitude_imag >= 2 * level, 3 * level, level)
                errors.append(y_real - np.copysign(near_real, y_real)
                              + 1j * (y_imag - np.copysign(near_imag, y_imag)))
            else:
                e_real, e_imag = cpr_fixed.decision_error(y_real[1], y_imag[1], level, True)
                errors.append(e_real + 1j * e_imag)
            phases.append(tp[1])
        flags = record.fsync[cycle + 1]
        swap, conj = int(record.swap[flags]), int(record.conj[flags])
        phasor = record.phasor[record.foe[cycle + 3]]
        if exact:
            rows = []
            for row in range(2):
                source = row ^ swap
                turn = np.exp(2j * np.pi * phases[source] / 128) * np.conj(phasor) / 512 * 511 / 512
                value = -errors[source] * turn
                rows.append(np.conj(value) if conj else value)
        else:
            rows, _ = eqa_fixed.dd_errors(np.array(errors), np.array(phases), phasor, swap, conj,
                                          int(cfg("ctl_eq_dd_limit", cycle + model.select_at)))
        grad, energy = model.gradients(record.tr[0][word:word + 1], record.tr[1][word:word + 1],
                                       rows[0][None], rows[1][None])
        if int(cfg("ctl_eq_mode", cycle + model.select_at)) != eqa_fixed.MODE_DD:
            continue
        step = mu if mu is not None else int(cfg("ctl_eq_dd_mu", cycle + model.average_at))
        if exact:
            leaked = h_exact / 2.0 ** model.leak if model.leak else 0
            h_exact = h_exact + grad[0] / 2.0 ** (20 + step) - leaked
            pending.append((k - 1 + model.loop_words, h_exact * 1024))
            continue
        model.block(grad[0], energy[0], eqa_fixed.MODE_DD, lambda: (0, step))
        pending.append((k - 1 + model.loop_words, eqa_fixed.bus_from_internal(model.h_int)))
    return foe_out[:, 1:], differ


def least_squares_taps(record, first, words, gain=0.935):
    """Internal taps of the data-aided filter fitted on the second half of the
    loop's words, at the given fraction of the decision level."""
    rows, targets = _loop_rows(record, first + words // 2, first + words)
    level = int(record.ctx.config("ctl_eq_dd_level", int(record.mimo_cycles[first])))
    taps = np.zeros((4, 15), dtype=complex)
    for pol in range(2):
        fit = ~np.isnan(targets[pol])
        weights = np.linalg.lstsq(rows[fit], targets[pol][fit] * np.sqrt(10) * level * gain,
                                  rcond=None)[0]
        taps[2 * pol], taps[2 * pol + 1] = weights[:15], weights[15:]
    return np.rint(taps.real * 2 ** 20) + 1j * np.rint(taps.imag * 2 ** 20)


def _loop_rows(record, low, high):
    """dt_mimo's input rows of words low..high-1 and the sent symbols turned
    by the phase of the recorded stream at dt_mimo's output, payload only."""
    P = record.P
    words = np.arange(low, high)
    base = 2 * P * words[:, None] + 2 * np.arange(P)[None, :] + 1
    index = base[..., None] - np.arange(15)
    rows = np.concatenate([record.tr[pol].reshape(-1)[index] for pol in range(2)], axis=2)
    foe = record.foe_index(words)
    targets = []
    for pol in range(2):
        sent = record.sent[pol][foe]
        usable = ~np.isnan(sent)
        product = np.where(usable, record.foe_out[pol][foe] * np.conj(np.where(usable, sent, 0)), 0)
        phase = np.angle(moving_mean(product.reshape(-1), 129)).reshape(sent.shape) \
            - np.angle(record.phasor[foe])
        target = sent * np.exp(1j * phase)
        target[~(usable & record.payload[foe])] = np.nan
        targets.append(target.reshape(-1))
    return rows.reshape(-1, 30), targets


def loop_measures(record, start_cycle, foe_out, superframes):
    """SNR with the genie phase on the second half, BER after the fixed
    search with the quadrant from the sent symbols, signal gain against L,
    and the rough words and peak lock score of dt_cpr's rule."""
    P = record.P
    first = int(np.searchsorted(record.mimo_cycles, start_cycle))
    words = foe_out.shape[1]
    foe = record.foe_index(np.arange(first, first + words))
    level = int(record.ctx.config("ctl_eq_dd_level", int(start_cycle)))
    cpr = cpr_fixed.Cpr(P)
    ones = np.ones(words, dtype=bool)
    result = {"snr_db": [], "gain": []}
    errors = bits = 0
    phases = []
    for pol in range(2):
        values = foe_out[pol]
        sent = record.sent[pol][foe].reshape(-1)
        mask = (~np.isnan(sent) & record.payload[foe].reshape(-1)
                & np.isin(record.superframe[pol][foe].reshape(-1), list(superframes)))
        product = np.where(np.isnan(sent), 0, values.reshape(-1) * np.conj(np.nan_to_num(sent)))
        genie = values.reshape(-1) * np.exp(-1j * np.angle(moving_mean(product, 129)))
        second = np.nonzero(mask)[0]
        second = second[second.size // 2:]
        snr, gain = effective_snr(genie[second], sent[second])
        result["snr_db"].append(snr)
        result["gain"].append(abs(gain) / (np.sqrt(10) * level))
        rounded = np.floor(values.real + 0.5) + 1j * np.floor(values.imag + 0.5)
        tp, y_real, y_imag = cpr.estimates(rounded, ones, ones, np.full(words, level))
        turns = cpr.unwrap(tp, ones, np.zeros(words, dtype=np.int64)) % 4
        y_real, y_imag = cpr_fixed.quarter_turns(y_real, y_imag, turns)
        chosen = np.nonzero(mask)[0]
        turned = pilot_quadrant((y_real + 1j * y_imag).reshape(-1)[chosen], sent[chosen])
        _, gain = effective_snr(turned, sent[chosen])
        wrong, total = slicer_ber(turned, sent[chosen], gain, True)
        errors += wrong
        bits += total
        phases.append(tp)
    result["ber"] = errors / bits
    steps = [np.abs(cpr.wrapped_steps(tp, ones, np.zeros(words, dtype=np.int64))) for tp in phases]
    need = max(1, 3 * P // 16)
    rough = (np.sum(steps[0] >= 8, axis=1) >= need) | (np.sum(steps[1] >= 8, axis=1) >= need)
    result["rough"] = float(rough.mean())
    track = cpr.lock_track(phases, ones, np.zeros(words, dtype=np.int64), ones, ones)
    result["peak_score"] = max(score for _, score, _ in track[len(track) // 8:])
    return result


def tap_error_split(record, cycles, low, high):
    """Excess error of the recorded taps over the least-squares filter of
    words low..high-1, as a fraction of the least-squares error, per output
    and per eigenvalue of the input correlation (eigenvalues over their mean,
    ascending)."""
    from .check import _taps_at
    rows, targets = _loop_rows(record, low, high)
    correlation = rows.conj().T @ rows / rows.shape[0]
    eigen, vectors = np.linalg.eigh(correlation)
    split = {}
    for cycle in cycles:
        taps = _taps_at(record.taps, np.array([cycle]))[0] / 1024.0
        for pol in range(2):
            filt = np.concatenate([taps[2 * pol], taps[2 * pol + 1]])
            fit = ~np.isnan(targets[pol])
            out = rows[fit] @ filt
            scale = np.vdot(targets[pol][fit], out) / np.vdot(targets[pol][fit], targets[pol][fit])
            weights = np.linalg.lstsq(rows[fit], scale * targets[pol][fit], rcond=None)[0]
            floor = np.mean(np.abs(rows[fit] @ weights - scale * targets[pol][fit]) ** 2)
            projection = vectors.conj().T @ (filt - weights)
            split[(cycle, pol)] = eigen * np.abs(projection) ** 2 / floor
    return eigen / np.mean(eigen), split



def dd_loop_table(run_dir, P, start_cycle, superframes):
    import os
    with open(os.path.join(run_dir, "results.txt")) as handle:
        locked = next(int(line.split()[0]) for line in handle if line.split()[1:] == ["mark",
                                                                                    "locked"])
    record = LoopRecord(os.path.join(run_dir, "rec"), os.path.join(run_dir, "field"), P, locked)
    variants = [("as built, no leak", dict(leak=0)), ("exact DD path, no leak", dict(exact=True, leak=0)),
                ("least-squares start, no leak", dict(start="least_squares", leak=0)),
                ("DD_MU 4, no leak", dict(mu=4, leak=0)), ("DD_MU 5, no leak", dict(mu=5, leak=0)),
                ("DD_MU 7, no leak", dict(mu=7, leak=0)), ("specified leak", dict()),
                ("leak 11", dict(leak=11)),
                ("least-squares start, specified leak", dict(start="least_squares"))]
    for name, options in variants:
        foe_out, differ = dd_closed_loop(record, start_cycle, **options)
        found = loop_measures(record, start_cycle, foe_out, superframes)
        print("%-38s SNR %.2f %.2f dB  BER %.3e  gain %.3f %.3f L  rough %.4f  peak score %d  "
              "words differing from the record %d"
              % (name, *found["snr_db"], found["ber"], *found["gain"], found["rough"],
                 found["peak_score"], differ))
    first = int(np.searchsorted(record.mimo_cycles, start_cycle))
    words = len(record.mimo_cycles) - first - 4
    eigen, split = tap_error_split(record, (start_cycle, locked, record.mimo_cycles[-1]),
                                   first + words // 2, first + words)
    print("eigenvalues over their mean: %s" % np.round(eigen, 3))
    for (cycle, pol), values in split.items():
        print("taps at %d, output %d: excess %.3f of the LS error, %.3f below 0.2 of the mean"
              % (cycle, pol, values.sum(), values[eigen < 0.2].sum()))

def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m dtmodel.float_model")
    parser.add_argument("--P", type=int, default=16)
    parser.add_argument("--words", type=int, default=400)
    parser.add_argument("--esn0", type=float, default=15.0,
                        help="Es/N0 per polarization at which the penalty is estimated")
    parser.add_argument("--rec", default=None, help="record folder of a testbench run")
    parser.add_argument("--field-split", choices=sorted(FIELD_CASES),
                        help="float receiver on an emulator field of a penalty case")
    parser.add_argument("--symbols", type=int, default=1 << 18)
    parser.add_argument("--work", default="build/float_split")
    parser.add_argument("--dd-loop", metavar="RUN_DIR",
                        help="DD loop variants on the record of a 16QAM testbench run")
    parser.add_argument("--start-cycle", type=int, default=10700)
    parser.add_argument("--superframes", default="24,25,26")
    args = parser.parse_args(argv)
    if args.field_split:
        for name, value in field_split(args.field_split, args.symbols, args.work).items():
            print("%-28s %s" % (name, value))
        return 0
    if args.dd_loop:
        dd_loop_table(args.dd_loop, args.P, args.start_cycle,
                      {int(v) for v in args.superframes.split(",")})
        return 0
    if args.rec:
        print("stage  recorded output vs float twin")
        for name, value in compare_records(args.rec, args.P).items():
            if isinstance(value, str):
                print("%-6s %s" % (name, value))
            else:
                print("%-6s %10.2f dB %14.3f dB" % (name, value, penalty_db(value, args.esn0)))
        return 0
    stages = compare_datapath(args.P, args.words)
    print("stage  fixed vs float SNR  penalty at %.1f dB Es/N0" % args.esn0)
    for name, value in stages.items():
        print("%-6s %10.2f dB %14.3f dB" % (name, value, penalty_db(value, args.esn0)))
    phase = compare_phase_recovery(args.P, 4 * args.words, QPSK_REFERENCE_ESN0)
    print("cpr    symbol error rate at %.1f dB: fixed %.2e float %.2e"
          % (QPSK_REFERENCE_ESN0, phase["ser_fixed"], phase["ser_float"]))
    return 0


if __name__ == "__main__":
    raise SystemExit(main())
