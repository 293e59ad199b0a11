# ============================================================================
# test_top_small_frame.py : frame lock dropped by training misses at P = 4
# ============================================================================
import emu
import tbrun
from dtmodel.check import check_stages
from tbcheck import (REG, Sizes, acquisition_script, format_mismatches, log, make_stimulus,
                     switch_stimulus, write)

SIZES = Sizes(4, 256, 16, 8)

LOCK_LIMIT    = 24000
EQ_MU         = 5
SYNTH_LATENCY = 4
LOST_BIT      = 1 << REG["DT_IRQ_LOCK_LOST"]
START_SYMBOL  = 0
SHIFT         = 100
SWITCH_CLOCK  = 7000

# Loss-of-lock counts off, so that the frame state alone ends the lock
LOL_OFF = 16 << REG["DT_LOL_WIN_LSB"]


def test_training_misses_drop_frame_p4(tb_build, run_dir):
    binary = tb_build(*SIZES.args())
    config = emu.ChannelConfig(esn0_db=14.0, cd_ps_nm=200.0, freq_offset_hz=0.3e9,
                               linewidth_hz=100e3)
    n_clocks = SWITCH_CLOCK + 8 * SIZES.n_word
    _, adc_config = make_stimulus(run_dir, SIZES, config, n_clocks, seed=120, phase=9.5,
                                  start_symbol=START_SYMBOL, latency=SYNTH_LATENCY)

    # The same symbols sent SHIFT symbols later, taken from a fixed clock on,
    # so that every later training arrives away from where it was found
    switch_stimulus(run_dir, SIZES, config, n_clocks, seed=120,
                    start_symbol=START_SYMBOL + SHIFT, cycle=SWITCH_CLOCK)
    script = acquisition_script(config.cd_ps_nm, synth_latency=SYNTH_LATENCY,
                                lock_limit=SWITCH_CLOCK, eq_mu=EQ_MU,
                                setup=[write("LOL_CFG", LOL_OFF)])
    script += ["trace %03x %08x %08x %d" % (REG["DT_REG_IRQ_STATUS"], LOST_BIT, LOST_BIT,
                                            n_clocks),
               "mark lost", log("STATUS"), log("FSYNC_STAT"), "wait 64", "end"]
    result = tbrun.run(binary, run_dir, script, adc_config, seed=120, max_cycles=n_clocks)
    assert result.passed(), result.summary()
    marks = {fields[0]: cycle for cycle, fields in result.entries("mark")}
    status = result.logged("STATUS")[0][1]
    cause = status >> REG["DT_STAT_CAUSE_LSB"] & 0x7F
    print("lock at %d, LOCK_LOST at %d, CAUSE %02x, FSYNC_STAT %08x" % (
        marks["locked"], marks["lost"], cause, result.logged("FSYNC_STAT")[0][1]))
    assert cause == 1 << REG["DT_LOST_FRAME"], "CAUSE %02x, not FRAME alone" % cause

    # The third miss clears found with lock, so the tags of dt_fsync turn
    # invalid at the drop and stay so until the training is found again
    mismatches = check_stages(result.rec_dir, *SIZES.args(), stages=["fe", "cdc", "tr",
                                                                      "mimo", "fsync"])
    assert not mismatches, "model mismatches:\n" + format_mismatches(mismatches)
