# ============================================================================
# test_top_pair_delay.py : P = 16 outputs that CMA leaves symbols apart
# ============================================================================
import dataclasses
import types

import numpy as np
import pytest

import emu
import tbrun
from dtmodel.theory import esn0_for_ber
from tbcheck import (Sizes, ctrl, events, log, make_stimulus, measure_ber, output_alignment,
                     read_axis, save_report, scan_setup, state_dwell, superframes, trace, write)
import test_top_acq as acq
import test_top_carrier as carrier

SIZES = Sizes(16)

# Two binades above the product's CMA step, so that an update from a block
# of 16 symbols has the size of an update at the product size, where CMA
# leaves such pairs. At the step of 6 that most P = 16 tests use, CMA left
# no pair on the noise-free inputs that were tried.
EQ_MU = 5

LOCK_LIMIT      = 24000                 # clocks, the acquisition requirement
FRAMES_AFTER    = 3
SYNTH_LATENCY   = 16                    # TR_CFG.SYNTH_LAT at reset
QPSK_PENALTY_DB = 0.5

# The row centroids of the report are taken on taps smoothed along each
# filter, which suppresses the out-of-band part of the start spike that CMA
# leaves in h_xx and h_yy
SMOOTHING = np.array([1.0, 2.0, 1.0]) / 4.0

TRAINING_STATES = ("FRAME_SRCH", "COARSE", "FRAME_LOCK", "LOCKED")


# ============================================================================
# Stimuli
# ============================================================================

@dataclasses.dataclass
class PairCase:
    seed: int
    channel: emu.ChannelConfig
    adc: dict
    start_symbol: int = None
    sample: float = 5.5
    ppm: float = 0.0
    cd_set: int = None
    dwells: tuple = ()


# No noise, CD 0 set, a static general Jones rotation, a carrier phase and a
# further turn of Y. I and Q are exchanged on both polarizations at the ADC,
# which conjugates the field, and X and Y are exchanged on some cases.
def clean_case(seed, mod16, rotation, phase, carrier_phase, y_turn, xy_swap, start, sample):
    channel = emu.ChannelConfig(mod16=mod16, sop_start=rotation, sop_phase=phase,
                                carrier_phase=carrier_phase, y_phase=y_turn)
    adc = {"latency": SYNTH_LATENCY, "xy_swap": xy_swap, "iq_swap_x": 1, "iq_swap_y": 1}
    return PairCase(seed, channel, adc, start_symbol=start, sample=sample, cd_set=0,
                    dwells=(carrier.cma_dwell(2048), write("TIMEOUT11", 256)))


# The requirements' penalty channel with its CD scaled to the P = 16 range,
# at the DP-QPSK operating point, with the SOP and the principal states
# turned, +80 ppm, the CD found by the scan and the reset dwells
def noisy_case(seed, rotation, phase, pmd_angle):
    channel = emu.ChannelConfig(esn0_db=round(esn0_for_ber(1e-3, False) + QPSK_PENALTY_DB, 2),
                                cd_ps_nm=8000.0 * SIZES.P / 64, dgd_ps=15.0,
                                pmd_angle=pmd_angle, sop_rad_s=500e3, sop_start=rotation,
                                sop_phase=phase, freq_offset_hz=1.5e9, linewidth_hz=200e3)
    return PairCase(seed, channel, {"latency": SYNTH_LATENCY}, ppm=80.0)


#                                     seed  mod16  rot    phase  carr   Y turn XY  start  sample
PAIR_CASES = {
    "qpsk_one_signal":     clean_case(6207, False, 0.678, 4.647, 0.983, 0.985, 1,  23,    1.437),
    "qpsk_two_pols":       clean_case(6222, False, 0.813, 4.764, 1.725, 1.347, 0,  30,    5.335),
    "qam16_one_signal":    clean_case(6316, True,  0.672, 0.441, 5.541, 2.463, 0,  39,    6.882),
    "qam16_two_pols":      clean_case(6322, True,  2.250, 5.897, 1.968, 5.454, 0,  23,    7.547),
    #                                 seed  rot    phase  PMD
    "qpsk_two_pols_noise": noisy_case(6435, 0.429, 2.793, 0.533),
}



# ============================================================================
# Records
# ============================================================================

def smoothed_centroids(taps):
    """Energy centroid of the X row (h_xx, h_xy) and of the Y row (h_yx, h_yy),
    in taps, on taps smoothed along each filter."""
    smoothed = np.array([np.convolve(row, SMOOTHING, mode="same") for row in taps])
    energy = np.abs(smoothed) ** 2
    centroids = []
    for rows in ((0, 1), (2, 3)):
        weights = energy[list(rows)].sum(axis=0)
        total = weights.sum()
        centroids.append(float(weights @ np.arange(weights.size) / total) if total else None)
    return centroids


def cma_row_distance(rec_dir, start, end):
    """Largest distance between the two row centroids over the tap sets
    between two clocks, and the clock of it."""
    widest = (0.0, None)
    for cycle, taps in carrier.tap_timeline(rec_dir):
        if start <= cycle < end:
            x_row, y_row = smoothed_centroids(taps)
            if x_row is not None and y_row is not None and abs(x_row - y_row) > widest[0]:
                widest = (abs(x_row - y_row), cycle)
    return widest


def describe_alignment(entry):
    return "%s at %d: outputs carry %s, lag %+d symbol" % (
        entry["state"], entry["cycle"],
        ["pol %(pol)d at %(index)d (peak %(peak).2f)" % item for item in entry["outputs"]],
        entry["lag"])


# ============================================================================
# Run
# ============================================================================

def modulation_setup(mod16):
    if not mod16:
        return []
    level = (carrier.EQ_DD_CFG_RESET & ~0xFF0000) | carrier.DD_LEVEL_16QAM << 16
    return [write("EQ_CMA_R2", carrier.CMA_R2[True]), write("EQ_DD_CFG", level)]


def pair_run(tb_build, run_dir, case):
    binary = tb_build(*SIZES.args())
    config = case.channel
    n_clocks = LOCK_LIMIT + (FRAMES_AFTER + 2) * SIZES.n_word + 1000
    info, adc_config = make_stimulus(run_dir, SIZES, config, n_clocks, case.seed,
                                     start_symbol=case.start_symbol, phase=case.sample,
                                     ppm=case.ppm, **case.adc)

    script = [write("EQ_CFG", EQ_MU)] + list(case.dwells)
    script += modulation_setup(config.mod16)
    if case.cd_set is None:
        script += scan_setup(SIZES.P)
    else:
        script.append(write("CD_SET", case.cd_set & 0xFFFF))
    script += [write("CTRL", ctrl(mod16=config.mod16, cd_fixed=case.cd_set is not None,
                                  tr_loop=True)),
               trace("STATUS", acq.STATE_MASK, acq.STATE_LOCKED, LOCK_LIMIT), "mark locked",
               "wait_sof %d %d" % (FRAMES_AFTER + 1, (FRAMES_AFTER + 2) * SIZES.n_word),
               log("RETRY_COUNT"), log("STATUS"), "end"]
    result = tbrun.run(binary, run_dir, script, adc_config, seed=case.seed, max_cycles=n_clocks)

    # Sequencer states and the pair that CMA hands on
    states = [list(entry) for entry in state_dwell(result, 0)]
    entries = {}
    for name, cycle, _ in states:
        entries.setdefault(name, cycle)
    retries = result.logged("RETRY_COUNT")
    alignment = [dict(state=name, cycle=entries[name],
                      **output_alignment(result.rec_dir, info, SIZES, entries[name]))
                 for name in TRAINING_STATES if name in entries]
    cma_end = entries.get("RDE", entries.get("FRAME_SRCH"))
    distance, clock = (cma_row_distance(result.rec_dir, entries["CMA"], cma_end)
                       if "CMA" in entries and cma_end is not None else (None, None))

    # Delivered bits from the lock on
    locked = [cycle for cycle, fields in result.entries("mark") if fields[0] == "locked"]
    frames = [frame for frame in superframes(read_axis(result.rec_dir), SIZES)
              if frame.complete and locked and frame.sof_cycle >= locked[0]]
    measured = measure_ber(frames, info, SIZES, config.mod16)

    report = {"seed": case.seed, "passed": result.passed(), "summary": result.summary(),
              "states": states, "retries": retries[-1][1] & 0xFFFF if retries else None,
              "singular": [cycle for cycle, _ in events(result.rec_dir, "eqa_singular")],
              "moves": [[cycle] + fields for cycle, fields in events(result.rec_dir,
                                                                     "fsync_move")],
              "alignment": alignment, "cma_row_distance": distance,
              "cma_row_distance_cycle": clock, "frames": len(frames),
              "bit_errors": measured.errors, "bits": measured.bits}
    if config.esn0_db is not None:
        run = types.SimpleNamespace(config=config, measured=measured, registers={})
        report["penalty"] = carrier.penalty_report(run, QPSK_PENALTY_DB)["penalty_db"]
    save_report(run_dir, report)

    print("states %s" % ["%s %d" % (name, cycle) for name, cycle, _ in states])
    print("RETRY_COUNT %s, singular firings %s, row moves %s" % (
        report["retries"], report["singular"], report["moves"]))
    print("largest row centroid distance in CMA %s taps at %s" % (
        "%.2f" % distance if distance is not None else None, clock))
    for entry in alignment:
        print(describe_alignment(entry))
    print("%d superframes after lock, %d bit errors of %d" % (len(frames), measured.errors,
                                                             measured.bits))
    return result, report, entries


# ============================================================================
# Tests
# ============================================================================

@pytest.mark.parametrize("name", list(PAIR_CASES))
def test_pair_first_attempt(tb_build, run_dir, name):
    """Inputs on which CMA leaves the outputs two or more symbols apart. The
    first attempt must reach FRAME_LOCK and LOCKED with no failure, the two
    outputs must carry the two polarizations at one symbol in lock, and the
    sent bits must be delivered."""
    case = PAIR_CASES[name]
    result, report, entries = pair_run(tb_build, run_dir, case)

    visited = [state for state, _, _ in report["states"]]
    assert "FAIL" not in visited, "an attempt failed: %s" % visited
    assert visited.count("FLUSH") == 1, "more than one attempt: %s" % visited
    assert report["retries"] == 0, "RETRY_COUNT %s" % report["retries"]
    assert "FRAME_LOCK" in entries and "LOCKED" in entries, "no lock: %s" % visited
    assert result.passed(), result.summary()

    # The pair must have formed in CMA and been reloaded before the search
    search = entries["FRAME_SRCH"]
    assert any(cycle < search for cycle in report["singular"]), \
        "no singular reinitialization before FRAME_SRCH at %d: firings %s, CMA distance %s" % (
            search, report["singular"], report["cma_row_distance"])

    at_lock = [entry for entry in report["alignment"] if entry["state"] == "LOCKED"][0]
    pols = [output["pol"] for output in at_lock["outputs"]]
    assert sorted(pols) == [0, 1], "both outputs on one polarization in lock: %s" % (
        describe_alignment(at_lock))
    assert at_lock["lag"] == 0, "outputs apart in lock: %s" % describe_alignment(at_lock)

    assert report["frames"] >= FRAMES_AFTER, "%d superframes after lock" % report["frames"]
    if case.channel.esn0_db is None:
        assert report["bit_errors"] == 0, "%d bit errors over %d bits" % (
            report["bit_errors"], report["bits"])
    else:
        assert report["penalty"] <= QPSK_PENALTY_DB, "penalty %.2f dB" % report["penalty"]
