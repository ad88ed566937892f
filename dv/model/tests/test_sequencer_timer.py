# =============================================================================
# test_sequencer_timer.py : sequencer timer, row shift and sequenced chain
# =============================================================================
from dataclasses import replace

import numpy as np
import pytest

from pkdmodel import channel
from pkdmodel.beat import InputBeat, Settings
from pkdmodel.chain import EQ_OUT_AT, TIMING_AT, Controls, SequencedChain
from pkdmodel.cond import CondControls
from pkdmodel.sequencer import (CMA, FINE, FRAME, LOCKED, RDE, SETTLE, TIMER_UNIT, Sequencer, SequencerInputs)
from pkdmodel.sync import SyncControls


def run_beats(sequencer, lanes, cycles, **fields):
    """Cycles with a beat of the given lane count at the equalizer output in each."""
    outputs = []
    for _ in range(cycles):
        outputs.append(sequencer.cycle(SequencerInputs(eq_lanes=lanes, **fields)))
    return outputs


# =============================================================================
# Timer
# =============================================================================
def test_timeout_shows_three_cycles_after_the_beat_that_reaches_it():
    sequencer = Sequencer(enable=True, timeouts={SETTLE: 2})
    beats = 2 * TIMER_UNIT // 4
    outputs = run_beats(sequencer, 4, beats)
    assert all(out.state == SETTLE and not out.restart for out in outputs)
    assert sequencer.timer.units == 1
    # the last counted beat was in the last cycle above, call it c
    later = run_beats(sequencer, 0, 3)
    assert [out.restart for out in later] == [False, True, False]
    assert later[1].events == ["SEQ_TIMEOUT"] and sequencer.restarts == 1
    assert sequencer.timer.units == 0 and sequencer.timer.prescaler == 0


def test_timer_counts_from_the_first_cycle_of_the_state():
    sequencer = Sequencer(enable=True)
    run_beats(sequencer, 4, 10)
    sequencer.cycle(SequencerInputs(tim_lock=True, eq_lanes=4))
    assert sequencer.state == CMA and sequencer.timer.prescaler == 0 and sequencer.timer.lanes == 0
    run_beats(sequencer, 3, 3)
    sequencer.cycle(SequencerInputs())
    assert sequencer.timer.prescaler == 9


def test_timer_saturates_and_locked_never_times_out():
    sequencer = Sequencer(enable=True, timeouts={SETTLE: 0})
    sequencer.timer.units = 65534
    run_beats(sequencer, 16, 40)
    assert sequencer.timer.units == 65535 and sequencer.state == SETTLE
    sequencer.state = LOCKED
    run_beats(sequencer, 16, 40, sync_state=2)
    assert sequencer.state == LOCKED


def test_frame_timeout_follows_the_frame_length():
    sequencer = Sequencer(enable=True)
    sequencer.set_frame_length(32 * 33)
    assert sequencer.timeouts[FRAME] == 9 + 16
    sequencer.cycle(SequencerInputs(tim_lock=True))
    sequencer.cycle(SequencerInputs(eq_converged=True))
    sequencer.cycle(SequencerInputs(sync_state=1))
    assert sequencer.state == FRAME
    outputs = run_beats(sequencer, 16, 25 * TIMER_UNIT // 16 + 2, sync_state=1)
    assert outputs[-1].restart and outputs[-1].state == SETTLE


def test_alias_fix_clears_the_fine_timer():
    sequencer = Sequencer(enable=True)
    sequencer.cycle(SequencerInputs(tim_lock=True))
    sequencer.cycle(SequencerInputs(eq_converged=True))
    sequencer.cycle(SequencerInputs(sync_state=2, freq_acq_done=True))
    sequencer.cycle(SequencerInputs(sync_state=2))
    assert sequencer.state == FINE
    run_beats(sequencer, 16, 40, sync_state=2)
    assert sequencer.timer.units > 0
    out = sequencer.cycle(SequencerInputs(sync_state=2, alias_valid=True, alias_false=True, eq_lanes=16))
    assert out.events == ["ALIAS_FIX"] and sequencer.timer.units == 0 and sequencer.timer.lanes == 0


# =============================================================================
# Row shift
# =============================================================================
def test_row_shift_is_sent_once_in_the_first_cycle_of_frame():
    sequencer = Sequencer(enable=True)
    sequencer.cycle(SequencerInputs(tim_lock=True))
    sequencer.cycle(SequencerInputs(eq_converged=True))
    entry = sequencer.cycle(SequencerInputs(sync_xy_offset=-3))
    assert entry.state == FRAME and entry.row_shift and entry.row_shift_symbols == -3
    assert not sequencer.status() & (1 << 5)
    later = run_beats(sequencer, 0, 20, sync_xy_offset=-3)
    assert not any(out.row_shift for out in later) and sequencer.state == FRAME


def test_waiting_shift_is_dropped_when_frame_is_left():
    sequencer = Sequencer(enable=True)
    sequencer.cycle(SequencerInputs(tim_lock=True))
    sequencer.cycle(SequencerInputs(eq_converged=True))
    sequencer.cycle(SequencerInputs(sync_state=1, sync_xy_offset=2, shift_passed=False))
    assert sequencer.status() & (1 << 5)
    sequencer.cycle(SequencerInputs(sync_state=1, shift_passed=False))
    out = sequencer.cycle(SequencerInputs(sync_state=0, shift_passed=True))
    assert out.state == RDE and not out.row_shift and not sequencer.shift_waiting


# =============================================================================
# Sequenced chain
# =============================================================================
def sequenced_chain(lanes, frame, timeouts=None):
    controls = replace(Controls(cond=CondControls(), sync=SyncControls()), n0_default=1310)
    chain = SequencedChain(lanes, Settings().with_recip(), controls, timeouts=timeouts)
    chain.commit(frame.with_recip())
    chain.eq_control(0, "eq_sing", 1 | (8 << 4) | (128 << 8))
    chain.eq_control(0, "eq_step", 4 | (5 << 8) | (31 << 16))
    return chain


def test_chain_settle_timeout_restarts_every_unit():
    lanes = 4
    chain = sequenced_chain(lanes, Settings(format=0, p=32, m=32, k=2), timeouts={SETTLE: 2})
    chain.keep_trace = True
    zero = np.zeros((2, 2 * lanes), dtype=np.int64)
    for cycle in range(400):
        chain.step(InputBeat(zero.copy(), zero.copy()), 100 + cycle)
    chain.finish()
    restarts = [cycle for cycle, _, restart, _ in chain.seq_events if restart]

    # the beat that brings the count to 2 units leaves the equalizer in cycle c
    counted = np.cumsum(chain.trace.symbol_counts)
    beat = int(np.searchsorted(counted, 2 * TIMER_UNIT))
    expected = 100 + beat + EQ_OUT_AT + 3
    assert restarts and restarts[0] == expected, f"restart at {restarts[:1]}, expected {expected}"
    assert len(restarts) >= 2 and chain.sequencer.restarts == len(restarts)
    assert all(state == SETTLE for _, state, _, _ in chain.seq_events)
    assert restarts[0] in chain.freq.write_cycles and restarts[0] in chain.adapt.restarts
    assert not chain.lock_level.at(restarts[-1] + 1)


def test_chain_acquires_from_reset_to_locked():
    lanes = 4
    frame = Settings(format=0, p=32, m=32, k=2)
    config = channel.ChannelConfig(fmt=0, p=32, m=32, symbols=24_000, frame_offset=300, seed=11, snr_db=16.0,
                                   timing_offset=15 / 16 + 0.25, lanes=lanes, freq_offset_hz=80e6, ppm=30.0,
                                   jones=channel.random_jones(np.random.default_rng(5)))
    chain = sequenced_chain(lanes, frame)
    for index, in_beat in enumerate(channel.generate(config).beats):
        chain.step(in_beat, 50 + index)
    segments = chain.segments()
    order = [state for _, state in chain.entries()]
    assert order == [CMA, RDE, FRAME, FINE, LOCKED], order
    assert chain.sequencer.restarts == 0
    lock_cycle = [cycle for cycle, state in chain.entries() if state == LOCKED][-1]
    sent = [sf for segment in segments for sf in segment if not sf.discarded]
    assert len(sent) >= 8
    assert chain.freq.estimates and chain.freq.estimates[0][2]
    assert chain.alias.verdicts and not chain.alias.verdicts[-1].false_lock
    assert lock_cycle < chain.now


def spec_loop_steps(beats, restarts, tim_step, lanes, kp_shift=1, ki_shift=13):
    """NCO step of every beat by the loop rule, each register taking its update at its own edge.

    beats holds (cycle the beat enters timing recovery, T/2 beat). seq_restart
    high in cycle r clears F, I and u at the edge that ends r, over the updates
    that fall there, and the detector terms of the beats inside are kept.
    """
    entering = {cycle: half for cycle, half in beats}
    last = max(entering) + 1
    previous = np.zeros((2, 4), dtype=np.int64)
    terms = {}
    for cycle in sorted(entering):
        half = entering[cycle]
        order = [(half.head_lane + offset) % lanes for offset in range(lanes)
                 if (half.lane_valid >> ((half.head_lane + offset) % lanes)) & 1]
        total = 0
        for lane in order:
            for pol in range(2):
                a_i, a_q = int(half.i[pol, lane, 0]), int(half.q[pol, lane, 0])
                b_i, b_q = int(half.i[pol, lane, 1]), int(half.q[pol, lane, 1])
                total += (previous[pol, 0] - a_i) * previous[pol, 2] + (previous[pol, 1] - a_q) * previous[pol, 3]
                previous[pol] = (a_i, a_q, b_i, b_q)
        terms[cycle] = int(total)

    smoothed = integral = output = 0
    proportional = {}
    output_at = {}
    cleared = set(restarts)
    lanes_shift = lanes.bit_length() - 1
    for edge in range(min(entering), last):
        # values written at the edge that ends this cycle
        new_smoothed, new_integral, new_output = smoothed, integral, output
        if edge - 16 in terms:
            value = smoothed + terms[edge - 16] - (smoothed >> 3)
            value = ((value + (1 << 29)) % (1 << 30)) - (1 << 29)
            new_smoothed = value
        if edge - 17 in terms:
            value = integral + ((terms[edge - 17] << 16) >> ki_shift)
            new_integral = min(max(value, -(1 << 31)), (1 << 31) - 1)
            proportional[edge - 17] = (smoothed >> (3 + lanes_shift)) >> kp_shift
        if edge - 18 in terms:
            new_output = min(max(proportional[edge - 18] + (integral >> 16), -32768), 32767)
        if edge in cleared:
            new_smoothed = new_integral = new_output = 0
        smoothed, integral, output = new_smoothed, new_integral, new_output
        output_at[edge + 1] = output

    steps = {}
    for cycle in entering:
        # u shows in cycle e - 3 for the step of the beat that enters in e
        shown = output_at.get(cycle - 3, 0)
        steps[cycle] = min(max(tim_step + shown, 0x43C000), 0x44C000)
    return steps


@pytest.mark.parametrize("lanes", [4, 16])
def test_chain_timing_loop_restart_with_beats_in_flight(lanes):
    frame = Settings(format=2, p=32, m=32, k=2)
    config = channel.ChannelConfig(fmt=2, p=32, m=32, symbols=1_500 * lanes, frame_offset=300, seed=13, snr_db=16.0,
                                   timing_offset=15 / 16 + 0.3, lanes=lanes, ppm=40.0)
    chain = sequenced_chain(lanes, frame, timeouts={SETTLE: 2})
    seen = []
    interpolate = chain.timing.step

    def recorded(cond_beat, step):
        half = interpolate(cond_beat, step)
        seen.append((half, step))
        return half

    chain.timing.step = recorded
    start = 100
    for index, in_beat in enumerate(channel.generate(config).beats):
        chain.step(in_beat, start + index)
    chain.finish()
    restarts = chain.restart_cycles
    entering = [start + index + TIMING_AT for index in range(len(seen))]
    near = [cycle for cycle in entering if any(restart - 30 < cycle < restart + 30 for restart in restarts)]
    assert len(restarts) >= 2 and near, f"restarts {restarts}"

    expected = spec_loop_steps([(cycle, half) for cycle, (half, _) in zip(entering, seen)], restarts,
                               chain.controls.tim_step, lanes)
    differ = [(cycle, hex(step), hex(expected[cycle])) for cycle, (_, step) in zip(entering, seen)
              if step != expected[cycle]]
    assert not differ, differ[:4]
    # the loop ran up to every restart, and the beat four cycles on takes tim_step
    for restart in restarts:
        assert expected[restart + 4] == chain.controls.tim_step
        assert expected[restart + 3] != chain.controls.tim_step


# =============================================================================
# Convergence rule
# =============================================================================
def test_cma_leaves_for_rde_on_convergence_and_only_rde_shifts():
    sequencer = Sequencer(enable=True)
    sequencer.cycle(SequencerInputs(tim_lock=True))
    assert sequencer.cycle(SequencerInputs(eq_converged=False)).state == CMA
    assert sequencer.cycle(SequencerInputs(eq_converged=True)).state == RDE
    out = sequencer.cycle(SequencerInputs(sync_xy_offset=2))
    assert out.state == FRAME and out.row_shift and out.row_shift_symbols == 2


def test_training_in_cma_leaves_cma_as_it_is():
    sequencer = Sequencer(enable=True)
    sequencer.cycle(SequencerInputs(tim_lock=True))
    for found in (SequencerInputs(sync_xy_offset=-1), SequencerInputs(sync_state=1), SequencerInputs(sync_state=2)):
        out = sequencer.cycle(found)
        assert out.state == CMA and not out.row_shift and not sequencer.shift_waiting
    assert sequencer.cycle(SequencerInputs(eq_converged=True, sync_xy_offset=-1)).state == RDE
    out = sequencer.cycle(SequencerInputs(sync_xy_offset=-1))
    assert out.state == FRAME and out.row_shift and out.row_shift_symbols == -1


def test_cma_and_rde_timeouts_repeat_cma():
    sequencer = Sequencer(enable=True, timeouts={CMA: 1, RDE: 1})
    sequencer.cycle(SequencerInputs(tim_lock=True))
    outputs = run_beats(sequencer, 16, TIMER_UNIT // 16 + 2)
    assert outputs[-1].eq_restart and not outputs[-1].restart and outputs[-1].state == CMA
    assert outputs[-1].events == ["SEQ_TIMEOUT"] and sequencer.restarts == 1 and sequencer.timer.units == 0
    # the measure of the discarded taps shows in the pulse cycle and the next
    states = [sequencer.cycle(SequencerInputs(eq_converged=True)).state for _ in range(3)]
    assert states == [CMA, CMA, RDE]
    outputs = run_beats(sequencer, 16, TIMER_UNIT // 16 + 2)
    assert outputs[-1].eq_restart and outputs[-1].state == CMA and sequencer.restarts == 2


def test_convergence_measure_blocks_run_and_clear():
    from pkdmodel.eq_adapt import EqAdapt
    adapt = EqAdapt(4, keep_history=False)
    adapt.set_eq_conv(0, 4 | (10 << 8) | (2 << 16))
    cycle = 100
    # two passing blocks of 16 terms, then one failing block
    for mean in (10, 9, 11):
        for _ in range(16):
            cycle += 1
            adapt._measure(cycle, mean)
    first, second, third = adapt.conv_status_log
    assert first == (100 + 16 + 2, 10 | (1 << 16))
    assert second == (100 + 32 + 2, 9 | (2 << 16))
    assert third == (100 + 48 + 2, 11)
    assert not adapt.eq_converged(100 + 33) and adapt.eq_converged(100 + 34)
    assert not adapt.eq_converged(100 + 50)
    # smoothed mean 156 in U16.4 after the second block, one block without a new low
    assert adapt.conv_status(100 + 40) == 9 | (2 << 16) | (1 << 20) | (1 << 21) | (9 << 24)
    # a clear drops the run from the next cycle, also over a result due then
    for _ in range(32):
        cycle += 1
        adapt._measure(cycle, 0)
    assert adapt.eq_converged(cycle + 2)
    adapt._measure_clear(cycle + 5)
    assert adapt.eq_converged(cycle + 5) and not adapt.eq_converged(cycle + 6)
    for _ in range(16):
        cycle += 1
        adapt._measure(cycle + 10, 0)
    adapt._measure_clear(cycle + 11)
    assert adapt.run_level.at(cycle + 12) == 0 and adapt.conv_status(cycle + 12) == 0


# =============================================================================
# Other state changes
# =============================================================================
def walk_to(sequencer, state):
    sequencer.cycle(SequencerInputs(tim_lock=True))
    sequencer.cycle(SequencerInputs(eq_converged=True))
    sequencer.cycle(SequencerInputs(sync_state=1))
    if state == FRAME:
        return
    sequencer.cycle(SequencerInputs(sync_state=2, freq_acq_done=True))
    sequencer.cycle(SequencerInputs(sync_state=2))
    if state == LOCKED:
        sequencer.cycle(SequencerInputs(sync_state=2, alias_valid=True))
    assert sequencer.state == state


def test_frame_falls_to_rde_on_a_failed_confirmation():
    sequencer = Sequencer(enable=True)
    walk_to(sequencer, FRAME)
    out = sequencer.cycle(SequencerInputs(sync_state=0))
    assert out.state == RDE and not out.restart and out.events == []


def test_fine_timeout_restarts_from_settle():
    sequencer = Sequencer(enable=True, timeouts={FINE: 1})
    walk_to(sequencer, FINE)
    outputs = run_beats(sequencer, 16, TIMER_UNIT // 16 + 2, sync_state=2)
    assert outputs[-1].restart and outputs[-1].state == SETTLE and outputs[-1].events == ["SEQ_TIMEOUT"]
    assert not sequencer.freq_done and sequencer.fixes == 0


def test_false_lock_in_locked_repeats_fine_with_lock_loss():
    sequencer = Sequencer(enable=True)
    walk_to(sequencer, LOCKED)
    out = sequencer.cycle(SequencerInputs(sync_state=2, alias_valid=True, alias_false=True))
    assert out.state == FINE and out.events == ["LOCK_LOSS", "ALIAS_FIX"] and not out.out_enable
    assert out.alias_step and not out.alias_step_down


def test_restart_write_in_locked_sets_lock_loss():
    sequencer = Sequencer(enable=True)
    walk_to(sequencer, LOCKED)
    out = sequencer.cycle(SequencerInputs(sync_state=2, restart_write=True))
    assert out.state == SETTLE and out.restart and out.events == ["LOCK_LOSS"]


def test_chain_alias_direction_reaches_the_nco():
    chain = sequenced_chain(4, Settings(format=2, p=32, m=32, k=2))
    sequencer = chain.sequencer
    walk_to(sequencer, FINE)
    chain.state_level.set(0, FINE)
    chain.sync_level.set(0, 2)
    chain.now = 0
    entry = chain.freq.nco_step
    alias = chain.banks[chain.freq.pilot_epoch].recip_p * 8
    assert alias > 0

    # a false alarm that steps down, then a verdict that steps back up
    chain.alias_pulses[10] = (True, True)
    chain._run_until(20)
    chain.freq.flush(until=chain.now)
    assert chain.freq.nco_step == (entry - alias) % (1 << 24) and sequencer.fixes == 1
    chain.alias_pulses[30] = (True, False)
    chain._run_until(40)
    chain.freq.flush(until=chain.now)
    assert chain.freq.nco_step == entry and sequencer.fixes == 2
    assert [state for _, state, _, events in chain.seq_events if "ALIAS_FIX" in events] == [FINE, FINE]
