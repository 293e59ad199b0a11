# ============================================================================
# test_top_pol_align.py : both polarizations on their own symbol in lock
# ============================================================================
import numpy as np
import pytest

import emu
import tbrun
from dtmodel.check import STAGES, check_stages
from emu.transmitter import gray_levels, qpsk_points
from tbcheck import (REG, Sizes, acquisition_script, format_mismatches, frame_bits, log,
                     make_stimulus, read_axis, read_truth, save_report, superframes,
                     time_base_offset, timestamp_errors, tuser_fields, watch, write)

TIMESTAMP_LIMIT = 2.0                    # 1/64 symbol
SYNTH_LATENCY   = 4
CMA_R2_QPSK     = 16562

# Payload BER at lag 0 that counts as the polarization's own bits. A
# neighbour symbol gives about one half.
OWN_BER_LIMIT = 1e-3

# Alignments searched for a polarization that fails
LAGS = range(-2, 3)

STATE_MASK  = (1 << REG["DT_STAT_STATE_W"]) - 1
LOCKED      = REG["DT_SEQ_LOCKED"]
CAUSE_LSB   = REG["DT_STAT_CAUSE_LSB"]
CAUSE_NAMES = {REG[name]: name[len("DT_LOST_"):] for name in REG
               if name.startswith("DT_LOST_") and name != "DT_LOST_W"}

LOGGED = ("STATUS", "FSYNC_STAT", "CPR_SLIPS", "RETRY_COUNT", "EQ_STATUS")


def timeout(number, clocks):
    """TIMEOUT0 to 7 are four bytes apart from 0x080, TIMEOUT8 to 11 from 0x0E0."""
    base = REG["DT_REG_TIMEOUT0"] if number < 8 else REG["DT_REG_TIMEOUT0"] + 0x60
    return "write %03x %08x f 0" % (base + 4 * (number % 8), clocks)


# ============================================================================
# Sent and received symbols
# ============================================================================

def grid_symbols(bits, mod16):
    """Payload bits as points of the integer grid (odd parts)."""
    if not mod16:
        return qpsk_points(bits)
    groups = np.asarray(bits).reshape(-1, 4)
    return gray_levels(groups[:, 0], groups[:, 1]) + 1j * gray_levels(groups[:, 2], groups[:, 3])


def sent_stream(info, index, mod16):
    """Superframes index - 1 to index + 1 of both polarizations on the grid."""
    layout = info.layout
    scale = np.sqrt(10.0) if mod16 else np.sqrt(2.0)
    known = np.round(layout.known_symbols(mod16) * scale)
    stream = []
    for frame in (index - 1, index, index + 1):
        block = known.copy()
        if 0 <= frame < info.bits.shape[0]:
            for pol in range(2):
                block[pol, layout.is_payload] = grid_symbols(info.bits[frame, pol], mod16)
        else:
            block[:, layout.is_payload] = np.nan
        stream.append(block)
    return np.concatenate(stream, axis=1)


def match_superframe(received, info):
    """Sent superframe whose first payload bits agree best with either polarization."""
    head = min(256, received[0].size)
    scores = [min(np.count_nonzero(info.bits[k, pol, :head] != received[pol])
                  for pol in range(2)) for k in range(info.bits.shape[0])]
    return int(np.argmin(scores))


def best_alignment(points, stream, positions, segment):
    """Source polarization, lag and conjugation that explain one
    polarization's decisions best, with the quarter turns taken per pilot
    interval (segment) because a misaligned stream slips at its pilots.
    Returns those, the most frequent turn, the symbol errors and the count
    of intervals turned otherwise out of all."""
    best = None
    group = (positions - positions[0]) // segment
    turned = np.stack([points * 1j ** -turns for turns in range(4)])
    for source in range(2):
        for lag in LAGS:
            sent = stream[source, positions + lag]
            missing = np.isnan(sent)
            for conj in (0, 1):
                base = np.conj(sent) if conj else sent
                wrong = (turned != base[None, :]) | missing[None, :]
                per_group = np.zeros((4, group[-1] + 1), dtype=np.int64)
                for turns in range(4):
                    per_group[turns] = np.bincount(group, weights=wrong[turns],
                                                   minlength=group[-1] + 1)
                chosen = np.argmin(per_group, axis=0)
                errors = int(per_group.min(axis=0).sum())
                if best is None or errors < best[4]:
                    turns = int(np.bincount(chosen, minlength=4).argmax())
                    best = (source, lag, turns, conj, errors,
                            int(np.count_nonzero(chosen != turns)), int(chosen.size))
    return best


def alignment_report(frames, info, sizes, mod16):
    """Per superframe and polarization, the bit errors at lag 0 and the
    alignment found."""
    layout = info.layout
    positions = np.flatnonzero(layout.is_payload) + layout.frame_len
    per_symbol = 4 if mod16 else 2
    report = []
    for frame in frames:
        received = frame_bits(frame, sizes, mod16)
        if not received[0].size:
            continue
        head = [bits[:256] for bits in received]
        index = match_superframe(head, info)
        stream = sent_stream(info, index, mod16)
        count = tuser_fields(frame.beats[0].tuser, sizes)[2] * per_symbol
        entry = {"cycle": frame.sof_cycle, "index": index, "complete": frame.complete,
                 "pols": []}
        for pol in range(2):
            wrong = received[pol] != info.bits[index, pol, :received[pol].size]
            points = grid_symbols(received[pol], mod16)
            source, lag, turns, conj, symbol_errors, other, intervals = best_alignment(
                points, stream, positions[:points.size], layout.pilot_gap)
            entry["pols"].append({
                "bit_errors": int(np.count_nonzero(wrong)), "bits": int(wrong.size),
                "marker_errors": int(np.count_nonzero(wrong[:count])),
                "marker_bits": int(count), "source": source, "lag": lag, "turns": turns,
                "conj": conj, "symbol_errors": symbol_errors, "symbols": int(points.size),
                "other_turns": other, "intervals": intervals})
        report.append(entry)
    return report


POL_NAMES = "XY"


def misaligned(report):
    """One line for each polarization of a superframe that does not carry its
    own bits at lag 0."""
    lines = []
    for entry in report:
        for pol, found in enumerate(entry["pols"]):
            own = (found["source"], found["lag"], found["turns"], found["conj"]) == (pol, 0, 0, 0)
            if own and found["bit_errors"] <= OWN_BER_LIMIT * found["bits"]:
                continue
            lines.append(
                "superframe %d at clock %d%s: %s has %d of %d bits wrong (%d of %d in the "
                "marker beat), and its slots carry sent %s symbol n%+d%s, turned by %d quarter "
                "turns in %d of %d pilot intervals, with %d of %d symbols off" % (
                    entry["index"], entry["cycle"],
                    "" if entry["complete"] else " (cut short)", POL_NAMES[pol],
                    found["bit_errors"],
                    found["bits"], found["marker_errors"], found["marker_bits"],
                    POL_NAMES[found["source"]], found["lag"],
                    " conjugated" if found["conj"] else "", found["turns"],
                    found["intervals"] - found["other_turns"], found["intervals"],
                    found["symbol_errors"], found["symbols"]))
    return lines


# ============================================================================
# Runs
# ============================================================================

def lock_trace(result, locked):
    """STATUS reads from the first one in LOCKED on, as (cycle, value)."""
    reads = [(cycle, int(fields[1], 16)) for cycle, fields in result.entries("trace")
             if int(fields[0], 16) == REG["DT_REG_STATUS"] and cycle >= locked]
    entered = [index for index, (_, value) in enumerate(reads) if value & STATE_MASK == LOCKED]
    return reads[entered[0]:] if entered else reads


def departures(trace):
    return [(cycle, value) for cycle, value in trace if value & STATE_MASK != LOCKED]


def describe_status(value):
    causes = [CAUSE_NAMES[bit] for bit in sorted(CAUSE_NAMES) if value >> (CAUSE_LSB + bit) & 1]
    return "%08x (state %d, CAUSE %s)" % (value, value & STATE_MASK,
                                          " ".join(causes) if causes else "none")


def aligned_run(tb_build, run_dir, sizes, config, seed, cd_set, frames_after, start_symbol,
                phase, eq_mu, lock_limit=24000, tr_loop=True, adc=None, setup=()):
    """Lock, then watch STATUS for frames_after superframes and read the
    registers."""
    binary = tb_build(*sizes.args())
    watch_clocks = (frames_after + 1) * sizes.n_word
    n_clocks = lock_limit + watch_clocks + 1000
    settings = dict(adc or {})
    info, adc_config = make_stimulus(run_dir, sizes, config, n_clocks, seed,
                                     start_symbol=start_symbol, phase=phase,
                                     latency=SYNTH_LATENCY, **settings)
    script = acquisition_script(cd_set, config.mod16, synth_latency=SYNTH_LATENCY,
                                lock_limit=lock_limit, eq_mu=eq_mu, tr_loop=tr_loop,
                                setup=list(setup))
    script += [watch("STATUS", watch_clocks)] + [log(name) for name in LOGGED] + ["end"]
    result = tbrun.run(binary, run_dir, script, adc_config, seed=seed, max_cycles=n_clocks)
    return result, info


def check_aligned(result, info, run_dir, sizes, mod16, frames_after, model_skip=("cde",)):
    """Every superframe delivered in LOCKED carries each polarization's own
    bits at lag 0, lock holds, every stamp is within 2/64 symbol, and every
    stage matches the model."""
    assert result.passed(), result.summary()
    marks = [cycle for cycle, fields in result.entries("mark") if fields[0] == "locked"]
    assert marks, "no lock mark: " + result.summary()
    trace = lock_trace(result, marks[0])
    assert trace and trace[0][1] & STATE_MASK == LOCKED, "LOCKED never read after the " \
        "frame lock at clock %d: %s" % (marks[0], [describe_status(v) for _, v in trace[:4]])
    locked = trace[0][0]
    left = departures(trace)
    last = left[0][0] if left else None
    # A superframe cut short by a loss of lock is checked on the beats it has
    delivered = [frame for frame in superframes(read_axis(result.rec_dir), sizes)
                 if frame.sof_cycle >= locked and (last is None or frame.sof_cycle < last)]
    frames = [frame for frame in delivered if frame.complete]
    registers = {name: result.logged(name)[-1][1] for name in LOGGED if result.logged(name)}

    alignment = alignment_report(delivered, info, sizes, mod16)
    wrong = misaligned(alignment)
    truth = read_truth(run_dir)
    untimed = [entry["index"] for entry in alignment
               if entry["complete"] and entry["index"] not in truth]
    complete = [entry for entry in alignment if entry["complete"]]
    timed = [(frame, (entry["cycle"], entry["index"], 0))
             for frame, entry in zip(frames, complete) if entry["index"] in truth]
    offset = time_base_offset(result.rec_dir, sizes.P)
    stamps = timestamp_errors([frame for frame, _ in timed], [match for _, match in timed],
                              truth, offset)
    positions = [truth[match[1]] % (2 * sizes.P) for _, match in timed]
    save_report(run_dir, {"locked": locked, "status_trace": trace, "registers": registers,
                          "alignment": alignment, "stamps": stamps,
                          "arrival_in_word": positions})
    print("lock at %d, %d superframes in LOCKED, training arrivals at samples %s of their "
          "word, STATUS after lock %s, FSYNC_STAT %08x, CPR_SLIPS %d" % (
              locked, len(frames), ["%.1f" % value for value in positions[:3]],
              [describe_status(value) for _, value in trace[:4]],
              registers.get("FSYNC_STAT", 0), registers.get("CPR_SLIPS", 0)))
    print("timestamp errors %s/64 symbol" % ["%.2f" % value for value in stamps])
    for line in wrong[:6]:
        print(line)

    assert len(frames) >= frames_after or left, "only %d complete superframes after lock" % (
        len(frames))
    assert not wrong, "%d polarization(s) of %d superframes in LOCKED off their own " \
        "symbols:\n%s" % (len(wrong), len(alignment), "\n".join(wrong[:4]))
    assert not left, "lock lost at clock %d, STATUS %s" % (left[0][0],
                                                           describe_status(left[0][1]))
    assert len(frames) >= frames_after, "only %d complete superframes after lock" % len(frames)
    assert not untimed, "no arrival in the ADC record for superframes %s" % untimed
    worst = max(abs(value) for value in stamps)
    assert worst <= TIMESTAMP_LIMIT, "timestamp errors %s/64 symbol" % (
        ["%.2f" % value for value in stamps])

    stages = [stage for stage in STAGES if stage not in model_skip]
    mismatches = check_stages(result.rec_dir, *sizes.args(), stages=stages)
    assert not mismatches, "model mismatches:\n" + format_mismatches(mismatches)


# ============================================================================
# Product size (release sweep)
# ============================================================================

SIZES_P64  = Sizes(64)
EQ_MU_P64  = 7
FRAMES_P64 = 6

# Start symbol and first sampling instant that put training symbol 0 at
# sample 97.14 of its ADC word. The arrival lies -2*START - 16 - PHASE/4
# samples from sample 0 of the first word, modulo the 2P samples of a word.
CLEAN_START = 7
CLEAN_PHASE = 3.43

# A static general Jones rotation, I and Q exchanged on both polarizations
# and a carrier phase, without noise, DGD, PDL or offset
CLEAN_CHANNEL = emu.ChannelConfig(sop_start=0.82, sop_phase=2.04, carrier_phase=4.72)
CLEAN_ADC     = {"iq_swap_x": 1, "iq_swap_y": 1}
CLEAN_SETUP   = (timeout(4, 2048), timeout(11, 256))


@pytest.mark.sweep
def test_clean_channel_aligned_p64(tb_build, run_dir):
    result, info = aligned_run(tb_build, run_dir, SIZES_P64, CLEAN_CHANNEL, 5133, cd_set=0.0,
                               frames_after=FRAMES_P64, start_symbol=CLEAN_START,
                               phase=CLEAN_PHASE, eq_mu=EQ_MU_P64, adc=CLEAN_ADC,
                               setup=CLEAN_SETUP, lock_limit=12000)
    check_aligned(result, info, run_dir, SIZES_P64, False, FRAMES_P64)


# 12 ps DGD and 3 dB PDL on axes of their own, static SOP
DGD_PDL_P64 = emu.ChannelConfig(esn0_db=14.0, cd_ps_nm=2000.0, dgd_ps=12.0, pmd_angle=0.5,
                                pdl_db=3.0, pdl_angle=1.1, sop_start=0.3,
                                freq_offset_hz=0.8e9, linewidth_hz=100e3)


@pytest.mark.sweep
def test_dgd_pdl_aligned_p64(tb_build, run_dir):
    result, info = aligned_run(tb_build, run_dir, SIZES_P64, DGD_PDL_P64, 5102,
                               cd_set=DGD_PDL_P64.cd_ps_nm, frames_after=FRAMES_P64,
                               start_symbol=None, phase=2.5, eq_mu=EQ_MU_P64,
                               setup=(write("EQ_CMA_R2", CMA_R2_QPSK),), lock_limit=16000)
    check_aligned(result, info, run_dir, SIZES_P64, False, FRAMES_P64)


# ============================================================================
# P = 16
# ============================================================================

SIZES_P16  = Sizes(16)
EQ_MU_P16  = 6
FRAMES_P16 = 4

# 15 ps DGD and 3 dB PDL on axes of their own, static SOP, timing loop on
DGD_PDL_P16 = emu.ChannelConfig(esn0_db=12.0, cd_ps_nm=1500.0, dgd_ps=15.0, pmd_angle=0.5,
                                pdl_db=3.0, pdl_angle=1.1, sop_start=0.3,
                                freq_offset_hz=0.7e9, linewidth_hz=100e3)


LAG_ISSUE_P16 = ("both outputs reach lag 0 without a row move and lock at 8,083 holds over four "
                 "superframes with no slip and every bit at lag 0, but the stamps read 2.56, "
                 "-4.50, 4.66 and -3.41/64 symbol, because the equalizer delay is one training "
                 "old while the DD taps follow the timing wander, so the model comparison after "
                 "them is not reached")


@pytest.mark.xfail(reason=LAG_ISSUE_P16, strict=False)
def test_dgd_pdl_aligned_p16(tb_build, run_dir):
    result, info = aligned_run(tb_build, run_dir, SIZES_P16, DGD_PDL_P16, 3001,
                               cd_set=DGD_PDL_P16.cd_ps_nm, frames_after=FRAMES_P16,
                               start_symbol=None, phase=3.0, eq_mu=EQ_MU_P16,
                               setup=(write("EQ_CMA_R2", CMA_R2_QPSK),), lock_limit=20000)
    check_aligned(result, info, run_dir, SIZES_P16, False, FRAMES_P16)


# The same case on six more seeds, for the spread of the stamps
SPREAD_SEEDS_P16 = (3002, 3003, 3004, 3005, 3006, 3007)

SPREAD_ISSUE_P16 = ("stamps spread to 6.28/64 symbol over the seven seeds, RMS 2.77/64, mostly "
                    "from the age of the equalizer delay and the timing wander within the "
                    "superframe")


@pytest.mark.xfail(reason=SPREAD_ISSUE_P16, strict=False)
@pytest.mark.parametrize("seed", SPREAD_SEEDS_P16)
def test_dgd_pdl_aligned_p16_seeds(tb_build, run_dir, seed):
    result, info = aligned_run(tb_build, run_dir, SIZES_P16, DGD_PDL_P16, seed,
                               cd_set=DGD_PDL_P16.cd_ps_nm, frames_after=FRAMES_P16,
                               start_symbol=None, phase=3.0, eq_mu=EQ_MU_P16,
                               setup=(write("EQ_CMA_R2", CMA_R2_QPSK),), lock_limit=20000)
    check_aligned(result, info, run_dir, SIZES_P16, False, FRAMES_P16)
