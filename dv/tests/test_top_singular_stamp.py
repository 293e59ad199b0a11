# ============================================================================
# test_top_singular_stamp.py : stamps after a singular reload in FRAME_LOCK
# ============================================================================

import numpy as np
import pytest

import emu
import tbrun
from tbcheck import (Sizes, ctrl, events, log, measure_ber, read_axis, save_report, state_dwell,
                     superframes, trace, write)
import test_top_acq as acq
import test_top_carrier as carrier
import test_top_timing as timing

SIZES = Sizes(16)
TIMESTAMP_LIMIT = 2.0                     # 1/64 symbol

# The channel of the product-size case: no noise, CD 0 set, a static Jones
# rotation, the Y polarization turned further, and I and Q exchanged on both
# polarizations, which the carrier phase's extra quarter turn takes back
CHANNEL = emu.ChannelConfig(sop_start=2.14, sop_phase=-2.86, carrier_phase=0.108 + np.pi / 2,
                            y_phase=2.262)
ADC = {"latency": 16, "iq_swap_x": 1, "iq_swap_y": 1}
START_SYMBOL = 47
START_SAMPLE = 0.448
DWELLS = [carrier.cma_dwell(2048), write("TIMEOUT11", 256)]
FRAMES = 6

# The reload hold lasts two superframes and the engine then needs a
# training, so at most three superframes of the lock go without a stamp
UNSTAMPED = 3

# Seeds whose FRAME_LOCK sees a singular reinitialization at P = 16
SEEDS = {}


def singular_run(tb_build, run_dir, seed):
    binary, info, adc_config, n_clocks, settings = timing.start_run(
        tb_build, run_dir, CHANNEL, seed, 0, start_symbol=START_SYMBOL, phase=START_SAMPLE,
        adc=ADC, frames_after=FRAMES, sizes=SIZES)
    script = DWELLS + [
        write("CD_SET", 0), write("CTRL", ctrl(cd_fixed=True, tr_loop=True)),
        trace("STATUS", acq.STATE_MASK, acq.STATE_LOCKED, timing.LOCK_LIMIT), "mark locked",
        "wait_sof %d %d" % (FRAMES + 1, (FRAMES + 2) * SIZES.n_word)]
    script += [log(name) for name in timing.LOGGED] + ["end"]
    result = tbrun.run(binary, run_dir, script, adc_config, seed=seed, max_cycles=n_clocks)
    run = timing.finish_run(result, info, run_dir, settings, CHANNEL, SIZES)

    # Every delivered superframe counts, also one that came before the lock mark
    run.frames = [frame for frame in superframes(read_axis(run.rec_dir), SIZES) if frame.complete]
    run.measured = measure_ber(run.frames, info, SIZES, False)
    states = [list(entry) for entry in state_dwell(result, 0)]
    firings = [cycle for cycle, _ in events(run.rec_dir, "eqa_singular")]
    windows = [(cycle, cycle + clocks) for state, cycle, clocks in states if state == "FRAME_LOCK"]
    errors, _ = timing.timestamp_figures(run)
    report = {"seed": seed, "states": states, "firings": firings,
              "firings_in_frame_lock": [cycle for cycle in firings
                                        if any(start <= cycle < end for start, end in windows)],
              "stamped": [int(frame.stamped) for frame in run.frames],
              "sof_cycles": [frame.sof_cycle for frame in run.frames],
              "errors": errors, "bit_errors": run.measured.errors}
    save_report(run_dir, report)
    print("seed %d: states %s" % (seed, ["%s %d" % (name, cycle) for name, cycle, _ in states]))
    print("firings %s, in FRAME_LOCK %s" % (firings, report["firings_in_frame_lock"]))
    print("SOF at %s, TS_VALID %s, errors %s/64 symbol, bit errors %d" % (
        report["sof_cycles"], report["stamped"], ["%.2f" % error for error in errors],
        run.measured.errors))
    return run, report


@pytest.mark.parametrize("name", list(SEEDS))
def test_stamps_after_singular_frame_lock_p16(tb_build, run_dir, name):
    """A lock whose FRAME_LOCK sees a singular reinitialization delivers no
    stamp of the replaced taps: every stamped marker lies within 2/64 symbol
    of the true arrival, and the stamps resume after the reload hold."""
    run, report = singular_run(tb_build, run_dir, SEEDS[name])
    run.require(frames=FRAMES)
    assert report["firings_in_frame_lock"], \
        "no singular reinitialization in FRAME_LOCK: firings %s" % report["firings"]
    assert len(report["errors"]) >= FRAMES - UNSTAMPED, \
        "%d stamps over %d superframes" % (len(report["errors"]), len(run.frames))
    worst = max(abs(error) for error in report["errors"])
    assert worst <= TIMESTAMP_LIMIT, "timestamp errors %s/64 symbol" % (
        ["%.2f" % error for error in report["errors"]])
