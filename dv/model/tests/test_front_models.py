# =============================================================================
# test_front_models.py : front-half models against direct computations
# =============================================================================
import numpy as np
import pytest

from pkdmodel import beat, channel
from pkdmodel.cond import CondControls, InputCond
from pkdmodel.eq_adapt import TapBank, centroid, reload_row
from pkdmodel.mimo import MimoEq
from pkdmodel.timing import STEP_NOMINAL, TimingRec


# =============================================================================
# Input conditioning
# =============================================================================
def test_cond_disabled_is_identity():
    rng = np.random.default_rng(1)
    model = InputCond()
    controls = CondControls(enable=0)
    for in_beat in channel.raw_beats(rng, 30, rms=40.0):
        out = model.step(in_beat, controls)
        assert np.array_equal(out.i, in_beat.i) and np.array_equal(out.q, in_beat.q)


def test_cond_removes_dc_and_sets_rms():
    rng = np.random.default_rng(2)
    model = InputCond()
    beats = channel.raw_beats(rng, 4000, rms=25.0, dc=(6 - 3j, 2 + 5j))
    outputs = [model.step(in_beat) for in_beat in beats]
    tail_i = np.concatenate([out.i for out in outputs[-500:]], axis=1)
    tail_q = np.concatenate([out.q for out in outputs[-500:]], axis=1)
    for pol in range(2):
        assert abs(np.mean(tail_i[pol])) < 3.0 and abs(np.mean(tail_q[pol])) < 3.0
        assert np.sqrt(np.mean(tail_i[pol] ** 2.0)) == pytest.approx(91, rel=0.05)
        assert np.sqrt(np.mean(tail_q[pol] ** 2.0)) == pytest.approx(91, rel=0.05)


def test_cond_corrects_iq_skew():
    config = channel.ChannelConfig(symbols=60000, seed=3, snr_db=25.0, iq_gain=(0.15, -0.1),
                                   iq_phase=(0.12, -0.08))
    output = channel.generate(config)
    model = InputCond()
    outputs = [model.step(in_beat) for in_beat in output.beats]
    tail_i = np.concatenate([out.i for out in outputs[-800:]], axis=1).astype(float)
    tail_q = np.concatenate([out.q for out in outputs[-800:]], axis=1).astype(float)
    for pol in range(2):
        correlation = np.mean(tail_i[pol] * tail_q[pol]) / (np.std(tail_i[pol]) * np.std(tail_q[pol]))
        assert abs(correlation) < 0.02
        assert np.std(tail_i[pol]) / np.std(tail_q[pol]) == pytest.approx(1.0, abs=0.03)


def test_cond_update_delay():
    # a DC step is invisible to the estimates until beat D + 1 after it
    rng = np.random.default_rng(4)
    model = InputCond()
    controls = CondControls(enable=1, dc_shift=0)
    for in_beat in channel.raw_beats(rng, 3, rms=0.0):
        model.step(in_beat, controls)
    stepped = channel.raw_beats(rng, 12, rms=0.0, dc=(10 + 0j, 0j))
    seen = []
    for in_beat in stepped:
        seen.append(int(model.step(in_beat, controls).i[0, 0]))
    # shift 0 takes the whole beat mean at the update after beat 3 + 9
    assert seen[:10] == [10] * 10
    assert seen[10] == 0


# =============================================================================
# Timing recovery
# =============================================================================
def sine_beats(lanes, count, period):
    samples = np.arange(count * 2 * lanes)
    wave = np.round(300 * np.sin(2 * np.pi * samples / period)).astype(np.int64)
    beats = []
    for start in range(0, len(samples), 2 * lanes):
        chunk = np.stack([wave[start:start + 2 * lanes]] * 2)
        beats.append(beat.CondBeat(chunk, -chunk))
    return beats, wave


@pytest.mark.parametrize("lanes", [16, 4])
def test_timing_positions_and_lane_rule(lanes):
    period = 40.0
    beats, _ = sine_beats(lanes, 200, period)
    model = TimingRec(lanes)
    stream = []
    head = 0
    counts = set()
    for index, cond_beat in enumerate(beats):
        out = model.step(cond_beat)
        assert out.head_lane == head
        assert beat.is_lane_run(out.head_lane, out.lane_valid, lanes)
        count = bin(out.lane_valid).count("1")
        counts.add(count)
        head = (head + count) % lanes
        for lane in out.symbol_order():
            stream.extend(out.i[0, lane, :].tolist())
    assert counts <= ({14, 15, 16} if lanes == 16 else {3, 4})
    # T/2 sample n lies at input sample -2 + n * 16/15 at the nominal step
    step = STEP_NOMINAL / 2**22
    positions = -2 + np.arange(len(stream)) * step
    reference = 300 * np.sin(2 * np.pi * positions / period)
    inner = slice(10, len(stream) - 10)
    assert np.max(np.abs(np.array(stream)[inner] - reference[inner])) < 2.5


def test_timing_sample_count_matches_step():
    beats, _ = sine_beats(16, 1500, 33.0)
    model = TimingRec(16)
    for cond_beat in beats:
        model.step(cond_beat, 0x44C000)
    produced = 2 * model.symbols_out + (1 if model.carry is not None else 0)
    expected = 1500 * 32 / (0x44C000 / 2**22)
    assert abs(produced - expected) <= 2


# =============================================================================
# Equalizer
# =============================================================================
def test_mimo_against_direct_convolution():
    rng = np.random.default_rng(5)
    model = MimoEq(16)
    tap_i = rng.integers(-6000, 6000, (2, 2, 15))
    tap_q = rng.integers(-6000, 6000, (2, 2, 15))
    model.load(tap_i, tap_q)
    stream = {0: [], 1: []}
    outputs = {0: [], 1: []}
    head = 0
    for _ in range(30):
        count = int(rng.choice([14, 15, 16]))
        lane_valid = beat.lane_run(head, count)
        half_i = rng.integers(-512, 512, (2, 16, 2))
        half_q = rng.integers(-512, 512, (2, 16, 2))
        half_beat = beat.HalfBeat(half_i, half_q, lane_valid, head)
        out = model.step(half_beat)
        for lane in half_beat.symbol_order():
            for pol in range(2):
                stream[pol].extend((half_i[pol, lane] + 1j * half_q[pol, lane]).tolist())
                outputs[pol].append(complex(out.i[pol, lane], out.q[pol, lane]))
        head = (head + count) % 16
    taps = tap_i + 1j * tap_q
    u = [np.concatenate([np.zeros(14), np.array(stream[pol])]) for pol in range(2)]
    for symbol in range(len(outputs[0])):
        for output in range(2):
            total = 0
            for source in range(2):
                for tap in range(15):
                    total += taps[output, source, tap] * u[source][14 + 2 * symbol + 1 - tap]
            expected = complex(np.clip(np.floor((total.real + 2048) / 4096), -2048, 2047),
                               np.clip(np.floor((total.imag + 2048) / 4096), -2048, 2047))
            assert outputs[output][symbol] == expected


def test_reload_mirror():
    rng = np.random.default_rng(6)
    tap_i = np.zeros((2, 2, 15), dtype=np.int64)
    tap_q = np.zeros((2, 2, 15), dtype=np.int64)
    tap_i[0, :, 5:10] = rng.integers(-8000, 8000, (2, 5))
    tap_q[0, :, 5:10] = rng.integers(-8000, 8000, (2, 5))
    tap_i[0, 0, 7] = 16000
    centre = centroid(tap_i, tap_q)
    assert centre == 7
    new_i, new_q = reload_row(tap_i, tap_q, centre)
    first = tap_i[0] + 1j * tap_q[0]
    second = new_i + 1j * new_q
    for tap in range(15):
        mirror = 14 - tap
        assert second[1, tap] == np.conj(first[0, mirror])
        assert second[0, tap] == -np.conj(first[1, mirror])


def test_centroid_rounding():
    tap_i = np.zeros((2, 2, 15), dtype=np.int64)
    tap_q = np.zeros((2, 2, 15), dtype=np.int64)
    tap_i[0, 0, 3] = 1024
    tap_i[0, 0, 4] = 1024
    # W/E = 3.5 rounds up to 4
    assert centroid(tap_i, tap_q) == 4
    assert centroid(np.zeros_like(tap_i), tap_q) == 7


def test_tap_bank_timing():
    bank = TapBank(15)
    bank.tap_write(10, 0x03, 0x00020001)
    bank.row_shift(20, 1)
    bank.bank_reset(30)
    assert bank.taps_load(11) == 0 and bank.taps_load(12) == 1
    assert bank.bus(11)[0][0, 0, 3] == 0 and bank.bus(12)[0][0, 0, 3] == 1
    assert bank.bus(12)[1][0, 0, 3] == 2
    assert bank.taps_load(22) == 1
    assert bank.bus(22)[0][1, 1, 5] == 16384
    assert bank.bus(32)[0][0, 0, 3] == 0 and bank.bus(32)[0][1, 1, 7] == 16384
