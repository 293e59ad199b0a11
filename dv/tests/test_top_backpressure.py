# ============================================================================
# test_top_backpressure.py : tready low drops beats, counts and flags them
# ============================================================================
import emu
import tbrun
from tbcheck import (REG, Sizes, acquisition_script, log, make_stimulus, read, read_axis,
                     superframes, write)

SIZES = Sizes(16)
LOCK_LIMIT = 24000
DROP_IRQ = 1 << REG["DT_IRQ_DROP"]

#            mode  period  length  seed
PATTERNS = {
    "single": (1,    7,      0,      0),
    "burst":  (2,    64,     9,      0),
    "random": (3,    40,     0,      77),
}


def test_tready_low_single_and_bursts(tb_build, run_dir):
    binary = tb_build(*SIZES.args())
    n_clocks = LOCK_LIMIT + 8 * SIZES.n_word
    config = emu.ChannelConfig(esn0_db=14.0, cd_ps_nm=800.0, freq_offset_hz=0.3e9)
    _, adc_config = make_stimulus(run_dir, SIZES, config, n_clocks, 301, phase=20.0,
                                  latency=4)
    script = [write("IRQ_ENABLE", DROP_IRQ)]
    script += acquisition_script(800, lock_limit=LOCK_LIMIT)
    script += ["wait_sof 1 %d" % (2 * SIZES.n_word),
               read("DROP_COUNT", 0), read("IRQ_STATUS", 0, DROP_IRQ)]
    for name, (mode, period, length, seed) in PATTERNS.items():
        script += ["tready %d %d %d %d" % (mode, period, length, seed), "mark " + name,
                   "wait %d" % SIZES.n_word, "tready 0 0 0 0", "wait 4", log("DROP_COUNT"),
                   log("IRQ_STATUS")]
    script += [write("DROP_COUNT", 0), read("DROP_COUNT", 0),
               write("IRQ_STATUS", DROP_IRQ), read("IRQ_STATUS", 0, DROP_IRQ),
               "wait_sof 1 %d" % (2 * SIZES.n_word), "end"]
    result = tbrun.run(binary, run_dir, script, adc_config, seed=301, max_cycles=n_clocks)
    assert result.passed(), result.summary()

    # Count of beats offered with tready low, per pattern, from the record
    beats = read_axis(result.rec_dir)
    counts = result.logged("DROP_COUNT")
    flags = result.logged("IRQ_STATUS")
    assert len(counts) == len(PATTERNS) and len(flags) == len(PATTERNS)
    dropped_total = 0
    for (cycle, value, error, irq), (_, flag, _, _) in zip(counts, flags):
        dropped_total = sum(1 for beat in beats if beat.cycle < cycle and not beat.tready)
        assert error == 0
        assert value == min(dropped_total, 0xFFFF), (cycle, value, dropped_total)
        assert bool(flag & DROP_IRQ) == (dropped_total > 0)
        assert irq == (dropped_total > 0)
    assert dropped_total == result.sink["dropped"]
    assert dropped_total > 0

    # Superframes keep their framing and no beat moves because of tready
    frames = superframes(beats, SIZES)
    locked = result.entries("mark")[0][0]
    assert sum(1 for frame in frames if frame.complete and frame.sof_cycle > locked) >= 4
