# =============================================================================
# test_frame.py : known sequences, frame layout and constellations
# =============================================================================
import re
from pathlib import Path

import numpy as np
import pytest

from pkdmodel import beat, frame


def recurrence_bits(seed, width, lag_a, lag_b, count):
    # a[n] = a[n - lag_a] ^ a[n - lag_b], with the seed as the first width bits, MSB oldest
    history = [(seed >> (width - 1 - index)) & 1 for index in range(width)]
    for _ in range(count):
        history.append(history[-lag_a] ^ history[-lag_b])
    return history[width:]


def test_training_first_symbols_by_hand():
    # X bits end in 0x82 and Y bits in 0xA1, so codes {q, i} 10, 00, 00, 10 and 01, 00, 10, 10
    assert frame.training_codes(0)[:4] == (2, 0, 0, 2)
    assert frame.training_codes(1)[:4] == (1, 0, 2, 2)


def test_training_matches_rtl_table():
    text = (Path(__file__).resolve().parents[3] / "rtl" / "pkd_training.vh").read_text()
    for pol, name in enumerate(("X", "Y")):
        found = re.search(rf"`define PKD_TRAIN_CODES_{name}\s+128'h([0-9A-Fa-f]{{32}})", text)
        assert found, f"no PKD_TRAIN_CODES_{name}"
        value = int(found.group(1), 16)
        assert tuple((value >> (2 * t)) & 3 for t in range(64)) == frame.training_codes(pol)


@pytest.mark.parametrize("pol", [0, 1])
def test_pilot_recurrence(pol):
    bits = recurrence_bits(frame.PILOT_SEED[pol], 9, 9, 5, 400)
    codes = [bits[2 * t] | (bits[2 * t + 1] << 1) for t in range(200)]
    assert tuple(codes) == frame.pilot_codes(pol, 200)


@pytest.mark.parametrize("width, high, low, period", [(7, 6, 5, 127), (9, 8, 4, 511)])
def test_lfsr_maximal(width, high, low, period):
    # the state after n steps is the last width bits shifted in, so the state period is the bit period
    bits = frame.lfsr_bits(1, width, high, low, 2 * period + width)
    states = [int("".join(str(bit) for bit in bits[index:index + width]), 2) for index in range(period + 1)]
    assert len(set(states[:period])) == period
    assert states[period] == states[0]
    assert sum(bits[:period]) == (period + 1) // 2


def test_training_sequences_differ():
    x_codes = np.array(frame.training_codes(0))
    y_codes = np.array(frame.training_codes(1))
    assert np.count_nonzero(x_codes != y_codes) > 32


@pytest.mark.parametrize("p, m", [(16, 64), (32, 64), (100, 11), (256, 128)])
def test_layout(p, m):
    layout = frame.FrameLayout(p, m)
    kinds = layout.kinds()
    assert len(kinds) == p * m
    assert np.all(kinds[:64] == frame.KIND_TRAIN)
    grid = np.arange(0, p * m, p)
    outside = grid[grid >= 64]
    assert np.all(kinds[outside] == frame.KIND_PILOT)
    assert np.count_nonzero(kinds == frame.KIND_PILOT) == len(outside)
    assert layout.data_count() == p * m - 64 - len(outside)
    for pol in range(2):
        codes = layout.known_codes(pol)
        assert tuple(codes[:64]) == frame.training_codes(pol)
        assert tuple(codes[outside]) == frame.pilot_codes(pol, len(outside))
        assert np.all(codes[kinds == frame.KIND_DATA] == -1)


@pytest.mark.parametrize("fmt", [0, 1, 2, 3])
def test_constellation(fmt):
    points, labels = frame.constellation_exact(fmt)
    assert np.sqrt(np.mean(np.abs(points) ** 2)) == pytest.approx(512.0)
    assert len(np.unique(np.round(points, 6))) == len(points)
    spacing = frame.level_spacing(fmt)
    for first in range(len(points)):
        for second in range(first + 1, len(points)):
            if abs(abs(points[first] - points[second]) - 2 * spacing) < 1e-6:
                assert np.count_nonzero(labels[first] != labels[second]) == 1
    exact, fixed = frame.level_tables(fmt)
    assert np.all(np.abs(exact - fixed) <= 0.5)
    assert np.all(np.sign(exact) == np.sign(fixed))


def test_fixed_levels_are_rounded_exact():
    for fmt, positive in enumerate(frame.FIXED_LEVELS):
        spacing = frame.level_spacing(fmt)
        expected = tuple(int(round((2 * index + 1) * spacing)) for index in range(len(positive)))
        assert positive == expected


def test_label_order_msb_first():
    # 64-QAM, I group b0 b1 b2 = 1 0 0 is Gray 4, index 7, the top level
    i_level, q_level = frame.map_fixed(np.array([[1, 0, 0, 0, 0, 0]]), beat.FMT_QAM64)
    assert i_level[0] == 553 and q_level[0] == -553
    # Q group 0 1 1 is Gray 3, index 2
    i_level, q_level = frame.map_fixed(np.array([[0, 0, 1, 0, 1, 1]]), beat.FMT_QAM64)
    assert i_level[0] == -395 and q_level[0] == -237


def test_known_point():
    assert frame.known_point(0) == (-362, -362)
    assert frame.known_point(1) == (362, -362)
    assert frame.known_point(2) == (-362, 362)
    assert frame.known_point(3) == (362, 362)
