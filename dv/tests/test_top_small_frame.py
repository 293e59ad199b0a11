# ============================================================================
# test_top_small_frame.py : training misses and frame lock at P = 4
# ============================================================================
import os

import numpy as np
import pytest

import emu
import tbrun
from dtmodel.check import check_stages
from tbcheck import (REG, Sizes, acquisition_script, ctrl, events, format_mismatches, log,
                     make_stimulus, model_mismatches, output_alignment, poll, read_truth,
                     save_report, state_dwell, switch_stimulus, trace, watch, write)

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


# ============================================================================
# Row moves on an aligned pair at TRAIN_LEN = 16
# ============================================================================

# No noise, CD 0 set, no offset, X and Y exchanged and I and Q exchanged on
# both polarizations at the ADC, a static general Jones rotation
# [[c, -s e^(jb)], [s e^(-jb), c]] with a = 0.79 and b = 1.73 rad, a carrier
# phase of 0.174 rad, Y turned by a further 5.969 rad, and the first ADC
# sample at transmit time 8.754 symbols. The exchange of I and Q conjugates
# the field and turns it by a quarter turn, which a further quarter turn of
# the carrier takes back.
SWAPPED_CHANNEL = emu.ChannelConfig(sop_start=0.79, sop_phase=-1.73,
                                    carrier_phase=0.174 + np.pi / 2, y_phase=5.969)
SWAPPED_ADC     = {"latency": 16, "xy_swap": 1, "iq_swap_x": 1, "iq_swap_y": 1}
SWAPPED_SAMPLE  = 0.754 * 8
# Four seeds, among them those on which the search lag check moved an
# aligned pair in every case
SWAPPED_SEEDS   = (132, 133, 136, 138)
SWAPPED_DWELLS  = ["write %03x %08x f 0" % (REG["DT_REG_TIMEOUT0"] + 4 * 4, 1500),
                   write("TIMEOUT11", 256)]

# Relock limit of the restarted acquisitions
RELOCK_LIMIT  = 30000

# FLUSH short enough that the second CD_LOAD starts while the fill of the
# first is still writing, which takes 2P + 22 clocks (dt_cdg section 4.3.5)
REPLACE_FLUSH = 2
FILL_CLOCKS   = 2 * SIZES.P + 22

# DP_RESET cleared three clocks after it was set, inside the handshake's
# four clocks, so the datapath reset is never asserted
CANCEL_AFTER  = 3
CANCEL_CLOCK  = 600

# A pair is taken as aligned when each output correlates with its own sent
# polarization at the same transmit index and at least 0.6 of the peak of a
# clean output, over up to two superframes before the move. The words of
# the first 24 clocks after an earlier move are left out.
ALIGNED_PEAK    = 0.6
MOVE_WINDOW     = 2 * SIZES.frame_len
MOVE_SETTLE     = 24
STATE_MASK_FULL = (1 << REG["DT_STAT_STATE_W"]) - 1


def row_moves(rec_dir, info):
    """Every fsync_move with the alignment of the mimo outputs between the
    move before it, once that has reached dt_mimo, and the move itself."""
    moves = []
    since = 0
    for cycle, fields in events(rec_dir, "fsync_move"):
        alignment = output_alignment(rec_dir, info, SIZES, since, symbols=MOVE_WINDOW,
                                     last_cycle=cycle)
        since = cycle + MOVE_SETTLE
        outputs = alignment["outputs"]
        aligned = (outputs[0]["pol"] != outputs[1]["pol"] and alignment["lag"] == 0
                   and min(item["peak"] for item in outputs) >= ALIGNED_PEAK)
        moves.append({"cycle": cycle, "row": int(fields[0], 16), "dir": int(fields[1], 16),
                      "aligned": aligned, "lag": alignment["lag"],
                      "outputs": outputs})
    return moves


def row_move_run(tb_build, run_dir, seed, script, limit):
    """Run the swapped input with the script, then trace STATUS for up to
    limit clocks until LOCKED, and form the states, the row moves and the
    model replay."""
    binary = tb_build(*SIZES.args())
    n_clocks = limit + 4000
    info, adc_config = make_stimulus(run_dir, SIZES, SWAPPED_CHANNEL, n_clocks, seed=seed,
                                     phase=SWAPPED_SAMPLE, start_symbol=0, **SWAPPED_ADC)
    script = list(script) + [
        "mark started", trace("STATUS", STATE_MASK_FULL, REG["DT_SEQ_LOCKED"], limit),
        "wait_sof 2 %d" % (3 * SIZES.n_word), log("STATUS"), log("RETRY_COUNT"),
        log("FSYNC_STAT"), "end"]
    result = tbrun.run(binary, run_dir, script, adc_config, seed=seed, max_cycles=n_clocks)
    moves = row_moves(result.rec_dir, info)
    states = [list(entry) for entry in state_dwell(result, 0)]
    marks = {fields[0]: cycle for cycle, fields in result.entries("mark")}
    locked = [cycle for name, cycle, _ in states if name == "LOCKED"]
    report = {"seed": seed, "passed": result.passed(), "summary": result.summary(),
              "states": states, "marks": marks, "moves": moves, "limit": limit,
              "lock_clocks": locked[0] - marks["started"] if locked else None,
              "singular": [cycle for cycle, _ in events(result.rec_dir, "eqa_singular")],
              "cd_loads": [cycle for cycle, _ in events(result.rec_dir, "ctl_cd_load")]}
    save_report(run_dir, report)
    print("states %s" % ["%s %d" % (name, cycle) for name, cycle, _ in states])
    print("row moves %s" % ["%(cycle)d row %(row)d dir %(dir)d lag %(lag)+d aligned "
                            "%(aligned)s" % move for move in moves])
    print("marks %s, LOCKED %s clocks after the start, singular firings %s, CD loads %s" % (
        marks, report["lock_clocks"], report["singular"], report["cd_loads"]))
    return result, report


def require_lock_without_aligned_moves(run_dir, result, report):
    """Lock within the limit, no row move on an aligned pair, then every stage
    but the scan against the model. The replay of a run that has already
    failed is left out, because it takes longer than the run."""
    aligned = [move["cycle"] for move in report["moves"] if move["aligned"]]
    failures = []
    if report["lock_clocks"] is None or report["lock_clocks"] > report["limit"]:
        failures.append("no lock within %d clocks, states %s" % (report["limit"],
                                                                report["states"][-6:]))
    elif not result.passed():
        failures.append(result.summary())
    if aligned:
        failures.append("row moves on an aligned pair at %s" % aligned)
    report["model"] = "not replayed" if failures else format_mismatches(
        model_mismatches(result.rec_dir, SIZES, skip=("cde",)))
    save_report(run_dir, report)
    assert not failures, "\n".join(failures)
    assert not report["model"], "model mismatches:\n" + report["model"]


@pytest.mark.parametrize("seed", SWAPPED_SEEDS)
def test_no_row_move_on_aligned_pair_p4(tb_build, run_dir, seed):
    """The swapped, rotated noise-free input with the loop open and a CMA
    dwell of 1,500 clocks. The receiver must lock within 24,000 clocks and
    make no row move while the outputs carry their own polarizations on time."""
    script = SWAPPED_DWELLS + [write("CD_SET", 0), write("CTRL", ctrl(cd_fixed=True))]
    result, report = row_move_run(tb_build, run_dir, seed, script, LOCK_LIMIT)
    require_lock_without_aligned_moves(run_dir, result, report)


@pytest.mark.parametrize("seed", SWAPPED_SEEDS)
def test_no_row_move_after_replaced_fill_p4(tb_build, run_dir, seed):
    """RUN dropped and raised again in CD_LOAD, so the second attempt's load
    replaces the fill of the first. The receiver must lock within 30,000
    clocks of the restart and make no row move on an aligned pair."""
    running = ctrl(cd_fixed=True)
    script = SWAPPED_DWELLS + [write("TIMEOUT0", REPLACE_FLUSH), write("CD_SET", 0),
                               write("CTRL", running),
                               poll("STATUS", STATE_MASK_FULL, REG["DT_SEQ_CD_LOAD"], 400),
                               write("CTRL", 0), write("CTRL", running)]
    result, report = row_move_run(tb_build, run_dir, seed, script, RELOCK_LIMIT)
    loads = report["cd_loads"]
    assert len(loads) >= 2 and loads[1] - loads[0] < FILL_CLOCKS, \
        "CD loads at %s do not replace a fill of %d clocks" % (loads, FILL_CLOCKS)
    require_lock_without_aligned_moves(run_dir, result, report)


@pytest.mark.parametrize("seed", SWAPPED_SEEDS)
def test_no_row_move_after_cancelled_reset_p4(tb_build, run_dir, seed):
    """CTRL.DP_RESET set in acquisition and cleared three clocks later, which
    cancels the reset and restarts the sequencer from IDLE. The receiver must
    lock within 30,000 clocks of the clear and make no row move on an
    aligned pair."""
    running = ctrl(cd_fixed=True)
    script = SWAPPED_DWELLS + [write("CD_SET", 0), write("CTRL", running),
                               "wait %d" % CANCEL_CLOCK,
                               write("CTRL", running | (1 << REG["DT_CTRL_DP_RESET"])),
                               "wait %d" % (CANCEL_AFTER - 2), write("CTRL", running)]
    result, report = row_move_run(tb_build, run_dir, seed, script, RELOCK_LIMIT)
    writes = [cycle for cycle, fields in result.entries("apb")
              if fields[0] == "w" and int(fields[1], 16) == REG["DT_REG_CTRL"]]
    print("CTRL writes at %s" % writes)
    assert len(writes) >= 3 and writes[-1] - writes[-2] == CANCEL_AFTER, \
        "DP_RESET cleared %s clocks after it was set" % (
            writes[-1] - writes[-2] if len(writes) >= 2 else None)
    require_lock_without_aligned_moves(run_dir, result, report)
