# ============================================================================
# test_model_frame.py : PRBS, superframe layout and Gray mapping
# ============================================================================
import os
import sys

import numpy as np
import pytest

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "model"))

from dtmodel import frame as fr  # noqa: E402


def reference_prbs(seed, width, taps, length):
    # Bit-serial form written from the polynomial, independent of frame.py
    register = [(seed >> k) & 1 for k in range(width)]
    out = []
    for _ in range(length):
        bit = register[taps[0]] ^ register[taps[1]]
        register = [bit] + register[:-1]
        out.append(bit)
    return np.array(out)


@pytest.mark.parametrize("seed", fr.TRAIN_SEEDS)
def test_training_prbs_matches_serial_form(seed):
    got = fr.prbs_bits(500, seed, 15, 14, 13)
    assert np.array_equal(got, reference_prbs(seed, 15, (14, 13), 500))


@pytest.mark.parametrize("seed", fr.PILOT_SEEDS)
def test_pilot_prbs_matches_serial_form(seed):
    got = fr.prbs_bits(300, seed, 9, 8, 4)
    assert np.array_equal(got, reference_prbs(seed, 9, (8, 4), 300))


def test_prbs_periods_are_maximal():
    for width, high, low, seed in ((15, 14, 13, 1), (9, 8, 4, 0x1FF)):
        period = (1 << width) - 1
        bits = fr.prbs_bits(2 * period, seed, width, high, low)
        assert np.array_equal(bits[:period], bits[period:])
        for shorter in (period // 3, period // 7, period // 31):
            if shorter and period % shorter == 0:
                assert not np.array_equal(bits[:shorter], bits[shorter:2 * shorter])


def test_first_training_symbols_from_seed():
    frame = fr.Frame()
    # Seed 1 shifts zeros out for the first 13 steps, so X starts at +1+1j.
    assert np.all(frame.training[0][:6] == 1 + 1j)
    bits = reference_prbs(0x2AAB, 15, (14, 13), 4)
    assert frame.training[1][0] == (1 - 2 * bits[0]) + 1j * (1 - 2 * bits[1])
    assert frame.training[1][1] == (1 - 2 * bits[2]) + 1j * (1 - 2 * bits[3])


@pytest.mark.parametrize("sizes", [(8192, 64, 32), (256, 16, 8), (1024, 64, 32)])
def test_superframe_layout(sizes):
    frame_len, train_len, pilot_gap = sizes
    frame = fr.Frame(*sizes)
    assert frame.n_pilot == (frame_len - train_len) // pilot_gap
    assert frame.n_payload == frame_len - train_len - frame.n_pilot
    assert np.all(frame.kind[:train_len] == fr.TRAINING)
    assert np.all(frame.pilot_positions % pilot_gap == 0)
    assert frame.pilot_positions[0] == train_len
    for index in range(frame.n_pilot):
        assert frame.pilot_position(index) == frame.pilot_positions[index]


def test_product_superframe_counts():
    frame = fr.Frame()
    assert (frame.train_len, frame.n_pilot, frame.n_payload) == (64, 254, 7874)


@pytest.mark.parametrize("sizes", [(8192, 64, 32), (256, 16, 8)])
def test_training_tells_swap_and_conjugation_apart(sizes):
    frame = fr.Frame(*sizes)
    x, y = frame.training
    assert not np.array_equal(x, y)
    for turn in range(4):
        rotation = 1j ** turn
        for first, second in ((x, y), (y, x)):
            assert not np.allclose(second, rotation * first)
            assert not np.allclose(second, rotation * np.conj(first))


def test_gray_map_roundtrip_and_levels():
    rng = np.random.default_rng(5)
    for mod16 in (False, True):
        bits = rng.integers(0, 2, 4 * 1000)
        points = fr.gray_map(bits, mod16)
        assert np.array_equal(fr.gray_demap(points, mod16), bits)
    table = {(0, 0): 3, (0, 1): 1, (1, 1): -1, (1, 0): -3}
    for (b0, b1), level in table.items():
        assert fr.gray_map([b0, b1, b0, b1], True)[0] == level + 1j * level
    assert fr.gray_map([0, 1], False)[0] == 1 - 1j


def test_gray_neighbours_differ_in_one_bit():
    levels = np.array([-3, -1, 1, 3])
    labels = [tuple(fr.gray_demap(np.array([level + 3j]), True)[:2]) for level in levels]
    for left, right in zip(labels, labels[1:]):
        assert sum(a != b for a, b in zip(left, right)) == 1


def test_tagged_word_kinds():
    frame = fr.Frame(256, 16, 8)
    kinds, numbers = frame.symbol_kind(0, 1, 4)
    assert list(numbers) == [255, 0, 1, 2]
    assert list(kinds) == [fr.PAYLOAD, fr.TRAINING, fr.TRAINING, fr.TRAINING]
    kinds, numbers = frame.symbol_kind(4, 0, 4)
    assert numbers[0] == 16 and kinds[0] == fr.PILOT
