# ============================================================================
# test_top_acq.py : acquisition time, sequencer and acquisition corner cases
# ============================================================================
import os

import numpy as np
import pytest

import emu
import tbrun
from tbcheck import (REG, Sizes, acquisition_script, cfg_changes, ctrl, events, format_mismatches,
                     log, make_stimulus, measure_ber, model_mismatches, poll, read, read_axis,
                     read_truth, save_report, scan_setup, signed, state_dwell, superframes,
                     switch_stimulus,
                     trace, tuser_fields, watch, write, SEQ_STATES, FRAME_LOCK_BIT)
from dtmodel.params import Params
from dtmodel.theory import esn0_for_ber, implementation_penalty

# ---- Requirement figures -------------------------------------------------------
ACQ_LIMIT_P64 = 24000                    # clocks, signal present to first LLR

# A scan result may be off by the product's coarse step, a residual that the
# equalizer takes up at every size (Design Specification, section 4.4.9)
CD_TOLERANCE = 200.0

# Threshold of FE_LOS: the signal reads about 3,300 in fe_power and noise
# alone about 400.
LOS_THRESHOLD = 1024
LIGHT_LOST = 2

EQ_MU = {16: 6, 64: 7}
STATE_LOCKED = REG["DT_SEQ_LOCKED"]
STATE_FAIL = REG["DT_SEQ_FAIL"]
STATE_MASK = (1 << REG["DT_STAT_STATE_W"]) - 1
ACQ_FAIL_BIT = 1 << REG["DT_STAT_ACQ_FAIL"]

FAIL_STATE_LSB = REG["DT_STAT_FAIL_LSB"]

TIMEOUT_RESET = {0: 0xC8, 1: 0x1000, 2: 0x200, 3: 0x2000, 4: 0x1000, 5: 0x2000, 6: 0x2000,
                 7: 0x2000, 8: 0x800, 9: 0x2000, 10: 0x2000, 11: 0x200}

# DP-QPSK order of the sequencer states
ACQ_ORDER = ["FLUSH", "CD_SCAN", "CD_LOAD", "TIMING", "CMA", "FRAME_SRCH", "COARSE", "PLL",
             "CARRIER", "DD", "FRAME_LOCK", "LOCKED"]


def timeout_address(index):
    return REG["DT_REG_TIMEOUT0"] + 4 * index if index < 8 else \
        REG["DT_REG_TIMEOUT8"] + 4 * (index - 8)


def timeout_write(index, value):
    return "write %03x %08x f 0" % (timeout_address(index), value)


def sequencer_bound():
    """Longest attempt from CD_SCAN to FRAME_LOCK with the reset timeouts."""
    return sum(TIMEOUT_RESET[index] + 1 for index in range(1, 12))


def first_llr_cycle(beats, sizes, after):
    for beat in beats:
        if beat.cycle > after and tuser_fields(beat.tuser, sizes)[2] > 0:
            return beat.cycle
    return None


def marker_latencies(frames, measured, truth, sizes):
    return sorted({frame.sof_cycle - int(truth[index] // (2 * sizes.P))
                   for frame, (_, index, _) in zip(frames, measured.frames)})


# ============================================================================
# Acquisition time on eight seeds
# ============================================================================

# CD at the product size across +-10,000 ps/nm, scaled by P/64 for smaller builds
#               CD ps/nm   offset Hz   seed
ACQ_SEEDS = {"cd_m9600": (-9600.0,  0.9e9,   3101),
             "cd_m6800": (-6800.0, -1.8e9,   3102),
             "cd_m3400": (-3400.0,  2.2e9,   3103),
             "cd_m0600": (-600.0,  -0.4e9,   3104),
             "cd_p1800": (1800.0,   1.5e9,   3105),
             "cd_p4400": (4400.0,  -2.3e9,   3106),
             "cd_p7200": (7200.0,   0.2e9,   3107),
             "cd_p9800": (9800.0,  -1.1e9,   3108)}

CI_SEEDS = ("cd_m6800", "cd_p4400")
DARK_CLOCKS = 600


def acquisition_run(tb_build, run_dir, sizes, name, channel=None, ppm=0.0, tr_loop=False):
    """Light lost while the sequencer runs, then signal, to the first LLR beat.

    The sequencer is started in the dark so that it waits in FLUSH, and the
    clock count starts with the first ADC word that carries signal. A named
    seed sets the CD and carrier offset of the channel, unless a channel
    (config, seed) is given.
    """
    binary = tb_build(*sizes.args())
    bound = sequencer_bound() + 4 * sizes.n_word
    n_clocks = DARK_CLOCKS + bound + 3 * sizes.n_word
    if channel is None:
        cd_product, offset, seed = ACQ_SEEDS[name]
        config = emu.ChannelConfig(esn0_db=12.0, cd_ps_nm=round(cd_product * sizes.P / 64),
                                   freq_offset_hz=offset, linewidth_hz=100e3)
    else:
        config, seed = channel
    cd_ps_nm, offset = config.cd_ps_nm, config.freq_offset_hz
    clock = {"ppm": ppm} if ppm else {}
    info, adc_config = make_stimulus(run_dir, sizes, config, n_clocks, seed, phase=2.5,
                                     latency=4, **clock)
    script = ["los %d -1" % LIGHT_LOST,
              write("TR_CFG", 0x0484), write("EQ_CFG", EQ_MU[sizes.P]),
              write("FE_LOS", LOS_THRESHOLD)] + scan_setup(sizes.P) + [
              write("CTRL", ctrl(cd_fixed=False, tr_loop=tr_loop)),
              "wait_until %d" % DARK_CLOCKS, "los 0 -1", "mark signal",
              trace("STATUS", STATE_MASK, STATE_LOCKED, bound), "mark locked",
              "wait_beats 1 %d" % (2 * sizes.n_word),
              "wait_sof 2 %d" % (3 * sizes.n_word),
              log("CDE_RESULT"), log("CD_APPLIED"), log("RETRY_COUNT"), log("STATUS"), "end"]
    result = tbrun.run(binary, run_dir, script, adc_config, seed=seed, max_cycles=n_clocks)

    report = {"case": name, "P": sizes.P, "cd_ps_nm": cd_ps_nm, "offset_hz": offset,
              "seed": seed, "passed": result.passed()}
    signal = [cycle for cycle, fields in result.entries("los") if fields[0] == "0"]
    beats = read_axis(result.rec_dir) if result.rec_dir else []
    if signal:
        start = signal[-1]
        first = first_llr_cycle(beats, sizes, start)
        report["signal_cycle"] = start
        report["first_llr_cycle"] = first
        report["clocks"] = first - start if first is not None else None
        report["states"] = [[state, cycle, clocks]
                            for state, cycle, clocks in state_dwell(result, start)]
    scans = events(result.rec_dir, "cde_done") if result.rec_dir else []
    report["scan_results"] = [signed(int(fields[0], 16), 16) for _, fields in scans]
    report["scan_flat"] = [int(fields[1], 16) & 1 for _, fields in scans]
    retries = result.logged("RETRY_COUNT")
    report["retries"] = retries[-1][1] & 0xFFFF if retries else None
    save_report(run_dir, report)
    print("%s at P = %d: %s clocks from signal to the first LLR, retries %s, scan %s, "
          "states %s" % (name, sizes.P, report.get("clocks"), report["retries"],
                         report["scan_results"],
                         ["%s %d" % (state, clocks) for state, _, clocks in
                          report.get("states", [])]))
    return result, report, info, config


def check_acquisition(result, report, info, config, sizes, limit):
    assert result.passed(), result.summary()
    assert report.get("clocks") is not None, "no LLR beat after the signal came"
    visited = [state for state, _, _ in report["states"]]
    assert "FAIL" not in visited, "an attempt failed: %s" % visited
    # A state of one or two clocks can fall between two reads of STATUS, so
    # the states seen must keep the order and end in LOCKED
    seen = [state for state in visited if state in ACQ_ORDER]
    positions = [ACQ_ORDER.index(state) for state in seen]
    assert positions == sorted(positions) and seen[-1] == "LOCKED", \
        "states visited %s" % visited
    assert report["clocks"] <= limit, "%d clocks from signal to the first LLR, limit %d" % (
        report["clocks"], limit)

    frames = [frame for frame in superframes(read_axis(result.rec_dir), sizes) if frame.complete]
    measured = measure_ber(frames, info, sizes, False)
    assert frames and measured.ber < 1e-4, "BER %.2e over %d bits" % (measured.ber,
                                                                      measured.bits)


@pytest.mark.parametrize("name", CI_SEEDS)
def test_acquisition_sequence_p16(tb_build, run_dir, name):
    """CD unknown: the sequence runs in order to the first LLR at P = 16 within
    the sequencer's own bound, and the clocks of each state are reported."""
    sizes = Sizes(16)
    result, report, info, config = acquisition_run(tb_build, run_dir, sizes, name)
    check_acquisition(result, report, info, config, sizes, sequencer_bound())
    mismatches = model_mismatches(result.rec_dir, sizes)
    assert not mismatches, "model mismatches:\n" + format_mismatches(mismatches)


# The P = 64 build takes about half an hour, so these run from make acq and
# with the release sweep, never in per-landing CI.
@pytest.mark.sweep
@pytest.mark.parametrize("name", list(ACQ_SEEDS))
def test_acquisition_time_p64(tb_build, run_dir, name):
    sizes = Sizes(64)
    result, report, info, config = acquisition_run(tb_build, run_dir, sizes, name)
    summary = os.path.join(tbrun.BUILD_DIR, "acq_p64.tsv")
    with open(summary, "a") as handle:
        handle.write("%s\t%s\t%s\t%s\n" % (name, report.get("clocks"), report["retries"],
                                           " ".join("%s:%d" % (state, clocks) for state, _, clocks
                                                    in report.get("states", []))))
    check_acquisition(result, report, info, config, sizes, ACQ_LIMIT_P64)
    assert report["retries"] == 0, "RETRY_COUNT %s" % report["retries"]


# ============================================================================
# Loss of signal and a protection switch to another CD
# ============================================================================

SIZES = Sizes(16)
PARAMS = Params(*SIZES.args())
LOCK_LIMIT = 24000

# Clocks of one acquisition at P = 16 with margin (about 10,000 are taken),
# which bounds the emulator record of runs that lock several times
RELOCK_CLOCKS = 16000


def test_protection_switch_to_new_cd(tb_build, run_dir):
    """Light lost in mid-superframe, back over a path of another CD: abort beat,
    a new scan that finds the new CD, lock, clean LLRs and one constant
    marker latency before and one after."""
    result, report = protection_switch_run(tb_build, run_dir, SIZES, 3201, 1400.0, -1900.0,
                                           RELOCK_CLOCKS, LOCK_LIMIT)
    check_protection_switch(result, report, SIZES, -1900.0)


def protection_switch_run(tb_build, run_dir, sizes, seed, cd_before, cd_after, relock_clocks,
                          lock_limit, eq_mu=6):
    binary = tb_build(*sizes.args())
    n_clocks = 2 * relock_clocks + 8 * sizes.n_word
    config = emu.ChannelConfig(esn0_db=13.0, cd_ps_nm=cd_before, freq_offset_hz=0.6e9,
                               linewidth_hz=100e3)
    info, adc_config = make_stimulus(run_dir, sizes, config, n_clocks, seed,
                                     start_symbol=5000, phase=6.0, latency=4)
    switched = emu.ChannelConfig(esn0_db=13.0, cd_ps_nm=cd_after, freq_offset_hz=0.6e9,
                                 linewidth_hz=100e3)
    switch_stimulus(run_dir, sizes, switched, n_clocks, seed, start_symbol=5000)

    script = acquisition_script(None, lock_limit=lock_limit, los_threshold=LOS_THRESHOLD,
                                eq_mu=eq_mu, P=sizes.P)
    script += ["wait_sof 2 %d" % (3 * sizes.n_word),
               "los %d 60" % LIGHT_LOST, "wait %d" % (2 * sizes.n_word), log("STATUS"),
               "los 0 -1", "mark switched",
               poll("STATUS", FRAME_LOCK_BIT, FRAME_LOCK_BIT, 2 * lock_limit), "mark relocked",
               "wait_sof 3 %d" % (4 * sizes.n_word),
               log("CD_APPLIED"), log("CDE_RESULT"), log("CD_CHANNEL"), log("RETRY_COUNT"),
               log("IRQ_STATUS"), "end"]
    result = tbrun.run(binary, run_dir, script, adc_config, seed=seed, max_cycles=n_clocks)
    assert result.passed(), result.summary()
    cause = (result.logged("STATUS")[0][1] >> REG["DT_STAT_CAUSE_LSB"]) & 0x7F
    channel = signed(result.logged("CD_CHANNEL")[-1][1], 16)
    retries = result.logged("RETRY_COUNT")[-1][1] & 0xFFFF
    irq = result.logged("IRQ_STATUS")[-1][1]

    marks = {fields[0]: cycle for cycle, fields in result.entries("mark")}
    lost = [cycle for cycle, fields in result.entries("los") if fields[0] != "0"][0]
    beats = read_axis(result.rec_dir)
    aborts = [beat.cycle for beat in beats if beat.cycle >= lost and tuser_fields(beat.tuser,
                                                                                  sizes)[1]]
    scans = [(cycle, signed(int(fields[0], 16), 16)) for cycle, fields in
             events(result.rec_dir, "cde_done")]
    applied = signed(result.logged("CD_APPLIED")[-1][1], 16)

    frames = [frame for frame in superframes(beats, sizes) if frame.complete]
    measured = measure_ber(frames, info, sizes, False)
    truth = read_truth(run_dir)
    periods = {"before": [], "after": []}
    for frame, matched in zip(frames, measured.frames):
        if frame.sof_cycle < lost:
            periods["before"].append((frame, matched))
        elif frame.sof_cycle > marks["relocked"]:
            periods["after"].append((frame, matched))
    latencies = {key: sorted({frame.sof_cycle - int(truth[index] // (2 * sizes.P))
                              for frame, (_, index, _) in entries})
                 for key, entries in periods.items()}
    errors = {key: sum(count for _, (_, _, count) in entries) for key, entries in periods.items()}
    report = {"lost": lost, "aborts": aborts[:3], "scans": scans, "cd_applied": applied,
              "latencies": latencies, "bit_errors": errors, "relocked": marks["relocked"],
              "relock_clocks": marks["relocked"] - marks["switched"],
              "new_scans": [value for cycle, value in scans if cycle > marks["switched"]],
              "cause": cause, "cd_channel": channel, "retries": retries, "irq": irq,
              "complete_after": len(periods["after"])}
    save_report(run_dir, report)
    print("loss at %d, abort at %s, scans %s, CD_APPLIED %d, relock in %d clocks, "
          "latencies %s, bit errors %s" % (lost, aborts[:1], scans, applied,
                                           report["relock_clocks"], latencies, errors))
    return result, report


def check_protection_switch(result, report, sizes, cd_after):
    new_scans, latencies = report["new_scans"], report["latencies"]
    assert report["aborts"], "no abort beat after the loss at cycle %d" % report["lost"]
    assert report["cause"] & 1, "STATUS.CAUSE %02x without LOS during the loss" % (
        report["cause"])
    assert report["irq"] & (1 << REG["DT_IRQ_LOCK_LOST"]), \
        "IRQ_STATUS %08x without LOCK_LOST" % report["irq"]
    assert report["retries"] >= 1, "RETRY_COUNT %d after a loss of lock" % report["retries"]
    assert report["cd_channel"] == report["cd_applied"], "CD_CHANNEL %d with CD_APPLIED %d" % (
        report["cd_channel"], report["cd_applied"])
    assert new_scans, "no CD scan after the switch"
    assert abs(new_scans[0] - cd_after) <= CD_TOLERANCE, "scan found %d for %d ps/nm" % (
        new_scans[0], cd_after)
    assert report["cd_applied"] == new_scans[-1]
    assert report["complete_after"], "no complete superframe after relock"
    assert report["bit_errors"]["after"] == 0, "bit errors after relock: %d" % (
        report["bit_errors"]["after"])
    assert len(latencies["before"]) == 1 and len(latencies["after"]) == 1, latencies
    mismatches = model_mismatches(result.rec_dir, sizes)
    assert not mismatches, "model mismatches:\n" + format_mismatches(mismatches)


# ============================================================================
# Negative CD against an IQ-swapped input
# ============================================================================

def test_negative_cd_scan_iq_swap(tb_build, run_dir):
    """An IQ swap on both polarizations conjugates the field, so +2,100 ps/nm
    shows as -2,100. The scan must find the negative value and lock."""
    binary = tb_build(*SIZES.args())
    seed = 3301
    cd_ps_nm = 2100.0
    n_clocks = LOCK_LIMIT + 5 * SIZES.n_word
    config = emu.ChannelConfig(esn0_db=12.0, cd_ps_nm=cd_ps_nm, freq_offset_hz=-0.9e9,
                               linewidth_hz=100e3)
    info, adc_config = make_stimulus(run_dir, SIZES, config, n_clocks, seed, phase=1.0,
                                     latency=4, iq_swap_x=1, iq_swap_y=1)
    script = acquisition_script(None, lock_limit=LOCK_LIMIT)
    script += ["wait_sof 3 %d" % (4 * SIZES.n_word), log("CDE_RESULT"), log("CD_APPLIED"),
               log("FSYNC_STAT"), "end"]
    result = tbrun.run(binary, run_dir, script, adc_config, seed=seed, max_cycles=n_clocks)
    scans = [signed(int(fields[0], 16), 16) for _, fields in events(result.rec_dir, "cde_done")]
    print("scan results %s for a channel of %+d ps/nm seen conjugated" % (scans, cd_ps_nm))
    assert result.passed(), result.summary()
    assert scans and abs(scans[-1] + cd_ps_nm) <= CD_TOLERANCE, "scan found %s" % scans
    conj = (result.logged("FSYNC_STAT")[-1][1] >> 3) & 1
    assert conj == 1, "FSYNC_STAT.CONJ is 0 for a conjugated input"
    frames = [frame for frame in superframes(read_axis(result.rec_dir), SIZES) if frame.complete]
    measured = measure_ber(frames, info, SIZES, False)
    assert frames and measured.ber < 1e-4, "BER %.2e" % measured.ber
    mismatches = model_mismatches(result.rec_dir, SIZES)
    assert not mismatches, "model mismatches:\n" + format_mismatches(mismatches)


# ============================================================================
# Frequency offset at the coarse estimator's edge
# ============================================================================

#                       offset Hz  16QAM  seed
EDGE_OFFSETS = {"p2p50":       (2.5e9,   False, 3401),
                "m2p50":       (-2.5e9,  False, 3402),
                "p2p45":       (2.45e9,  False, 3403),
                "m2p45":       (-2.45e9, False, 3404),
                "qam16_p2p50": (2.5e9,   True,  3405),
                "qam16_m2p50": (-2.5e9,  True,  3406),
                "qam16_p2p45": (2.45e9,  True,  3407),
                "qam16_m2p45": (-2.45e9, True,  3408)}

# DP-16QAM runs at the Es/N0 of its BER target with the CMA radius and DD
# level of the dt_eqa section, and its penalty is held to the requirement.
QAM_TARGET_BER = 2e-2
QAM_PENALTY_DB = 0.8
QAM_CMA_R2 = 16170
QAM_DD_LEVEL = 35
EQ_DD_CFG_RESET = 0xFF000606


EDGE_ISSUES = {}


@pytest.mark.parametrize("case", [
    pytest.param(case, marks=pytest.mark.xfail(reason=EDGE_ISSUES[case], strict=False))
    if case in EDGE_ISSUES else case for case in EDGE_OFFSETS])
def test_coarse_offset_edge_locks(tb_build, run_dir, case):
    offset, mod16, seed = EDGE_OFFSETS[case]
    binary = tb_build(*SIZES.args())
    n_clocks = LOCK_LIMIT + 5 * SIZES.n_word
    esn0_db = round(esn0_for_ber(QAM_TARGET_BER, True), 2) if mod16 else 12.0
    config = emu.ChannelConfig(mod16=mod16, esn0_db=esn0_db,
                               cd_ps_nm=600.0, freq_offset_hz=offset, linewidth_hz=100e3)
    info, adc_config = make_stimulus(run_dir, SIZES, config, n_clocks, seed, phase=4.0,
                                     latency=4)
    script = []
    if mod16:
        script = [write("EQ_CMA_R2", QAM_CMA_R2),
                  write("EQ_DD_CFG", (EQ_DD_CFG_RESET & ~0xFF0000) | QAM_DD_LEVEL << 16)]
    script += acquisition_script(600, mod16, lock_limit=LOCK_LIMIT)
    script += ["wait_sof 3 %d" % (4 * SIZES.n_word), log("FOE_FREQ"), "end"]
    result = tbrun.run(binary, run_dir, script, adc_config, seed=seed, max_cycles=n_clocks)
    assert result.passed(), result.summary()
    word = signed(result.logged("FOE_FREQ")[-1][1], 24)
    expected = offset / emu.SYMBOL_RATE * 2 ** 24
    frames = [frame for frame in superframes(read_axis(result.rec_dir), SIZES) if frame.complete]
    measured = measure_ber(frames, info, SIZES, mod16)
    penalty = implementation_penalty(max(measured.ber, 1e-9), esn0_db, True) \
        if mod16 and 0 < measured.ber < 0.1 else None
    save_report(run_dir, {"case": case, "foe_freq": word, "offset_word": expected,
                          "ber": measured.ber, "bits": measured.bits, "penalty_db": penalty})
    print("%s: FOE_FREQ %d, offset word %.0f, BER %.2e over %d bits, penalty %s dB"
          % (case, word, expected, measured.ber, measured.bits, penalty))
    assert frames, "no complete superframe after lock"
    if mod16:
        assert measured.ber < 0.1 and (penalty is None or penalty <= QAM_PENALTY_DB), \
            "BER %.2e, penalty %s dB" % (measured.ber, penalty)
    else:
        assert measured.ber < 1e-4, "BER %.2e" % measured.ber
    # The fine loop removes what the coarse estimate leaves, within 1 MHz
    assert abs(word - expected) <= 1e6 / emu.SYMBOL_RATE * 2 ** 24, "FOE_FREQ %d" % word
    mismatches = model_mismatches(result.rec_dir, SIZES, skip=("cde",))
    assert not mismatches, "model mismatches:\n" + format_mismatches(mismatches)


# ============================================================================
# Unmodulated input
# ============================================================================

#                 pattern     seed
UNMODULATED = {"constant": ("constant", 3501),
               "dotting":  ("dotting",  3502)}


@pytest.mark.parametrize("case", list(UNMODULATED))
def test_unmodulated_input_declares_no_frame(tb_build, run_dir, case):
    """A constant point, or a dotting pattern whose differential products are all
    equal, must never be taken for the training. The run lasts one whole
    FRAME_SRCH timeout after the sequencer reaches frame search."""
    pattern, seed = UNMODULATED[case]
    binary = tb_build(*SIZES.args())
    n_clocks = 4 * 0x2000 + 2000
    config = emu.ChannelConfig(esn0_db=14.0, cd_ps_nm=500.0, freq_offset_hz=0.3e9,
                               pattern=pattern)
    make_stimulus(run_dir, SIZES, config, n_clocks, seed, phase=2.0, latency=4)
    script = [write("TR_CFG", 0x0484), write("EQ_CFG", EQ_MU[16]), write("CD_SET", 500),
              write("CTRL", ctrl(cd_fixed=True)), "mark started",
              watch("STATUS", n_clocks - 1500),
              log("FSYNC_STAT"), log("RETRY_COUNT"), log("STATUS"), "end"]
    result = tbrun.run(binary, run_dir, script, os.path.join(run_dir, "adc.cfg"), seed=seed,
                       max_cycles=n_clocks)
    failures = result.errors()
    states = [state for state, _, _ in state_dwell(result, 0)]
    quadrants = events(result.rec_dir, "fsync_quad_valid")
    found = [cycle for cycle, value in cfg_changes(result.rec_dir, "ctl_quad_en") if value]
    fsync_stat = result.logged("FSYNC_STAT")
    report = {"states": states, "quad_valid": [cycle for cycle, _ in quadrants],
              "fsync_stat": fsync_stat[-1][1] if fsync_stat else None}
    save_report(run_dir, report)
    print("%s: states %s, FSYNC_STAT %s" % (case, states, report["fsync_stat"]))
    assert not failures, "\n".join(failures)
    assert fsync_stat and fsync_stat[-1][1] & 1 == 0, "FSYNC_STAT.FOUND set"
    status = result.logged("STATUS")[-1][1]
    failing = SEQ_STATES.get((status >> FAIL_STATE_LSB) & STATE_MASK)
    retries = result.logged("RETRY_COUNT")[-1][1] & 0xFFFF
    print("%s: STATUS.FAIL_STATE %s, RETRY_COUNT %d" % (case, failing, retries))
    beyond = [state for state in states if state in ACQ_ORDER[ACQ_ORDER.index("COARSE"):]]
    assert not beyond and not quadrants and not found, \
        "a frame was declared on an unmodulated input: %s" % states
    # No frame means that dt_foe, dt_cpr and dt_dmap never carry a word
    mismatches = model_mismatches(result.rec_dir, SIZES,
                                  skip=("cde", "foe", "cpr", "dmap"))
    assert not mismatches, "model mismatches:\n" + format_mismatches(mismatches)


# ============================================================================
# Sequencer timeouts
# ============================================================================

#                  state        timeout  value
TIMEOUT_CASES = (("CD_SCAN",    1,       16),
                 ("CD_LOAD",    2,       1),
                 ("FRAME_SRCH", 5,       64),
                 ("COARSE",     9,       4),
                 ("PLL",        10,      4),
                 ("FRAME_LOCK", 7,       4))

# TIMING is left out: dt_tr keeps its lock across attempts, so TIMING ends in
# its first clock with a clean signal.
# Dwell timers that end a state without a failure, checked on the last attempt.
# CARRIER is left with a short limit there: phase recovery is normally locked
# when PLL ends, so its timeout cannot be made to fire with a clean signal.
DWELL = {"FLUSH": (0, 300), "CMA": (4, 2000), "DD": (11, 700)}
CARRIER_LIMIT = 2
READ_PERIOD = 4


def test_sequencer_timeouts(tb_build, run_dir):
    """Each timed state runs into its timeout once: FAIL, ACQ_FAIL and one retry.
    A final attempt with changed dwell timeouts locks."""
    binary = tb_build(*SIZES.args())
    seed = 3601
    n_clocks = 64000
    config = emu.ChannelConfig(esn0_db=14.0, cd_ps_nm=700.0, freq_offset_hz=0.5e9)
    make_stimulus(run_dir, SIZES, config, n_clocks, seed, phase=3.0, latency=4)
    script = [write("TR_CFG", 0x0484), write("EQ_CFG", EQ_MU[16]), write("CD_SET", 700)]
    for state, index, value in TIMEOUT_CASES:
        cd_fixed = state != "CD_SCAN"
        script += [write("CTRL", ctrl(run=False, cd_fixed=cd_fixed)),
                   write("IRQ_STATUS", 0xFFFFFFFF), timeout_write(index, value),
                   write("CTRL", ctrl(cd_fixed=cd_fixed)), "mark start_%s" % state,
                   trace("STATUS", ACQ_FAIL_BIT, ACQ_FAIL_BIT, LOCK_LIMIT),
                   "mark failed_%s" % state, log("STATUS"),
                   read("RETRY_COUNT", 1, 0xFFFF),
                   read("IRQ_STATUS", 1 << REG["DT_IRQ_ACQ_FAIL"],
                        1 << REG["DT_IRQ_ACQ_FAIL"]),
                   timeout_write(index, TIMEOUT_RESET[index])]
    script += [write("CTRL", ctrl(run=False, cd_fixed=True))]
    script += [timeout_write(index, value) for index, value in DWELL.values()]
    script += [timeout_write(6, CARRIER_LIMIT)]
    script += [write("CTRL", ctrl(cd_fixed=True)), "mark start_final",
               trace("STATUS", STATE_MASK, STATE_LOCKED, LOCK_LIMIT), "mark locked",
               read("RETRY_COUNT", 0, 0xFFFF), read("STATUS", 0, ACQ_FAIL_BIT), "end"]
    result = tbrun.run(binary, run_dir, script, os.path.join(run_dir, "adc.cfg"), seed=seed,
                       max_cycles=n_clocks)
    marks = {fields[0]: cycle for cycle, fields in result.entries("mark")}

    report = {}
    problems = []
    status_reads = result.logged("STATUS")
    for state, index, value in TIMEOUT_CASES:
        if "failed_" + state not in marks:
            problems.append("%s: no failure" % state)
            continue
        dwell = state_dwell(result, marks["start_" + state], marks["failed_" + state])
        visited = [name for name, _, _ in dwell]
        before = [entry for entry in dwell if entry[0] == state]
        status = [read for cycle, read, _, _ in status_reads
                  if cycle > marks["failed_" + state]][0]
        failing = SEQ_STATES.get((status >> FAIL_STATE_LSB) & STATE_MASK)
        report[state] = {"timeout": value, "fail_state": failing,
                         "states": [list(entry) for entry in dwell]}
        if failing != state:
            problems.append("%s: STATUS.FAIL_STATE %s (states %s)" % (state, failing, visited))
        elif before and not before[-1][2] <= value + 1 + READ_PERIOD:
            problems.append("%s: %d clocks in the state with a timeout of %d" % (
                state, before[-1][2], value))
    if "locked" in marks:
        dwell = state_dwell(result, marks["start_final"], marks["locked"])
        report["final"] = [list(entry) for entry in dwell]
        for state, (index, value) in DWELL.items():
            spent = [clocks for name, _, clocks in dwell if name == state]
            if not spent or abs(spent[-1] - value) > READ_PERIOD + 1:
                problems.append("%s dwell %s clocks, TIMEOUT%d %d" % (state, spent, index,
                                                                       value))
        spent = [clocks for name, _, clocks in dwell if name == "CARRIER"]
        if spent and spent[-1] > CARRIER_LIMIT + 1 + READ_PERIOD:
            problems.append("CARRIER lasted %d clocks with TIMEOUT6 %d" % (spent[-1],
                                                                         CARRIER_LIMIT))
    else:
        problems.append("the final attempt did not lock")
    save_report(run_dir, report)
    for state, entry in report.items():
        print("%s: %s" % (state, entry))
    assert result.passed(), result.summary()
    assert not problems, "; ".join(problems)


# ============================================================================
# TIMING timeout
# ============================================================================

# With the loop open, a clock offset of 200 ppm moves the smoothed phase by
# 205/1024 symbol over a lock window of 64 blocks, which is 5 standard
# deviations of its noise beyond the acquisition tolerance of 64, so
# tr_lock never rises. The offset steps to 60 ppm before the loop is closed,
# inside the pull-in range.
OPEN_LOOP_PPM = 200.0
CLOSED_LOOP_PPM = 60.0
TIMING_LIMIT = 256
TIMING_FAILURES = 2
LOOP_CLOSED_AT = 4000


def test_timing_timeout_with_loop_open(tb_build, run_dir):
    """TIMING runs into TIMEOUT3 twice with the timing loop open: FAIL_STATE
    TIMING, ACQ_FAIL, one retry each and no beat. Closing the loop lets the
    next attempt lock."""
    binary = tb_build(*SIZES.args())
    seed = 3602
    n_clocks = LOOP_CLOSED_AT + LOCK_LIMIT
    config = emu.ChannelConfig(esn0_db=14.0, cd_ps_nm=700.0, freq_offset_hz=0.5e9,
                               linewidth_hz=100e3)
    make_stimulus(run_dir, SIZES, config, n_clocks, seed, phase=3.0, latency=4,
                  ppm=OPEN_LOOP_PPM, ppm_steps="%d:%g" % (LOOP_CLOSED_AT, CLOSED_LOOP_PPM))
    acq_fail_irq = 1 << REG["DT_IRQ_ACQ_FAIL"]
    script = [write("TR_CFG", 0x0484), write("EQ_CFG", EQ_MU[16]), write("CD_SET", 700),
              timeout_write(3, TIMING_LIMIT), write("CTRL", ctrl(cd_fixed=True)),
              "mark start"]
    for number in range(TIMING_FAILURES):
        script += [trace("STATUS", STATE_MASK, REG["DT_SEQ_TIMING"], LOCK_LIMIT),
                   trace("STATUS", STATE_MASK, REG["DT_SEQ_FLUSH"], LOCK_LIMIT),
                   "mark failed%d" % number, log("STATUS"), log("RETRY_COUNT"),
                   log("IRQ_STATUS"), write("IRQ_STATUS", acq_fail_irq)]
    script += ["wait_until %d" % LOOP_CLOSED_AT, timeout_write(3, TIMEOUT_RESET[3]),
               write("CTRL", ctrl(cd_fixed=True, tr_loop=True)), "mark closed",
               trace("STATUS", STATE_MASK, STATE_LOCKED, LOCK_LIMIT), "mark locked",
               log("STATUS"), log("RETRY_COUNT"), "end"]
    result = tbrun.run(binary, run_dir, script, os.path.join(run_dir, "adc.cfg"), seed=seed,
                       max_cycles=n_clocks)
    assert result.passed(), result.summary()

    marks = {fields[0]: cycle for cycle, fields in result.entries("mark")}
    statuses = [value for _, value, _, _ in result.logged("STATUS")]
    interrupts = [value for _, value, _, _ in result.logged("IRQ_STATUS")]
    retries = [value & 0xFFFF for _, value, _, _ in result.logged("RETRY_COUNT")]
    traced = [(cycle, int(fields[1], 16)) for cycle, fields in result.entries("trace")
              if int(fields[0], 16) == REG["DT_REG_STATUS"] and cycle < marks["closed"]]
    dwell = state_dwell(result, marks["start"], marks["closed"])
    timing = [clocks for name, _, clocks in dwell if name == "TIMING"]
    beats = [beat.cycle for beat in read_axis(result.rec_dir) if beat.cycle < marks["locked"]]
    report = {"fail_states": [SEQ_STATES.get((value >> FAIL_STATE_LSB) & STATE_MASK)
                              for value in statuses[:TIMING_FAILURES]],
              "retries": retries, "timing_dwell": timing, "states": dwell,
              "tr_lock_seen": any(value & (1 << REG["DT_STAT_TR_LOCK"]) for _, value in traced),
              "beats_before_lock": len(beats), "locked": marks["locked"]}
    save_report(run_dir, report)
    print("TIMING timeout: %s" % report)

    assert report["fail_states"] == ["TIMING"] * TIMING_FAILURES, report["fail_states"]
    assert all(value & ACQ_FAIL_BIT for value in statuses[:TIMING_FAILURES])
    assert all(value & acq_fail_irq for value in interrupts), interrupts
    assert retries[:TIMING_FAILURES] == list(range(1, TIMING_FAILURES + 1)), retries
    assert not report["tr_lock_seen"], "TR_LOCK with the loop open"
    # Each failed attempt spends its timeout plus one clock in TIMING
    failed = timing[:TIMING_FAILURES]
    assert len(failed) == TIMING_FAILURES and all(
        abs(clocks - (TIMING_LIMIT + 1)) <= READ_PERIOD for clocks in failed), timing
    assert not beats, "%d beats before lock" % len(beats)
    final = statuses[-1]
    assert final & STATE_MASK == STATE_LOCKED and not final & ACQ_FAIL_BIT, "%08x" % final
    assert retries[-1] >= retries[TIMING_FAILURES - 1], retries


# ============================================================================
# Register access in the first clock after each reset
# ============================================================================

def apb_entries(result):
    return [(cycle, fields) for cycle, fields in result.entries("apb")]


def test_access_after_each_reset(tb_build, run_dir):
    """A write and reads right after the hard reset is released and right after
    the datapath reset is released, both in mid-traffic."""
    binary = tb_build(*SIZES.args())
    seed = 3701
    n_clocks = 3 * RELOCK_CLOCKS + 6 * SIZES.n_word
    config = emu.ChannelConfig(esn0_db=14.0, cd_ps_nm=900.0, freq_offset_hz=0.5e9)
    make_stimulus(run_dir, SIZES, config, n_clocks, seed, phase=9.0, latency=4)
    running = ctrl(cd_fixed=True)
    dp_bit = 1 << REG["DT_STAT_DP_RESET"]
    script = acquisition_script(900, lock_limit=LOCK_LIMIT)
    script += ["wait_sof 1 %d" % (2 * SIZES.n_word), "wait 77", "hard_reset 2",
               write("CD_SET", 900), read("CD_SET", 900), read("ID", REG["DT_ID_VALUE"])]
    script += acquisition_script(900, lock_limit=LOCK_LIMIT)
    script += ["wait_sof 1 %d" % (2 * SIZES.n_word), "wait 131",
               write("CTRL", running | (1 << REG["DT_CTRL_DP_RESET"])), "wait 30",
               write("CTRL", running), "mark dp_cleared"]
    # Back-to-back reads across the release of the datapath reset
    script += [log("STATUS") for _ in range(6)]
    script += [write("CD_SET", 900), read("CD_SET", 900), read("TS_LO", 0)]
    script += [poll("STATUS", FRAME_LOCK_BIT, FRAME_LOCK_BIT, LOCK_LIMIT),
               "wait_sof 1 %d" % (2 * SIZES.n_word), "end"]
    result = tbrun.run(binary, run_dir, script, os.path.join(run_dir, "adc.cfg"), seed=seed,
                       max_cycles=n_clocks)
    assert result.passed(), result.summary()

    # ---- Hard reset ------------------------------------------------------------
    release = result.entries("hard_reset_release")[0][0]
    first = [(cycle, fields) for cycle, fields in apb_entries(result) if cycle >= release][0]
    print("hard reset released at %d, first access %s" % (release, first))
    assert first[1][0] == "w" and int(first[1][1], 16) == REG["DT_REG_CD_SET"]
    assert first[1][4] == "0", "write after the hard reset raised pslverr"
    assert first[0] <= release + 2, "first access completed %d clocks after the release" % (
        first[0] - release)

    # ---- Datapath reset --------------------------------------------------------
    falls = [cycle for cycle, value in cfg_changes(result.rec_dir, "ctl_dp_reset") if value == 0
             and cycle > release]
    assert falls, "ctl_dp_reset never fell"
    reads = [(cycle, value) for cycle, value, _, _ in result.logged("STATUS")]
    flags = [(cycle, bool(value & dp_bit)) for cycle, value in reads]
    print("ctl_dp_reset fell at %d, STATUS.DP_RESET reads %s" % (falls[0], flags))
    # The datapath leaves reset through its synchronizer after ctl_dp_reset falls
    early = [flag for cycle, flag in flags if cycle <= falls[0]]
    late = [flag for cycle, flag in flags if cycle >= falls[0] + READ_PERIOD]
    assert all(early), "STATUS.DP_RESET clear before the release: %s" % flags
    assert late and not any(late), "STATUS.DP_RESET set after the release: %s" % flags
    ones = [cycle for cycle, flag in flags if flag]
    zeros = [cycle for cycle, flag in flags if not flag]
    assert not ones or max(ones) < min(zeros), "STATUS.DP_RESET is not monotonic: %s" % flags


# ============================================================================
# RDE entry check
# ============================================================================

# P = 4 build of the small frame, as in the other P = 4 tests
SMALL = Sizes(4, 256, 16, 8)
SMALL_LATENCY = 4
SMALL_EQ_MU = 5
RDE_CLOCKS = 12000

#             MOD16 field  EQ_CMA_R2  Es/N0 dB  seed
RDE_CHECK = {"qam16": (True,  16170, 16.0, 3801),
             "qpsk":  (False, 16562, 20.0, 3802)}


def recorded_out_power(rec_dir):
    return [(cycle, int(fields[0], 16)) for cycle, fields in events(rec_dir, "eqa_out_power")]


def model_out_power(rec_dir, sizes):
    """eqa_out_power from the recorded mimo words, by the dt_eqa output power
    rule of the Design Specification, section 4.7.5."""
    from dtmodel.check import _cpx
    from dtmodel.ctl import out_power_changes
    from dtmodel.record import read_stream
    params = Params(*sizes.args())
    mimo = read_stream(rec_dir, "mimo", params)
    words_x = _cpx(mimo, "mimo_x", params.DT_SYM_W, sizes.P)
    words_y = _cpx(mimo, "mimo_y", params.DT_SYM_W, sizes.P)
    return out_power_changes(words_x, words_y, mimo.cycles, sizes.P)


def step_value(changes, cycle, reset=0):
    value = reset
    for clock, new in changes:
        if clock > cycle:
            break
        value = new
    return value


@pytest.mark.parametrize("case", list(RDE_CHECK))
def test_rde_entry_check_p4(tb_build, run_dir, case):
    """With MOD16 set, the sequencer leaves CMA at its timeout for RDE only
    when the output power of dt_eqa lies in the band of the Design
    Specification, section 4.12.3, and for FAIL otherwise. The output power
    and the decision are replayed from the record."""
    from dtmodel.ctl import cma_exits
    mod16, cma_r2, esn0_db, seed = RDE_CHECK[case]
    binary = tb_build(*SMALL.args())
    config = emu.ChannelConfig(mod16=mod16, esn0_db=esn0_db, cd_ps_nm=200.0,
                               freq_offset_hz=0.3e9, linewidth_hz=100e3)
    make_stimulus(run_dir, SMALL, config, RDE_CLOCKS + 1000, seed, phase=37.25,
                  latency=SMALL_LATENCY)
    stop = (STATE_MASK, REG["DT_SEQ_FRAME_SRCH"]) if mod16 else (ACQ_FAIL_BIT, ACQ_FAIL_BIT)
    script = [write("TR_CFG", 0x0084 | (SMALL_LATENCY << 8)), write("EQ_CFG", SMALL_EQ_MU),
              write("EQ_CMA_R2", cma_r2), write("CD_SET", 200),
              write("CTRL", ctrl(mod16=True, cd_fixed=True)),
              trace("STATUS", stop[0], stop[1], RDE_CLOCKS), log("STATUS"), "end"]
    result = tbrun.run(binary, run_dir, script, os.path.join(run_dir, "adc.cfg"), seed=seed,
                       max_cycles=RDE_CLOCKS + 1000)
    assert result.passed(), result.summary()

    recorded = recorded_out_power(result.rec_dir)
    modeled = model_out_power(result.rec_dir, SMALL)
    modes = cfg_changes(result.rec_dir, "ctl_eq_mode")
    r2 = cfg_changes(result.rec_dir, "ctl_eq_cma_r2")
    mod16_net = cfg_changes(result.rec_dir, "ctl_mod16")
    exits = cma_exits(modes, lambda cycle: step_value(mod16_net, cycle),
                      lambda cycle: step_value(recorded, cycle),
                      lambda cycle: step_value(r2, cycle), TIMEOUT_RESET[4])
    report = {"case": case, "exits": exits, "out_power": recorded[:40],
              "out_power_changes": len(recorded)}
    save_report(run_dir, report)
    for entry, exit_clock, expected, got, power, r2_value in exits:
        print("CMA from %d: exit at %s, mode %s expected %s, eqa_out_power %s against R2 %s "
              "(ratio %s)" % (entry, exit_clock, got, expected, power, r2_value,
                              "%.3f" % (1.32 * power / r2_value) if r2_value else None))

    # Output power, every change against the model
    count = min(len(recorded), len(modeled))
    wrong = [(index, modeled[index], recorded[index]) for index in range(count)
             if modeled[index] != recorded[index]]
    assert len(recorded) == len(modeled) and not wrong, (
        "eqa_out_power: %d changes recorded, %d modeled, first differences %s"
        % (len(recorded), len(modeled), wrong[:4]))

    # Every CMA state with MOD16 set ends by the power test at its timeout
    timed = [entry for entry in exits if entry[1] is not None]
    assert timed, "no CMA state ran to its timeout: ctl_eq_mode %s" % modes[:20]
    mismatched = [entry for entry in timed if entry[2] != entry[3]]
    assert not mismatched, "CMA exits (entry, exit, expected, recorded, power, R2): %s" % (
        mismatched)
    if mod16:
        assert timed[-1][3] == 2, "the 16QAM attempt never entered RDE: %s" % exits
    else:
        assert all(entry[3] == 0 for entry in timed), "a QPSK field entered RDE: %s" % exits
    # The run stops before the carrier states, so the stages after dt_eqa
    # have no records to compare
    mismatches = model_mismatches(result.rec_dir, SMALL,
                                  skip=("cde", "fsync", "foe", "cpr", "dmap"))
    assert not mismatches, "model mismatches:\n" + format_mismatches(mismatches)
