# ============================================================================
# test_top_reset.py : hard and datapath resets in mid-traffic
# ============================================================================
import emu
import tbrun
from tbcheck import (REG, Sizes, acquisition_script, ctrl, read, read_axis, superframes,
                     tuser_fields, write, poll, FRAME_LOCK_BIT, make_stimulus)

SIZES = Sizes(16)
LOCK_LIMIT = 24000
CD_PS_NM = 1000
DP_RESET_BIT = 1 << REG["DT_STAT_DP_RESET"]

# Clocks from the DP_RESET write to the abort beat: the sequencer closes the
# gate in the next clock and waits at most 16 clocks for the abort.
ABORT_WINDOW = 20


def channel():
    return emu.ChannelConfig(esn0_db=14.0, cd_ps_nm=CD_PS_NM, freq_offset_hz=0.5e9)


def apb_entries(result):
    return [(cycle, fields) for cycle, fields in result.entries("apb")]


def start(tb_build, run_dir, seed, extra_clocks):
    binary = tb_build(*SIZES.args())
    n_clocks = 2 * LOCK_LIMIT + extra_clocks
    _, adc_config = make_stimulus(run_dir, SIZES, channel(), n_clocks, seed,
                                  phase=11.5, latency=4)
    return binary, adc_config, n_clocks


def test_hard_reset_mid_traffic(tb_build, run_dir):
    """rst_n alone in mid-superframe, then an access in the first cycle after it."""
    binary, adc_config, n_clocks = start(tb_build, run_dir, 201, 6 * SIZES.n_word)
    script = acquisition_script(CD_PS_NM, lock_limit=LOCK_LIMIT)
    script += ["wait_sof 1 %d" % (2 * SIZES.n_word), "wait 100", "mark before_reset",
               "hard_reset 3",
               read("CTRL", 0), read("ID", REG["DT_ID_VALUE"]), read("CD_SET", 0),
               read("STATUS", 0, FRAME_LOCK_BIT)]
    script += acquisition_script(CD_PS_NM, lock_limit=LOCK_LIMIT)
    script += ["wait_sof 3 %d" % (4 * SIZES.n_word), "end"]
    result = tbrun.run(binary, run_dir, script, adc_config, seed=201, max_cycles=n_clocks)
    assert result.passed(), result.summary()

    # First access after the release: setup in the release cycle, one wait
    # state while the synchronizer runs, completion in the clock after it.
    release = result.entries("hard_reset_release")[0][0]
    first = [(cycle, fields) for cycle, fields in apb_entries(result) if cycle >= release][0]
    assert first[1][0] == "r" and first[1][1] == "%04x" % REG["DT_REG_CTRL"]
    assert first[0] == release + 2 and first[1][5] == "1", first

    # The open superframe is abandoned without a beat while rst_n is low
    marked = result.entries("mark")
    reset_cycle = [cycle for cycle, fields in marked if fields[0] == "before_reset"][0]
    beats = read_axis(result.rec_dir)
    during = [beat for beat in beats if reset_cycle < beat.cycle <= release + 2]
    assert all(tuser_fields(beat.tuser, SIZES)[1] == 0 for beat in during)
    after = [frame for frame in superframes(beats, SIZES)
             if frame.sof_cycle > release and frame.complete]
    assert len(after) >= 2


def test_dp_reset_mid_traffic(tb_build, run_dir):
    """CTRL.DP_RESET alone in mid-superframe: abort beat, registers kept, relock."""
    binary, adc_config, n_clocks = start(tb_build, run_dir, 202, 6 * SIZES.n_word)
    running = ctrl(cd_fixed=True)
    script = acquisition_script(CD_PS_NM, lock_limit=LOCK_LIMIT)
    script += ["wait_sof 1 %d" % (2 * SIZES.n_word), "wait 100",
               write("CTRL", running | (1 << REG["DT_CTRL_DP_RESET"])), "mark reset_set",
               "wait 40",
               read("STATUS", DP_RESET_BIT, DP_RESET_BIT | FRAME_LOCK_BIT),
               read("CD_SET", CD_PS_NM),
               write("CTRL", running), "mark reset_cleared",
               read("CTRL", running),
               poll("STATUS", DP_RESET_BIT, 0, 100)]
    script += [poll("STATUS", FRAME_LOCK_BIT, FRAME_LOCK_BIT, LOCK_LIMIT), "mark relocked",
               "wait_sof 2 %d" % (3 * SIZES.n_word), "end"]
    result = tbrun.run(binary, run_dir, script, adc_config, seed=202, max_cycles=n_clocks)
    assert result.passed(), result.summary()

    marks = {fields[0]: cycle for cycle, fields in result.entries("mark")}
    set_cycle = marks["reset_set"]
    beats = read_axis(result.rec_dir)

    # The open superframe closes with an abort beat before the reset
    aborts = [beat for beat in beats if tuser_fields(beat.tuser, SIZES)[1]]
    closing = [beat for beat in aborts if set_cycle - 2 <= beat.cycle <= set_cycle + ABORT_WINDOW]
    assert closing, "no abort beat after the DP_RESET write at cycle %d" % set_cycle
    later = [beat for beat in beats if closing[0].cycle < beat.cycle < marks["relocked"]]
    assert not [beat for beat in later if tuser_fields(beat.tuser, SIZES)[2]], \
        "LLR beats between the reset and relock"

    # First access after the clearing write completes without a wait state
    cleared = [(cycle, fields) for cycle, fields in apb_entries(result)
               if cycle > marks["reset_cleared"]][0]
    assert cleared[1][0] == "r" and cleared[1][5] == "0", cleared
