# ============================================================================
# test_top_los.py : loss of signal in mid-superframe, both ways
# ============================================================================
import pytest

import emu
import tbrun
from tbcheck import (REG, Sizes, acquisition_script, log, make_stimulus, poll, read_axis,
                     tuser_fields, FRAME_LOCK_BIT)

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
