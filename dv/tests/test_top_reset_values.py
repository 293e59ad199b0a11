# ============================================================================
# test_top_reset_values.py : reset values after each reset at P = 4
# ============================================================================
import math
import os

import numpy as np

import emu
import tbrun
from tbcheck import (REG, Sizes, acquisition_script, ctrl, make_stimulus, read, read_axis,
                     read_synth, log, watch, write)
from test_top_apb import REGISTERS, TIMEOUT_RESETS, timeout_address

SIZES = Sizes(4, 256, 16, 8)

LOCK_LIMIT    = 24000
EQ_MU         = 5
SYNTH_LATENCY = 4
CD_PS_NM      = 200
SYNTH_BASE    = 0x000321
SEED          = 117

DP_RESET_BIT = 1 << REG["DT_STAT_DP_RESET"]
LOS_BIT      = 1 << REG["DT_STAT_LOS"]

# STATUS fields that a datapath reset keeps (interface section 3)
KEPT_FIELDS = ((1 << REG["DT_STAT_ACQ_FAIL"])
               | (0xF << REG["DT_STAT_FAIL_LSB"]) | (0x7F << REG["DT_STAT_CAUSE_LSB"]))

# Registers that reflect the datapath, with their reset values (interface
# sections 4.1 and 4.9)
DATAPATH_STATUS = ["FE_POWER", "FSYNC_STAT", "TR_PHASE", "FOE_FREQ", "TS_LO", "TS_HI",
                   "NOISE_VAR", "PILOT_ERR_X", "PILOT_ERR_Y", "EQ_STATUS", "SNR",
                   "CD_CHANNEL", "FREQ_OFFSET", "DGD"]

# Clocks allowed for the gate to close and the abort beat to leave before the
# datapath reset is asserted, and for either synchronizer to release it
ABORT_WINDOW = 20
SYNC_CLOCKS  = 3


def every_register():
    """Every register against its reset value. STATUS and the datapath status
    registers come first, before the first power window ends. DP_RESET is left
    out of the STATUS read because the datapath synchronizer may still hold
    the datapath in reset in the first clocks after a hard reset."""
    lines = [read("STATUS", LOS_BIT, ~DP_RESET_BIT & 0xFFFFFFFF)]
    lines += [read(name, 0) for name in DATAPATH_STATUS]
    lines += [read(name, reset) for name, _, reset, _ in REGISTERS
              if name != "STATUS" and name not in DATAPATH_STATUS
              and not name.startswith("TIMEOUT")]
    lines += [read(timeout_address(index), reset) for index, reset in enumerate(TIMEOUT_RESETS)]
    return lines


def datapath_in_reset():
    """Status registers while CTRL.DP_RESET holds the datapath in reset"""
    lines = [read("STATUS", DP_RESET_BIT | LOS_BIT, ~KEPT_FIELDS & 0xFFFFFFFF)]
    lines += [read(name, 0) for name in DATAPATH_STATUS]
    return lines


def test_reset_values_after_each_reset_p4(tb_build, run_dir):
    binary = tb_build(*SIZES.args())
    config = emu.ChannelConfig(esn0_db=12.0, cd_ps_nm=CD_PS_NM, freq_offset_hz=0.3e9,
                               linewidth_hz=100e3)
    n_clocks = 2 * LOCK_LIMIT + 20 * SIZES.n_word
    _, adc_config = make_stimulus(run_dir, SIZES, config, n_clocks, seed=SEED, phase=21.5,
                                  latency=SYNTH_LATENCY)
    running = ctrl(cd_fixed=True)

    # ---- First reset, then lock -----------------------------------------------
    script = ["mark first_access"] + every_register()
    script += [write("SYNTH_BASE", SYNTH_BASE)]
    script += acquisition_script(CD_PS_NM, synth_latency=SYNTH_LATENCY, lock_limit=LOCK_LIMIT,
                                 eq_mu=EQ_MU)
    script += ["wait_sof 2 %d" % (3 * SIZES.n_word)]

    # ---- Datapath reset in lock ------------------------------------------------
    script += [write("CTRL", running | (1 << REG["DT_CTRL_DP_RESET"])), "mark dp_reset_set",
               "wait %d" % ABORT_WINDOW, "mark dp_reset_held"]
    script += datapath_in_reset()
    script += [write("CTRL", running), "mark dp_reset_cleared",
               read("STATUS", LOS_BIT, LOS_BIT), read("FSYNC_STAT", 0),
               read("TS_LO", 0), read("TS_HI", 0), read("FOE_FREQ", 0), read("NOISE_VAR", 0)]
    script += ["wait %d" % (4 * SIZES.n_word)]

    # ---- Hard reset in mid-traffic ------------------------------------------------
    script += ["mark before_hard_reset", "hard_reset 3"] + every_register()
    script += ["wait 20", "end"]

    result = tbrun.run(binary, run_dir, script, adc_config, seed=SEED, random_reset=True,
                       max_cycles=n_clocks)
    assert result.passed(), result.summary()
    marks = {fields[0]: cycle for cycle, fields in result.entries("mark")}
    release = result.entries("hard_reset_release")[0][0]

    # The first access after each reset completes within the synchronizer
    accesses = result.entries("apb")
    for start in (marks["first_access"], marks["dp_reset_cleared"], release):
        first = [(cycle, fields) for cycle, fields in accesses if cycle >= start][0]
        assert first[0] <= start + SYNC_CLOCKS, "first access after %d at %s" % (start, first)

    # synth_freq is 0 during either reset and SYNTH_BASE otherwise, with the
    # timing loop open (interface sections 2.3 and 3). The word is registered,
    # so it follows the synchronizer's release one clock later.
    synth = read_synth(result.rec_dir)
    held = synth[marks["dp_reset_held"]:marks["dp_reset_cleared"]]
    assert not held.any(), "synth_freq %s in the datapath reset" % sorted(set(held.tolist()))
    after_dp = synth[marks["dp_reset_cleared"] + SYNC_CLOCKS + 1:marks["before_hard_reset"]]
    assert (after_dp == SYNTH_BASE).all(), \
        "synth_freq %s after the datapath reset" % sorted(set(after_dp.tolist()))
    assert not synth[marks["before_hard_reset"] + 1:release].any()

    # No beat leaves while either reset holds the datapath
    beats = read_axis(result.rec_dir)
    in_reset = [beat.cycle for beat in beats
                if marks["dp_reset_held"] <= beat.cycle <= marks["dp_reset_cleared"]
                or marks["before_hard_reset"] < beat.cycle <= release]
    assert not in_reset, "beats at %s while the datapath is in reset" % in_reset[:8]


# ============================================================================
# First access and first ADC word after a hard reset
# ============================================================================

STATUS_RESET  = 0x00000010
RESET_CLOCKS  = 4
POWER_WINDOW  = 16
POWER_WATCH   = 64
WINDOW_SEARCH = range(-6, 10)


def adc_word_power(rec_dir):
    """Sum of squares of every lane sample of each recorded ADC word, by cycle."""
    power = {}
    with open(os.path.join(rec_dir, "adc.rec")) as handle:
        for line in handle:
            cycle, data = line.split()
            samples = np.frombuffer(bytes.fromhex(data), dtype=np.int8).astype(np.int64)
            power[int(cycle)] = int(np.sum(samples * samples))
    return power


def window_power(power, first, sizes):
    """FE_POWER of a window of 16 words starting at the given cycle, from the
    power detector of the dt_fe section of the Design Specification."""
    words = [power.get(cycle) for cycle in range(first, first + POWER_WINDOW)]
    if None in words:
        return None
    shift = int(math.log2(2 * sizes.P)) + 4
    return min(65535, sum(words) >> shift)


def test_first_word_after_hard_reset_p4(tb_build, run_dir):
    binary = tb_build(*SIZES.args())
    config = emu.ChannelConfig(esn0_db=12.0, cd_ps_nm=CD_PS_NM)
    n_clocks = 600
    _, adc_config = make_stimulus(run_dir, SIZES, config, n_clocks, seed=SEED + 10, phase=3.0,
                                  latency=SYNTH_LATENCY)

    # The read is issued in the clock of the release, so that pready holds it
    # and it completes in the first clock in which pready is high.
    script = ["wait 200", "hard_reset %d" % RESET_CLOCKS, log("STATUS"),
              watch("FE_POWER", POWER_WATCH), "end"]
    result = tbrun.run(binary, run_dir, script, adc_config, seed=SEED + 10,
                       max_cycles=n_clocks)
    assert result.passed(), result.summary()

    # ---- First clock with pready high -----------------------------------------
    release = result.entries("hard_reset_release")[0][0]
    first_read = [fields for cycle, fields in result.entries("apb") if cycle >= release][0]
    opened = [cycle for cycle, _ in result.entries("apb") if cycle >= release][0]
    waits = int(first_read[-1])
    status = result.logged("STATUS")[0][1]
    print("rst_n released at %d, STATUS read %08x completed at %d after %d wait states" % (
        release, status, opened, waits))
    assert waits >= 1, "the first read was not held by pready (%s)" % first_read

    # ---- First power window ------------------------------------------------------
    traced = [(cycle, int(fields[1], 16)) for cycle, fields in result.entries("trace")]
    values = [value for _, value in traced if value]
    assert values, "FE_POWER stayed 0 for %d clocks after the release" % POWER_WATCH
    power = adc_word_power(result.rec_dir)
    starts = [offset for offset in WINDOW_SEARCH
              if window_power(power, opened + offset, SIZES) == values[0]]
    expected = window_power(power, opened, SIZES)
    print("first FE_POWER %d, expected %d for the window from clock %d, matched by the "
          "windows from %s" % (values[0], expected, opened,
                                ["%+d" % offset for offset in starts]))

    failures = []
    if status != STATUS_RESET:
        failures.append("STATUS %08x in the first clock with pready high (%d), expected "
                        "%08x" % (status, opened, STATUS_RESET))
    if starts != [0]:
        failures.append("first FE_POWER %d is that of the window from clock %s, expected %d "
                        "from clock %d" % (values[0], [opened + offset for offset in starts],
                                           expected, opened))
    assert not failures, "\n".join(failures)
