# ============================================================================
# test_top_small_monitor.py : pilot noise monitor and snapshot at P = 4
# ============================================================================
import numpy as np

import emu
import tbrun
from dtmodel.dmap import Dmap
from dtmodel.pack import unpack_cpx
from dtmodel.params import Params
from dtmodel.record import read_stream
from tbcheck import (REG, Sizes, acquisition_script, cfg_changes, ctrl, log, make_stimulus, poll,
                     read_axis, tag_fields, write)

SIZES  = Sizes(4, 256, 16, 8)
PARAMS = Params(*SIZES.args())

LOCK_LIMIT    = 24000
EQ_MU         = 5
SYNTH_LATENCY = 4
PART_W        = 10
READS         = 6


def cpr_superframes(rec_dir):
    """Symbols of each superframe on the cpr record, with the clock of its
    word 0. A superframe is complete when every symbol arrived."""
    stream = read_stream(rec_dir, "cpr", PARAMS)
    x_re, x_im = unpack_cpx(stream.fields["cpr_x"], PART_W, SIZES.P)
    y_re, y_im = unpack_cpx(stream.fields["cpr_y"], PART_W, SIZES.P)
    frames = []
    current = None
    for row, text in enumerate(stream.fields["cpr_tag"]):
        valid, lane, index = tag_fields(int(text, 16), PARAMS)
        if not valid:
            current = None
            continue
        x = x_re[row] + 1j * x_im[row]
        y = y_re[row] + 1j * y_im[row]
        if index == 0:
            # Lanes below the start lane close the previous superframe
            if current is not None:
                numbers = np.arange(lane) - lane + SIZES.frame_len
                current["symbols"][0, numbers] = x[:lane]
                current["symbols"][1, numbers] = y[:lane]
                current["seen"].update(numbers.tolist())
            current = {"cycle": int(stream.cycles[row]), "lane": lane,
                       "symbols": np.zeros((2, SIZES.frame_len), dtype=complex), "seen": set()}
            frames.append(current)
        if current is None:
            continue
        numbers = SIZES.P * index + np.arange(SIZES.P) - current["lane"]
        keep = (numbers >= 0) & (numbers < SIZES.frame_len)
        current["symbols"][0, numbers[keep]] = x[keep]
        current["symbols"][1, numbers[keep]] = y[keep]
        current["seen"].update(numbers[keep].tolist())
    for frame in frames:
        frame["complete"] = len(frame["seen"]) == SIZES.frame_len
    return frames


def noise_estimate(symbols):
    """NOISE_VAR fields of one superframe from the model's pilot estimate"""
    model = Dmap(PARAMS)
    fields = []
    for pol in range(2):
        _, variance = model.estimate(*model.pilot_sums(symbols[pol], pol))
        fields.append(min(max(variance, 0), 65535))
    return fields


def test_noise_var_against_pilots_p4(tb_build, run_dir):
    binary = tb_build(*SIZES.args())
    config = emu.ChannelConfig(esn0_db=9.0, cd_ps_nm=200.0, freq_offset_hz=0.3e9,
                               linewidth_hz=100e3)
    n_clocks = LOCK_LIMIT + (2 * READS + 4) * SIZES.n_word
    make_stimulus(run_dir, SIZES, config, n_clocks, seed=118, phase=37.25,
                  latency=SYNTH_LATENCY)
    script = acquisition_script(config.cd_ps_nm, synth_latency=SYNTH_LATENCY,
                                lock_limit=LOCK_LIMIT, eq_mu=EQ_MU)
    for _ in range(READS):
        script += ["wait_sof 1 %d" % (2 * SIZES.n_word), "wait 20", log("NOISE_VAR")]
    script.append("end")
    result = tbrun.run(binary, run_dir, script, run_dir + "/adc.cfg", seed=118,
                       max_cycles=n_clocks)
    assert result.passed(), result.summary()

    # NOISE_VAR holds the estimate of the superframe two before the one whose
    # word 0 left dt_cpr last. The first two superframes after lock read 0.
    locked = result.entries("mark")[0][0]
    captured = cpr_superframes(result.rec_dir)
    starts = np.array([frame["cycle"] for frame in captured])
    markers = [beat.cycle for beat in read_axis(result.rec_dir)
               if beat.tuser & 1 and beat.cycle > locked]
    problems = []
    measured = 0
    for cycle, value, _, _ in result.logged("NOISE_VAR"):
        latest = int(np.searchsorted(starts, cycle, side="right")) - 1
        shown = [value & 0xFFFF, value >> 16]
        if len([marker for marker in markers if marker <= cycle]) <= 2:
            expected = [0, 0]
        elif latest >= 2 and captured[latest - 2]["complete"]:
            expected = noise_estimate(captured[latest - 2]["symbols"])
            measured += 1
        else:
            problems.append("no complete superframe two before the read at %d" % cycle)
            continue
        print("read at %d: NOISE_VAR %s, pilots give %s" % (cycle, shown, expected))
        if shown != expected:
            problems.append("NOISE_VAR %s at %d, pilots give %s" % (shown, cycle, expected))
    assert measured >= 2, "%d reads of a measured estimate" % measured
    assert not problems, "; ".join(problems)


# ============================================================================
# Snapshot across a datapath reset
# ============================================================================

SNAP_TAP_FE = REG["DT_SNAP_FE"]
SNAP_LANE   = 5
SNAP_DEPTH  = REG["DT_SNAP_DEPTH"]
SNAP_BASE   = REG["DT_REG_SNAP_BASE"]
SNAP_DONE   = 2
SNAP_CTRL_START = 1
DP_HOLD     = 40
SNAP_SEED   = 123


def fe_entries(rec_dir, lane):
    """Snapshot entry of every recorded fe word, with its clock."""
    stream = read_stream(rec_dir, "fe", PARAMS)
    x_re, x_im = unpack_cpx(stream.fields["fe_x"], PART_W, 2 * SIZES.P)
    y_re, y_im = unpack_cpx(stream.fields["fe_y"], PART_W, 2 * SIZES.P)
    element = lane % (2 * SIZES.P)
    entries = np.zeros(stream.cycles.size, dtype=np.int64)
    for index, part in enumerate((x_re, x_im, y_re, y_im)):
        entries |= ((np.asarray(part[:, element], dtype=np.int64) >> 2) & 0xFF) << (8 * index)
    return np.asarray(stream.cycles), entries


def test_snapshot_across_datapath_reset_p4(tb_build, run_dir):
    binary = tb_build(*SIZES.args())
    config = emu.ChannelConfig(esn0_db=12.0, cd_ps_nm=200.0)
    n_clocks = 6 * SNAP_DEPTH
    _, adc_config = make_stimulus(run_dir, SIZES, config, n_clocks, seed=SNAP_SEED, phase=3.0,
                                  latency=SYNTH_LATENCY)
    start = SNAP_CTRL_START | (SNAP_TAP_FE << 1) | (SNAP_LANE << 4)
    script = ["wait 100", write("SNAP_CTRL", start), "mark started", "wait 300",
              write("CTRL", ctrl(run=False, dp_reset=True)), "mark dp_reset_set",
              "wait %d" % DP_HOLD, write("CTRL", 0), "mark dp_reset_cleared",
              poll("SNAP_STATUS", SNAP_DONE, SNAP_DONE, 2 * SNAP_DEPTH), log("IRQ_STATUS")]
    script += ["log %03x entry%d" % (SNAP_BASE + 4 * index, index)
               for index in range(SNAP_DEPTH)]
    script.append("end")
    result = tbrun.run(binary, run_dir, script, adc_config, seed=SNAP_SEED,
                       max_cycles=n_clocks)
    assert result.passed(), result.summary()

    # ---- Capture window and datapath reset ----------------------------------------
    # The capture takes no word in a clock with ctl_dp_reset high, and the
    # reset is asserted 4 to 16 clocks after the write that sets CTRL.DP_RESET.
    writes = {}
    for cycle, fields in result.entries("apb"):
        if fields[0] == "w":
            writes.setdefault((int(fields[1], 16), int(fields[2], 16)), cycle)
    first = writes[(REG["DT_REG_SNAP_CTRL"], start)] + 1
    set_write = writes[(REG["DT_REG_CTRL"], ctrl(run=False, dp_reset=True))]
    changes = cfg_changes(result.rec_dir, "ctl_dp_reset")
    rises = [cycle for cycle, value in changes if value]
    falls = [cycle for cycle, value in changes if not value and rises and cycle > rises[0]]
    assert rises and falls, "ctl_dp_reset changes %s" % changes
    hold = (rises[0], falls[0] - 1)
    cycles, stream = fe_entries(result.rec_dir, SNAP_LANE)
    held = (cycles >= hold[0]) & (cycles <= hold[1])
    keep = (cycles >= first) & ~held
    expected, expected_cycles = stream[keep][:SNAP_DEPTH], cycles[keep][:SNAP_DEPTH]
    entries = {}
    for _, fields in result.entries("log"):
        if fields[0].startswith("entry"):
            entries[int(fields[0][5:])] = int(fields[1], 16)
    stored = np.array([entries[index] for index in range(SNAP_DEPTH)], dtype=np.int64)
    wrong = [(index, int(expected_cycles[index]), "%08x" % stored[index], "%08x" % expected[index])
             for index in range(min(stored.size, expected.size))
             if stored[index] != expected[index]]
    print("capture from %d, DP_RESET written at %d, ctl_dp_reset high from %d to %d, last fe "
          "word before it at %d, fe words in it %s, %d wrong entries, first (entry, clock, "
          "stored, expected) %s" % (first, set_write, hold[0], hold[1],
                                    cycles[cycles < hold[0]][-1], cycles[held].tolist(),
                                    len(wrong), wrong[:4]))

    assert set_write + 4 <= hold[0] <= set_write + 16, \
        "datapath reset asserted at %d after the write at %d" % (hold[0], set_write)
    assert cycles[cycles < hold[0]][-1] == hold[0] - 1, \
        "the fe stream was not valid in the clock before the reset, so the check cannot fail"
    assert expected.size == SNAP_DEPTH, "the fe record ends before the capture"
    assert not wrong, "%d entries differ from the fe words outside the reset, first " \
        "(entry, clock, stored, expected) %s" % (len(wrong), wrong[:4])
