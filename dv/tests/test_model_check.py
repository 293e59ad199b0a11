# ============================================================================
# test_model_check.py : stage checker on model-generated records
# ============================================================================
import os
import shutil
import sys

import numpy as np
import pytest

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "model"))

from dtmodel import cdc, cdg, eqa, fe, mimo, tr  # noqa: E402
from dtmodel.check import check_stages  # noqa: E402
from dtmodel.pack import int_to_hex, pack_cpx, pack_real  # noqa: E402
from dtmodel.params import Params  # noqa: E402
from dtmodel.record import cfg_widths  # noqa: E402
from dtmodel.recwrite import write_cfg, write_events, write_stream  # noqa: E402

P = 4
SIZES = (P, 256, 16, 8)
WORDS = 300
GAP = (120, 124)
LOAD_AT = 20


def _cpx_columns(x, y, width):
    return [pack_cpx(x.real, x.imag, width), pack_cpx(y.real, y.imag, width)]


@pytest.fixture(scope="module")
def records(tmp_path_factory):
    """Records of a chain of unit models with one gap in adc_valid."""
    p = Params(*SIZES)
    rec_dir = str(tmp_path_factory.mktemp("rec"))
    rng = np.random.default_rng(3)

    cycles = np.array([c for c in range(4, 4 + WORDS + 4) if not GAP[0] <= c < GAP[1]])
    symbols = rng.choice([-20, 20], size=(cycles.size, 4, 2 * P))
    adc = np.clip(symbols + rng.integers(-6, 7, symbols.shape), -128, 127)

    config = {"ctl_fe_skew": 0x0041 | (0x1F3 << 9), "ctl_fe_loop_en": 7,
              "ctl_fe_loop_shift": 0x444, "ctl_fe_gain_target": 40,
              "ctl_synth_base": 0x123456, "ctl_tr_loop_en": 1, "ctl_tr_kp": 4,
              "ctl_tr_ki": 8, "ctl_tr_synth_lat": 16, "ctl_tr_rail": 0x300000, "ctl_eq_mode": 1, "ctl_eq_mu": 6,
              "ctl_eq_avg": 1, "ctl_eq_cma_r2": 16000, "ctl_eq_init": 0,
              "ctl_cde_blocks": 1, "ctl_cde_flat_ratio": 0}
    cfg_changes = [(0, name, value) for name, value in config.items()]
    cfg_changes += [(200, "ctl_eq_init", 1), (201, "ctl_eq_init", 0)]
    write_cfg(rec_dir, cfg_changes, cfg_widths(p))

    def lookup(name, cycle):
        value = None
        for when, key, item in sorted(cfg_changes):
            if key == name and when <= cycle:
                value = item
        return value

    write_stream(rec_dir, "adc", cycles, [pack_real(adc.reshape(cycles.size, -1), 8)])

    fe_x, fe_y = fe.Fe(P).step(adc, cycles, lookup)
    fe_cycles = cycles + p.DT_LAT_FE
    write_stream(rec_dir, "fe", fe_cycles, _cpx_columns(fe_x, fe_y, 10))

    bank = cdg.Cdg(P)
    writes, requests = bank.run([(LOAD_AT, 300)])
    write_stream(rec_dir, "cdg", [w[0] for w in writes],
                 [[int_to_hex(w[1], p.DT_BANK_ADDR_W) for w in writes],
                  [int_to_hex(w[2], p.DT_BANK_DATA_W) for w in writes]])
    timeline = cdc.BankTimeline(p.DT_NFFT, writes, requests)
    model = cdc.Cdc(P)
    cd_x, cd_y, raw, cmp = model.step(fe_x, fe_y, fe_cycles, timeline)
    write_stream(rec_dir, "cdc", fe_cycles + p.DT_LAT_CDC, _cpx_columns(cd_x, cd_y, 10))
    edge_cycles = fe_cycles + model.geometry.F + 1
    write_stream(rec_dir, "cdc_edge", edge_cycles,
                 [pack_cpx(raw.real, raw.imag, 16), pack_cpx(cmp.real, cmp.imag, 16)])

    events = [(LOAD_AT, "ctl_cd_load", [(300, p.DT_CD_W)])]
    events += [(c, "cdg_swap_req", [(1, 1)]) for c in requests]
    events += [(c, "cdc_swap_ack", [(1, 1)]) for c in timeline.swap_acks()]

    cdc_cycles = fe_cycles + p.DT_LAT_CDC
    timing = tr.Tr(P)
    edges = cmp.reshape(-1, 2, 2, p.DT_NEDGE)
    tr_cycles = cdc_cycles + p.DT_LAT_TR
    tr_x, tr_y, rho, _ = timing.run(cd_x, cd_y, cdc_cycles, edges, edge_cycles, config=lookup,
                                    last_cycle=int(tr_cycles[-1]) - 1, start=4)
    write_stream(rec_dir, "tr", tr_cycles,
                 _cpx_columns(tr_x, tr_y, 10) + [pack_real(rho[:, None], 16)])
    synth_cycles = np.arange(0, tr_cycles[-1])
    synth = timing.walk.synth[:synth_cycles.size]
    events += [(c, "tr_lock", [(value, 1)]) for c, value in timing.walk.lock_changes()
               if c <= tr_cycles[-1]]
    write_events(rec_dir, events, p)
    write_stream(rec_dir, "synth", synth_cycles, [[int_to_hex(int(v), 24) for v in synth]])

    # The loop is closed by iterating to the fixed point: an update reaches
    # the filter 22 words after its block, so each pass settles more words.
    mimo_cycles = tr_cycles + p.DT_LAT_MIMO
    changes = [(0, mimo.identity_taps())]
    for _ in range(WORDS // 20 + 2):
        change_cycles = np.array([c for c, _ in changes])
        use = np.searchsorted(change_cycles, tr_cycles + p.DT_LAT_TR_MIMO, side="right") - 1
        taps_for_word = np.array([changes[index][1] for index in use])
        mimo_x, mimo_y = mimo.Mimo(P).step(tr_x, tr_y, taps_for_word)
        updated, _ = eqa.Eqa(P).run(tr_x, tr_y, mimo_x, mimo_y, mimo_cycles, lookup, [200])
        if len(updated) == len(changes) and all(
                a[0] == b[0] and np.array_equal(a[1], b[1]) for a, b in zip(updated, changes)):
            break
        changes = updated
    assert len(changes) > 3
    write_stream(rec_dir, "mimo", mimo_cycles, _cpx_columns(mimo_x, mimo_y, 10))
    write_stream(rec_dir, "taps", [c for c, _ in changes],
                 [[pack_cpx(t.real.reshape(1, -1), t.imag.reshape(1, -1), 12)[0]
                   for _, t in changes]])
    return rec_dir


STAGES = ["fe", "cdc", "cdg", "tr", "mimo", "eqa"]


def test_model_records_match_themselves(records):
    assert check_stages(records, *SIZES, stages=STAGES) == []


def _corrupt(source, target, name, line, field):
    shutil.copytree(source, target)
    path = os.path.join(target, name + ".rec")
    lines = open(path).read().splitlines()
    tokens = lines[line].split()
    tokens[field] = ("%x" % (int(tokens[field][-1], 16) ^ 1)).join([tokens[field][:-1], ""])
    lines[line] = " ".join(tokens)
    open(path, "w").write("\n".join(lines) + "\n")
    return int(tokens[0])


@pytest.mark.parametrize("name,stage,field", [("fe", "fe", 1), ("cdc", "cdc", 2),
                                               ("synth", "tr", 1),
                                               ("tr", "tr", 3), ("mimo", "mimo", 1),
                                               ("cdc_edge", "cdc", 1)])
def test_single_bit_error_is_reported(records, tmp_path, name, stage, field):
    target = str(tmp_path / "bad")
    cycle = _corrupt(records, target, name, 40, field)
    found = check_stages(target, *SIZES, stages=[stage])
    assert found and all(item["stage"] == stage for item in found)
    assert found[0]["cycle"] == cycle


def test_late_word_is_reported(records, tmp_path):
    target = str(tmp_path / "late")
    shutil.copytree(records, target)
    path = os.path.join(target, "mimo.rec")
    lines = open(path).read().splitlines()
    tokens = lines[-1].split()
    tokens[0] = str(int(tokens[0]) + 1)
    lines[-1] = " ".join(tokens)
    open(path, "w").write("\n".join(lines) + "\n")
    found = check_stages(target, *SIZES, stages=["mimo"])
    assert any(item["field"] == "mimo_valid.cycle" for item in found)


def test_missing_record_is_an_error(records, tmp_path):
    target = str(tmp_path / "missing")
    shutil.copytree(records, target)
    os.remove(os.path.join(target, "tr.rec"))
    found = check_stages(target, *SIZES, stages=["tr", "mimo"])
    assert {item["stage"] for item in found} == {"tr", "mimo"}
    assert all(item["field"] == "error" for item in found)


def test_empty_record_is_an_error(records, tmp_path):
    target = str(tmp_path / "empty")
    shutil.copytree(records, target)
    open(os.path.join(target, "fe.rec"), "w").close()
    assert check_stages(target, *SIZES, stages=["fe"])[0]["field"] == "error"


def test_unmodelled_stage_is_an_error(records):
    found = check_stages(records, *SIZES, stages=["ctl"])
    assert found and found[0]["field"] == "error"


def test_soft_reset_splits_the_record(records, tmp_path):
    from dtmodel.check import Context
    target = str(tmp_path / "reset")
    shutil.copytree(records, target)
    with open(os.path.join(target, "cfg.rec"), "a") as handle:
        handle.write("150 ctl_dp_reset 1\n160 ctl_dp_reset 0\n")
    context = Context(target, Params(*SIZES))
    spans = context.epochs()
    assert spans[0] == (2, 150)
    assert spans[1][0] == 162
    # The records carry no reset, so the restarted models must disagree
    found = check_stages(target, *SIZES, stages=["fe"])
    assert found and all(item["cycle"] >= 162 or item["cycle"] == -1 for item in found)


def test_words_before_reset_release_are_ignored(records, tmp_path):
    target = str(tmp_path / "early")
    shutil.copytree(records, target)
    path = os.path.join(target, "adc.rec")
    lines = open(path).read().splitlines()
    early = lines[0].split()
    early[0] = "1"
    open(path, "w").write("\n".join([" ".join(early)] + lines) + "\n")
    # The word at cycle 1 reaches dt_fe while it is still in reset
    assert check_stages(target, *SIZES, stages=["fe"]) == []


def test_float_twins_on_recorded_inputs(records):
    from dtmodel.float_model import compare_records
    result = compare_records(records, *SIZES)
    assert isinstance(result["fe"], str)
    for stage in ("cdc", "tr", "mimo"):
        assert result[stage] > 30, stage
