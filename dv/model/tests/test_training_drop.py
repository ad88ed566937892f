# =============================================================================
# test_training_drop.py : training estimate dropped when it stops pending
# =============================================================================
import math

import numpy as np
import pytest

from pkdmodel.beat import TRAIN_LEN, SymBeat, Tag
from pkdmodel.chain import SequencedChain
from pkdmodel.frame import known_point, training_codes
from pkdmodel.freq import (CTRL_ACQUIRE, ESTIMATE_WRITE_CYCLES, FREQ_CTRL_RESET, FREQ_LOOP_RESET, M_DATA_CYCLES,
                           FreqRec, sincos, training_estimate)
from pkdmodel.sequencer import FRAME, RDE
from pkdmodel.twin_acq import TRAINING_STEP_AFTER_LAST, AcqConfig, AcquiringTwin

# Ramps of the two trainings in phase units per symbol, far enough apart
# that their estimates cannot be mistaken for each other.
FIRST_RATE = 37.3
SECOND_RATE = -21.8
FIRST_START = 20
SECOND_GAP = 60


# =============================================================================
# Beats
# =============================================================================
def training_symbols(rate):
    """Training of both polarizations on a clean phase ramp, [pol][t] = (re, im)."""
    symbols = []
    for pol in range(2):
        codes = training_codes(pol)
        values = []
        for index in range(TRAIN_LEN):
            real, imag = known_point(codes[index])
            turned = complex(real, imag) * np.exp(2j * math.pi * (rate * index + 4000 * pol + 700) / 65536)
            values.append((int(round(turned.real)), int(round(turned.imag))))
        symbols.append(values)
    return symbols


def derotated_at_zero(symbols):
    """The training after the derotator at angle 0, by the rounding of section Derotation."""
    cosine, sine = sincos(0)
    out = []
    for values in symbols:
        out.append([(min(max((re * cosine - im * sine + (1 << 14)) >> 15, -2048), 2047),
                     min(max((re * sine + im * cosine + (1 << 14)) >> 15, -2048), 2047)) for re, im in values])
    return out


def beats_of(lanes, symbols=None, start=False):
    """Beats of every lane, tagged in sync, that carry a training or filler."""
    count = TRAIN_LEN // lanes if symbols is not None else 1
    beats = []
    for index in range(count):
        real = np.full((2, lanes), 100, dtype=np.int64)
        imag = np.full((2, lanes), -300, dtype=np.int64)
        if symbols is not None:
            for pol in range(2):
                for lane in range(lanes):
                    real[pol, lane], imag[pol, lane] = symbols[pol][index * lanes + lane]
        valid = (1 << lanes) - 1
        tag = Tag(lane_valid=valid, head_lane=0, sync=1, sf_start=int(start and index == 0), sf_lane=0, gen=0)
        beats.append(SymBeat(real, imag, valid, 0, tag))
    return beats


def schedule(lanes, first_start, second_start):
    """Beat at s_valid for each cycle: two trainings and filler around them."""
    beats = {}
    for start, rate in ((first_start, FIRST_RATE), (second_start, SECOND_RATE)):
        for offset, beat in enumerate(beats_of(lanes, training_symbols(rate), start=True)):
            beats[start + offset] = beat
    last = max(beats) + 1
    for cycle in range(FIRST_START - 10, last + 20):
        beats.setdefault(cycle, beats_of(lanes)[0])
    return beats


def expected_step(rate):
    return training_estimate(derotated_at_zero(training_symbols(rate))) % (1 << 24)


def write_cycle(lanes, start):
    """Cycle of the estimate write of a training whose first beat is at s_valid in start."""
    return start + TRAIN_LEN // lanes - 1 + M_DATA_CYCLES + ESTIMATE_WRITE_CYCLES


# =============================================================================
# Sequenced chain
# =============================================================================
class FreqUnderStates(SequencedChain):
    """The sequenced chain's frequency recovery with seq_state given cycle by cycle."""

    def _sequencer_cycle(self, cycle):
        if self._freq_writes(cycle):
            self.done_cycles.append(cycle)


def run_states(lanes, beats, states):
    chain = FreqUnderStates(lanes)
    chain.done_cycles = []
    for cycle, state in states:
        chain.state_level.set(cycle, state)
    for cycle, beat in sorted(beats.items()):
        chain._push(cycle, lambda when, beat=beat: chain._derotate(when, beat))
    chain._run_until(max(beats) + ESTIMATE_WRITE_CYCLES + 40)
    return chain


def applied(freq):
    return [(cycle, estimate) for cycle, estimate, taken in freq.estimates if taken]


@pytest.mark.parametrize("lanes", [4, 16])
def test_frame_left_for_a_cycle_drops_the_estimate_being_formed(lanes):
    first_write = write_cycle(lanes, FIRST_START)
    leave = first_write - 100
    second_start = leave + SECOND_GAP
    beats = schedule(lanes, FIRST_START, second_start)
    chain = run_states(lanes, beats, [(0, FRAME), (leave, RDE), (leave + 1, FRAME)])
    second_write = write_cycle(lanes, second_start)
    assert [cycle for cycle, _ in applied(chain.freq)] == [second_write]
    assert chain.freq.nco_step == expected_step(SECOND_RATE)
    assert chain.done_cycles == [second_write + 1]
    assert [(cycle, write) for cycle, write, _ in chain.freq.dropped] == [(leave, first_write)]


@pytest.mark.parametrize("lanes", [4, 16])
def test_frame_left_for_a_cycle_drops_the_training_being_collected(lanes):
    # FRAME is left while the second beat of the first training is at m_data
    leave = FIRST_START + 1 + M_DATA_CYCLES
    second_start = FIRST_START + 100
    beats = schedule(lanes, FIRST_START, second_start)
    chain = run_states(lanes, beats, [(0, FRAME), (leave, RDE), (leave + 1, FRAME)])
    assert applied(chain.freq) == [(write_cycle(lanes, second_start), chain.freq.estimates[-1][1])]
    assert chain.freq.nco_step == expected_step(SECOND_RATE)


@pytest.mark.parametrize("lanes", [4, 16])
@pytest.mark.parametrize("delay, taken", [(0, False), (1, True)])
def test_next_training_starts_at_m_data_once_pending_again(lanes, delay, taken):
    # the first training reaches m_data in the cycle that FRAME is left, or in
    # the cycle that it is entered again
    leave = FIRST_START + M_DATA_CYCLES - delay
    second_start = FIRST_START + 100
    beats = schedule(lanes, FIRST_START, second_start)
    chain = run_states(lanes, beats, [(0, FRAME), (leave, RDE), (leave + 1, FRAME)])
    start = FIRST_START if taken else second_start
    assert [cycle for cycle, _ in applied(chain.freq)] == [write_cycle(lanes, start)]
    assert chain.freq.nco_step == expected_step(FIRST_RATE if taken else SECOND_RATE)


@pytest.mark.parametrize("lanes", [4, 16])
def test_estimate_written_in_the_cycle_frame_is_left_is_dropped(lanes):
    first_write = write_cycle(lanes, FIRST_START)
    second_start = first_write + SECOND_GAP
    beats = schedule(lanes, FIRST_START, second_start)
    chain = run_states(lanes, beats, [(0, FRAME), (first_write, RDE), (first_write + 1, FRAME)])
    assert [cycle for cycle, _ in applied(chain.freq)] == [write_cycle(lanes, second_start)]
    assert chain.freq.nco_step == expected_step(SECOND_RATE)


@pytest.mark.parametrize("lanes", [4, 16])
def test_estimate_written_before_frame_is_left_stands(lanes):
    # FRAME entered again makes the estimate pending again, so the second
    # training is taken as well, at the step that the first one wrote
    first_write = write_cycle(lanes, FIRST_START)
    second_start = first_write + SECOND_GAP
    beats = schedule(lanes, FIRST_START, second_start)
    chain = run_states(lanes, beats, [(0, FRAME), (first_write + 1, RDE), (first_write + 2, FRAME)])
    taken = applied(chain.freq)
    assert [cycle for cycle, _ in taken] == [first_write, write_cycle(lanes, second_start)]
    assert taken[0][1] % (1 << 24) == expected_step(FIRST_RATE)
    assert chain.done_cycles == [first_write + 1, write_cycle(lanes, second_start) + 1]
    assert not chain.freq.dropped


# =============================================================================
# FREQ_CTRL.ACQUIRE in MANUAL
# =============================================================================
@pytest.mark.parametrize("lanes", [4, 16])
def test_acquire_cleared_and_set_drops_the_training_being_collected(lanes):
    model = FreqRec(lanes)
    word = FREQ_CTRL_RESET | CTRL_ACQUIRE
    model.set_controls(0, word, FREQ_LOOP_RESET)
    second_start = FIRST_START + 100
    beats = schedule(lanes, FIRST_START, second_start)
    for cycle, beat in sorted(beats.items()):
        if cycle == FIRST_START + 1:
            # both writes with the input idle, one beat into the training
            model.set_controls(0, FREQ_CTRL_RESET, FREQ_LOOP_RESET)
            model.set_controls(0, word, FREQ_LOOP_RESET)
        model.step(beat, 0, cycle + 10)
    model.flush()
    assert [cycle for cycle, _ in applied(model)] == [write_cycle(lanes, second_start) + 10]
    assert model.nco_step == expected_step(SECOND_RATE)


# =============================================================================
# Acquiring twin
# =============================================================================
def twin_with_training(lanes):
    twin = AcquiringTwin(AcqConfig(lanes=lanes))
    twin._allocate(400)
    twin._reset()
    twin.now = 10
    twin._enter(FRAME, "test")
    return twin


def place_training(twin, start_symbol, first_beat, rate):
    """A training on a clean ramp of rate radians a symbol, lanes symbols a beat."""
    lanes = twin.config.lanes
    t = np.arange(TRAIN_LEN)
    for pol in range(2):
        twin.derotated[pol, start_symbol:start_symbol + TRAIN_LEN] = (
            twin.known[pol][:TRAIN_LEN] * np.exp(1j * (rate * t + 0.4 * pol + 0.2)))
    twin.symbol_beat[start_symbol:start_symbol + TRAIN_LEN] = first_beat + t // lanes
    return first_beat + (TRAIN_LEN - 1) // lanes


def take_training(twin, start_symbol, last_beat):
    twin.now = last_beat
    twin._events_until(last_beat)
    twin._training(last_beat, start_symbol, 0)


@pytest.mark.parametrize("lanes", [4, 16])
def test_twin_drops_the_estimate_when_frame_is_left(lanes):
    twin = twin_with_training(lanes)
    first_rate, second_rate = 0.011, -0.007
    last = place_training(twin, 100, 20, first_rate)
    take_training(twin, 100, last)

    # FRAME left and entered again while the estimate is formed
    twin.now = last + 50
    twin._events_until(twin.now)
    twin._enter(RDE, "test")
    twin.now += 1
    twin._enter(FRAME, "test")
    entered = twin.now

    # a training that starts in the beat of the entry is not taken, the next one is
    last = place_training(twin, 800, entered, 0.02)
    take_training(twin, 800, last)
    second_start = entered + 40
    last = place_training(twin, 1200, second_start, second_rate)
    take_training(twin, 1200, last)
    twin.now = last + 400
    twin._events_until(twin.now)
    assert [beat for beat, _ in twin.training_estimates] == [last + TRAINING_STEP_AFTER_LAST]
    assert twin.training_estimates[0][1] == pytest.approx(second_rate, abs=1e-9)
    assert twin.freq == pytest.approx(second_rate, abs=1e-9)
