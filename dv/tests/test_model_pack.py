# ============================================================================
# test_model_pack.py : bus packing, include file and record reader
# ============================================================================
import os
import sys

import numpy as np
import pytest

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "model"))

from dtmodel import pack  # noqa: E402
from dtmodel import record  # noqa: E402
from dtmodel.params import Params  # noqa: E402


@pytest.mark.parametrize("width,count", [(10, 7), (5, 9), (8, 3), (12, 1), (1, 3), (20, 32)])
def test_pack_roundtrip_against_python_ints(width, count):
    rng = np.random.default_rng(width * 100 + count)
    values = rng.integers(-(1 << (width - 1)), 1 << (width - 1), size=(6, count))
    words = pack.pack_real(values, width)
    for word, row in zip(words, values):
        assert len(word) == pack.hex_digits(width * count)
        expected = 0
        for index, element in enumerate(row):
            expected |= (int(element) & ((1 << width) - 1)) << (index * width)
        assert int(word, 16) == expected
    assert np.array_equal(pack.unpack_real(words, width, count), values)


def test_complex_is_q_over_i():
    word = pack.pack_cpx(np.array([[3]]), np.array([[-2]]), 10)[0]
    assert int(word, 16) == ((-2 & 0x3FF) << 10) | 3
    real, imag = pack.unpack_cpx([word], 10, 1)
    assert (real[0, 0], imag[0, 0]) == (3, -2)


def test_params_follow_include_file():
    p16 = Params(16)
    p4 = Params(4, 256, 16, 8)
    assert p16.DT_SMP_BUS_W == 2 * 16 * 2 * p16.DT_SMP_W
    assert p4.DT_NWORD == 64
    assert p4.DT_TAG_W == p4.DT_WIDX_W + p4.DT_LANE_W + 1
    assert p16.DT_ADC_BUS_W == 4 * 32 * 8


def test_record_reader_rejects_bad_lines(tmp_path):
    params = Params(4, 256, 16, 8)
    digits = pack.hex_digits(params.DT_SYNTH_W)
    (tmp_path / "synth.rec").write_text("0 %s\n1 %s\n" % ("0" * digits, "f" * digits))
    stream = record.read_stream(str(tmp_path), "synth", params)
    assert list(stream.cycles) == [0, 1]
    (tmp_path / "synth.rec").write_text("0 %s\n1 zz\n" % ("0" * digits))
    with pytest.raises(record.RecordError):
        record.read_stream(str(tmp_path), "synth", params)
    with pytest.raises(record.RecordError):
        record.read_stream(str(tmp_path), "fe", params)


def test_cfg_step_function(tmp_path):
    params = Params(4, 256, 16, 8)
    (tmp_path / "cfg.rec").write_text("0 ctl_eq_mu 3\n10 ctl_eq_mu 5\n")
    cfg = record.read_cfg(str(tmp_path), params)
    assert cfg.value("ctl_eq_mu", 9) == 3
    assert cfg.value("ctl_eq_mu", 10) == 5
    assert list(cfg.values("ctl_eq_mu", [0, 11])) == [3, 5]
