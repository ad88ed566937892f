# =============================================================================
# test_sequencer_restart.py : restart through SETTLE and CMA, frame sync hold
# =============================================================================
import copy
from dataclasses import replace

import numpy as np
import pytest

from pkdmodel import channel, frame, twin_acq
from pkdmodel.beat import BITS_PER_DIM, TRAIN_LEN, Settings
from pkdmodel.chain import Controls, SequencedChain
from pkdmodel.cond import CondControls
from pkdmodel.sequencer import (CMA, FINE, FRAME, LOCKED, MANUAL, RDE, SETTLE, Sequencer, SequencerInputs,
                                sync_enable)
from pkdmodel.sync import LOCK, FrameSync, SyncControls
from test_sync_freq_models import SETTINGS, impaired_stream, symbol_beats

LANES = 4
FRAME_SETTINGS = Settings(format=0, p=32, m=32, k=2)
# cycles in LOCKED before SEQ_CTRL.RESTART is written
LOCKED_CYCLES = 2000
# cycles after the last beat and the second write, which finds the input idle
IDLE_CYCLES = 200
# an independent check of the decisions, far above the error rate at 16 dB
MAX_ERROR_FRACTION = 0.01


# =============================================================================
# Sequencer
# =============================================================================
def walk_to(sequencer, state):
    sequencer.cycle(SequencerInputs(tim_lock=True))
    sequencer.cycle(SequencerInputs(eq_converged=True))
    sequencer.cycle(SequencerInputs(sync_state=1))
    sequencer.cycle(SequencerInputs(sync_state=2, freq_acq_done=True))
    sequencer.cycle(SequencerInputs(sync_state=2))
    if state == LOCKED:
        sequencer.cycle(SequencerInputs(sync_state=2, alias_valid=True))
    assert sequencer.state == state


def test_sync_enable_is_held_low_in_settle_and_cma():
    for state in (SETTLE, CMA, RDE, FRAME, FINE, LOCKED, MANUAL):
        assert sync_enable(state, 1) == (state not in (SETTLE, CMA))
        assert not sync_enable(state, 0)


@pytest.mark.parametrize("restart", ["write", "fine timeout", "alias limit"])
def test_settle_is_not_left_in_the_cycle_of_the_restart(restart):
    sequencer = Sequencer(enable=True, alias_limit=0)
    if restart == "write":
        walk_to(sequencer, LOCKED)
        out = sequencer.cycle(SequencerInputs(sync_state=2, tim_lock=True, restart_write=True))
    elif restart == "fine timeout":
        walk_to(sequencer, FINE)
        out = sequencer.cycle(SequencerInputs(sync_state=2, tim_lock=True, timed_out=True))
    else:
        walk_to(sequencer, FINE)
        out = sequencer.cycle(SequencerInputs(sync_state=2, tim_lock=True, alias_valid=True, alias_false=True))
    assert out.state == SETTLE and out.restart

    # tim_lock of the loop that the pulse clears, then the relock
    out = sequencer.cycle(SequencerInputs(tim_lock=True))
    assert out.state == SETTLE and not out.restart
    assert sequencer.cycle(SequencerInputs(tim_lock=True, agc_settled=False)).state == SETTLE
    assert sequencer.cycle(SequencerInputs(tim_lock=True)).state == CMA


def test_settle_entered_from_manual_takes_the_lock_at_once():
    sequencer = Sequencer(enable=False)
    sequencer.enable = True
    assert sequencer.cycle(SequencerInputs(tim_lock=True)).state == SETTLE
    assert sequencer.cycle(SequencerInputs(tim_lock=True)).state == CMA


def test_convergence_is_ignored_in_the_pulse_cycle_and_the_next():
    sequencer = Sequencer(enable=True, timeouts={RDE: 1})
    sequencer.cycle(SequencerInputs(tim_lock=True))
    sequencer.cycle(SequencerInputs(eq_converged=True))
    assert sequencer.state == RDE
    out = sequencer.cycle(SequencerInputs(timed_out=True))
    assert out.state == CMA and out.eq_restart and not out.restart
    states = [sequencer.cycle(SequencerInputs(eq_converged=True, sync_state=2)).state for _ in range(3)]
    assert states == [CMA, CMA, RDE]


def test_cma_waits_for_convergence_whatever_frame_sync_shows():
    sequencer = Sequencer(enable=True)
    walk_to(sequencer, LOCKED)
    sequencer.cycle(SequencerInputs(sync_state=2, restart_write=True))
    sequencer.cycle(SequencerInputs())
    sequencer.cycle(SequencerInputs(tim_lock=True))
    assert sequencer.state == CMA
    for cycle in range(300):
        inputs = (SequencerInputs(sync_state=cycle % 3) if cycle % 2
                  else SequencerInputs(sync_xy_offset=(cycle % 7) - 3))
        assert sequencer.cycle(inputs).state == CMA
    assert sequencer.cycle(SequencerInputs(eq_converged=True)).state == RDE


# =============================================================================
# Frame sync
# =============================================================================
def test_frame_sync_shows_no_offset_while_disabled():
    _, rx = impaired_stream(0, seed=30)
    rx[1] = np.roll(rx[1], 2)
    beats = symbol_beats(rx, np.random.default_rng(5))
    model = FrameSync(16, banks=[SETTINGS, SETTINGS])
    offsets = []
    for index, (sym_beat, _) in enumerate(beats):
        # disabled from the middle of the stream to three quarters of it
        enable = not len(beats) // 2 <= index < 3 * len(beats) // 4
        before = len(model.events)
        model.step(sym_beat, SyncControls(enable=int(enable)))
        offsets.append(model.xy_offset)
        if not enable:
            assert model.events[before:] == [] and model.xy_offset == 0 and model.state != LOCK
    middle = len(beats) // 2
    assert 2 in offsets[:middle] and offsets[middle - 1] == 2
    assert 2 in offsets[3 * len(beats) // 4:]


def test_frame_sync_hold_ends_a_lock_as_loss_of_frame():
    _, rx = impaired_stream(0, seed=20)
    beats = symbol_beats(rx, np.random.default_rng(0))
    model = FrameSync(16, banks=[SETTINGS, SETTINGS])
    held = None
    for index, (sym_beat, _) in enumerate(beats):
        enable = held is None or index > held + 2
        out = model.step(sym_beat, SyncControls(enable=int(enable)))
        if held is None and model.state == LOCK and out.tag.sync:
            held = index
        elif held is not None and index <= held + 2:
            assert not out.tag.sync and out.tag.gen == 1
    assert held is not None
    losses = [event for event in model.events if event.kind == "lof"]
    assert len(losses) == 1 and losses[0].detail["held"] and model.lock_gen == 1


# =============================================================================
# Restart in LOCKED against the sequenced chain
# =============================================================================
@pytest.fixture(scope="module")
def restart_run():
    """Acquisition from reset, SEQ_CTRL.RESTART in LOCKED with traffic going on, acquisition again, and
    RESTART again in LOCKED once the input is idle."""
    config = channel.ChannelConfig(fmt=0, p=32, m=32, symbols=36_000, frame_offset=300, seed=11, snr_db=16.0,
                                   timing_offset=15 / 16 + 0.25, lanes=LANES, freq_offset_hz=80e6, ppm=30.0,
                                   jones=channel.random_jones(np.random.default_rng(5)))
    controls = replace(Controls(cond=CondControls(), sync=SyncControls()), n0_default=1310)
    chain = SequencedChain(LANES, Settings().with_recip(), controls, keep_trace=True)
    chain.commit(FRAME_SETTINGS.with_recip())
    chain.eq_control(0, "eq_sing", 1 | (8 << 4) | (128 << 8))
    chain.eq_control(0, "eq_step", 4 | (5 << 8) | (31 << 16))

    # frame sync as it stands before the first beat, for a run with the levels known
    chain.sync.enabled_at = None
    start = copy.deepcopy(chain.sync)
    chain.sync.enabled_at = chain._sync_enabled_at
    beats_at_sync = []
    take = chain._sync

    def recorded(cycle, sym_beat, accepted):
        beats_at_sync.append((cycle, sym_beat))
        take(cycle, sym_beat, accepted)

    chain._sync = recorded
    output = channel.generate(config)
    locked = written = None
    for index, in_beat in enumerate(output.beats):
        chain.step(in_beat, 50 + index)
        if locked is None and chain.sequencer.state == LOCKED:
            locked = chain.now
        if written is None and locked is not None and chain.now >= locked + LOCKED_CYCLES:
            written = chain.now + 3
            chain.seq_restart_write(written)
    chain.finish()
    assert written is not None, "LOCKED was not reached before the restart"
    assert chain.sequencer.state == LOCKED, "LOCKED was not reached after the restart"
    chain.seq_restart_write(chain.now + 1)
    chain._run_until(chain.now + IDLE_CYCLES)
    assert len(chain.restart_cycles) == 2
    restart, idle_restart = chain.restart_cycles
    return {"chain": chain, "output": output, "start": start, "beats": beats_at_sync, "restart": restart,
            "idle_restart": idle_restart}


def after_restart(run):
    chain = run["chain"]
    return [(cycle, state) for cycle, state in chain.entries() if run["restart"] <= cycle < run["idle_restart"]]


def test_restart_in_locked_passes_every_state_again(restart_run):
    chain = restart_run["chain"]
    assert chain.sequencer.restarts == 2
    states = [state for _, state in after_restart(restart_run)]
    assert states[:4] == [SETTLE, CMA, RDE, FRAME] and states[-1] == LOCKED, states
    assert set(states[4:-1]) <= {FINE}


def test_settle_waits_for_the_cleared_timing_loop(restart_run):
    chain = restart_run["chain"]
    restart = restart_run["restart"]
    entries = after_restart(restart_run)
    cma = entries[1][0]
    # tim_lock still high in the pulse cycle, so the old rule left SETTLE there
    assert chain.lock_level.at(restart) and not chain.lock_level.at(restart + 1)
    assert cma >= restart + 3
    assert chain.lock_level.at(cma - 1) and chain.cond_level.at(cma - 1)[0]
    assert not any(chain.lock_level.at(cycle) and chain.cond_level.at(cycle)[0]
                   for cycle in range(restart + 1, cma - 1))


def test_cma_lasts_until_the_convergence_measure(restart_run):
    chain = restart_run["chain"]
    entries = after_restart(restart_run)
    (cma, _), (rde, _) = entries[1:3]
    assert chain.adapt.eq_converged(rde - 1)
    assert not any(chain.adapt.eq_converged(cycle) for cycle in range(cma, rde - 1))
    # more than a superframe of rows, so at least one training passed through CMA
    rows = sum(cma <= cycle < rde for cycle in chain.row_cycles)
    assert rows * LANES > FRAME_SETTINGS.p * FRAME_SETTINGS.m


def test_frame_sync_unlocks_once_at_each_restart(restart_run):
    chain = restart_run["chain"]
    restarts = [restart_run["restart"], restart_run["idle_restart"]]
    losses = [event for event in chain.sync.events if event.kind == "lof"]
    assert len(losses) == 2 and all(event.detail["held"] for event in losses)
    assert chain.gen_level.changes() == [(restart + 1, gen) for gen, restart in enumerate(restarts, 1)]
    for restart in restarts:
        assert chain.sync_level.at(restart) == LOCK and chain.sync_level.at(restart + 1) == 0
    assert chain.sync.state != LOCK and chain.sync.lock_start is None


def test_beats_tagged_after_the_hold_carry_the_new_generation(restart_run):
    """A beat at frame sync in cycle t is tagged in the state of cycle t + 4, which is hunt from restart + 1."""
    chain = restart_run["chain"]
    restart = restart_run["restart"]
    tags = dict(zip((cycle for cycle, _ in restart_run["beats"]), chain.trace.tags))
    assert len(tags) == len(chain.trace.tags)
    assert tags[restart - 4].sync and tags[restart - 4].gen == 0
    rde = after_restart(restart_run)[2][0]
    held = [tags[cycle] for cycle in range(restart - 3, rde) if cycle in tags]
    assert len(held) > 100 and all(not tag.sync and tag.gen == 1 for tag in held)


def test_no_frame_sync_event_while_held(restart_run):
    chain = restart_run["chain"]
    restart = restart_run["restart"]
    rde = after_restart(restart_run)[2][0]
    assert all(chain.sync_level.at(cycle) == 0 and chain.offset_level.at(cycle) == 0
               for cycle in range(restart + 1, rde + 1))
    # every change is shown in the cycle after its decision
    for level in (chain.sync_level, chain.offset_level):
        for cycle, value in level.changes():
            if value != 0:
                assert sync_enable(chain.state_level.at(cycle - 1)), f"a decision of cycle {cycle - 1} was taken"


def test_frame_sync_equals_a_run_with_the_enable_known(restart_run):
    """The chain takes beats again when sync_enable changes; a run that knows every level must agree."""
    chain = restart_run["chain"]
    model = restart_run["start"]
    row_cycles = []
    model.enabled_at = lambda row, delay: sync_enable(chain.state_level.at(row_cycles[row] + delay))
    for cycle, sym_beat in restart_run["beats"]:
        rows = (model.history.size + len(sym_beat.symbol_order())) // LANES
        row_cycles += [cycle] * (rows - len(row_cycles))
        model.step(sym_beat, SyncControls(enable=int(sync_enable(chain.state_level.at(cycle + 3)))))
    if not sync_enable(chain.state_level.at(chain.now)):
        model.hold()
    expected = [(event.kind, event.symbol, event.detail) for event in model.events]
    assert [(event.kind, event.symbol, event.detail) for event in chain.sync.events] == expected
    assert row_cycles == chain.row_cycles


def test_first_superframes_after_the_restart_decode(restart_run):
    chain = restart_run["chain"]
    output = restart_run["output"]
    width = 2 * BITS_PER_DIM[FRAME_SETTINGS.format]
    starts = output.superframe_starts()
    checked = 0
    for superframe in chain.segments()[-1]:
        if superframe.gen != 1 or superframe.discarded or not superframe.complete:
            continue
        llr = np.concatenate([beat.llr[:, [lane for lane in range(LANES) if (beat.tuser.lane_valid >> lane) & 1]]
                              for beat in superframe.beats], axis=1)
        fractions = []
        for start, segment in starts:
            span = slice(start + TRAIN_LEN, start + segment.length)
            data = output.kinds[span] == frame.KIND_DATA
            if llr.shape[1] != segment.length - TRAIN_LEN:
                continue
            wrong = sum(np.count_nonzero((llr[pol][data][:, :width] < 0) != output.labels[pol][span][data][:, :width])
                        for pol in range(2))
            fractions.append(wrong / (2 * width * np.count_nonzero(data)))
        assert fractions and min(fractions) <= MAX_ERROR_FRACTION, f"superframe {checked}: {min(fractions):.3f}"
        checked += 1
    assert checked >= 3


# =============================================================================
# Acquiring twin
# =============================================================================
def twin_in(state):
    twin = twin_acq.AcquiringTwin(twin_acq.AcqConfig(lanes=LANES))
    twin._allocate(400)
    twin._reset()
    twin.now = 10
    twin.beat_rows.append(np.arange(0))
    twin._enter(state, "test")
    return twin


def lock_twin_frame_sync(twin):
    twin.sync_state = twin_acq.LOCK
    twin.lock_start = 0
    twin.xy_offset = 0
    twin.locks.append({"gen": twin.lock_gen, "hypothesis": 0, "start": 0, "beat": twin.now, "stop": None})


def test_twin_cma_ends_on_convergence_alone():
    twin = twin_in(twin_acq.CMA)
    for sync_state, offset in ((twin_acq.LOCK, 0), (twin_acq.HUNT, 2), (twin_acq.CONFIRM, 0)):
        twin.sync_state, twin.xy_offset = sync_state, offset
        twin._sequencer(twin.now)
        assert twin.state == twin_acq.CMA
    twin.cost_run = max(twin.settings.conv_hold, 1)
    twin._sequencer(twin.now)
    assert twin.state == twin_acq.RDE and twin.state_log[-1]["reason"] == "converged"


def twin_blocks(twin, means):
    terms = 2 ** twin.settings.conv_log_terms
    states = []
    for mean in means:
        for _ in range(terms):
            twin._convergence(mean)
        states.append((twin.smooth, twin.smooth_low, twin.stall, twin.converged))
    return states


def test_twin_cma_ends_on_a_settled_mean():
    twin = twin_in(twin_acq.CMA)
    # above THRESHOLD, so only the settled rule can end CMA
    states = twin_blocks(twin, [100.0, 92.0, 90.0, 90.0, 90.0, 90.0])
    smooth = [100.0, 98.0, 96.0, 94.5, 93.375, 92.53125]
    assert [state[0] for state in states] == smooth
    assert [state[1] for state in states] == [100.0, 98.0, 96.0, 94.5, 93.375, 93.375]
    assert [state[2] for state in states] == [0, 0, 0, 0, 0, 1]
    assert not any(state[3] for state in states)
    states = twin_blocks(twin, [92.5] * 4)
    assert [state[2] for state in states] == [2, 3, 4, 5]
    assert [state[3] for state in states] == [False, False, True, True]
    twin._sequencer(twin.now)
    assert twin.state == twin_acq.RDE and twin.state_log[-1]["reason"] == "converged"


def test_twin_settled_rule_keeps_to_the_ceiling_and_clears():
    twin = twin_in(twin_acq.CMA)
    twin.settings.conv_settle = 0
    twin_blocks(twin, [95.0, 95.0, 95.0])
    assert twin.stall == 2 and not twin.converged
    twin.settings.conv_ceiling = 95
    assert twin.converged
    twin._set_mode(twin_acq.MODE_RDE)
    twin._set_mode(twin_acq.MODE_CMA)
    assert (twin.smooth, twin.stall, twin.smooth_first) == (0.0, 0, True) and not twin.converged
    assert twin_blocks(twin, [60.0])[0][:3] == (60.0, 60.0, 0)


def test_twin_estimates_n0_over_rows_of_locked():
    twin = twin_in(twin_acq.FINE)
    symbols = np.array([64, 65])
    positions = np.array([64, 65])
    twin.derotated[:, 64] = twin.known[0][64], twin.known[1][64]
    twin._on_window(20, 15, symbols, positions)
    assert twin.monitor["count"] == 0

    twin.now = 30
    twin._enter(twin_acq.LOCKED, "verdict")
    # a row that reached the monitors before LOCKED is not added
    twin._on_window(34, 29, symbols, positions)
    assert twin.monitor["count"] == 0
    twin._on_window(35, 30, symbols, positions)
    twin._on_window(36, 31, symbols, positions)
    assert twin.monitor["count"] == 2

    # leaving LOCKED drops the window, and a row that arrived before it stays out
    twin.now = 40
    twin._enter(twin_acq.RDE, "loss of frame")
    assert twin.monitor["count"] == 0
    twin._on_window(41, 36, symbols, positions)
    twin.now = 50
    twin._enter(twin_acq.LOCKED, "verdict")
    twin._on_window(52, 47, symbols, positions)
    assert twin.monitor["count"] == 0
    twin._on_window(55, 50, symbols, positions)
    assert twin.monitor["count"] == 1


def test_twin_restart_holds_frame_sync_and_waits_in_settle():
    twin = twin_in(twin_acq.LOCKED)
    lock_twin_frame_sync(twin)
    twin.xy_offset = 2
    twin._timeout_restart("test")
    assert twin.sync_state == twin_acq.HUNT and twin.lock_start is None and twin.xy_offset == 0
    assert twin.lock_gen == 1 and twin.locks[-1]["stop"] is not None

    # a lock of the timing loop in the first evaluation after the restart is not taken
    twin.tim_lock = True
    twin._sequencer(twin.now)
    assert twin.state == twin_acq.SETTLE
    twin._sequencer(twin.now)
    assert twin.state == twin_acq.CMA and twin.lock_gen == 1


def test_twin_frame_sync_takes_no_row_in_settle_and_cma():
    twin = twin_in(twin_acq.CMA)
    twin.symbol_count = 20 * LANES
    taken = []
    twin._hunt = taken.append
    twin._frame_sync(twin.now)
    assert taken == [] and twin.next_row > 0
    twin._enter(twin_acq.RDE, "test")
    twin.symbol_count += 4 * LANES
    twin._frame_sync(twin.now)
    assert taken
