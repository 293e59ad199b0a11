# ============================================================================
# test_top_impairments.py : swaps, conjugation, offsets and a phase jump
# ============================================================================
import numpy as np
import pytest

import emu
import tbrun
from tbcheck import (Sizes, acquisition_script, make_stimulus, measure_ber, read_axis,
                     superframes, frame_bits)
from test_top_e2e import check_targets, run_end_to_end
from dtmodel.check import STAGES, check_stages
from tbcheck import format_mismatches

SIZES = Sizes(16)
LOCK_LIMIT = 24000

# A conjugated input shows the negated dispersion, so the IQ swap case finds
# its CD by the scan instead of CD_SET.
#            offset Hz  ADC model settings                CD_FIXED  seed
CASES = {
    "xy_swap":   (0.7e9,  {"xy_swap": 1},                   True,     601),
    "iq_swap":   (0.7e9,  {"iq_swap_x": 1, "iq_swap_y": 1}, False,    602),
    "offset_hi": (2.5e9,  {},                               True,     603),
    "offset_lo": (-2.5e9, {},                               True,     604),
}


KNOWN_ISSUES = {}


@pytest.mark.parametrize("case", [
    pytest.param(case, marks=[pytest.mark.xfail(reason=KNOWN_ISSUES[case], strict=False)]
                 if case in KNOWN_ISSUES else [])
    for case in CASES])
def test_qpsk_swaps_and_offsets(tb_build, run_dir, case):
    offset, adc, cd_fixed, seed = CASES[case]
    config = emu.ChannelConfig(esn0_db=10.0, cd_ps_nm=900.0, freq_offset_hz=offset,
                               linewidth_hz=100e3)
    _, penalty, stamps = run_end_to_end(tb_build, run_dir, SIZES, config, seed=seed,
                                        cd_fixed=cd_fixed, adc=adc)
    check_targets(penalty, stamps)


def test_quarter_turn_before_training(tb_build, run_dir):
    """A pi/2 jump 8 symbols before a training: no error past the next pilot."""
    binary = tb_build(*SIZES.args())
    start_symbol = 3000

    # The jump goes in after the lock limit, before the training of a superframe
    jump_frame = (LOCK_LIMIT * SIZES.P) // SIZES.frame_len + 2
    jump_symbol = jump_frame * SIZES.frame_len - start_symbol - 8
    jump_clock = jump_symbol // SIZES.P
    n_clocks = jump_clock + 6 * SIZES.n_word
    config = emu.ChannelConfig(esn0_db=16.0, cd_ps_nm=700.0, freq_offset_hz=0.5e9,
                               phase_jumps=((jump_symbol, np.pi / 2),))
    info, adc_config = make_stimulus(run_dir, SIZES, config, n_clocks, 605,
                                     start_symbol=start_symbol, phase=30.0, latency=4)
    script = acquisition_script(700, lock_limit=LOCK_LIMIT)
    script += ["wait_until %d" % jump_clock, "wait_sof 4 %d" % (5 * SIZES.n_word), "end"]
    result = tbrun.run(binary, run_dir, script, adc_config, seed=605, max_cycles=n_clocks)
    assert result.passed(), result.summary()

    stages = [stage for stage in STAGES if stage != "cde"]
    mismatches = check_stages(result.rec_dir, *SIZES.args(), stages=stages)
    assert not mismatches, "model mismatches:\n" + format_mismatches(mismatches)

    frames = [frame for frame in superframes(read_axis(result.rec_dir), SIZES) if frame.complete]
    measured = measure_ber(frames, info, SIZES, False)
    assert jump_frame in [index for _, index, _ in measured.frames], \
        "the superframe after the jump was not received"

    # Payload symbols after the first pilot of the superframe behind the jump
    # and every later superframe must be error free at this SNR.
    layout = info.layout
    payload_positions = np.nonzero(layout.is_payload)[0]
    first_pilot = layout.train_len
    surviving = []
    for frame, (_, index, _) in zip(frames, measured.frames):
        if index < jump_frame:
            continue
        received = frame_bits(frame, SIZES, False)
        for pol in range(2):
            wrong = np.unique(np.nonzero(received[pol] != info.bits[index, pol])[0] // 2)
            late = int(np.count_nonzero(payload_positions[wrong] > first_pilot))
            if late:
                surviving.append((index, pol, late))
    print("symbol errors after the first pilot (superframe, pol, count): %s" % surviving)
    assert not surviving, "errors survive past the pilot: %s" % surviving
