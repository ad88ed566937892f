# =============================================================================
# test_sequencer_model.py : acquisition sequencer transitions
# =============================================================================
from pkdmodel.sequencer import CMA, FINE, FRAME, LOCKED, MANUAL, RDE, SETTLE, Sequencer, SequencerInputs


def walk_to_fine(sequencer):
    states = [sequencer.cycle(SequencerInputs(tim_lock=True)).state]
    states.append(sequencer.cycle(SequencerInputs(sync_state=1)).state)
    states.append(sequencer.cycle(SequencerInputs(sync_state=1)).state)
    states.append(sequencer.cycle(SequencerInputs(sync_state=2, freq_acq_done=True)).state)
    states.append(sequencer.cycle(SequencerInputs(sync_state=2)).state)
    return states


def test_manual_follows_frame_lock():
    sequencer = Sequencer(enable=False)
    assert sequencer.state == MANUAL
    out = sequencer.cycle(SequencerInputs(sync_state=2))
    assert out.state == MANUAL and out.out_enable and not out.restart
    assert not sequencer.cycle(SequencerInputs(sync_state=1)).out_enable


def test_walk_to_locked_enables_output():
    sequencer = Sequencer(enable=True)
    assert sequencer.state == SETTLE
    assert walk_to_fine(sequencer) == [CMA, RDE, FRAME, FRAME, FINE]
    out = sequencer.cycle(SequencerInputs(sync_state=2, alias_valid=True))
    assert out.state == LOCKED and out.out_enable and out.events == ["SEQ_LOCKED"]


def test_alias_fixes_alternate_and_space_their_pulses():
    sequencer = Sequencer(enable=True)
    walk_to_fine(sequencer)
    pulses = []
    out = sequencer.cycle(SequencerInputs(sync_state=2, alias_valid=True, alias_false=True))
    assert out.events == ["ALIAS_FIX"] and not out.alias_step_down
    pulses.append(out.alias_step)
    for _ in range(3):
        pulses.append(sequencer.cycle(SequencerInputs(sync_state=2)).alias_step)
    assert pulses == [True, False, False, False]
    out = sequencer.cycle(SequencerInputs(sync_state=2, alias_valid=True, alias_false=True))
    assert out.alias_step_down and sequencer.fixes == 2
    pulses = [out.alias_step]
    # a verdict while pulses wait is ignored
    out = sequencer.cycle(SequencerInputs(sync_state=2, alias_valid=True, alias_false=True))
    pulses.append(out.alias_step)
    for _ in range(3):
        pulses.append(sequencer.cycle(SequencerInputs(sync_state=2)).alias_step)
    assert pulses == [True, False, True, False, False] and sequencer.fixes == 2


def test_false_lock_at_the_limit_restarts():
    sequencer = Sequencer(enable=True, alias_limit=0)
    walk_to_fine(sequencer)
    out = sequencer.cycle(SequencerInputs(sync_state=2, alias_valid=True, alias_false=True))
    assert out.state == SETTLE and out.restart and out.events == ["SEQ_TIMEOUT"]
    assert sequencer.restarts == 1 and not sequencer.freq_done


def test_loss_of_frame_in_locked_goes_to_rde():
    sequencer = Sequencer(enable=True)
    walk_to_fine(sequencer)
    sequencer.cycle(SequencerInputs(sync_state=2, alias_valid=True))
    out = sequencer.cycle(SequencerInputs(sync_state=0))
    assert out.state == RDE and out.events == ["LOCK_LOSS"] and not out.restart and not out.out_enable


def test_restart_write_wins_over_loss_of_frame_and_timeout():
    sequencer = Sequencer(enable=True)
    walk_to_fine(sequencer)
    out = sequencer.cycle(SequencerInputs(sync_state=0, restart_write=True, timed_out=True))
    assert out.state == SETTLE and out.restart and out.events == []
    assert sequencer.restarts == 1


def test_offset_event_holds_frame_until_the_shift_passes():
    sequencer = Sequencer(enable=True)
    sequencer.cycle(SequencerInputs(tim_lock=True))
    sequencer.cycle(SequencerInputs(eq_converged=True))
    out = sequencer.cycle(SequencerInputs(sync_state=0, sync_xy_offset=3, shift_passed=False))
    assert out.state == FRAME and sequencer.shift_waiting
    sequencer.cycle(SequencerInputs(sync_state=2, freq_acq_done=True, shift_passed=False))
    assert sequencer.cycle(SequencerInputs(sync_state=2, shift_passed=False)).state == FRAME
    sequencer.cycle(SequencerInputs(sync_state=2, shift_passed=True))
    assert sequencer.cycle(SequencerInputs(sync_state=2)).state == FINE


def test_clearing_enable_goes_to_manual_without_restart():
    sequencer = Sequencer(enable=True)
    walk_to_fine(sequencer)
    sequencer.enable = False
    out = sequencer.cycle(SequencerInputs(sync_state=2))
    assert out.state == MANUAL and not out.restart and out.out_enable
