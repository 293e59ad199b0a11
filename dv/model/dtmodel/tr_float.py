# ============================================================================
# tr_float.py : floating-point clock-tone and timing loop study
# ============================================================================
import argparse
import json
import os
import sys

import numpy as np

from emu.channel import band_noise, jones_matrix
from emu.transmitter import SYMBOL_RATE, rrc_response

OVERSAMPLE = 2
DV_BUILD = os.path.normpath(os.path.join(os.path.dirname(__file__), "..", "..", "..", "build"))
COHERENCE_SYMBOLS = 1024
COHERENCE_MAX = 64


# ============================================================================
# Band-edge bins
# ============================================================================

def random_unitary(rng):
    """A Jones matrix drawn uniformly over the SOP sphere."""
    a, b, c, d = rng.normal(size=4)
    norm = np.sqrt(a * a + b * b + c * c + d * d)
    a, b, c, d = a / norm, b / norm, c / norm, d / norm
    return np.array([[a + 1j * b, c + 1j * d], [-c + 1j * d, a - 1j * b]])


def symbols_of(count, mod16, rng):
    levels = np.array([-3.0, -1.0, 1.0, 3.0]) / np.sqrt(10.0) if mod16 else \
        np.array([-1.0, 1.0]) / np.sqrt(2.0)
    return (rng.choice(levels, size=(2, count)) + 1j * rng.choice(levels, size=(2, count)))


def received_field(P, blocks, esn0_db, dgd_ps, delay, rng, mod16=False, pdl_db=0.0,
                   noise_only=False):
    """Two samples per symbol of a field delayed by delay symbols (circular).

    The SOP and the PMD and PDL axes are drawn at random, so the power split
    between the principal states varies from record to record."""
    n_symbols = (blocks + 2) * P
    n_samples = n_symbols * OVERSAMPLE
    freq = np.fft.fftfreq(n_samples, d=1.0 / (OVERSAMPLE * SYMBOL_RATE))
    if noise_only:
        field = np.zeros((2, n_samples), dtype=complex)
    else:
        impulses = np.zeros((2, n_samples), dtype=complex)
        impulses[:, ::OVERSAMPLE] = symbols_of(n_symbols, mod16, rng)
        spectrum = np.fft.fft(impulses, axis=1) * OVERSAMPLE * rrc_response(freq)
        spectrum *= np.exp(-2j * np.pi * freq * delay / SYMBOL_RATE)
        jones = jones_matrix(freq, dgd_ps, rng.uniform(0, np.pi), pdl_db,
                             rng.uniform(0, np.pi))
        mixed = np.einsum("nij,jn->in", jones, spectrum)
        field = random_unitary(rng) @ np.fft.ifft(mixed, axis=1)
    noise, _ = band_noise(n_samples, OVERSAMPLE * SYMBOL_RATE, esn0_db, rng)
    return field + noise


def edge_bins(field, P):
    """Upper and lower band-edge bins of every 4P-point block, hop 2P.

    Shapes (blocks, 2, NEDGE), polarization on axis 1, as dt_cdc exports them."""
    nedge = (3 * P) // 4
    half = nedge // 2
    size, hop = 4 * P, 2 * P
    count = (field.shape[1] - size) // hop + 1
    starts = np.arange(count) * hop
    frames = np.stack([field[:, start:start + size] for start in starts])
    spectrum = np.fft.fft(frames, axis=2)
    upper = spectrum[:, :, P - half:P - half + nedge]
    lower = spectrum[:, :, 3 * P - half:3 * P - half + nedge]
    return upper, lower


# ============================================================================
# Estimators
# ============================================================================

def tone_matrix(upper, lower):
    """M[p][q] = sum over j of U(p, j) * conj(L(q, j)), shape (blocks, 2, 2)."""
    return np.einsum("bpj,bqj->bpq", upper, np.conj(lower))


def summed_phase(matrix):
    """Delay in symbols from the trace, modulo one symbol."""
    trace = matrix[:, 0, 0] + matrix[:, 1, 1]
    return -np.angle(trace) / (2 * np.pi), trace


def det_phase(matrix):
    """Delay in symbols from the determinant, modulo half a symbol."""
    det = matrix[:, 0, 0] * matrix[:, 1, 1] - matrix[:, 0, 1] * matrix[:, 1, 0]
    return -np.angle(det) / (4 * np.pi), det


def wrap(value, period):
    return (value + period / 2) % period - period / 2


def coherence_blocks(P):
    """Blocks of the coherence window, 16 at P = 64."""
    return min(COHERENCE_MAX, COHERENCE_SYMBOLS // P)


def coherence(values, blocks):
    """|sum of the last blocks values| over the sum of their magnitudes."""
    kernel = np.ones(blocks)
    total = np.convolve(values, kernel, mode="valid")
    magnitude = np.convolve(np.abs(values), kernel, mode="valid")
    return np.abs(total) / magnitude


# ============================================================================
# Per-block figures
# ============================================================================

def block_figures(P, dgd_ps, esn0_db, records=24, blocks=256, seed=1, mod16=False,
                  pdl_db=0.0, window=None, drift_ppm=0.0):
    """RMS per-block error of both estimators in 1/1024 symbol, and the
    coherence of the determinant over 16 blocks, signal and noise alone."""
    window = window or coherence_blocks(P)
    rng = np.random.default_rng(seed)
    turn = np.exp(-4j * np.pi * drift_ppm * 1e-6 * P * np.arange(blocks + 1))
    summed_err, det_err, signal_coh, noise_coh = [], [], [], []
    for _ in range(records):
        delay = rng.uniform(-0.5, 0.5)
        field = received_field(P, blocks, esn0_db, dgd_ps, delay, rng, mod16, pdl_db)
        matrix = tone_matrix(*edge_bins(field, P))
        summed, _ = summed_phase(matrix)
        det, values = det_phase(matrix)
        summed_err.append(wrap(summed - delay, 1.0))
        det_err.append(wrap(det - delay, 0.5))
        signal_coh.append(coherence(values * turn[:values.size], window))
        noise = received_field(P, blocks, esn0_db, 0.0, 0.0, rng, noise_only=True)
        noise_coh.append(coherence(det_phase(tone_matrix(*edge_bins(noise, P)))[1], window))
    summed_err = np.concatenate(summed_err)
    det_err = np.concatenate(det_err)
    signal_coh = np.concatenate(signal_coh)
    noise_coh = np.concatenate(noise_coh)
    return {"P": P, "dgd_ps": dgd_ps, "esn0_db": esn0_db, "pdl_db": pdl_db, "mod16": mod16,
            "summed_rms": 1024 * float(np.sqrt(np.mean(summed_err ** 2))),
            "det_rms": 1024 * float(np.sqrt(np.mean(det_err ** 2))),
            "det_bias": 1024 * float(np.mean(det_err)), "window": window,
            "drift_ppm": drift_ppm,
            "signal_coh_p01": float(np.percentile(signal_coh, 1)),
            "noise_coh_p99": float(np.percentile(noise_coh, 99)),
            "noise_coh_max": float(noise_coh.max())}


# ============================================================================
# Closed loop
# ============================================================================

def loop_float(sigma, clocks=200000, ppm=80.0, smooth_shift=6, kp_shift=8, ki_shift=17,
               synth_lat=4, meas_lat=43, word_lag=29, seed=1, noise=None, P=16,
               start_clock=0):
    """Float twin of the loop of the Design Specification, section 4.5.8,
    with one block per clock.

    Phases are in symbols. The smoothed phase at clock t is formed from the
    sampling phase of ADC word t - meas_lat plus the detector error (white
    of sigma, or the sequence noise). The word of the update from s at t is
    in synth_freq at t + 3 and paces ADC words from t + 4 + synth_lat on, so
    the pending sum at t holds the proportional parts of the last
    meas_lat + synth_lat + 4 updates, as the delay model intends. A
    proportional part corrects ep / 2^kp_shift of a symbol per clock and the
    integral adds ep / 2^ki_shift per clock to the rate, whatever P is,
    while the clock offset moves the phase by P * ppm * 1e-6 symbol per
    clock. The loop starts at start_clock with the phase at 0. The word
    presented at t + 1 uses the smoothed phase of t and holds ADC word
    t - word_lag. Returns the applied error of every word and its clock."""
    rng = np.random.default_rng(seed)
    if noise is None:
        noise = rng.normal(0.0, sigma, clocks)
    elif noise.size < clocks:
        noise = np.resize(noise, clocks)
    rate0 = ppm * 1e-6 * P
    delay = synth_lat + 4
    window = meas_lat + delay
    phase = np.zeros(clocks + 1)
    word = np.zeros(clocks)
    prop = np.zeros(clocks)
    applied = np.full(clocks, np.nan)
    smooth = None
    integ = 0.0
    for t in range(clocks):
        paced = t - delay
        phase[t + 1] = phase[t] + rate0 - (word[paced] if paced >= 0 else 0.0)
        seen = t - meas_lat
        if seen < start_clock:
            continue
        measured = phase[seen] + noise[t]
        smooth = measured if smooth is None else smooth + (measured - smooth) / 2.0 ** smooth_shift
        error = smooth - prop[max(0, t - window):t].sum()
        integ += error / 2.0 ** ki_shift
        prop[t] = error / 2.0 ** kp_shift
        word[t] = integ + prop[t]
        applied[t] = smooth
    clocks_used = np.nonzero(~np.isnan(applied))[0]
    clocks_used = clocks_used[clocks_used >= word_lag]
    return applied[clocks_used] - phase[clocks_used - word_lag], clocks_used


# ============================================================================
# Error split of a recorded run
# ============================================================================

# FFT stages F of dt_cdc per build
FFT_STAGES = {4: 5, 8: 7, 16: 8, 32: 10, 64: 11}

# Settings of test_rms_phase_error_requirement_channel (P = 16)
SPLIT_RUN = {"P": 16, "phase": 5.5, "latency": 4, "ppm": 80.0, "cd_ps_nm": 2000.0,
             "carrier_hz": 1.5e9, "oversample": 8}


def lagrange_delay_error(roll_off=0.2, points=512):
    """Delay error of the cubic Lagrange interpolator in 1/1024 symbol against
    its fraction mu (0 .. 511), least squares over the RRC power spectrum at
    two samples per symbol."""
    from .float_model import lagrange
    freq = np.linspace(-0.5, 0.5, 401)          # cycles per sample
    symbols = 2.0 * np.abs(freq)                 # in symbol rates
    low, high = (1 - roll_off) / 2, (1 + roll_off) / 2
    power = np.where(symbols <= low, 1.0,
                     np.where(symbols < high,
                              0.5 * (1 + np.cos(np.pi / roll_off * (symbols - low))), 0.0))
    trial = np.linspace(-0.05, 0.05, 2001)
    errors = np.zeros(points)
    for mu in range(points):
        weights = lagrange(mu)
        taps = np.arange(-1, 3)
        response = (weights[None, :] * np.exp(-2j * np.pi * freq[:, None] * taps[None, :])).sum(1)
        ideal = np.exp(-2j * np.pi * freq[:, None] * (mu / 512.0 + trial[None, :]))
        cost = (power[:, None] * np.abs(response[:, None] - ideal) ** 2).sum(0)
        errors[mu] = trial[np.argmin(cost)] * 512.0
    return errors


def split_record(run_dir, settings=SPLIT_RUN, design="summed"):
    """Split the RMS applied-phase error of a recorded run into its terms.

    The detector is the fixed-point model of the built detector on the
    recorded compensated bins, and the smoothing is replayed with the gear
    of each block from the same model. Each term is taken through that
    smoothing and read for every word as the applied phase is."""
    import tbcheck
    from . import tr as tr_model
    from .check import Context, _cpx
    from .edge import tree_stages, unpack_edges
    from .params import Params

    P = settings["P"]
    params = Params(P, 8192, 64, 32)
    shifts_of = (4, 8) if design == "summed" else (LOOP_SHIFTS[0],)
    rec_dir = os.path.join(run_dir, "rec")
    with open(os.path.join(run_dir, "report.json")) as handle:
        report = json.load(handle)
    first, last = report["locked"], report.get("dd_left")

    # Truth of every dt_tr word, as the test takes it
    sizes = tbcheck.Sizes(P)
    times, step = tbcheck.sampling_times(rec_dir, sizes, tbcheck.FIELD_GUARD + settings["phase"],
                                         settings["latency"], settings["ppm"], (),
                                         settings["oversample"])
    from emu.channel import LIGHT_SPEED, WAVELENGTH
    carrier = (-WAVELENGTH ** 2 * settings["cd_ps_nm"] * 1e-3 * settings["carrier_hz"]
               / LIGHT_SPEED * 2.0 * SYMBOL_RATE)
    ctx = Context(rec_dir, params)
    ctx = ctx.window(*ctx.epochs()[0])
    tr = ctx.stream("tr")
    cycles = tr.cycles.astype(np.int64)
    delay = params.DT_LAT_FE + params.DT_LAT_CDC + params.DT_LAT_TR
    stream = params.DT_FE_DLY_SMP + params.DT_CDC_DLY_SMP
    truth_words = (tbcheck.symbol_phase(times[cycles - delay], step[cycles - delay],
                                        settings["oversample"]) + 512.0 * (stream - carrier))
    truth_words = np.unwrap(truth_words, period=1024.0)
    phase = np.array([int(v, 16) for v in tr.fields["tr_phase"]], dtype=np.int64)
    phase = np.where(phase >= 1 << 15, phase - (1 << 16), phase).astype(float)

    # Fixed-point model of the built detector, smoothing and gears
    edge = ctx.stream("cdc_edge")
    edges = unpack_edges(edge.fields["cdc_cmp_edge"], params.DT_NEDGE)
    cdc = ctx.stream("cdc")
    shifts = [(c, v[0] & 1) for c, v in ctx.events.of("eqa_shift_req")]
    # The summed-tone design is replayed through the model for its gears and
    # weak blocks. The determinant design has one gear, and its blocks are
    # taken as strong, which holds on a channel with the light present.
    summed = design == "summed"
    if summed:
        model = tr_model.Tr(P)
        synth = ctx.stream("synth")
        end = int(max(synth.cycles[-1], cdc.cycles[-1]))
        model.run(_cpx(cdc, "cdc_x", params.DT_SMP_W, 2 * P),
                  _cpx(cdc, "cdc_y", params.DT_SMP_W, 2 * P),
                  cdc.cycles, edges, edge.cycles, shifts, ctx.config, end, ctx.start)
        walk = model.walk
        update_delay = model.update_delay
    else:
        update_delay = 27 + tree_stages(params.DT_NEDGE)
    moves = np.zeros(cycles.size)
    for clock, direction in shifts:
        moves[cycles > clock + params.DT_LAT_TR] += 512.0 if direction else -512.0
    applied = phase + moves
    errors = wrap(applied - truth_words, 1024.0)

    # Per-block detector error against the truth of the block's own words
    upper = edges[:, :, 0].astype(complex)
    lower = edges[:, :, 1].astype(complex)
    det_measured, _ = det_phase(tone_matrix(upper, lower))
    if summed:
        measured = tr_model.measured_phase(edges)[0] / 256.0
    else:
        measured = 1024.0 * det_measured
    edge_cycles = edge.cycles.astype(np.int64)
    word_of_block = (edge_cycles - FFT_STAGES[P] - 1) + params.DT_LAT_CDC + params.DT_LAT_TR
    block_truth = np.interp(word_of_block - 0.5, cycles, truth_words)
    detector = wrap(measured - block_truth, 1024.0 if summed else 512.0)
    present = edge_cycles + update_delay - 1
    if summed:
        weak_set = set(walk.weak_clocks)
        weak = np.array([clock in weak_set for clock in present])
        gear = walk.gear[np.clip(present, 0, walk.gear.size - 1)]
    else:
        weak = np.zeros(present.size, dtype=bool)
        gear = np.zeros(present.size, dtype=np.int64)

    keep_blocks = (present >= first - 4096) & ((present < last) if last else True)

    det_error = wrap(1024.0 * det_measured - block_truth, 512.0)
    os.makedirs(os.path.join(DV_BUILD, "tr_float"), exist_ok=True)
    np.save(os.path.join(DV_BUILD, "tr_float", "record_det.npy"),
            det_error[keep_blocks] / 1024.0)
    bias = float(detector[keep_blocks & ~weak].mean())
    noise = detector - bias

    def smooth(values):
        out = np.zeros(values.size)
        state = values[0]
        for index, value in enumerate(values):
            if not weak[index]:
                state += (value - state) / 2.0 ** (shifts_of[gear[index]])
            out[index] = state
        return out

    start_block = np.searchsorted(present, first - 8192)
    sl = slice(start_block, None)
    noise_seq, truth_seq = noise[sl], block_truth[sl]
    weak, gear = weak[sl], gear[sl]
    noise_s = smooth(noise_seq)
    truth_s = smooth(truth_seq)
    used = np.searchsorted(present[sl], cycles - params.DT_LAT_TR - 1, side="right") - 1
    keep = (cycles >= first) & ((cycles < last) if last else True) & (used >= 0)
    used = used[keep]
    terms = {"detector noise": noise_s[used],
             "detector bias": np.full(used.size, bias),
             "loop lag and gear": truth_s[used] - truth_words[keep]}
    total = errors[keep]
    terms["rest (rounding, wrap, clamp)"] = total - sum(terms.values())
    if summed:
        word_gear = walk.gear[np.clip(cycles[keep] - params.DT_LAT_TR, 0, walk.gear.size - 1)]
        changes = [clock for clock, value in walk.gear_changes()]
    else:
        word_gear = np.zeros(used.size, dtype=np.int64)
        changes = []
    near_change = np.zeros(used.size, dtype=bool)
    for clock in changes:
        near_change |= (cycles[keep] >= clock) & (cycles[keep] < clock + 4096)
    mu = (np.round(phase[keep]).astype(np.int64)) % 512
    interp = lagrange_delay_error()[mu]
    rms = lambda values: float(np.sqrt(np.mean(np.square(values)))) if values.size else 0.0
    lag = terms["loop lag and gear"]
    result = {"words": int(total.size), "from": int(first), "to": last,
              "total_rms": rms(total), "total_mean": float(total.mean()),
              "terms_rms": {name: rms(value) for name, value in terms.items()},
              "terms_mean": {name: float(value.mean()) for name, value in terms.items()},
              "block_detector_rms": rms(detector[keep_blocks]),
              "block_determinant_rms": rms(det_error[keep_blocks]),
              "block_determinant_mean": float(det_error[keep_blocks].mean()),
              "lag_rms_acquisition_gear": rms(lag[word_gear == 0]),
              "lag_rms_tracking_gear": rms(lag[word_gear == 1]),
              "lag_rms_4096_after_gear_change": rms(lag[near_change]),
              "words_after_gear_change": int(near_change.sum()),
              "gear_changes": changes,
              "interpolator_delay_rms": rms(interp),
              "noise_rms_acquisition_gear": rms(terms["detector noise"][word_gear == 0]),
              "noise_rms_tracking_gear": rms(terms["detector noise"][word_gear == 1])}
    return result


def estimator_table(records):
    rows = []
    for P, mod16, esn0 in ((64, True, 13.5), (64, False, 10.3), (16, False, 10.3)):
        for dgd in (0.0, 15.0, 19.5):
            rows.append(block_figures(P, dgd, esn0, records=records, mod16=mod16))
    return rows


def coherence_table(records):
    rows = []
    for P in (4, 8, 16, 32, 64):
        for drift in (0.0, 100.0):
            rows.append(block_figures(P, 15.0, 10.3, records=records, drift_ppm=drift,
                                      blocks=1024 if P < 16 else 512, seed=5))
    return rows


# Loop settings of the Design Specification, section 4.5.8, at the reset
# gains: smoothing shift, proportional and integral shifts
LOOP_SHIFTS = (5, 7, 15)

# Clocks from an ADC word to the smoothed phase of its block
MEAS_LAT = {16: 43, 64: 47}


def block_errors(P, dgd_ps, esn0_db, pdl_db=0.0, records=16, blocks=1024, seed=11):
    """Determinant error per block in symbols, records joined end to end, so
    that the overlap of neighbouring blocks keeps its correlation."""
    rng = np.random.default_rng(seed)
    out = []
    for _ in range(records):
        delay = rng.uniform(-0.25, 0.25)
        field = received_field(P, blocks, esn0_db, dgd_ps, delay, rng, pdl_db=pdl_db)
        det, _ = det_phase(tone_matrix(*edge_bins(field, P)))
        out.append(wrap(det - delay, 0.5))
    return np.concatenate(out)


def loop_case(P, noise, shifts=None, clocks=120000):
    smooth_shift, kp_shift, ki_shift = shifts or LOOP_SHIFTS
    errors, _ = loop_float(None, clocks=clocks, ppm=80.0, smooth_shift=smooth_shift,
                           kp_shift=kp_shift, ki_shift=ki_shift, meas_lat=MEAS_LAT[P],
                           noise=noise, P=P)
    errors = 1024 * errors
    steady = errors[10000:]
    frame = 8192 // P
    count = steady.size // frame
    means = steady[:count * frame].reshape(count, frame).mean(axis=1)
    pull, _ = loop_float(0.0, clocks=12000, ppm=100.0, smooth_shift=smooth_shift,
                         kp_shift=kp_shift, ki_shift=ki_shift, meas_lat=MEAS_LAT[P], P=P)
    pull = 1024 * pull
    late = np.nonzero(np.abs(pull) > 1.0)[0]
    lag1 = float(np.corrcoef(noise[:-1], noise[1:])[0, 1])
    return {"P": P, "block_rms": 1024 * float(np.sqrt(np.mean(noise ** 2))), "lag1": lag1,
            "rms": float(np.sqrt(np.mean(steady ** 2))),
            "first_8192": float(np.sqrt(np.mean(errors[:8192] ** 2))),
            "superframe_std": float(means.std()), "pull_in_peak": float(np.abs(pull).max()),
            "pull_in_settled": int(late.max()) if late.size else 0}


def loop_table(record_noise=None):
    """The loop twin fed with determinant errors of the float model (15 ps
    DGD, 10.3 dB, and 6 dB PDL at P = 64) and, when given, of the recorded
    bins of the requirements' channel at P = 16."""
    rows = []
    cases = [("float, 15 ps", 16, block_errors(16, 15.0, 10.3)),
             ("float, 15 ps", 64, block_errors(64, 15.0, 10.3)),
             ("float, 15 ps, 6 dB PDL", 64, block_errors(64, 15.0, 10.3, pdl_db=6.0))]
    if record_noise is not None:
        cases.insert(1, ("recorded bins", 16, record_noise))
    for name, P, noise in cases:
        row = loop_case(P, noise)
        row["source"] = name
        rows.append(row)
    return rows


def main(argv=None):
    parser = argparse.ArgumentParser(description="clock-tone estimator and loop figures")
    parser.add_argument("--records", type=int, default=8)
    parser.add_argument("--split", default=None, help="run folder to split")
    parser.add_argument("--design", default="det", choices=("summed", "det"),
                        help="detector of the recorded run")
    parser.add_argument("--out", default=None)
    args = parser.parse_args(argv)
    result = {}
    if args.split:
        split = split_record(args.split, design=args.design)
        result["split"] = split
        print("words %d from clock %d: RMS %.2f/1024 symbol, mean %.2f" % (
            split["words"], split["from"], split["total_rms"], split["total_mean"]))
        for name, value in split["terms_rms"].items():
            print("  %-30s RMS %6.2f  mean %6.2f" % (name, value, split["terms_mean"][name]))
        for name in ("block_detector_rms", "block_determinant_rms", "block_determinant_mean", "noise_rms_acquisition_gear",
                     "noise_rms_tracking_gear", "lag_rms_acquisition_gear",
                     "lag_rms_tracking_gear", "lag_rms_4096_after_gear_change",
                     "words_after_gear_change", "interpolator_delay_rms"):
            print("  %-30s %s" % (name, split[name]))
    else:
        result["estimator"] = estimator_table(args.records)
        for row in result["estimator"]:
            print("P %2d %s Es/N0 %4.1f dB DGD %4.1f ps: det %6.1f (bias %5.1f), summed %6.1f"
                  " /1024 symbol per block" % (row["P"], "16QAM" if row.get("mod16") else "QPSK ",
                                               row["esn0_db"], row["dgd_ps"], row["det_rms"],
                                               row["det_bias"], row["summed_rms"]))
        result["coherence"] = coherence_table(args.records)
        for row in result["coherence"]:
            print("P %2d window %2d, 15 ps, %3.0f ppm drift: signal 1st percentile %.3f, noise "
                  "99th percentile %.3f, noise max %.3f" % (
                      row["P"], row["window"], row["drift_ppm"], row["signal_coh_p01"],
                      row["noise_coh_p99"],
                      row["noise_coh_max"]))
        record = os.path.join(os.path.dirname(os.path.abspath(args.out or ".")),
                              "record_det.npy")
        record_noise = np.load(record) if os.path.isfile(record) else None
        result["loop"] = loop_table(record_noise)
        for row in result["loop"]:
            print("P %2d %s, block error %.1f/1024 (lag-1 correlation %.2f): RMS %.2f/1024 "
                  "(%.2f over the first 8,192 clocks), superframe mean std %.2f/1024, pull-in "
                  "at 100 ppm peak %.0f/1024, within 1/1024 after %d clocks" % (
                      row["P"], row["source"], row["block_rms"], row["lag1"], row["rms"],
                      row["first_8192"], row["superframe_std"], row["pull_in_peak"],
                      row["pull_in_settled"]))
    if args.out:
        os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
        with open(args.out, "w") as handle:
            json.dump(result, handle, indent=1)
    return 0


if __name__ == "__main__":
    sys.exit(main())
