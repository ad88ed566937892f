# =============================================================================
# test_sequencer_model.py : acquisition sequencer transitions
# =============================================================================
from pkdmodel.sequencer import CMA, FINE, FRAME, LOCKED, MANUAL, RDE, SETTLE, Sequencer, SequencerInputs


def walk_to_fine(sequencer):
    states = [sequencer.cycle(SequencerInputs(tim_lock=True)).state]
    states.append(sequencer.cycle(SequencerInputs(eq_converged=True)).state)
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


def false_verdict(down):
    return SequencerInputs(sync_state=2, alias_valid=True, alias_false=True, alias_down=down)


def net_aliases(outputs):
    return sum((-1 if out.alias_step_down else 1) for out in outputs if out.alias_step)


def test_false_verdict_steps_once_in_the_reported_direction():
    sequencer = Sequencer(enable=True)
    walk_to_fine(sequencer)
    out = sequencer.cycle(false_verdict(True))
    assert out.events == ["ALIAS_FIX"] and out.state == FINE and out.alias_step and out.alias_step_down
    quiet = [sequencer.cycle(SequencerInputs(sync_state=2)) for _ in range(8)]
    assert not any(item.alias_step for item in quiet)

    # the direction holds until the next fix
    assert all(item.alias_step_down for item in quiet)
    out = sequencer.cycle(false_verdict(False))
    assert out.alias_step and not out.alias_step_down and sequencer.fixes == 2
    assert not sequencer.cycle(SequencerInputs(sync_state=2)).alias_step_down


def test_verdict_in_the_cycle_of_the_pulse_is_ignored():
    sequencer = Sequencer(enable=True)
    walk_to_fine(sequencer)
    assert sequencer.cycle(false_verdict(False)).alias_step
    out = sequencer.cycle(false_verdict(True))
    assert not out.alias_step and not out.alias_step_down and out.events == [] and sequencer.fixes == 1
    sequencer.cycle(false_verdict(False))
    out = sequencer.cycle(SequencerInputs(sync_state=2, alias_valid=True))
    assert out.state == FINE and out.events == [] and sequencer.fixes == 2
    out = sequencer.cycle(SequencerInputs(sync_state=2, alias_valid=True))
    assert out.state == LOCKED and out.events == ["SEQ_LOCKED"]


def test_false_alarm_then_opposite_verdict_returns_to_entry_frequency():
    sequencer = Sequencer(enable=True)
    walk_to_fine(sequencer)
    outputs = [sequencer.cycle(false_verdict(False))]
    outputs += [sequencer.cycle(SequencerInputs(sync_state=2)) for _ in range(5)]
    assert net_aliases(outputs) == 1
    outputs.append(sequencer.cycle(false_verdict(True)))
    outputs += [sequencer.cycle(SequencerInputs(sync_state=2)) for _ in range(5)]
    assert net_aliases(outputs) == 0 and sequencer.fixes == 2 and sequencer.state == FINE
    out = sequencer.cycle(SequencerInputs(sync_state=2, alias_valid=True))
    assert out.state == LOCKED and out.events == ["SEQ_LOCKED"]


def test_fixes_in_one_direction_walk_one_alias_each():
    sequencer = Sequencer(enable=True, alias_limit=3)
    walk_to_fine(sequencer)
    outputs = []
    for _ in range(3):
        outputs.append(sequencer.cycle(false_verdict(True)))
        outputs.append(sequencer.cycle(SequencerInputs(sync_state=2)))
    assert net_aliases(outputs) == -3 and sum(out.alias_step for out in outputs) == 3
    assert [out.events for out in outputs[::2]] == [["ALIAS_FIX"]] * 3


def test_limit_restarts_and_frame_entry_clears_the_fixes():
    sequencer = Sequencer(enable=True, alias_limit=2)
    walk_to_fine(sequencer)
    for down in (False, True):
        sequencer.cycle(false_verdict(down))
        sequencer.cycle(SequencerInputs(sync_state=2))
    assert sequencer.fixes == 2 and sequencer.state == FINE
    out = sequencer.cycle(false_verdict(False))
    assert out.state == SETTLE and out.restart and out.events == ["SEQ_TIMEOUT"] and not out.alias_step
    assert sequencer.fixes == 0 and sequencer.restarts == 1
    # tim_lock of the cleared loop is not taken in the cycle of seq_restart
    assert sequencer.cycle(SequencerInputs(tim_lock=True)).state == SETTLE
    assert walk_to_fine(sequencer)[-1] == FINE and sequencer.fixes == 0
    out = sequencer.cycle(false_verdict(True))
    assert out.alias_step and out.alias_step_down and sequencer.fixes == 1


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
