# ============================================================================
# test_top_gate.py : P = 4 top-level run on the gate netlist
# ============================================================================
import os

import pytest

import tbrun
from test_top_small import run_qpsk_cd_fixed

pytestmark = pytest.mark.gate

NETLIST      = os.path.join(tbrun.ROOT, "build", "gate", "dt_rx_p4.v")
NETLIST_LIST = os.path.join(tbrun.ROOT, "dv", "gate", "dt_rx_gate.f")

# The unit checkers bind to RTL modules and nets that synthesis renames or
# removes, so only the top-level checker, which reads nets of dt_rx, is bound
# to the netlist.
CHECKERS = [os.path.join(tbrun.ROOT, "dv", "checkers", "dt_rx_chk.sv")]


def gate_build(P, frame_len, train_len, pilot_gap):
    if not os.path.isfile(NETLIST):
        pytest.fail("no netlist at %s, make gate synthesizes it" % NETLIST, pytrace=False)
    try:
        return tbrun.build(P, frame_len, train_len, pilot_gap, rtl_list=NETLIST_LIST,
                           checkers=CHECKERS)
    except (tbrun.BuildError, OSError) as error:
        pytest.fail("netlist testbench build failed: %s" % error, pytrace=False)


# Acquisition, framing, every stage but the scan against the model, payload
# and marker latency, as in test_qpsk_cd_fixed_p4 on the RTL
def test_qpsk_cd_fixed_gate_p4(run_dir):
    run_qpsk_cd_fixed(gate_build, run_dir, seed=111)
