# ============================================================================
# test_top_small_frame.py : training misses and frame lock at P = 4
# ============================================================================
import os

import numpy as np

import emu
import tbrun
from dtmodel.check import check_stages
from tbcheck import (REG, Sizes, acquisition_script, format_mismatches, log, make_stimulus,
                     read_truth, switch_stimulus, watch, write)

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


# ============================================================================
# Training misses counted once per training
# ============================================================================

# Superframe numbers of the garbled trainings: one alone, then two in a row.
# With start symbol 0 superframe n arrives at about clock 64 n, well after
# the lock at this size.
MISS_LOCK_LIMIT = 9000
SINGLE_MISS     = 160
DOUBLE_MISS     = (166, 167)
WATCH_START     = 10000
WATCH_CLOCKS    = 1300
MISS_RUN        = WATCH_START + WATCH_CLOCKS + 200
MISS_SEED       = 125
MISS_SHIFT      = 8
LOCK_BIT        = 1 << 1
STATE_MASK      = (1 << REG["DT_STAT_STATE_W"]) - 1

# MISS_LIMIT 0 and SLIP_LIMIT 0 turn both counts off, so lock ends only
# by another cause
LOL_COUNTS_OFF = 16 << REG["DT_LOL_WIN_LSB"]

# A garbled training must fail the quadrant check of the dt_fsync section of
# the Design Specification whatever the search check gives. With QPSK points
# the sum often lies exactly between two quarter turns, so the sum must point
# at least 15 degrees inside a nonzero quarter turn on one polarization.
QUADRANT_MARGIN = 15.0


def quadrant_verdicts(run_dir, frames):
    """Angle of the training sum of each polarization of each given superframe
    from the sent symbols, and whether it clearly fails the quadrant check."""
    sent = np.load(os.path.join(run_dir, "field", "meta.npz"))["symbols"]
    layout = emu.FrameLayout(*SIZES.args()[1:])
    known = layout.known_symbols(False)[:, :SIZES.train_len]
    verdicts = {}
    for frame in frames:
        start = frame * SIZES.frame_len
        angles = [float(np.degrees(np.angle(np.sum(sent[pol, start:start + SIZES.train_len]
                                                   * np.conj(known[pol])))))
                  for pol in range(2)]
        clear = [abs(angle) >= 45.0 + QUADRANT_MARGIN
                 and abs((angle - 45.0) % 90.0 - 45.0) <= 45.0 - QUADRANT_MARGIN
                 for angle in angles]
        verdicts[frame] = (angles, any(clear))
    return verdicts


def test_garbled_training_counts_one_miss_p4(tb_build, run_dir):
    binary = tb_build(*SIZES.args())
    config = emu.ChannelConfig(esn0_db=None, cd_ps_nm=200.0,
                               garbled_trainings=(SINGLE_MISS,) + DOUBLE_MISS)
    info, adc_config = make_stimulus(run_dir, SIZES, config, MISS_RUN + 200, seed=MISS_SEED,
                                     phase=9.5, start_symbol=0, latency=SYNTH_LATENCY)
    script = acquisition_script(config.cd_ps_nm, synth_latency=SYNTH_LATENCY,
                                lock_limit=MISS_LOCK_LIMIT, eq_mu=EQ_MU,
                                setup=[write("LOL_CFG", LOL_COUNTS_OFF)])
    script += ["wait_until %d" % WATCH_START, watch("FSYNC_STAT", WATCH_CLOCKS),
               log("STATUS"), log("IRQ_STATUS"), log("RETRY_COUNT"), "end"]
    result = tbrun.run(binary, run_dir, script, adc_config, seed=MISS_SEED,
                       max_cycles=MISS_RUN + 200)
    assert result.passed(), result.summary()

    # ---- FSYNC_STAT between the garbled trainings -------------------------------
    locked = [cycle for cycle, fields in result.entries("mark") if fields[0] == "locked"][0]
    truth = read_truth(run_dir)
    arrival = {frame: int(truth[frame] // (2 * SIZES.P)) for frame in truth}
    traced = [(cycle, int(fields[1], 16)) for cycle, fields in result.entries("trace")]

    def stat_at(cycle):
        earlier = [value for when, value in traced if when <= cycle]
        return earlier[-1] if earlier else None

    bounds = {"before": arrival[SINGLE_MISS], "single": arrival[DOUBLE_MISS[0]],
              "double": traced[-1][0]}
    misses = {name: (stat_at(cycle) >> MISS_SHIFT) & 0xFF for name, cycle in bounds.items()
              if stat_at(cycle) is not None}
    lock_drops = [(cycle, value) for cycle, value in traced if not value & LOCK_BIT]
    status = result.logged("STATUS")[0][1]
    irq = result.logged("IRQ_STATUS")[0][1]
    print("lock at %d, garbled trainings at clocks %s, FSYNC_STAT.MISS %s, changes %s, "
          "STATUS %08x, IRQ_STATUS %08x" % (
              locked, [arrival[frame] for frame in (SINGLE_MISS,) + DOUBLE_MISS], misses,
              ["%d:%08x" % change for change in traced], status, irq))
    verdicts = quadrant_verdicts(run_dir, (SINGLE_MISS,) + DOUBLE_MISS)
    print("training sums in degrees %s" % {frame: ["%.1f" % angle for angle in angles]
                                          for frame, (angles, _) in verdicts.items()})
    assert all(clear for _, clear in verdicts.values()), \
        "a garbled training does not clearly fail the quadrant check: %s" % verdicts
    assert traced[0][0] <= arrival[SINGLE_MISS], \
        "lock at %d, not before the first garbled training at %d" % (locked,
                                                                      arrival[SINGLE_MISS])

    # ---- One miss per garbled training, lock held ---------------------------------
    failures = []
    expected = {"before": 0, "single": 1, "double": 3}
    for name in ("before", "single", "double"):
        if misses.get(name) != expected[name]:
            failures.append("FSYNC_STAT.MISS %s at clock %d, expected %d" % (
                misses.get(name), bounds[name], expected[name]))
    if lock_drops:
        failures.append("FSYNC_STAT.LOCK clear at %s" % lock_drops[:4])
    if status & STATE_MASK != REG["DT_SEQ_LOCKED"] or irq & LOST_BIT:
        failures.append("lock not held: STATUS %08x, IRQ_STATUS %08x" % (status, irq))
    assert not failures, "\n".join(failures)
