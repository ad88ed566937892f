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
TIMEOUT_FINE_RESET = 96
FRAME_TIMEOUT_EXTRA = 16
ALIAS_LIMIT_RESET = 4
SYNC_HUNT = 0
SYNC_LOCK = 2
HELD_STATES = (SETTLE, CMA)


def sync_enable(state, register_enable=True):
    """sync_enable as pkd_ctrl drives it, low in SETTLE and CMA whatever SYNC_CTRL.ENABLE holds."""
    return bool(register_enable) and state not in HELD_STATES


@dataclass
class SequencerInputs:
    """Inputs of one cycle; the pulses are high in that cycle only."""

    sync_state: int = SYNC_HUNT
    sync_xy_offset: int = 0
    tim_lock: bool = False
    agc_settled: bool = True
    cond_gear: int = 0
    freq_acq_done: bool = False
    alias_valid: bool = False
    alias_false: bool = False
    alias_down: bool = False
    timed_out: bool = False
    restart_write: bool = False
    shift_passed: bool = True
    eq_lanes: int = 0
    eq_converged: bool = False


@dataclass
class SequencerOutputs:
    state: int
    restart: bool = False
    out_enable: bool = False
    alias_step: bool = False
    alias_step_down: bool = False
    events: list = field(default_factory=list)
    row_shift: bool = False
    row_shift_symbols: int = 0
    eq_restart: bool = False


# =============================================================================
# Symbol timer
# =============================================================================
class SymbolTimer:
    """Lane count, 8-bit prescaler and unit count, each a register."""

    def __init__(self):
        self.clear()

    def clear(self):
        self.lanes = 0
        self.prescaler = 0
        self.units = 0

    def clock(self, eq_lanes):
        total = self.prescaler + self.lanes
        self.prescaler = total % TIMER_UNIT
        self.units = min(self.units + total // TIMER_UNIT, TIMER_MAX)
        self.lanes = eq_lanes


# =============================================================================
# Sequencer
# =============================================================================
class Sequencer:
    """Transitions, timer, FREQ_DONE, row shift, alias fixes and output enable, one cycle per call.

    eq_lanes is the lane count of the beat at the equalizer output in the
    cycle. timed_out forces a timeout in the cycle, for tests that leave the
    timer out. shift_passed says that the tap bank can take a request in the
    next cycle, so a row shift is pulsed in the first cycle of FRAME when it
    is high in the cycle that enters FRAME.
    """

    def __init__(self, enable=False, alias_limit=ALIAS_LIMIT_RESET, timeouts=None):
        self.enable = enable
        self.alias_limit = alias_limit
        self.timeouts = {SETTLE: TIMEOUT_SETTLE_RESET, CMA: TIMEOUT_CMA_RESET, RDE: TIMEOUT_RDE_RESET,
                         FRAME: 0, FINE: TIMEOUT_FINE_RESET}
        self.timeouts.update(timeouts or {})
        self.timer = SymbolTimer()
        self.reset()

    def set_frame_length(self, length):
        """FRAME timeout from L = M·P of the active bank."""
        self.timeouts[FRAME] = -(-length // 128) + FRAME_TIMEOUT_EXTRA

    def timed_out(self):
        limit = self.timeouts.get(self.state, 0)
        return limit != 0 and self.timer.units >= limit

    def status(self):
        """SEQ_STATUS as the register shows it."""
        return (self.state | (int(self.freq_done) << 4) | (int(self.shift_waiting) << 5)
                | (int(self.agc_settled) << 6) | ((self.fixes & 0xF) << 8) | ((self.cond_gear & 0x7) << 12)
                | (self.timer.units << 16))

    def reset(self):
        """aresetn: SETTLE with ENABLE, MANUAL without, and nothing pulses."""
        self.state = SETTLE if self.enable else MANUAL
        self.previous_sync = SYNC_HUNT
        self.freq_done = False
        self.fixes = 0
        self.stepping = False
        self.step_down = False
        self.shift_waiting = False
        self.shift_symbols = 0
        self.restarts = 0
        self.agc_settled = False
        self.cond_gear = 0
        self.restart_shown = False
        self.pulses_shown = (False, False)
        self.timer.clear()

    def _enter(self, state, restart=False):
        self.state = state
        if restart:
            self.restarts += 1
            self.freq_done = False
            self.fixes = 0
            self.shift_waiting = False

    def cycle(self, inputs):
        """Evaluate one cycle; the outputs are those seen in the next cycle."""
        events = []
        restart = False
        eq_restart = False
        step = False
        # A pulse decided in the last evaluation is high in this cycle, and one
        # decided in the evaluation before it was high in the last cycle.
        settled = inputs.tim_lock and inputs.agc_settled and not self.restart_shown
        converged = inputs.eq_converged and not any(self.pulses_shown)
        self.agc_settled = inputs.agc_settled
        self.cond_gear = inputs.cond_gear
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
        fixes = self.fixes
        timed_out = inputs.timed_out or self.timed_out()
        shift_now = state == FRAME and self.shift_waiting and inputs.shift_passed
        entered_frame = False

        if state == LOCKED and (not self.enable or inputs.restart_write):
            events.append("LOCK_LOSS")
        if not self.enable:
            if state != MANUAL:
                self._enter(MANUAL)
                self.freq_done = False
                self.fixes = 0
                self.shift_waiting = False
            self.freq_done = False
        elif inputs.restart_write:
            self._enter(SETTLE, restart=True)
            restart = True
        elif state in (FRAME, FINE, LOCKED) and fell_to_hunt:
            if state == LOCKED:
                events.append("LOCK_LOSS")
            self._enter(RDE)
        elif state in (FINE, LOCKED) and inputs.alias_valid and not self.stepping:
            if not inputs.alias_false:
                if state == FINE:
                    self._enter(LOCKED)
                    events.append("SEQ_LOCKED")
            elif self.fixes < self.alias_limit:
                if state == LOCKED:
                    events.append("LOCK_LOSS")
                self.fixes += 1
                self.step_down = inputs.alias_down
                step = True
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
        elif state == SETTLE and settled:
            self._enter(CMA)
        elif state == CMA and converged:
            self._enter(RDE)
        elif state == RDE and found:
            self.shift_waiting = inputs.sync_xy_offset != 0
            self.shift_symbols = inputs.sync_xy_offset
            self._enter(FRAME)
            entered_frame = True
            shift_now = self.shift_waiting and inputs.shift_passed
        elif state == FRAME and inputs.sync_state == SYNC_LOCK and freq_done and not self.shift_waiting:
            self.fixes = 0
            self._enter(FINE)
        elif state in (CMA, RDE) and timed_out:
            self.restarts += 1
            self._enter(CMA)
            eq_restart = True
            events.append("SEQ_TIMEOUT")
        elif state in (SETTLE, FRAME, FINE) and timed_out:
            self._enter(SETTLE, restart=True)
            restart = True
            events.append("SEQ_TIMEOUT")
        row_shift = shift_now and self.state == FRAME and (state == FRAME or entered_frame)
        if row_shift:
            self.shift_waiting = False
        elif self.state != state:
            self.shift_waiting = self.shift_waiting and self.state == FRAME
        self.stepping = step
        self.restart_shown = restart
        self.pulses_shown = (restart or eq_restart, self.pulses_shown[0])

        if self.state == MANUAL or self.state != state or self.fixes != fixes or restart or eq_restart:
            self.timer.clear()
        else:
            self.timer.clock(inputs.eq_lanes)

        if self.state == MANUAL:
            out_enable = inputs.sync_state == SYNC_LOCK
        else:
            out_enable = self.state == LOCKED
        return SequencerOutputs(self.state, restart, out_enable, step, self.step_down, events,
                                row_shift, self.shift_symbols, eq_restart)
