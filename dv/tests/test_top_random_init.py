# ============================================================================
# test_top_random_init.py : runs from Verilator's random initial state
# ============================================================================
import pytest

import emu
import tbrun
from tbcheck import Sizes
from test_top_apb import check_register_run, register_script
from test_top_e2e import check_targets, run_end_to_end

SIZES = Sizes(16)

# Seeds of +verilator+seed with +verilator+rand+reset+2
REGISTER_SEEDS = [801, 802]
ACQUISITION_SEED = 803


@pytest.mark.parametrize("seed", REGISTER_SEEDS)
def test_registers_from_random_state(tb_build, run_dir, seed):
    binary = tb_build(*SIZES.args())
    result = tbrun.run(binary, run_dir, register_script() + ["end"], record=False, seed=seed,
                       random_reset=True, max_cycles=20000)
    check_register_run(result)


def test_acquisition_from_random_state(tb_build, run_dir):
    config = emu.ChannelConfig(esn0_db=10.0, cd_ps_nm=1100.0, freq_offset_hz=0.9e9,
                               linewidth_hz=100e3)
    _, penalty, stamps = run_end_to_end(tb_build, run_dir, SIZES, config,
                                        seed=ACQUISITION_SEED, cd_fixed=True,
                                        random_reset=True)
    check_targets(penalty, stamps)
