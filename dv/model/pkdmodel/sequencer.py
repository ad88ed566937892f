# =============================================================================
# sequencer.py : cycle model of the acquisition sequencer
# =============================================================================
from dataclasses import dataclass, field

# =============================================================================
# States and register defaults
# =============================================================================
SETTLE = 0
CMA = 1
RDE = 2
FRAME = 3
FINE = 4
LOCKED = 5
MANUAL = 7
STATE_NAMES = {SETTLE: "SETTLE", CMA: "CMA", RDE: "RDE", FRAME: "FRAME", FINE: "FINE", LOCKED: "LOCKED",
               MANUAL: "MANUAL"}

TIMER_UNIT = 256
TIMER_MAX = 65535
TIMEOUT_SETTLE_RESET = 40
TIMEOUT_CMA_RESET = 192
TIMEOUT_RDE_RESET = 160
TIMEOUT_FINE_RESET = 40
ALIAS_LIMIT_RESET = 4
SYNC_HUNT = 0
SYNC_LOCK = 2


@dataclass
class SequencerInputs:
    """Inputs of one cycle; the pulses are high in that cycle only."""

    sync_state: int = SYNC_HUNT
    sync_xy_offset: int = 0
    tim_lock: bool = False
    freq_acq_done: bool = False
    alias_valid: bool = False
    alias_false: bool = False
    timed_out: bool = False
    restart_write: bool = False
    shift_passed: bool = True


@dataclass
class SequencerOutputs:
    state: int
    restart: bool = False
    out_enable: bool = False
    alias_step: bool = False
    alias_step_down: bool = False
    events: list = field(default_factory=list)


class Sequencer:
    """Transitions, FREQ_DONE, alias fixes and output enable, one cycle per call.

    The timer is left to the caller, which passes timed_out in the cycle that
    the specification gives for a timeout (three cycles after the beat that
    reaches it, as the new state shows). Row shifts are taken as passed when
    shift_passed is high.
    """

    def __init__(self, enable=False, alias_limit=ALIAS_LIMIT_RESET):
        self.enable = enable
        self.alias_limit = alias_limit
        self.reset()

    def reset(self):
        """aresetn: SETTLE with ENABLE, MANUAL without, and nothing pulses."""
        self.state = SETTLE if self.enable else MANUAL
        self.previous_sync = SYNC_HUNT
        self.freq_done = False
        self.fixes = 0
        self.pulses = []
        self.step_down = False
        self.shift_waiting = False
        self.restarts = 0

    def _enter(self, state, restart=False):
        self.state = state
        if restart:
            self.restarts += 1
            self.freq_done = False
            self.fixes = 0
            self.pulses = []
            self.shift_waiting = False

    def cycle(self, inputs):
        """Evaluate one cycle; the outputs are those seen in the next cycle."""
        events = []
        restart = False
        fell_to_hunt = inputs.sync_state == SYNC_HUNT and self.previous_sync != SYNC_HUNT
        self.previous_sync = inputs.sync_state
        found = inputs.sync_state != SYNC_HUNT or inputs.sync_xy_offset != 0
        # FREQ_DONE is taken as a register, so a pulse counts from the next cycle
        freq_done = self.freq_done
        if inputs.freq_acq_done:
            self.freq_done = True
        elif inputs.sync_state == SYNC_HUNT:
            self.freq_done = False
        state = self.state

        if not self.enable:
            if state != MANUAL:
                self._enter(MANUAL)
                self.freq_done = False
                self.fixes = 0
                self.pulses = []
                self.shift_waiting = False
            self.freq_done = False
        elif inputs.restart_write:
            self._enter(SETTLE, restart=True)
            restart = True
        elif state in (FRAME, FINE, LOCKED) and fell_to_hunt:
            if state == LOCKED:
                events.append("LOCK_LOSS")
            self._enter(RDE)
        elif state in (FINE, LOCKED) and inputs.alias_valid and not self.pulses:
            if not inputs.alias_false:
                if state == FINE:
                    self._enter(LOCKED)
                    events.append("SEQ_LOCKED")
            elif self.fixes < self.alias_limit:
                if state == LOCKED:
                    events.append("LOCK_LOSS")
                self.fixes += 1
                self.step_down = self.fixes % 2 == 0
                # pulses in cycles v + 1, v + 3, ..., one a pair of cycles
                self.pulses = [True, False] * (self.fixes - 1) + [True]
                self._enter(FINE)
                events.append("ALIAS_FIX")
            else:
                if state == LOCKED:
                    events.append("LOCK_LOSS")
                self._enter(SETTLE, restart=True)
                restart = True
                events.append("SEQ_TIMEOUT")
        elif state == MANUAL:
            self._enter(SETTLE)
        elif state == SETTLE and inputs.tim_lock:
            self._enter(CMA)
        elif state in (CMA, RDE) and found:
            self.shift_waiting = inputs.sync_xy_offset != 0
            self._enter(FRAME)
        elif state == FRAME and inputs.sync_state == SYNC_LOCK and freq_done and not self.shift_waiting:
            self.fixes = 0
            self._enter(FINE)
        elif state in (SETTLE, CMA, RDE, FRAME, FINE) and inputs.timed_out:
            self._enter(SETTLE, restart=True)
            restart = True
            events.append("SEQ_TIMEOUT")
        if self.state == FRAME and self.shift_waiting and inputs.shift_passed:
            self.shift_waiting = False
        if self.state != FINE:
            self.pulses = []
        step = self.pulses.pop(0) if self.pulses else False

        if self.state == MANUAL:
            out_enable = inputs.sync_state == SYNC_LOCK
        else:
            out_enable = self.state == LOCKED
        return SequencerOutputs(self.state, restart, out_enable, step, self.step_down, events)
