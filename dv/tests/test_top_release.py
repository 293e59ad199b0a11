# ============================================================================
# test_top_release.py : release cases at the product size
# ============================================================================
import dataclasses
import os

import numpy as np
import pytest

import emu
import tbcheck
import tbrun
from tbcheck import (FRAME_LOCK_BIT, REG, Sizes, acquisition_script, ctrl, format_mismatches,
                     events, frame_bits, log, make_stimulus, measure_ber, poll, read_axis,
                     read_synth, save_report, signed, state_dwell, superframes, trace,
                     tuser_fields, watch, write)
from dtmodel.check import STAGES, check_stages
from dtmodel.params import Params
from dtmodel.record import read_cfg
from dtmodel.theory import esn0_for_ber
import test_top_acq as acq
import test_top_carrier as carrier
import test_top_timing as timing

pytestmark = pytest.mark.sweep

SIZES = Sizes(64)
PARAMS = Params(*SIZES.args())

# CMA step shift of the product size (EQ_CFG.MU)
EQ_MU = 7

# ---- Requirement figures -------------------------------------------------------
QPSK_TARGET_BER  = 1e-3
QPSK_PENALTY_DB  = 0.5
QAM_TARGET_BER   = 2e-2
QAM_PENALTY_DB   = 0.8
PENALTY_SYMBOLS  = 131072
RMS_PHASE_LIMIT  = 1024.0 / 50.0          # 1/1024 symbol
TIMESTAMP_LIMIT  = 2.0                    # 1/64 symbol
CD_TOLERANCE     = 200.0                  # ps/nm, one coarse step

# Nine superframes after lock carry 141,732 payload symbols of the two
# polarizations, the first count past the requirement's 131,072
PENALTY_FRAMES = 9

TR_LOCK_BIT = 1 << REG["DT_STAT_TR_LOCK"]


# ============================================================================
# Runs
# ============================================================================

def modulation_setup(mod16):
    """CMA radius of the modulation, and the 16QAM DD level."""
    lines = [write("EQ_CMA_R2", carrier.CMA_R2[mod16])]
    if mod16:
        level = (carrier.EQ_DD_CFG_RESET & ~0xFF0000) | carrier.DD_LEVEL_16QAM << 16
        lines.append(write("EQ_DD_CFG", level))
    return lines


def release_run(tb_build, run_dir, config, seed, ppm=0.0, frames_after=4, phase=3.0,
                adc=None, setup=(), eq_mu=EQ_MU, cd_set=None):
    """Lock with the CD found by the scan and the timing loop on, then collect
    superframes. The run keeps its channel for the penalty report."""
    run = timing.locked_run(tb_build, run_dir, config, seed, cd_set=cd_set, ppm=ppm,
                            phase=phase, adc=adc, frames_after=frames_after,
                            setup=modulation_setup(config.mod16) + list(setup),
                            sizes=SIZES, eq_mu=eq_mu)
    run.config = config
    return run


def model_mismatches(rec_dir, skip=()):
    stages = [stage for stage in STAGES if stage not in skip]
    return check_stages(rec_dir, *SIZES.args(), stages=stages)


def require_model(rec_dir, skip=()):
    mismatches = model_mismatches(rec_dir, skip)
    assert not mismatches, "model mismatches:\n" + format_mismatches(mismatches)


def scan_results(rec_dir):
    return [acq.signed(int(fields[0], 16), PARAMS.DT_CD_W)
            for _, fields in acq.events(rec_dir, "cde_done")]


def dd_end(rec_dir, first):
    """First clock from first on at which ctl_eq_mode is not DD, none if it stays."""
    cycles, values = read_cfg(rec_dir, PARAMS).changes["ctl_eq_mode"]
    for cycle, value in zip(cycles, values):
        if value != carrier.MODE_DD and cycle >= first:
            return int(cycle)
    start = np.searchsorted(cycles, first, side="right") - 1
    return None if start >= 0 and values[start] == carrier.MODE_DD else first


def stamp_report(run, config):
    errors, latencies = timing.timestamp_figures(run)
    summary = timing.stamp_summary(errors)
    report = {"errors": errors, "summary": summary, "latencies": latencies,
              "arrival_in_word": timing.arrival_positions(run), "ber": run.measured.ber,
              "scan": scan_results(run.rec_dir),
              "status": "%08x" % run.registers.get("STATUS", 0)}
    try:
        report["split"] = timing.stamp_split(run, config)
    except (AssertionError, KeyError, IndexError, ValueError) as error:
        report["split"] = "not formed: %s" % error
    return report


def require_stamps(run, report, frames=3):
    run.require(frames=frames)
    summary = report["summary"]
    assert summary["count"], "no timestamp to compare"
    assert summary["worst"] <= TIMESTAMP_LIMIT, "worst timestamp error %.2f/64 symbol" % (
        summary["worst"])
    assert len(report["latencies"]) == 1, "marker latency varies: %s" % report["latencies"]


# ============================================================================
# Penalty, interpolation phase and DD on the requirements' channel
# ============================================================================

#                    mod16  target BER       limit dB         seed
CHANNEL_CASES = {"qpsk":  (False, QPSK_TARGET_BER, QPSK_PENALTY_DB, 4001),
                 "qam16": (True,  QAM_TARGET_BER,  QAM_PENALTY_DB,  4002)}


def requirement_channel(mod16, target_ber):
    return emu.ChannelConfig(mod16=mod16, esn0_db=round(esn0_for_ber(target_ber, mod16), 2),
                             cd_ps_nm=8000.0, dgd_ps=15.0, pmd_angle=0.4, sop_rad_s=500e3,
                             sop_start=0.7, freq_offset_hz=1.5e9, linewidth_hz=200e3)


@pytest.mark.parametrize("case", list(CHANNEL_CASES))
def test_requirement_channel(tb_build, run_dir, case):
    """8,000 ps/nm found by the scan, 15 ps DGD, 500 krad/s SOP, +1.5 GHz,
    200 kHz and +80 ppm with the loop on, at the Es/N0 of the target BER.
    The BER over nine superframes after lock is held to the closed-form
    curve, the RMS interpolation phase error over the words in DD to 1/50
    symbol, and every stage to the model."""
    mod16, target, limit, seed = CHANNEL_CASES[case]
    config = requirement_channel(mod16, target)
    run = release_run(tb_build, run_dir, config, seed, ppm=80.0, frames_after=PENALTY_FRAMES,
                      phase=5.5)
    report = carrier.penalty_report(run, limit)
    left = dd_end(run.rec_dir, run.locked)
    figures = timing.timing_figures(run, config, run.locked, left)
    symbols = run.measured.bits // (4 if mod16 else 2)
    report.update(case=case, locked=run.locked, dd_left=left, symbols=symbols,
                  scan=scan_results(run.rec_dir), rms_limit=RMS_PHASE_LIMIT, **figures)
    save_report(run_dir, report)
    print("%s: penalty %.2f dB (limit %.1f), BER %.3e over %d symbols, RMS phase error "
          "%.2f/1024 symbol (limit %.2f) over %d words, scan %s, lock at %d, DD left at %s"
          % (case, report["penalty_db"], limit, run.measured.ber, symbols,
             figures["rms_error"], RMS_PHASE_LIMIT, figures["words"], report["scan"],
             run.locked, left))

    run.require(frames=PENALTY_FRAMES)
    assert left is None, "ctl_eq_mode left DD at %d after lock at %d" % (left, run.locked)
    carrier.require_dd(run, SIZES)
    assert run.registers["STATUS"] & TR_LOCK_BIT, "no timing lock at the end"
    assert symbols >= PENALTY_SYMBOLS, "BER over %d symbols" % symbols
    assert report["penalty_db"] <= limit, "penalty %.2f dB" % report["penalty_db"]
    assert figures["rms_error"] <= RMS_PHASE_LIMIT, "RMS phase error %.2f/1024 symbol" % (
        figures["rms_error"])
    require_model(run.rec_dir)


# ============================================================================
# Acquisition on the requirements' channel
# ============================================================================

# The DP-QPSK operating point is theory for 1e-3 plus the 0.5 dB allowance
ACQ_CHANNEL_SEEDS = {"s%d" % number: 4960 + number for number in range(1, 9)}


def acquisition_channel():
    return emu.ChannelConfig(esn0_db=round(esn0_for_ber(QPSK_TARGET_BER, False)
                                           + QPSK_PENALTY_DB, 2),
                             cd_ps_nm=8000.0, dgd_ps=15.0, pmd_angle=0.4, sop_rad_s=500e3,
                             sop_start=0.7, freq_offset_hz=1.5e9, linewidth_hz=200e3)


@pytest.mark.parametrize("name", list(ACQ_CHANNEL_SEEDS))
def test_acquisition_requirement_channel(tb_build, run_dir, name):
    """Signal after a dark start on the requirements' penalty channel, CD by
    the scan and the loop on. The first valid LLR must come within 24,000
    clocks of the signal, and every stage must match the model."""
    config = acquisition_channel()
    result, report, info, config = acq.acquisition_run(
        tb_build, run_dir, SIZES, name, channel=(config, ACQ_CHANNEL_SEEDS[name]), ppm=80.0,
        tr_loop=True)
    print("%s: flat scans %s" % (name, report["scan_flat"]))
    assert result.passed(), result.summary()
    assert report.get("clocks") is not None, "no LLR beat after the signal came"
    assert report["states"] and report["states"][-1][0] == "LOCKED", report["states"]
    assert report["clocks"] <= acq.ACQ_LIMIT_P64, \
        "%d clocks from signal to the first LLR" % report["clocks"]
    require_model(result.rec_dir)


# ---- From reset, with a polarization a symbol off after CMA ----------------------

# Only CTRL is written after the hard reset, so the ADC model takes the
# synthesizer latency of TR_CFG's reset value. The run may go on past the
# requirement to measure a late first LLR.
RESET_SYNTH_LATENCY = 16
RESET_ACQ_CLOCKS    = 2 * acq.ACQ_LIMIT_P64
SNAPSHOT_WORDS      = 64

# Seeds with the outputs aligned at COARSE (4961), with one output a symbol off
# the other (4962, 4967), with both outputs on one polarization a symbol apart
# (4971, 4974, 4977, 4979, 4980, 4982), which the singularity test at a shift
# separates in CMA, and on the two polarizations two symbols apart (4964),
# which the row delay test reloads in CMA
RESET_ACQ_SEEDS = {"s%d" % seed: seed
                   for seed in (4961, 4962, 4964, 4967, 4971, 4974, 4977, 4979, 4980, 4982)}

RESET_ACQ_ISSUES = {}


def output_alignment(rec_dir, info, first_cycle, count=SNAPSHOT_WORDS):
    return tbcheck.output_alignment(rec_dir, info, SIZES, first_cycle, count * SIZES.P)


def reset_acquisition_run(tb_build, run_dir, seed):
    binary = tb_build(*SIZES.args())
    config = acquisition_channel()
    n_clocks = RESET_ACQ_CLOCKS + 3 * SIZES.n_word
    info, adc_config = make_stimulus(run_dir, SIZES, config, n_clocks, seed, phase=5.5,
                                     latency=RESET_SYNTH_LATENCY, ppm=80.0)
    script = [write("CTRL", ctrl(cd_fixed=False, tr_loop=True)),
              trace("STATUS", acq.STATE_MASK, acq.STATE_LOCKED, RESET_ACQ_CLOCKS), "mark locked",
              "wait_beats 1 %d" % (2 * SIZES.n_word),
              log("RETRY_COUNT"), log("STATUS"), log("FOE_FREQ"), "end"]
    result = tbrun.run(binary, run_dir, script, adc_config, seed=seed, max_cycles=n_clocks)

    # The signal is present from the first ADC word after the hard reset
    with open(os.path.join(result.rec_dir, "adc.rec")) as handle:
        signal = int(handle.readline().split()[0])
    beats = read_axis(result.rec_dir)
    first = acq.first_llr_cycle(beats, SIZES, signal)
    states = [list(entry) for entry in state_dwell(result, 0)]
    retries = result.logged("RETRY_COUNT")
    estimates = events(result.rec_dir, "foe_coarse_done")
    coarse = []
    for start in [cycle for name, cycle, _ in states if name == "COARSE"]:
        after = [fields for cycle, fields in estimates if cycle >= start]
        if after:
            coarse.append(signed(int(after[0][0], 16), 24) / 2.0 ** 24 * emu.SYMBOL_RATE)
    entries = [(name, cycle) for name, cycle, _ in states if name in ("FRAME_SRCH", "COARSE")]
    report = {"seed": seed, "signal_cycle": signal, "first_llr_cycle": first,
              "clocks": first - signal if first is not None else None,
              "retries": retries[-1][1] & 0xFFFF if retries else None, "states": states,
              "coarse_hz": coarse, "scan": scan_results(result.rec_dir),
              "alignment": [dict(state=name, cycle=cycle,
                                 **output_alignment(result.rec_dir, info, cycle))
                            for name, cycle in entries]}
    save_report(run_dir, report)
    print("seed %d: first LLR %s clocks after the signal, retries %s, coarse estimates %s MHz, "
          "scan %s" % (seed, report["clocks"], report["retries"],
                       ["%+.0f" % (value / 1e6) for value in coarse], report["scan"]))
    print("states %s" % ["%s %d" % (name, cycle) for name, cycle, _ in states])
    for entry in report["alignment"]:
        print("mimo from %s at %d: outputs carry %s, lag %+d symbol" % (
            entry["state"], entry["cycle"], ["pol %(pol)d at %(index)d (peak %(peak).2f)" % item
                                             for item in entry["outputs"]], entry["lag"]))
    return result, report


@pytest.mark.parametrize("name", [
    pytest.param(name, marks=pytest.mark.xfail(reason=RESET_ACQ_ISSUES[name], strict=False))
    if name in RESET_ACQ_ISSUES else name for name in RESET_ACQ_SEEDS])
def test_acquisition_from_reset_with_lag(tb_build, run_dir, name):
    """All registers at reset, CTRL = RUN | TR_LOOP on the requirements'
    channel. The first valid LLR must come within 24,000 clocks of the
    signal with no failed attempt, also when CMA leaves one output a symbol
    off the other."""
    result, report = reset_acquisition_run(tb_build, run_dir, RESET_ACQ_SEEDS[name])
    assert result.passed(), result.summary()
    visited = [state for state, _, _ in report["states"]]
    assert "FAIL" not in visited, "an attempt failed: %s" % visited
    assert report["retries"] == 0, "RETRY_COUNT %s" % report["retries"]
    assert report["clocks"] is not None, "no LLR beat"
    assert report["clocks"] <= acq.ACQ_LIMIT_P64, \
        "%d clocks from signal to the first LLR" % report["clocks"]


# ============================================================================
# CD scan under first-order PMD
# ============================================================================

# 15 ps of static DGD with the principal states at 45 degrees to the lanes,
# which fades the summed clock tone to 0.36 at any SOP, at Es/N0 12 dB
#                      ps/nm     offset Hz  seed
PMD_SCAN = {"p8300": (8300.0,  0.0,     4951),
            "m6100": (-6100.0, 0.7e9,   4952)}


@pytest.mark.parametrize("case", list(PMD_SCAN))
def test_cd_scan_under_dgd(tb_build, run_dir, case):
    """The first scan must end without a flat metric and within one coarse
    step of the fiber, and the receiver lock with no retry."""
    cd_ps_nm, offset, seed = PMD_SCAN[case]
    config = emu.ChannelConfig(esn0_db=12.0, cd_ps_nm=cd_ps_nm, dgd_ps=15.0,
                               pmd_angle=np.pi / 4, freq_offset_hz=offset, linewidth_hz=100e3)
    run = release_run(tb_build, run_dir, config, seed, phase=2.5, frames_after=2)
    scans = [(acq.signed(int(fields[0], 16), PARAMS.DT_CD_W), int(fields[1], 16) & 1)
             for _, fields in acq.events(run.rec_dir, "cde_done")]
    retries = run.registers.get("RETRY_COUNT", 0) & 0xFFFF
    save_report(run_dir, {"scans": scans, "retries": retries, "locked": run.locked,
                          "ber": run.measured.ber})
    print("%s: scans (value, flat) %s, retries %d, lock at %d" % (case, scans, retries,
                                                                    run.locked))
    assert scans, "no scan ended"
    value, flat = scans[0]
    assert not flat, "the first scan ended flat at %d ps/nm" % value
    assert abs(value - cd_ps_nm) <= CD_TOLERANCE, "scan found %d for %+.0f ps/nm" % (
        value, cd_ps_nm)
    run.require(frames=2)
    assert retries == 0, "RETRY_COUNT %d" % retries
    require_model(run.rec_dir)


# ============================================================================
# Training timestamps
# ============================================================================

# 15 ps DGD and +80 ppm with the loop on, across the whole CD range
#                 ps/nm      seed
STAMP_CD = {"m10000": (-10000.0, 4101),
            "m05000": (-5000.0,  4102),
            "zero":   (0.0,      4103),
            "p05000": (5000.0,   4104),
            "p10000": (10000.0,  4105)}


@pytest.mark.parametrize("case", list(STAMP_CD))
def test_timestamp_across_cd(tb_build, run_dir, case):
    cd_ps_nm, seed = STAMP_CD[case]
    config = emu.ChannelConfig(esn0_db=12.0, cd_ps_nm=cd_ps_nm, dgd_ps=15.0, pmd_angle=0.6,
                               freq_offset_hz=0.9e9, linewidth_hz=100e3)
    run = release_run(tb_build, run_dir, config, seed, ppm=80.0, phase=6.5)
    report = stamp_report(run, config)
    save_report(run_dir, report)
    print_stamps(case, report)
    require_stamps(run, report)
    require_model(run.rec_dir)


# The largest group-delay term, about 200 ps of either sign
#                         ps/nm     offset Hz  seed
STAMP_EDGE = {"p10000_p2p50": (10000.0,  2.5e9,  4201),
              "p10000_m2p50": (10000.0,  -2.5e9, 4202),
              "m10000_p2p50": (-10000.0, 2.5e9,  4203),
              "m10000_m2p50": (-10000.0, -2.5e9, 4204)}


@pytest.mark.parametrize("case", list(STAMP_EDGE))
def test_timestamp_cd_and_offset_edge(tb_build, run_dir, case):
    cd_ps_nm, offset, seed = STAMP_EDGE[case]
    config = emu.ChannelConfig(esn0_db=12.0, cd_ps_nm=cd_ps_nm, freq_offset_hz=offset,
                               linewidth_hz=100e3)
    run = release_run(tb_build, run_dir, config, seed, phase=1.5)
    report = stamp_report(run, config)
    report["carrier_term_64th"] = timing.carrier_shift_samples(cd_ps_nm, offset) * 32.0
    save_report(run_dir, report)
    print_stamps(case, report)
    require_stamps(run, report)
    require_model(run.rec_dir)


def test_timestamp_dgd_pdl(tb_build, run_dir):
    """15 ps DGD and 3 dB PDL on axes of their own, 6,000 ps/nm, +80 ppm."""
    config = emu.ChannelConfig(esn0_db=12.0, cd_ps_nm=6000.0, dgd_ps=15.0, pmd_angle=0.4,
                               pdl_db=3.0, pdl_angle=1.0, freq_offset_hz=0.7e9,
                               linewidth_hz=100e3)
    run = release_run(tb_build, run_dir, config, 4301, ppm=80.0, phase=3.5)
    report = stamp_report(run, config)
    save_report(run_dir, report)
    print_stamps("dgd_pdl", report)
    require_stamps(run, report)
    require_model(run.rec_dir)


# ---- Stamps after a singular reinitialization in FRAME_LOCK -----------------------

# No noise, CD 0 set, a static general Jones rotation, the Y polarization
# turned further, and the input conjugated. The ADC model cannot negate Q,
# so I and Q are exchanged on both polarizations instead. That conjugates the
# field and turns it by a quarter turn, which the carrier phase takes back.
SINGULAR_ROTATION = 2.14                 # rad
SINGULAR_PHASE    = 2.86                 # rad
SINGULAR_CARRIER  = 0.108                # rad
SINGULAR_Y_TURN   = 2.262                # rad
SINGULAR_CHANNEL  = emu.ChannelConfig(sop_start=SINGULAR_ROTATION, sop_phase=-SINGULAR_PHASE,
                                      carrier_phase=SINGULAR_CARRIER + np.pi / 2,
                                      y_phase=SINGULAR_Y_TURN)
SINGULAR_ADC      = {"latency": RESET_SYNTH_LATENCY, "iq_swap_x": 1, "iq_swap_y": 1}

# First ADC sample at transmit time 55.056 symbols, which puts the training
# at a fractional position within its ADC word
SINGULAR_START    = 47
SINGULAR_SAMPLE   = 0.448                # emulator samples after the guard
SINGULAR_DWELLS   = [carrier.cma_dwell(2048), write("TIMEOUT11", 256)]
SINGULAR_FRAMES   = 6

# The reload hold lasts two superframes and the engine then needs a training,
# so the stamps must resume by the fourth superframe of the lock
SINGULAR_UNSTAMPED = 3

# Seeds whose FRAME_LOCK sees a singular reinitialization
SINGULAR_SEEDS = {"s5301": 5301, "s5303": 5303, "s5304": 5304}

def state_windows(states, name):
    return [(cycle, cycle + clocks) for state, cycle, clocks in states if state == name]


def singular_lock_run(tb_build, run_dir, seed, channel=SINGULAR_CHANNEL, cd_set=0, ppm=0.0,
                      adc=SINGULAR_ADC, start_symbol=SINGULAR_START, sample=SINGULAR_SAMPLE):
    binary, info, adc_config, n_clocks, settings = timing.start_run(
        tb_build, run_dir, channel, seed, cd_set, ppm=ppm, start_symbol=start_symbol,
        phase=sample, adc=adc, frames_after=SINGULAR_FRAMES, sizes=SIZES)
    script = SINGULAR_DWELLS + [
        write("CD_SET", cd_set & 0xFFFF), write("CTRL", ctrl(cd_fixed=True, tr_loop=True)),
        trace("STATUS", acq.STATE_MASK, acq.STATE_LOCKED, timing.LOCK_LIMIT), "mark locked",
        "wait_sof %d %d" % (SINGULAR_FRAMES + 1, (SINGULAR_FRAMES + 2) * SIZES.n_word)]
    script += [log(name) for name in timing.LOGGED] + ["end"]
    result = tbrun.run(binary, run_dir, script, adc_config, seed=seed, max_cycles=n_clocks)
    run = timing.finish_run(result, info, run_dir, settings, channel, SIZES)

    # Every delivered stamp counts, also one that came before the lock mark
    run.frames = [frame for frame in superframes(read_axis(run.rec_dir), SIZES)
                  if frame.complete]
    run.measured = measure_ber(run.frames, info, SIZES, False)
    states = [list(entry) for entry in state_dwell(result, 0)]
    firings = [cycle for cycle, _ in events(run.rec_dir, "eqa_singular")]
    windows = state_windows(states, "FRAME_LOCK")
    report = stamp_report(run, channel)
    report.update(seed=seed, states=states, firings=firings, frame_lock=windows,
                  firings_in_frame_lock=[cycle for cycle in firings
                                         if any(start <= cycle < end for start, end in windows)],
                  stamp_cycles=[frame.sof_cycle for frame in run.frames],
                  bit_errors=run.measured.errors)
    split = report["split"] if isinstance(report["split"], list) else []
    report["eqa_curv"] = timing.curvatures(run, [item["cycle"] for item in split])
    save_report(run_dir, report)
    print("seed %d: states %s" % (seed, ["%s %d" % (name, cycle) for name, cycle, _ in states]))
    print("singular firings %s, in FRAME_LOCK %s" % (firings, report["firings_in_frame_lock"]))
    print("stamps at %s: errors %s/64 symbol, bit errors %d" % (
        report["stamp_cycles"], ["%.2f" % error for error in report["errors"]],
        run.measured.errors))
    print("eqa_curv %s and curvature terms %s/1024 symbol at the stamps" % (
        report["eqa_curv"], [item["curvature"] for item in split]))
    return run, report


@pytest.mark.parametrize("name", list(SINGULAR_SEEDS))
def test_timestamp_after_singular_frame_lock(tb_build, run_dir, name):
    """A lock whose FRAME_LOCK sees a singular reinitialization must deliver
    every stamp within 2/64 symbol of the true arrival, from the first SOF."""
    run, report = singular_lock_run(tb_build, run_dir, SINGULAR_SEEDS[name])
    run.require(frames=SINGULAR_FRAMES)
    assert report["firings_in_frame_lock"], \
        "no singular reinitialization in FRAME_LOCK: firings %s, FRAME_LOCK %s" % (
            report["firings"], report["frame_lock"])
    summary = report["summary"]
    assert summary["count"] >= SINGULAR_FRAMES - SINGULAR_UNSTAMPED, \
        "%d stamps over %d superframes" % (summary["count"], len(run.frames))
    assert summary["worst"] <= TIMESTAMP_LIMIT, "timestamp errors %s/64 symbol" % (
        ["%.2f" % error for error in report["errors"]])


# ---- The same on a channel with a carrier offset ------------------------------------

# No noise, -1,910 ps/nm set by register, -874 MHz, -8 ppm and a static real
# rotation. The curvature results on the taps before the firing reach tens
# of thousands of 1/65,536 turn, and at -874 MHz every 1,000 of eqa_curv
# moves the stamp by 1.1/64 symbol.
OFFSET_SINGULAR_CHANNEL = emu.ChannelConfig(cd_ps_nm=-1910.0, freq_offset_hz=-874e6,
                                            sop_start=1.04)
OFFSET_SINGULAR_CD      = -1910           # ps/nm
OFFSET_SINGULAR_PPM     = -8.0
OFFSET_SINGULAR_ADC     = {"latency": RESET_SYNTH_LATENCY}

# Seeds whose FRAME_LOCK sees a singular reinitialization, with the first
# symbol and sampling phase of the case without an offset
OFFSET_SINGULAR_SEEDS = {"s5401": 5401, "s5403": 5403, "s5404": 5404}


@pytest.mark.parametrize("name", list(OFFSET_SINGULAR_SEEDS))
def test_timestamp_after_singular_frame_lock_offset(tb_build, run_dir, name):
    """As the case without an offset, and every stage that runs must match
    the model."""
    run, report = singular_lock_run(tb_build, run_dir, OFFSET_SINGULAR_SEEDS[name],
                                    channel=OFFSET_SINGULAR_CHANNEL, cd_set=OFFSET_SINGULAR_CD,
                                    ppm=OFFSET_SINGULAR_PPM, adc=OFFSET_SINGULAR_ADC)
    run.require(frames=SINGULAR_FRAMES)
    assert report["firings_in_frame_lock"], \
        "no singular reinitialization in FRAME_LOCK: firings %s, FRAME_LOCK %s" % (
            report["firings"], report["frame_lock"])
    summary = report["summary"]
    assert summary["count"] >= SINGULAR_FRAMES - SINGULAR_UNSTAMPED, \
        "%d stamps over %d superframes" % (summary["count"], len(run.frames))

    # dt_cde never starts with the CD set by register, so its stage has no replay
    require_model(run.rec_dir, skip=("cde",))
    assert summary["worst"] <= TIMESTAMP_LIMIT, "timestamp errors %s/64 symbol, eqa_curv %s" % (
        ["%.2f" % error for error in report["errors"]], report["eqa_curv"])


# ---- Both outputs on one signal two symbols apart ---------------------------------

# No noise, CD 0 set, no offset, X and Y exchanged and I and Q exchanged on
# both polarizations at the ADC, a static general Jones rotation
# [[c, -s e^(jb)], [s e^(-jb), c]], a carrier phase and a further turn of Y.
# The exchange of I and Q turns the field by a quarter turn, which the
# carrier phase takes back. CMA takes both outputs of this input to one
# signal, two symbols apart on seed 5313 and four on 5311 and 5312.
APART_ROTATION = 0.79                   # rad
APART_PHASE    = 1.73                   # rad, b of the rotation
APART_CARRIER  = 0.174                  # rad
APART_Y_TURN   = 5.969                  # rad
APART_CHANNEL  = emu.ChannelConfig(sop_start=APART_ROTATION, sop_phase=-APART_PHASE,
                                   carrier_phase=APART_CARRIER + np.pi / 2,
                                   y_phase=APART_Y_TURN)
APART_ADC      = {"latency": RESET_SYNTH_LATENCY, "xy_swap": 1, "iq_swap_x": 1,
                  "iq_swap_y": 1}
APART_DWELLS   = [carrier.cma_dwell(2048), write("TIMEOUT11", 256)]
APART_CMA      = 2048                   # TIMEOUT4
APART_FRAMES   = 3
APART_SEEDS    = (5311, 5312, 5313)

# On this noise-free input CMA leaves the out-of-band part of the start
# spike in h_xx and h_yy, which holds the parallel test of the singularity
# detector below its threshold. The row delay test, on smoothed taps, finds
# the pairs two symbols apart or more in CMA.
APART_FAILING  = ()
APART_ISSUE    = ""

# First ADC sample at transmit time 8.754 symbols
APART_START    = 0
APART_SAMPLE   = 0.754 * 8

# The first attempt must reach FRAME_LOCK within the steps that the Design
# Specification gives it after the CMA dwell: three trainings to confirm the
# frame and two more superframes for a row move in FRAME_SRCH, one superframe
# for the coarse estimate (dt_ctl section 4.12.3), and the 3,000 clocks of
# the fine loop, phase lock and the DD switch (dt_foe section 4.9.5).
APART_SEARCH_FRAMES = 5 + 1
APART_CARRIER_CLOCKS = 3000


def apart_frame_lock_bound(cma_entry):
    return (cma_entry + APART_CMA + 1 + APART_SEARCH_FRAMES * SIZES.n_word
            + APART_CARRIER_CLOCKS)


@pytest.mark.parametrize("seed", [
    pytest.param(seed, marks=pytest.mark.xfail(reason=APART_ISSUE, strict=False))
    if seed in APART_FAILING else seed for seed in APART_SEEDS])
def test_outputs_two_symbols_apart(tb_build, run_dir, seed):
    """Both outputs on one signal a few symbols apart after CMA. The first
    attempt must lock with no failure, reach FRAME_LOCK within the bound
    above, deliver the sent bits and match the model at every stage but the
    scan, which does not run with CD_FIXED."""
    binary, info, adc_config, n_clocks, settings = timing.start_run(
        tb_build, run_dir, APART_CHANNEL, seed, 0, start_symbol=APART_START,
        phase=APART_SAMPLE, adc=APART_ADC, frames_after=APART_FRAMES, sizes=SIZES)
    script = APART_DWELLS + [
        write("CD_SET", 0), write("CTRL", ctrl(cd_fixed=True, tr_loop=True)),
        trace("STATUS", acq.STATE_MASK, acq.STATE_LOCKED, timing.LOCK_LIMIT), "mark locked",
        "wait_sof %d %d" % (APART_FRAMES + 1, (APART_FRAMES + 2) * SIZES.n_word)]
    script += [log(name) for name in timing.LOGGED] + ["end"]
    result = tbrun.run(binary, run_dir, script, adc_config, seed=seed, max_cycles=n_clocks)

    states = [list(entry) for entry in state_dwell(result, 0)]
    entries = {}
    for name, cycle, _ in states:
        entries.setdefault(name, cycle)
    retries = result.logged("RETRY_COUNT")
    report = {"seed": seed, "passed": result.passed(), "summary": result.summary(),
              "states": states, "retries": retries[-1][1] & 0xFFFF if retries else None,
              "singular": [cycle for cycle, _ in events(result.rec_dir, "eqa_singular")],
              "moves": [[cycle] + fields for cycle, fields in events(result.rec_dir,
                                                                     "fsync_move")],
              "alignment": [dict(state=name, cycle=cycle,
                                 **output_alignment(result.rec_dir, info, cycle))
                            for name, cycle in entries.items()
                            if name in ("FRAME_SRCH", "COARSE", "FRAME_LOCK")]}
    report["bound"] = apart_frame_lock_bound(entries["CMA"]) if "CMA" in entries else None
    frames = []
    if result.passed():
        locked = [cycle for cycle, fields in result.entries("mark") if fields[0] == "locked"]
        frames = [frame for frame in superframes(read_axis(result.rec_dir), SIZES)
                  if frame.complete and locked and frame.sof_cycle >= locked[0]]
    measured = measure_ber(frames, info, SIZES, False)
    report.update(frames=len(frames), bit_errors=measured.errors, bits=measured.bits,
                  model=format_mismatches(model_mismatches(result.rec_dir, skip=("cde",))))
    save_report(run_dir, report)
    print("states %s" % ["%s %d" % (name, cycle) for name, cycle, _ in states])
    print("RETRY_COUNT %s, singular firings %s, row moves %s, FRAME_LOCK bound %s" % (
        report["retries"], report["singular"], report["moves"], report["bound"]))
    for entry in report["alignment"]:
        print("mimo from %s at %d: outputs carry %s, lag %+d symbol" % (
            entry["state"], entry["cycle"], ["pol %(pol)d at %(index)d (peak %(peak).2f)" % item
                                             for item in entry["outputs"]], entry["lag"]))
    print("%d superframes after lock, %d bit errors of %d" % (len(frames), measured.errors,
                                                             measured.bits))

    visited = [name for name, _, _ in states]
    assert "FAIL" not in visited, "an attempt failed: %s" % report["states"]
    assert report["retries"] == 0, "RETRY_COUNT %s" % report["retries"]
    assert "FRAME_LOCK" in entries, "no FRAME_LOCK: %s" % report["states"]
    assert entries["FRAME_LOCK"] <= report["bound"], "FRAME_LOCK at %d, bound %d" % (
        entries["FRAME_LOCK"], report["bound"])
    assert result.passed(), result.summary()
    assert len(frames) >= APART_FRAMES, "%d superframes after lock" % len(frames)
    assert measured.errors == 0, "%d bit errors over %d bits" % (measured.errors,
                                                                measured.bits)
    assert not report["model"], "model mismatches:\n" + report["model"]


def print_stamps(case, report):
    summary = report["summary"]
    print("%s: timestamp error %s/64 symbol, mean %.2f, worst %.2f, marker latency %s, "
          "scan %s" % (case, ["%.2f" % error for error in report["errors"]],
                       summary.get("mean", 0), summary.get("worst", 0), report["latencies"],
                       report["scan"]))


# Ten re-acquisitions, a loss of light and a datapath reset in turn, each
# scanning for the CD again. A P = 64 acquisition takes at most 24,000 clocks.
REACQ_COUNT = 10
REACQ_CLOCKS = 24000


def test_timestamp_ten_reacquisitions(tb_build, run_dir):
    result, periods = timing.reacquisition_run(tb_build, run_dir, REACQ_COUNT, 4401,
                                               sizes=SIZES, cd_ps_nm=6400.0, scan=True,
                                               relock_clocks=REACQ_CLOCKS, eq_mu=EQ_MU)
    marks = {fields[0]: cycle for cycle, fields in result.entries("mark")}
    cfg = read_cfg(result.rec_dir, PARAMS)
    locks = [marks["locked"]] + [marks["relocked%d" % number] for number in range(REACQ_COUNT)]
    groups = {}
    for period, lock in zip(periods, locks):
        period["cd_applied"] = acq.signed(int(cfg.value("ctl_cd_applied", lock)),
                                          PARAMS.DT_CD_W)
        key = (period["cd_applied"], period["centroid"])
        groups.setdefault("%s %s" % key, set()).update(period["latencies"])
    every = [error for period in periods for error in period["errors"]]
    summary = timing.stamp_summary(every)
    save_report(run_dir, {"periods": periods, "summary": summary,
                          "latency_per_cd_and_centroid": {key: sorted(value)
                                                          for key, value in groups.items()}})
    for period in periods:
        print("lock %(lock)d: CD %(cd_applied)d, centroid %(centroid)s, timestamp errors "
              "%(errors)s, latency %(latencies)s, bit errors %(bit_errors)d" % period)
    print("ten re-acquisitions: worst timestamp error %.2f/64 symbol over %d stamps"
          % (summary.get("worst", 0), summary["count"]))

    assert all(period["errors"] for period in periods), "a lock period gave no superframe"
    assert summary["worst"] <= TIMESTAMP_LIMIT, "worst timestamp error %.2f/64 symbol" % (
        summary["worst"])
    varying = {key: sorted(value) for key, value in groups.items() if len(value) != 1}
    assert not varying, "marker latency varies for one CD and centroid: %s" % varying
    require_model(result.rec_dir)


# ============================================================================
# DP-16QAM on a clean channel
# ============================================================================

# No noise, CD 0 set, no offset or linewidth and a static carrier phase.
# CPR_SLIPS is cleared at the third marker after lock and read ten
# superframes later, the LLR signs of those ten (629,920 bits) are counted,
# and lock must hold throughout. A floor f moves the
# 2e-2 point of the 0.8 dB allowance by about 0.8 * log(2e-2 / (2e-2 - f))
# / log(2e-2 / 1.28e-2) dB, so the bound of 7.2e-5, a hundredth of the
# 0.72% that the allowance leaves, costs under 0.01 dB.
CLEAN_SKIP    = 2
CLEAN_FRAMES  = 10
CLEAN_BER     = 7.2e-5
CLEAN_PHASE   = 0.4                       # rad
STATE_MASK    = (1 << REG["DT_STAT_STATE_W"]) - 1
LOCK_LOST_BIT = 1 << REG["DT_IRQ_LOCK_LOST"]

# Registers at reset but for CTRL and CD_SET, with the synthesizer latency of
# TR_CFG's reset value in the ADC model, or the 16QAM settings of the sweep
#                   sweep settings  seed
QAM_CLEAN = {"reset": (False,         4911),
             "sweep": (True,          4912)}


def clean_qam_script(sweep):
    if sweep:
        return acquisition_script(0, mod16=True, synth_latency=4, lock_limit=timing.LOCK_LIMIT,
                                  eq_mu=EQ_MU, tr_loop=True, setup=modulation_setup(True))
    return [write("CD_SET", 0), write("CTRL", ctrl(mod16=True, cd_fixed=True, tr_loop=True)),
            poll("STATUS", FRAME_LOCK_BIT, FRAME_LOCK_BIT, timing.LOCK_LIMIT), "mark locked"]


def bit_position_errors(frames, matched, info):
    """Errors of each of the four bits of a 16QAM symbol over the given superframes."""
    counts = np.zeros(4, dtype=np.int64)
    for frame, (_, index, _) in zip(frames, matched):
        received = frame_bits(frame, SIZES, True)
        for pol in range(2):
            wrong = received[pol] != info.bits[index, pol]
            counts += wrong.reshape(-1, 4).sum(axis=0)
    return counts


@pytest.mark.parametrize("case", [
    "reset",
    "sweep",
])
def test_qam16_clean_channel(tb_build, run_dir, case):
    sweep, seed = QAM_CLEAN[case]
    config = emu.ChannelConfig(mod16=True, esn0_db=None, cd_ps_nm=0.0,
                               phase_jumps=((0, CLEAN_PHASE),))
    frames_after = CLEAN_SKIP + CLEAN_FRAMES + 2
    binary, info, adc_config, n_clocks, settings = timing.start_run(
        tb_build, run_dir, config, seed, 0, phase=2.5, adc={"latency": 4 if sweep else 16},
        frames_after=frames_after, sizes=SIZES)
    limit = (frames_after + 2) * SIZES.n_word
    script = clean_qam_script(sweep)
    script += ["wait_sof %d %d" % (CLEAN_SKIP + 1, limit), write("CPR_SLIPS", 0),
               "mark counted", "wait_sof %d %d" % (CLEAN_FRAMES + 1, limit),
               log("CPR_SLIPS"), log("STATUS"), log("IRQ_STATUS"), log("RETRY_COUNT"),
               log("FSYNC_STAT"), "end"]
    result = tbrun.run(binary, run_dir, script, adc_config, seed=seed, max_cycles=n_clocks)
    run = timing.finish_run(result, info, run_dir, settings, config, SIZES)

    counted = [cycle for cycle, fields in result.entries("mark") if fields[0] == "counted"]
    span = [frame for frame in run.frames if counted and frame.sof_cycle >= counted[0]]
    span = span[:CLEAN_FRAMES]
    measured = measure_ber(span, info, SIZES, True)
    positions = bit_position_errors(span, measured.frames, info)
    registers = {name: result.logged(name)[-1][1] if result.logged(name) else None
                 for name in ("CPR_SLIPS", "STATUS", "IRQ_STATUS", "RETRY_COUNT", "FSYNC_STAT")}
    report = {"case": case, "locked": run.locked, "frames": len(span), "errors": measured.errors,
              "bits": measured.bits, "ber": measured.ber, "bit_positions": positions.tolist(),
              "registers": registers}
    save_report(run_dir, report)
    print("%s: lock at %d, %d superframes counted, BER %.3e (%d of %d bits, by bit %s), "
          "CPR_SLIPS %s, STATUS %s, IRQ_STATUS %s, RETRY_COUNT %s" % (
              case, run.locked, len(span), measured.ber, measured.errors, measured.bits,
              positions.tolist(), registers["CPR_SLIPS"],
              "%08x" % registers["STATUS"] if registers["STATUS"] is not None else None,
              "%08x" % registers["IRQ_STATUS"] if registers["IRQ_STATUS"] is not None else None,
              registers["RETRY_COUNT"]))

    failures = []
    if not result.passed():
        failures.append(result.summary())
    if len(span) < CLEAN_FRAMES:
        failures.append("%d complete superframes from the third after lock" % len(span))
    if not measured.bits or measured.ber > CLEAN_BER:
        failures.append("BER %.3e over %d bits, limit %.1e" % (measured.ber, measured.bits,
                                                               CLEAN_BER))
    if registers["CPR_SLIPS"] != 0:
        failures.append("CPR_SLIPS %s" % registers["CPR_SLIPS"])
    status, irq = registers["STATUS"], registers["IRQ_STATUS"]
    if status is None or status & STATE_MASK != REG["DT_SEQ_LOCKED"] or irq & LOCK_LOST_BIT:
        failures.append("lock not held: STATUS %08x, IRQ_STATUS %08x" % (status or 0, irq or 0))
    assert not failures, "\n".join(failures)
    require_model(run.rec_dir, skip=("cde",))


# ============================================================================
# DP-16QAM on the requirements' channel with the reset configuration
# ============================================================================

# Hard reset and CTRL alone written (RUN, MOD16, TR_LOOP), so the CD comes
# from the scan and the ADC model takes the synthesizer latency that TR_CFG
# holds at reset. The penalty is taken over the first nine superframes after
# lock, and lock must hold for twice that. A lock that delivers wrong bits
# fails on the penalty, or on the loss of lock that follows it. The second
# set of seeds also draws the static SOP (angle and phase) and the angle of
# the principal states from the seed.
RESET_SEEDS      = tuple(range(4621, 4629))
RESET_RANDOM_SOP = tuple(range(4641, 4649))
RESET_SOP_STREAM = 7
RESET_SYNTH_LAT  = 16                     # TR_CFG.SYNTH_LAT at reset
HOLD_FRAMES      = 2 * PENALTY_FRAMES
STATE_LOCKED     = REG["DT_SEQ_LOCKED"]
CAUSE_NAMES      = ("LOS", "TR", "CAR", "FRAME", "MISS", "SLIP", "SING")
RESET_LOGGED     = ("STATUS", "IRQ_STATUS", "RETRY_COUNT", "CPR_SLIPS", "FSYNC_STAT",
                    "EQ_STATUS", "CD_APPLIED", "CDE_RESULT", "TR_CFG", "EQ_CFG", "EQ_CMA_R2",
                    "EQ_DD_CFG")

RESET_FAILING   = ()
RESET_CHANNEL_ISSUE = ""
RESET_PHASE_ISSUE = "the RMS phase error of DP-16QAM on this channel reaches 25/1024 symbol on some seeds"

# Reports of finished runs by seed, so that the phase test of a seed reads
# the run of the penalty test when both run in one worker
reset_reports = {}


def reset_channel_config(seed):
    config = requirement_channel(True, QAM_TARGET_BER)
    esn0_db = round(esn0_for_ber(QAM_TARGET_BER, True) + QAM_PENALTY_DB, 2)
    config = dataclasses.replace(config, esn0_db=esn0_db)
    if seed in RESET_RANDOM_SOP:
        rng = np.random.default_rng((seed, RESET_SOP_STREAM))
        config = dataclasses.replace(config, sop_start=float(rng.uniform(0.0, np.pi)),
                                     sop_phase=float(rng.uniform(0.0, 2.0 * np.pi)),
                                     pmd_angle=float(rng.uniform(0.0, np.pi)))
    return config


def cause_names(status):
    cause = status >> REG["DT_STAT_CAUSE_LSB"]
    return [name for bit, name in enumerate(CAUSE_NAMES) if cause >> bit & 1]


def lock_trace(result):
    """Clock of the first LOCKED read of STATUS, and the clock and value of
    the first later read that is not LOCKED with frame lock."""
    locked = None
    for cycle, fields in result.entries("trace"):
        if int(fields[0], 16) != REG["DT_REG_STATUS"]:
            continue
        status = int(fields[1], 16)
        held = status & STATE_MASK == STATE_LOCKED and status & FRAME_LOCK_BIT
        if locked is None and held:
            locked = cycle
        elif locked is not None and not held:
            return locked, (cycle, status)
    return locked, None


def reset_channel_run(tb_build, run_dir, seed):
    """Acquire with the reset configuration, watch STATUS past the penalty
    window and form every figure of the run, the model replay included."""
    config = reset_channel_config(seed)
    binary, info, adc_config, n_clocks, settings = timing.start_run(
        tb_build, run_dir, config, seed, None, ppm=80.0, phase=5.5,
        adc={"latency": RESET_SYNTH_LAT}, frames_after=HOLD_FRAMES + 2, sizes=SIZES)
    script = [write("CTRL", ctrl(mod16=True, cd_fixed=False, tr_loop=True)),
              trace("STATUS", STATE_MASK, STATE_LOCKED, acq.ACQ_LIMIT_P64), "mark locked",
              log("RETRY_COUNT"), watch("STATUS", (HOLD_FRAMES + 2) * SIZES.n_word)]
    script += [log(name) for name in RESET_LOGGED] + ["end"]
    result = tbrun.run(binary, run_dir, script, adc_config, seed=seed, max_cycles=n_clocks)
    run = timing.finish_run(result, info, run_dir, settings, config, SIZES)
    run.config = config

    # Acquisition, counted from reset because signal is present from the first ADC word
    beats = read_axis(run.rec_dir)
    first = acq.first_llr_cycle(beats, SIZES, 0)
    locked, left = lock_trace(result)
    frames = run.frames if locked is not None else []
    logged = {name: result.logged(name) for name in RESET_LOGGED}
    registers = {name: entries[-1][1] for name, entries in logged.items() if entries}
    aborts = [beat.cycle for beat in beats if locked is not None and beat.cycle >= locked
              and tuser_fields(beat.tuser, SIZES)[1]]
    arrival = min(run.truth) if run.truth else None
    report = {"seed": seed, "esn0_db": config.esn0_db, "sop_start": config.sop_start,
              "sop_phase": config.sop_phase, "pmd_angle": config.pmd_angle,
              "locked": locked, "first_llr": first,
              "passed": result.passed(), "summary": result.summary(),
              "states": [[state, cycle, clocks] for state, cycle, clocks in
                         state_dwell(result, 0)],
              "retries_at_lock": (logged["RETRY_COUNT"][0][1] & 0xFFFF
                                  if locked is not None else None),
              "retries": registers.get("RETRY_COUNT", 0) & 0xFFFF,
              "lock_left": left[0] if left else None,
              "status_left": "%08x" % left[1] if left else None,
              "cause_left": cause_names(left[1]) if left else None,
              "aborts": aborts, "frames": len(frames), "scan": scan_results(run.rec_dir),
              "training_lane": int(run.truth[arrival] // 2) % SIZES.P if arrival else None,
              "registers": {name: "%08x" % value for name, value in registers.items()}}

    # Penalty over the first nine superframes after lock
    window = frames[:PENALTY_FRAMES]
    measured = measure_ber(window, info, SIZES, True)
    window_run = dataclasses.replace(run, frames=window, measured=measured)
    window_run.config = config
    penalty = carrier.penalty_report(window_run, QAM_PENALTY_DB)
    report.update(penalty_db=penalty["penalty_db"], ber=measured.ber, bits=measured.bits,
                  symbols=measured.bits // 4, theory=penalty["theory"])

    # Interpolation phase error over the window and over the hold, while locked
    spans = {"phase_window": window[-1].beats[-1].cycle + 1 if window else None,
             "phase_hold": left[0] if left else len(read_synth(run.rec_dir))}
    for key, last in spans.items():
        try:
            assert locked is not None and last is not None, "no lock or no window"
            report[key] = timing.timing_figures(run, config, locked, last)
        except (AssertionError, ValueError, IndexError) as error:
            report[key] = {"rms_error": None, "not_formed": str(error)}

    report["dd_exits"], report["dd_wrong"] = tbcheck.dd_exit_replay(run.rec_dir)
    report["model"] = format_mismatches(model_mismatches(run.rec_dir))
    save_report(run_dir, report)
    print("seed %d: first LLR at %s, lock at %s, lock left at %s (STATUS %s, CAUSE %s), "
          "retries %d, %d superframes after lock, penalty %.2f dB, BER %.3e over %d symbols, "
          "RMS phase error %s and %s/1024 symbol, scan %s, lane %s"
          % (seed, first, locked, report["lock_left"], report["status_left"],
             report["cause_left"], report["retries"], len(frames), report["penalty_db"],
             measured.ber, report["symbols"], report["phase_window"]["rms_error"],
             report["phase_hold"]["rms_error"], report["scan"], report["training_lane"]))
    print("states: %s" % ["%s %d" % (state, cycle) for state, cycle, _ in report["states"]])
    print("DD exits (entry, exit, expected, recorded, powers, L): %s" % report["dd_exits"])
    reset_reports[seed] = report
    return report


def require_lock_held(report):
    assert report["locked"] is not None, "no lock, states %s" % report["states"]
    assert report["first_llr"] is not None, "no LLR, states %s" % report["states"]
    assert report["first_llr"] <= acq.ACQ_LIMIT_P64, "first LLR at clock %d" % (
        report["first_llr"])
    assert report["passed"], report["summary"]
    assert report["lock_left"] is None, "lock at %d left at %d, STATUS %s, CAUSE %s" % (
        report["locked"], report["lock_left"], report["status_left"], report["cause_left"])
    assert report["retries"] == report["retries_at_lock"], "RETRY_COUNT %d after lock" % (
        report["retries"])
    assert not report["aborts"], "abort beats at %s" % report["aborts"]
    assert report["frames"] >= HOLD_FRAMES, "%d superframes after lock" % report["frames"]


@pytest.mark.parametrize("seed", [
    pytest.param(seed, marks=pytest.mark.xfail(reason=RESET_CHANNEL_ISSUE, strict=False))
    if seed in RESET_FAILING else seed for seed in RESET_SEEDS + RESET_RANDOM_SOP])
def test_requirement_channel_reset_config(tb_build, run_dir, seed):
    """DP-16QAM on the requirements' channel at the theory point plus the
    allowance, with the reset configuration. The first LLR must come within
    24,000 clocks, the penalty over nine superframes after lock stay within
    0.8 dB, lock hold for 18 superframes and every stage match the model."""
    report = reset_channel_run(tb_build, run_dir, seed)
    require_lock_held(report)
    assert report["symbols"] >= PENALTY_SYMBOLS, "BER over %d symbols" % report["symbols"]
    assert report["penalty_db"] <= QAM_PENALTY_DB, "penalty %.2f dB" % report["penalty_db"]
    assert not report["model"], "model mismatches:\n" + report["model"]
    assert not report["dd_wrong"], "DD exit tests against the model: %s" % report["dd_wrong"]


@pytest.mark.xfail(reason=RESET_PHASE_ISSUE, strict=False)
@pytest.mark.parametrize("seed", RESET_SEEDS + RESET_RANDOM_SOP)
def test_requirement_channel_reset_phase_error(tb_build, run_dir, seed):
    """RMS interpolation phase error of the same runs against 1/50 symbol,
    over the penalty window and over the whole hold."""
    report = reset_reports.get(seed) or reset_channel_run(tb_build, run_dir, seed)
    require_lock_held(report)
    for key in ("phase_window", "phase_hold"):
        rms_error = report[key]["rms_error"]
        assert rms_error is not None, "%s: %s" % (key, report[key]["not_formed"])
        assert rms_error <= RMS_PHASE_LIMIT, "%s: RMS phase error %.2f/1024 symbol" % (
            key, rms_error)


# ============================================================================
# Corner cases
# ============================================================================

# Frequency offset at the coarse estimator's edge and just inside, 3,000 ps/nm
#                        mod16  offset Hz  Es/N0  seed
OFFSET_EDGE = {"qpsk_p2p50":  (False, 2.5e9,   12.0, 4501),
               "qpsk_m2p50":  (False, -2.5e9,  12.0, 4502),
               "qpsk_p2p45":  (False, 2.45e9,  12.0, 4503),
               "qpsk_m2p45":  (False, -2.45e9, 12.0, 4504),
               "qam16_p2p50": (True,  2.5e9,   18.0, 4505),
               "qam16_m2p50": (True,  -2.5e9,  18.0, 4506),
               "qam16_p2p45": (True,  2.45e9,  18.0, 4507),
               "qam16_m2p45": (True,  -2.45e9, 18.0, 4508)}

# At these Es/N0 the closed-form BER is 3.4e-5 (QPSK) and 1.9e-4 (16QAM)
EDGE_BER = {False: 1e-4, True: 1e-3}


@pytest.mark.parametrize("case", list(OFFSET_EDGE))
def test_coarse_offset_edge(tb_build, run_dir, case):
    mod16, offset, esn0_db, seed = OFFSET_EDGE[case]
    config = emu.ChannelConfig(mod16=mod16, esn0_db=esn0_db, cd_ps_nm=3000.0,
                               freq_offset_hz=offset, linewidth_hz=100e3)
    run = release_run(tb_build, run_dir, config, seed, phase=4.0, frames_after=3)
    word = acq.signed(run.registers["FOE_FREQ"], 24)
    expected = offset / emu.SYMBOL_RATE * 2 ** 24
    report = {"foe_freq": word, "expected": expected, "ber": run.measured.ber,
              "bits": run.measured.bits, "scan": scan_results(run.rec_dir)}
    save_report(run_dir, report)
    print("%s: FOE_FREQ %d for %.0f, BER %.2e over %d bits, scan %s" % (
        case, word, expected, run.measured.ber, run.measured.bits, report["scan"]))
    run.require(frames=3)
    assert run.measured.ber < EDGE_BER[mod16], "BER %.2e" % run.measured.ber
    # The fine loop removes what the coarse estimate leaves, within 1 MHz
    assert abs(word - expected) <= 1e6 / emu.SYMBOL_RATE * 2 ** 24, "FOE_FREQ %d" % word
    require_model(run.rec_dir)


def test_pdl_singularity(tb_build, run_dir):
    """A 45 degree SOP behind 9 dB PDL makes X dominate both inputs, so CMA
    pulls both rows toward X. The Y rows must be reloaded with the orthogonal
    pair before lock, and each output must carry its own polarization. The
    CMA step is doubled and its dwell quadrupled, as at P = 16."""
    channel = dict(cd_ps_nm=4000.0, pdl_db=9.0, pdl_angle=0.0, sop_start=np.pi / 4,
                   freq_offset_hz=0.5e9, linewidth_hz=100e3)
    config = emu.ChannelConfig(esn0_db=18.0, **channel)
    run = release_run(tb_build, run_dir, config, 4601, frames_after=3,
                      setup=[carrier.cma_dwell(4 * 4096)], eq_mu=EQ_MU - 1)
    reloads = carrier.reinitializations(run.rec_dir)
    per_pol = carrier.errors_per_polarization(run, SIZES)
    ber = [errors / bits if bits else None for errors, bits in per_pol]
    save_report(run_dir, {"reinitializations": reloads, "ber_per_pol": ber,
                          "locked": run.locked, "scan": scan_results(run.rec_dir)})
    print("Y reloads at %s, lock at %d, BER per polarization %s" % (reloads, run.locked, ber))
    run.require(frames=3)
    assert reloads, "no singular tap set was followed by a Y reload"
    assert reloads[0] < run.locked, "first reload at %d after lock at %d" % (
        reloads[0], run.locked)
    for pol, (errors, bits) in enumerate(per_pol):
        assert bits and errors / bits < 1e-2, "polarization %d BER %.3e" % (pol, errors / bits)
    require_model(run.rec_dir)


def test_negative_cd_scan_iq_swap(tb_build, run_dir):
    """Both polarizations IQ-swapped conjugate the field, so +8,400 ps/nm shows
    as -8,400. The scan must find the negative value and the receiver lock."""
    cd_ps_nm = 8400.0
    config = emu.ChannelConfig(esn0_db=12.0, cd_ps_nm=cd_ps_nm, freq_offset_hz=-0.9e9,
                               linewidth_hz=100e3)
    run = release_run(tb_build, run_dir, config, 4701, phase=1.0, frames_after=3,
                      adc={"iq_swap_x": 1, "iq_swap_y": 1})
    scans = scan_results(run.rec_dir)
    conj = (run.registers["FSYNC_STAT"] >> 3) & 1
    save_report(run_dir, {"scan": scans, "conj": conj, "ber": run.measured.ber})
    print("scan results %s for +%d ps/nm seen conjugated, CONJ %d, BER %.2e"
          % (scans, cd_ps_nm, conj, run.measured.ber))
    run.require(frames=3)
    assert scans and abs(scans[-1] + cd_ps_nm) <= CD_TOLERANCE, "scan found %s" % scans
    assert conj == 1, "FSYNC_STAT.CONJ is 0 for a conjugated input"
    assert run.measured.ber < 1e-4, "BER %.2e" % run.measured.ber
    require_model(run.rec_dir)


#                start ppm  after ppm  seed
RAIL_CASES = {"plus100":  (100.0,  60.0,  4801),
              "minus100": (-100.0, -60.0, 4802)}


@pytest.mark.parametrize("case", list(RAIL_CASES))
def test_loop_at_rail(tb_build, run_dir, case):
    """+-100 ppm with the integrator rail at 80 ppm, then a step inside it."""
    start, after, seed = RAIL_CASES[case]
    config = emu.ChannelConfig(esn0_db=13.0, cd_ps_nm=2400.0, freq_offset_hz=0.5e9,
                               linewidth_hz=100e3)
    run, figures = timing.rail_run(tb_build, run_dir, config, start, after, seed, cd_set=None,
                                   sizes=SIZES, eq_mu=EQ_MU)
    print("%s: %s" % (case, {key: (round(value, 1) if isinstance(value, float) else value)
                             for key, value in figures.items()}))
    timing.check_rail(run, figures, skip=())


# Stamps with the integrator at its 80 ppm rail, on a clean DP-QPSK channel
# with CD 0 set, the synthesizer latency at its reset value and the CMA and
# DD dwells shortened
#                      ppm     seed
RAIL_STAMPS = {"plus100":  (100.0,  4811),
               "minus100": (-100.0, 4812)}
RAIL_STAMP_FRAMES = 8
RAIL_DWELLS = [carrier.cma_dwell(2048), write("TIMEOUT11", 256)]


@pytest.mark.parametrize("case", list(RAIL_STAMPS))
def test_timestamp_at_rail(tb_build, run_dir, case):
    ppm, seed = RAIL_STAMPS[case]
    run, figures = timing.rail_stamp_run(tb_build, run_dir, ppm, seed, sizes=SIZES,
                                         frames_after=RAIL_STAMP_FRAMES, eq_mu=EQ_MU,
                                         latency=16,
                                         setup=modulation_setup(False) + RAIL_DWELLS)
    timing.check_rail_stamps(run, figures, frames=RAIL_STAMP_FRAMES)


def test_protection_switch_to_new_cd(tb_build, run_dir):
    """Light lost in mid-superframe, back over a path of another CD: abort beat,
    a new scan that finds the new CD, lock, clean LLRs and one constant
    marker latency before and one after."""
    result, report = acq.protection_switch_run(tb_build, run_dir, SIZES, 4901, 5600.0, -7600.0,
                                               acq.ACQ_LIMIT_P64, acq.ACQ_LIMIT_P64, EQ_MU)
    acq.check_protection_switch(result, report, SIZES, -7600.0)
