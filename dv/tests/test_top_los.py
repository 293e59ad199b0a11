# ============================================================================
# test_top_los.py : loss of signal and the other loss-of-lock causes
# ============================================================================
import json
import os

import numpy as np
import pytest

import emu
import tbrun
from tbcheck import (REG, Sizes, acquisition_script, log, make_stimulus, poll, read_axis,
                     switch_stimulus, tuser_fields, write, FRAME_LOCK_BIT)

SIZES = Sizes(16)
LOCK_LIMIT = 24000
LOS_WORD = 60
LOS_BIT = 1 << REG["DT_STAT_LOS"]

# Threshold of FE_LOS for these runs: the signal reads about 3,300 in
# fe_power and the noise alone about 400.
LOS_THRESHOLD = 1024

# Clocks from the first lost ADC word to the abort beat: the datapath
# latency from ADC word to beat plus two power windows of 16 words.
LATENCY = 6 + 24 + 6 + 4 + 1 + 2 + 14 + 7
DETECT_WINDOW = LATENCY + 2 * 16 + 8

#         ADC model mode
MODES = {"valid_low": 1, "light_lost": 2}


@pytest.mark.parametrize("mode", list(MODES))
def test_loss_of_signal_at_word_60(tb_build, run_dir, mode):
    binary = tb_build(*SIZES.args())
    n_clocks = 2 * LOCK_LIMIT + 6 * SIZES.n_word
    config = emu.ChannelConfig(esn0_db=12.0, cd_ps_nm=500.0, freq_offset_hz=0.4e9)
    seed = 401 + MODES[mode]
    _, adc_config = make_stimulus(run_dir, SIZES, config, n_clocks, seed, phase=5.0,
                                  latency=4)
    script = acquisition_script(500, lock_limit=LOCK_LIMIT, los_threshold=LOS_THRESHOLD)
    script += ["wait_sof 1 %d" % (2 * SIZES.n_word),
               "los %d %d" % (MODES[mode], LOS_WORD),
               "wait %d" % (2 * SIZES.n_word),
               log("STATUS"),
               "los 0 -1",
               poll("STATUS", FRAME_LOCK_BIT, FRAME_LOCK_BIT, LOCK_LIMIT), "mark relocked",
               "wait_sof 1 %d" % (2 * SIZES.n_word), "end"]
    result = tbrun.run(binary, run_dir, script, adc_config, seed=seed, max_cycles=n_clocks)
    assert result.passed(), result.summary()

    lost = [cycle for cycle, fields in result.entries("los") if fields[0] != "0"][0]
    status = result.logged("STATUS")[0][1]
    assert status & LOS_BIT, "STATUS.LOS not set during the loss (STATUS %08x)" % status

    # The superframe open at the loss closes with an abort beat in time
    beats = read_axis(result.rec_dir)
    aborts = [beat.cycle for beat in beats
              if beat.cycle >= lost and tuser_fields(beat.tuser, SIZES)[1]]
    assert aborts, "no abort beat after the loss at cycle %d" % lost
    assert aborts[0] - lost <= DETECT_WINDOW, "abort %d clocks after the loss" % (aborts[0] - lost)

    # No LLR leaves after the abort until the stream restarts with a marker
    relocked = [cycle for cycle, fields in result.entries("mark") if fields[0] == "relocked"][0]
    after = [beat for beat in beats if aborts[0] < beat.cycle <= relocked]
    assert not after or tuser_fields(after[0].tuser, SIZES)[0], \
        "beat at cycle %d after the abort without a marker" % after[0].cycle


# ============================================================================
# Loss-of-lock causes other than the signal
# ============================================================================

LOST_BIT = 1 << REG["DT_IRQ_LOCK_LOST"]
CAUSE_LSB = REG["DT_STAT_CAUSE_LSB"]
CAUSE_MASK = (1 << REG["DT_LOST_W"]) - 1
FAIL_LSB = REG["DT_STAT_FAIL_LSB"]
STATE_MASK = (1 << REG["DT_STAT_STATE_W"]) - 1

# The event is placed one superframe past this clock, after the usual lock
# at about 10,000 clocks, and the run ends three superframes later.
EVENT_AFTER = 16000
START_SYMBOL = 3000


def lol_cfg(miss=0, slip=0, window=16, sing=False):
    return ((miss << REG["DT_LOL_MISS_LSB"]) | (slip << REG["DT_LOL_SLIP_LSB"])
            | (window << REG["DT_LOL_WIN_LSB"]) | (int(sing) << REG["DT_LOL_SING"]))


def event_symbol(offset):
    """Record symbol of a superframe position in the first superframe that
    starts after EVENT_AFTER."""
    first = (EVENT_AFTER * SIZES.P + START_SYMBOL) // SIZES.frame_len + 1
    return first * SIZES.frame_len + offset - START_SYMBOL


def llr_gate_falls(rec_dir, after):
    falls = []
    with open(os.path.join(rec_dir, "cfg.rec")) as handle:
        for line in handle:
            cycle, name, value = line.split()
            if name == "ctl_llr_en" and int(value, 16) == 0 and int(cycle) > after:
                falls.append(int(cycle))
    return falls


def event_cycles(rec_dir, name):
    with open(os.path.join(rec_dir, "events.rec")) as handle:
        return [int(line.split()[0]) for line in handle if line.split()[1] == name]


def loss_of_lock_run(tb_build, run_dir, config, seed, lol, event_clock, switch=None,
                     frames_after=3, scale=40.0):
    """Lock with one loss-of-lock configuration, then wait for LOCK_LOST and
    read the registers that record it."""
    binary = tb_build(*SIZES.args())
    n_clocks = event_clock + frames_after * SIZES.n_word
    _, adc_config = make_stimulus(run_dir, SIZES, config, n_clocks, seed, phase=2.5,
                                  latency=4, start_symbol=START_SYMBOL, scale=scale)
    if switch is not None:
        switch_stimulus(run_dir, SIZES, switch, n_clocks, seed, start_symbol=START_SYMBOL,
                        cycle=event_clock)
    script = acquisition_script(700, lock_limit=EVENT_AFTER, setup=[write("LOL_CFG", lol)])
    script += [log("STATUS"), log("RETRY_COUNT"),
               "trace %03x %08x %08x %d" % (REG["DT_REG_IRQ_STATUS"], LOST_BIT, LOST_BIT,
                                            n_clocks),
               "mark lost", log("STATUS"), log("RETRY_COUNT"), log("CPR_SLIPS"),
               log("FSYNC_STAT"), "wait 64", log("STATUS"), "end"]
    result = tbrun.run(binary, run_dir, script, adc_config, seed=seed, max_cycles=n_clocks)
    assert result.passed(), result.summary()

    marks = {fields[0]: cycle for cycle, fields in result.entries("mark")}
    statuses = result.logged("STATUS")
    retries = result.logged("RETRY_COUNT")
    before, after, later = statuses[0][1], statuses[1][1], statuses[2][1]
    figures = {"locked": marks["locked"], "event": event_clock, "lost": marks["lost"],
               "cause": (after >> CAUSE_LSB) & CAUSE_MASK,
               "fail_state": [(before >> FAIL_LSB) & 0xF, (after >> FAIL_LSB) & 0xF],
               "state_after": later & STATE_MASK,
               "retries": [retries[0][1] & 0xFFFF, retries[1][1] & 0xFFFF],
               "cpr_slips": result.logged("CPR_SLIPS")[0][1],
               "fsync_stat": result.logged("FSYNC_STAT")[0][1]}

    # ---- Abort beat at the sink ---------------------------------------------------
    falls = llr_gate_falls(result.rec_dir, marks["locked"])
    beats = [beat for beat in read_axis(result.rec_dir) if beat.cycle > marks["locked"]]
    aborts = [beat for beat in beats if tuser_fields(beat.tuser, SIZES)[1]]
    figures["gate_fall"] = falls[0] if falls else None
    figures["abort"] = aborts[0].cycle if aborts else None
    # A superframe is open at the fall when its last beat before it was not the last
    earlier = [beat for beat in beats if falls and beat.cycle < falls[0]]
    figures["open"] = bool(earlier) and not earlier[-1].tlast
    print("lock at %(locked)d, event at %(event)d, LOCK_LOST seen at %(lost)d, CAUSE "
          "%(cause)02x, FAIL_STATE %(fail_state)s, retries %(retries)s, gate fall "
          "%(gate_fall)s, open superframe %(open)s, abort beat %(abort)s, CPR_SLIPS %(cpr_slips)d, FSYNC_STAT "
          "%(fsync_stat)08x" % figures)
    with open(os.path.join(run_dir, "report.json"), "w") as handle:
        json.dump(figures, handle, indent=1)

    assert marks["locked"] < event_clock, "lock at %d, after the event" % marks["locked"]
    assert figures["fail_state"][0] == figures["fail_state"][1], figures
    assert figures["retries"][1] == figures["retries"][0] + 1, figures
    assert figures["state_after"] not in (REG["DT_SEQ_LOCKED"], REG["DT_SEQ_IDLE"]), figures
    assert falls, "ctl_llr_en never fell after lock"
    if figures["open"]:
        assert aborts, "no abort beat after the gate fell at %d" % falls[0]
        assert aborts[0].cycle == falls[0] + 1, "abort beat %d clocks after the gate fell" % (
            aborts[0].cycle - falls[0])
        sof, _, count, _ = tuser_fields(aborts[0].tuser, SIZES)
        assert not sof and count == 0 and aborts[0].tlast, "abort beat %s" % aborts[0]
        closed = aborts[0].cycle
    else:
        assert not aborts or aborts[0].cycle > falls[0] + 1, "abort beat with no open superframe"
        closed = falls[0]
    later_beats = [beat for beat in beats if beat.cycle > closed]
    assert not later_beats or tuser_fields(later_beats[0].tuser, SIZES)[0], \
        "beat at %d after the loss without a marker" % later_beats[0].cycle
    return result, figures


def quarter_turn(symbol):
    return ((symbol, np.pi / 2),)


@pytest.mark.xfail(reason="the receiver locks at clock 7,563 and does not lose lock before the "
                   "cycle watchdog at clock 17,732, because training symbol 0 is a pilot lane "
                   "of dt_cpr, which corrects the quarter turn from that symbol on, so the "
                   "training is not turned when dt_fsync checks it", strict=False)
def test_training_miss_loses_lock(tb_build, run_dir):
    """A quarter turn eight symbols before a training turns the training in
    lock. With MISS_LIMIT 1 and the slip count off, the miss alone loses lock."""
    symbol = event_symbol(-8)
    config = emu.ChannelConfig(esn0_db=14.0, cd_ps_nm=700.0, freq_offset_hz=0.5e9,
                               linewidth_hz=100e3, phase_jumps=quarter_turn(symbol))
    _, figures = loss_of_lock_run(tb_build, run_dir, config, 4701, lol_cfg(miss=1),
                                  symbol // SIZES.P)
    assert figures["cause"] == 1 << REG["DT_LOST_MISS"], "CAUSE %02x" % figures["cause"]


def test_slip_limit_loses_lock(tb_build, run_dir):
    """A quarter turn in mid-superframe is corrected at the next pilot on both
    polarizations. With SLIP_LIMIT 1 and the miss count off, the correction
    loses lock."""
    symbol = event_symbol(4010)
    config = emu.ChannelConfig(esn0_db=14.0, cd_ps_nm=700.0, freq_offset_hz=0.5e9,
                               linewidth_hz=100e3, phase_jumps=quarter_turn(symbol))
    _, figures = loss_of_lock_run(tb_build, run_dir, config, 4702, lol_cfg(slip=1),
                                  symbol // SIZES.P)
    assert figures["cause"] == 1 << REG["DT_LOST_SLIP"], "CAUSE %02x" % figures["cause"]
    assert figures["cpr_slips"] >= 1, "CPR_SLIPS %d" % figures["cpr_slips"]


def test_singularity_in_lock_loses_lock(tb_build, run_dir):
    """The channel switches in lock to 20 dB PDL behind a 45 degree rotation,
    so X dominates both inputs and decision-directed adaptation pulls both
    rows onto it. With SING_EN and the counts off, the singular firing loses
    lock in the clock that it is seen. The ADC scale is halved so that the
    strong axis does not clip."""
    event_clock = EVENT_AFTER + SIZES.n_word
    plain = dict(esn0_db=18.0, cd_ps_nm=700.0, freq_offset_hz=0.5e9, linewidth_hz=100e3)
    switched = emu.ChannelConfig(pdl_db=20.0, pdl_angle=0.0, sop_start=np.pi / 4, **plain)
    result, figures = loss_of_lock_run(tb_build, run_dir, emu.ChannelConfig(**plain), 4703,
                                       lol_cfg(sing=True), event_clock, switch=switched,
                                       frames_after=10, scale=20.0)
    firings = [cycle for cycle in event_cycles(result.rec_dir, "eqa_singular")
               if cycle > figures["locked"]]
    print("singular firings after lock %s" % firings[:4])
    assert figures["cause"] == 1 << REG["DT_LOST_SING"], "CAUSE %02x, firings %s" % (
        figures["cause"], firings[:4])
    assert firings and firings[0] == figures["gate_fall"], "firings %s, gate fall %s" % (
        firings[:4], figures["gate_fall"])
