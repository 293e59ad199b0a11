# ============================================================================
# test_top_reset_values.py : reset values after each reset at P = 4
# ============================================================================
import emu
import tbrun
from tbcheck import (REG, Sizes, acquisition_script, ctrl, make_stimulus, read, read_axis,
                     read_synth, write)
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
