# =============================================================================
# chain.py : the whole receiver model in datapath order
# =============================================================================
import bisect
import heapq
from collections import deque
from dataclasses import dataclass, field, replace

import numpy as np

from .beat import Settings, lanes_in_order
from .cond import CondControls, InputCond
from .demap import DemapModel
from .em import LATENCY as EM_LATENCY
from .em import EmModel
from .eq_adapt import EqAdapt, window_mask
from . import sequencer as sequencer_model
from .freq import (CTRL_ACQUIRE, CTRL_ALIAS, CTRL_LOOP, CTRL_STEP_ALIAS, CTRL_STEP_DOWN, FREQ_CTRL_RESET,
                   FREQ_LOOP_RESET, M_DATA_CYCLES, AliasCheck, FreqRec)
from .kalman import KalmanModel
from .mimo import MimoEq, centre_spike
from .phase_out import PhaseOutModel
from .regs import commit_errors
from .store import StoreModel, TimedStore
from .sync import HUNT_DECISION, LOCK, FrameSync, SyncControls
from .timing import SMOOTH_SHIFT, STEP_NOMINAL, TIM_KI_RESET, TIM_KP_RESET, U_W, GardnerLoop, TimingRec, saturate


# =============================================================================
# Controls
# =============================================================================
@dataclass
class Controls:
    cond: CondControls = field(default_factory=CondControls)
    tim_step: int = STEP_NOMINAL
    tim_enable: bool = False
    tim_kp_shift: int = TIM_KP_RESET
    tim_ki_shift: int = TIM_KI_RESET
    sync: SyncControls = field(default_factory=SyncControls)
    freq_step: int = 0
    freq_ctrl: int = FREQ_CTRL_RESET
    freq_loop: int = FREQ_LOOP_RESET
    n0_default: int = 10436
    n0_feedback: bool = False
    mon_avg_log2: int = 8


@dataclass
class ChainTrace:
    """Per-beat observations kept for tests that look inside the chain."""

    symbol_counts: list = field(default_factory=list)
    head_lanes: list = field(default_factory=list)
    tags: list = field(default_factory=list)
    pilots: list = field(default_factory=list)
    records: list = field(default_factory=list)
    n0_updates: list = field(default_factory=list)


# =============================================================================
# Model
# =============================================================================
class Chain:
    """pkd_rx from accepted input beats to output beats, with pkd_ctrl's banks."""

    def __init__(self, lanes=16, settings=None, controls=None, lof_delay_beats=3, keep_trace=False):
        self.lanes = lanes
        self.accepted = settings.with_recip() if settings is not None else Settings().with_recip()
        self.controls = controls or Controls()
        self.lof_delay_beats = lof_delay_beats
        self.keep_trace = keep_trace
        self.tap_i, self.tap_q = centre_spike()
        self.output = []
        self.archived = []
        self.demap = None
        self.adaptation = False
        self.adapt = None
        self.adapt_controls = []
        self.last_cycle = 0
        self.reset()

    # -------------------------------------------------------------------------
    # Resets and settings
    # -------------------------------------------------------------------------
    def reset(self):
        """aresetn: every unit restarts and both banks load from the last accepted set."""
        if self.demap is not None:
            self.archived.append(self.demap.superframes + self._open_superframe())
        self.banks = [self.accepted, self.accepted]
        self.active_epoch = 0
        self.pending = False
        self.cond = InputCond(self.lanes)
        self.timing = TimingRec(self.lanes)
        self.tim_loop = GardnerLoop(self.lanes)
        self.mimo = MimoEq(self.lanes)
        self.tap_i, self.tap_q = centre_spike()
        self.sync = FrameSync(self.lanes, banks=self.banks, lof_delay_beats=self.lof_delay_beats)
        self.freq = FreqRec(self.lanes)
        self.alias = AliasCheck(self.lanes)
        self._acquisition_reset()
        self.kalman = KalmanModel(self.banks[0], self.banks[1], self.controls.n0_default)
        self.store = StoreModel(self.lanes)
        self.em = EmModel(self.lanes)
        self.phase_out = PhaseOutModel(self.lanes)
        self.demap = DemapModel(self.lanes)
        self.lock_gen = 0
        self.beats_in = 0
        self.trace = ChainTrace()
        self.adapt = None
        if self.adaptation:
            self._start_adaptation()
        self._load_taps()

    def reset_registers(self):
        """presetn: the last accepted set returns to the register reset values."""
        self.accepted = Settings().with_recip()
        self.pending = False
        self.sync.commit_released()

    def commit(self, settings):
        """A commit request that is not held; returns the COMMIT_ERROR bits."""
        settings = settings.with_recip()
        errors = commit_errors(settings, self.banks[self.active_epoch], self.lanes)
        if errors:
            return errors
        free = self.active_epoch ^ 1
        self.banks[free] = settings
        self.accepted = settings
        self.kalman.commit(free, settings, self.controls.n0_default, n0_feedback=self.controls.n0_feedback)
        self.pending = True
        before = len(self.sync.events)
        self.sync.commit_pending()
        self._watch_flips(before)
        return 0

    def _watch_flips(self, before):
        for event in self.sync.events[before:]:
            if event.kind == "epoch_flip":
                self.active_epoch = event.detail["epoch"]
                self.pending = False
                self.sync.commit_released()
                self._load_taps()

    def set_controls(self, controls):
        self.controls = self._acquisition_controls(controls)

    def write_tap(self, output, source, tap, real, imag, cycle=None):
        if self.adapt is not None:
            when = self.last_cycle + 1 if cycle is None else cycle
            word = (real & 0xFFFF) | ((imag & 0xFFFF) << 16)
            self.adapt.tap_write(when, (output << 5) | (source << 4) | tap, word)
            return
        self.tap_i[output, source, tap] = real
        self.tap_q[output, source, tap] = imag
        self._load_taps()

    def _load_taps(self):
        if self.adapt is not None:
            bank = self.banks[self.active_epoch]
            self.adapt.set_taps_count(self.last_cycle, bank.eq_taps)
            self.adapt.set_format(self.last_cycle, bank.format)
            return
        keep = window_mask(self.banks[self.active_epoch].eq_taps)
        self.tap_i[..., ~keep] = 0
        self.tap_q[..., ~keep] = 0
        self.mimo.load(self.tap_i, self.tap_q)

    # -------------------------------------------------------------------------
    # Equalizer adaptation
    # -------------------------------------------------------------------------
    # With adaptation on, pkd_eq_adapt is modelled cycle by cycle, so every
    # beat needs its cycle and every control its cycle on the same count.
    def enable_adaptation(self):
        self.adaptation = True
        self._start_adaptation()

    def _start_adaptation(self):
        bank = self.banks[self.active_epoch]
        self.adapt = EqAdapt(self.lanes, bank.eq_taps, bank.format, keep_history=False)
        self.adapt.tap_i = self.tap_i.copy()
        self.adapt.tap_q = self.tap_q.copy()
        for cycle, name, value in self.adapt_controls:
            getattr(self.adapt, f"set_{name}")(cycle, value)

    def eq_control(self, cycle, name, value):
        """A live control of pkd_eq_adapt (eq_ctrl, eq_step, eq_block, eq_sing, seq_state) from cycle on."""
        self.adapt_controls.append((cycle, name, value))
        if self.adapt is not None:
            getattr(self.adapt, f"set_{name}")(cycle, value)

    def eq_status(self):
        return self.adapt.current_status() if self.adapt is not None else 0

    # -------------------------------------------------------------------------
    # Beats
    # -------------------------------------------------------------------------
    def step(self, in_beat, cycle=None):
        controls = self.controls
        self.last_cycle = self.beats_in if cycle is None else cycle
        cycle = self.last_cycle
        cond_beat = self.cond.step(in_beat, controls.cond)
        half_beat = self._timing_step(cond_beat, cycle)
        if self.adapt is not None:
            sym_beat = self.adapt.beat(self.last_cycle, half_beat)
        else:
            sym_beat = self.mimo.step(half_beat)

        before = len(self.sync.events)
        tagged = self.sync.step(sym_beat, controls.sync)
        self._watch_flips(before)
        derotated, pilot = self.freq.step(tagged, controls.freq_step, cycle, self.banks)

        if self.sync.lock_gen != self.lock_gen:
            self.lock_gen = self.sync.lock_gen
            self.kalman.set_lock_gen(self.lock_gen)
            self.store.set_lock_gen(self.lock_gen)

        self.store.beat(derotated)
        if pilot is not None:
            records = self.kalman.pilot(pilot.phase_x, pilot.phase_y, pilot.block_seq, pilot.sf,
                                        pilot.epoch, pilot.gen, controls.n0_default,
                                        n0_feedback=controls.n0_feedback)
            for record in records:
                self.store.record(record)
            if self.keep_trace:
                self.trace.pilots.append(pilot)
                self.trace.records.extend(records)

        out_enable = self.sync.state == LOCK
        rows = self.store.take()
        self._alias_rows(rows)
        if not out_enable:
            self.demap.monitor.empty()
        if not rows:
            self.demap.event(out_enable, self.lock_gen)
        for row in rows:
            em_row = self.em.row(row.beat, row.rec_head, row.rec_next, self.banks)
            for phase_row in self.phase_out.row(em_row, self.banks):
                self.output.extend(self.demap.row(phase_row, self.banks, out_enable, self.lock_gen,
                                                  avg_log2=controls.mon_avg_log2))
                self._monitor_events(self.demap.events)

        if self.keep_trace:
            self.trace.symbol_counts.append(bin(half_beat.lane_valid).count("1"))
            self.trace.head_lanes.append(half_beat.head_lane)
            self.trace.tags.append(tagged.tag)
        self.beats_in += 1
        return tagged

    def _monitor_events(self, events):
        reading = events.reading
        if reading is None:
            return
        requested = self.kalman.n0_update(reading.n0, reading.block, reading.gen, self.controls.n0_feedback)
        if self.keep_trace:
            self.trace.n0_updates.append((reading, requested))

    @property
    def monitor(self):
        return self.demap.monitor

    # -------------------------------------------------------------------------
    # Acquisition loops
    # -------------------------------------------------------------------------
    def _timing_step(self, cond_beat, cycle):
        controls = self.controls
        running = controls.tim_enable
        step = self.tim_loop.nco_step(cycle, controls.tim_step, running)
        half_beat = self.timing.step(cond_beat, step)
        self.tim_loop.beat(half_beat, cycle, controls.tim_step, running,
                           controls.tim_kp_shift, controls.tim_ki_shift)
        return half_beat

    def _acquisition_reset(self):
        controls = self.controls
        self.freq.reset(controls.freq_step)
        self.freq.ctrl = controls.freq_ctrl & ~(CTRL_STEP_ALIAS | CTRL_STEP_DOWN)
        self.freq.loop_word = controls.freq_loop
        self.alias.set_running(bool(controls.freq_ctrl & CTRL_ALIAS))
        self.alias_restarts_seen = 0
        self.status_at_writes = []

    def _acquisition_controls(self, controls):
        """Live controls of the loops; a FREQ_CTRL write with STEP_ALIAS steps once."""
        self.freq.flush()
        self.status_at_writes.append((self.freq.status(), self.alias.status()))
        self.freq.set_controls(controls.freq_step, controls.freq_ctrl, controls.freq_loop, self.banks)
        self.alias.set_running(bool(controls.freq_ctrl & CTRL_ALIAS))
        self._alias_restart()
        return replace(controls, freq_ctrl=controls.freq_ctrl & ~(CTRL_STEP_ALIAS | CTRL_STEP_DOWN))

    def _alias_restart(self):
        # Step writes that the fine loop did not make restart the average.
        if len(self.freq.alias_restarts) != self.alias_restarts_seen:
            self.alias_restarts_seen = len(self.freq.alias_restarts)
            if self.alias.running:
                self.alias.restart()

    def _alias_rows(self, rows):
        self._alias_restart()
        word = self.controls.freq_ctrl
        for row in rows:
            self.alias.row(row, self.banks, (word >> 8) & 0xF, (word >> 12) & 0xF)

    def run(self, beats):
        for in_beat in beats:
            self.step(in_beat)
        return self

    def take_output(self):
        out = self.output
        self.output = []
        return out

    def finished_superframes(self):
        return list(self.demap.superframes)

    def _open_superframe(self):
        return [self.demap.open] if self.demap.open is not None and self.demap.open.beats else []

    def segments(self):
        """Superframes between datapath resets, the last one open at the end of input."""
        return self.archived + [self.demap.superframes + self._open_superframe()]


def symbols_of(sym_beat):
    order = lanes_in_order(sym_beat.head_lane, sym_beat.lane_valid, sym_beat.i.shape[1])
    return np.array([[complex(sym_beat.i[pol, lane], sym_beat.q[pol, lane]) for lane in order]
                     for pol in range(2)])



# =============================================================================
# Equalizer input
# =============================================================================
def front_half_beats(beats, lanes=16, cond_controls=None, tim_step=None):
    """T/2 beats that conditioning and timing recovery make of input beats."""
    cond = InputCond(lanes)
    timing = TimingRec(lanes)
    controls = cond_controls or CondControls()
    step = STEP_NOMINAL if tim_step is None else tim_step
    return [timing.step(cond.step(in_beat, controls), step) for in_beat in beats]


# =============================================================================
# Chain under the acquisition sequencer
# =============================================================================
# Cycles after the input handshake at which a beat is at each unit
TIMING_AT = 5
EQ_AT = 15
EQ_OUT_AT = 22
SYNC_AT = 22
FREQ_AT = 28
STORE_AT = 35
PILOT_AT = 48
TIM_LOCK_DELAY = 19
# AGC_SETTLED and COND_GEAR reach the sequencer when the beat of their update
# reaches the equalizer.
COND_STATUS_DELAY = EQ_AT
TIM_UPDATE_DELAY = 17
TIM_NCO_CLEARED = 4
TIM_OUTPUT_EDGE = 18
TIM_RESULT_DELAY = 22
KALMAN_RECORD_DELAY = 24
ALIAS_VALID_DELAY = 17
ROW_SHIFT_PULSE_DELAY = 1
OUTPUT_DECISION_DELAY = EM_LATENCY + 19 + 9
# Cycles from s_valid of the demapper to the stage decision and to the monitors' window
DEMAP_DECISION_AT = 9
MONITOR_ADD_AT = 5
# Frame sync state changes after the beat that completes the deciding row
CONFIRM_FROM_ROW = 7
VERDICT_FROM_ROW = 9
LOF_FROM_ROW = 7
SYNC_CONFIRM = 1
# A beat at frame sync is tagged in the state of four cycles later, so it
# follows sync_enable of three cycles later.
TAG_ENABLE_DELAY = 3
# Beats kept for a change of sync_enable, which reaches back to the beats
# whose decisions fall in its cycle
JOURNAL_CYCLES = HUNT_DECISION[1] + 2


@dataclass
class SyncEntry:
    """A beat at frame sync, with what it changed, so it can be taken again."""

    cycle: int
    sym_beat: object
    tagged: list
    state: tuple = None
    rows: int = 0
    levels: tuple = None


class Level:
    """A level signal as changes from a cycle on."""

    def __init__(self, initial):
        self.cycles = [-(1 << 40)]
        self.values = [initial]

    def set(self, cycle, value):
        while len(self.cycles) > 1 and self.cycles[-1] >= cycle:
            self.cycles.pop()
            self.values.pop()
        if self.values[-1] != value:
            self.cycles.append(cycle)
            self.values.append(value)

    def at(self, cycle):
        return self.values[bisect.bisect_right(self.cycles, cycle) - 1]

    def changes(self):
        return list(zip(self.cycles[1:], self.values[1:]))

    def changes_between(self, first, last):
        """Cycles from first to last in which the value changes."""
        low = bisect.bisect_left(self.cycles, first, 1)
        high = bisect.bisect_right(self.cycles, last, 1)
        return self.cycles[low:high]

    def snapshot(self):
        return list(self.cycles), list(self.values)

    def restore(self, snapshot):
        self.cycles, self.values = list(snapshot[0]), list(snapshot[1])


class SequencedChain(Chain):
    """The chain with pkd_ctrl's sequencer driving the units, cycle by cycle.

    Every unit runs at the cycle at which the beat is at its input, counted
    from the input handshake, and the sequencer is evaluated once a cycle
    after the units. The equalizer adapts cycle by cycle, so adaptation is
    always on. reset_cycle is the first cycle with aresetn high, which sets
    the phase bit of the store.

    Frame sync runs on each beat when the beat reaches it, before the
    sequencer has decided the cycles in which the beat's decisions fall. A
    change of sync_enable therefore takes the beats of the last few cycles
    again from their saved state, with the new level in those cycles.
    """

    def __init__(self, lanes=16, settings=None, controls=None, lof_delay_beats=3, keep_trace=False,
                 timeouts=None, alias_limit=sequencer_model.ALIAS_LIMIT_RESET, reset_cycle=0):
        self.reset_cycle = reset_cycle
        self.seq_timeouts = dict(timeouts or {})
        self.seq_alias_limit = alias_limit
        self.sequencer = None
        super().__init__(lanes, settings, controls, lof_delay_beats, keep_trace)
        self.enable_adaptation()

    def reset(self):
        super().reset()
        self.sequencer = sequencer_model.Sequencer(True, self.seq_alias_limit, self.seq_timeouts)
        self.sequencer.set_frame_length(self.banks[self.active_epoch].length)
        self.tasks = []
        self.task_count = 0
        self.now = None
        self.state_level = Level(self.sequencer.state)
        self.status_level = Level(self.sequencer.status())
        self.sync_level = Level(0)
        self.offset_level = Level(0)
        self.gen_level = Level(0)
        self.lock_level = Level(False)
        self.cond_level = Level((False, 0))
        self.eq_lanes = {}
        self.alias_pulses = {}
        self.restart_writes = set()
        self.restart_cycles = []
        self.restarts_applied = 0
        self.loop_restarts_applied = 0
        self.alias_restarts = []
        self.row_cycles = []
        self.timed_store = TimedStore(self.lanes, self.reset_cycle)
        self.last_output = -(1 << 40)
        self.output_busy = None
        self.freq_mode = None
        self.freq.loop_at = lambda when: self.state_level.at(when) in (sequencer_model.FINE, sequencer_model.LOCKED)
        self.seq_events = []
        self.row_shifts = []
        self.row_log = []
        self.record_log = []
        self.sync_journal = deque()
        self.sync_falls = []
        self.monitor_checked = -(1 << 40)
        self.sync.enabled_at = self._sync_enabled_at
        if self.adapt is not None:
            self.adapt.set_seq_state(self.last_cycle, self.sequencer.state)

    def enable_adaptation(self):
        super().enable_adaptation()
        self.adapt.set_seq_state(0, self.sequencer.state)

    # -------------------------------------------------------------------------
    # Scheduler
    # -------------------------------------------------------------------------
    def _push(self, cycle, action, *args):
        self.task_count += 1
        heapq.heappush(self.tasks, (cycle, self.task_count, action, args))

    def _run_until(self, last):
        if self.now is None:
            self.now = min(last, self.tasks[0][0] if self.tasks else last) - 1
        while self.now < last:
            cycle = self.now + 1
            self._cycle_start(cycle)
            self._store_lock_gen(cycle)
            while self.tasks and self.tasks[0][0] <= cycle:
                _, _, action, args = heapq.heappop(self.tasks)
                action(cycle, *args)
            self._store_cycle(cycle)
            if self.output_busy != cycle:
                self._output_event(cycle)
            self._sequencer_cycle(cycle)
            self.now = cycle

    def finish(self, margin=400):
        """Run every unit and the sequencer past the last scheduled task."""
        while self.tasks:
            self._run_until(max(task[0] for task in self.tasks))
        if self.now is not None:
            self._run_until(self.now + margin)
        self.freq.flush(until=self.now)

    def segments(self):
        self.finish()
        return super().segments()

    def seq_restart_write(self, cycle):
        """SEQ_CTRL written with RESTART and ENABLE, first access cycle."""
        self.restart_writes.add(cycle + 1)

    # -------------------------------------------------------------------------
    # Beats
    # -------------------------------------------------------------------------
    def step(self, in_beat, cycle=None):
        self.last_cycle = self.beats_in if cycle is None else cycle
        accepted = self.last_cycle
        self.beats_in += 1
        self._push(accepted + EQ_AT, self._front, in_beat, accepted)
        self._run_until(accepted + EQ_AT)

    def _front(self, cycle, in_beat, accepted):
        timing_cycle = accepted + TIMING_AT
        loop = self.tim_loop
        # After a restart in cycle r the NCO takes tim_step from beats entering
        # in r + 4. A beat whose u falls at the edge of the clear loses it,
        # and every u written after that edge reaches the NCO.
        while self.restarts_applied < len(self.restart_cycles) \
                and self.restart_cycles[self.restarts_applied] + TIM_NCO_CLEARED <= timing_cycle:
            restart = self.restart_cycles[self.restarts_applied]
            loop.pending = deque(item for item in loop.pending
                                 if item[0] - TIM_RESULT_DELAY + TIM_OUTPUT_EDGE > restart)
            loop.loop_output = 0
            self.restarts_applied += 1
        cond_beat = self.cond.step(in_beat, self.controls.cond)
        self.cond_level.set(accepted + COND_STATUS_DELAY, self.cond.status())
        running = self.state_level.at(timing_cycle) != sequencer_model.MANUAL
        step = loop.nco_step(timing_cycle, self.controls.tim_step, running)
        half_beat = self.timing.step(cond_beat, step)
        self._push(timing_cycle + TIM_UPDATE_DELAY, self._loop_update, half_beat, timing_cycle, running)
        sym_beat = self.adapt.beat(cycle, half_beat)
        lanes = bin(sym_beat.lane_valid).count("1")
        self.eq_lanes[accepted + EQ_OUT_AT] = lanes
        if self.keep_trace:
            self.trace.symbol_counts.append(bin(half_beat.lane_valid).count("1"))
            self.trace.head_lanes.append(half_beat.head_lane)
        self._push(accepted + SYNC_AT, self._sync, sym_beat, accepted)

    def _loop_update(self, cycle, half_beat, timing_cycle, running):
        """The loop takes a beat's detector terms when F takes its update, so a restart clears the state first."""
        loop = self.tim_loop
        # The clear at the edge that ends cycle r wins over the updates made
        # at that edge. F of the beat that enters in r - 16 is lost, while its
        # I and averages, made an edge later, start from zero. The beat that
        # enters in r - 17 keeps its F update, loses its I and averages, and
        # forms u from its own e_p and the cleared I.
        after = [restart for restart in self.restart_cycles if restart < cycle]
        lose_f = False
        if len(after) > self.loop_restarts_applied:
            self.loop_restarts_applied = len(after)
            lose_f = after[-1] == cycle - 1
            loop.integrator = 0
            loop.output = 0
            loop.average_q = 0
            loop.average_w = 0
            loop.lock = False
            if not lose_f:
                loop.smoothed = 0
        readings = len(loop.readings)
        loop.beat(half_beat, timing_cycle, self.controls.tim_step, running,
                  self.controls.tim_kp_shift, self.controls.tim_ki_shift)
        if lose_f and running:
            loop.smoothed = 0
            loop.output = saturate(loop.integrator >> 16, U_W)
            loop.pending[-1] = (loop.pending[-1][0], loop.output)
        elif cycle in self.restart_cycles and running:
            proportional = (loop.smoothed >> (SMOOTH_SHIFT + loop.lanes_shift)) >> self.controls.tim_kp_shift
            loop.output = saturate(proportional, U_W)
            loop.pending[-1] = (loop.pending[-1][0], loop.output)
        lock_cycle = timing_cycle + TIM_LOCK_DELAY
        cleared = any(restart < lock_cycle for restart in self.restart_cycles[self.loop_restarts_applied:])
        if len(loop.readings) > readings and not cleared:
            self.lock_level.set(lock_cycle, loop.readings[-1].lock)

    def _sync(self, cycle, sym_beat, accepted):
        entry = SyncEntry(cycle, sym_beat, [None])
        self.sync_journal.append(entry)
        while self.sync_journal[0].cycle < cycle - JOURNAL_CYCLES:
            self.sync_journal.popleft()
        self._sync_beat(entry)
        self._push(accepted + FREQ_AT, self._back, entry.tagged, accepted)

    def _sync_beat(self, entry):
        sync = self.sync
        cycle = entry.cycle
        entry.state = sync.snapshot()
        entry.rows = len(self.row_cycles)
        entry.levels = tuple(level.snapshot() for level in (self.sync_level, self.offset_level, self.gen_level))
        confirmation = sync.confirmation
        lof_before = sync.lof_at_beat
        before = len(sync.events)
        rows = (sync.history.size + len(entry.sym_beat.symbol_order())) // self.lanes
        while len(self.row_cycles) < rows:
            self.row_cycles.append(cycle)
        enable = self._sync_enable(cycle + TAG_ENABLE_DELAY)
        tagged = sync.step(entry.sym_beat, replace(self.controls.sync, enable=enable))
        self._watch_flips(before)

        for event in sync.events[before:]:
            if event.kind in ("confirm", "offset", "match_held_off"):
                # a match clears sync_xy_offset even when the hold-off keeps it from confirmation
                when = self.row_cycles[event.symbol // self.lanes + 1] + CONFIRM_FROM_ROW
                self.offset_level.set(when, event.detail.get("delta", 0))
                if event.kind == "confirm":
                    self.sync_level.set(when, SYNC_CONFIRM)
            elif event.kind in ("lock", "confirm_failed"):
                last_pilot_row = confirmation["points"][-1] // self.lanes
                when = self.row_cycles[last_pilot_row + 7] + VERDICT_FROM_ROW
                self.sync_level.set(when, LOCK if event.kind == "lock" else 0)
            elif event.kind == "lof" and event.detail["held"]:
                fall = max((change for change in self.sync_falls if change <= cycle + TAG_ENABLE_DELAY),
                           default=cycle + TAG_ENABLE_DELAY)
                self.gen_level.set(fall + 1, event.detail["lock_gen"])
        if lof_before is None and sync.lof_at_beat is not None:
            self.sync_level.set(cycle + LOF_FROM_ROW, 0)
            self.gen_level.set(cycle + LOF_FROM_ROW, (sync.lock_gen + 1) % 8)
        entry.tagged[0] = tagged

    def _sync_enable(self, cycle):
        return sequencer_model.sync_enable(self.state_level.at(cycle), self.controls.sync.enable)

    def _sync_enabled_at(self, row, delay):
        return self._sync_enable(self.row_cycles[row] + delay)

    def _sync_enable_change(self, change):
        """sync_enable changes in cycle change: the beats whose decisions fall from then on are taken again."""
        sync = self.sync
        fall = not self._sync_enable(change)
        if fall:
            self.sync_falls.append(change)
        window = [entry for entry in self.sync_journal if entry.cycle >= change - HUNT_DECISION[1]]
        if window:
            first = window[0]
            undone = sync.events[first.state[2]:]
            if any(event.kind == "epoch_flip" for event in undone):
                raise NotImplementedError(f"sync_enable changes in cycle {change}, after an epoch flip that the "
                                          "beats taken again would repeat")
            sync.restore(first.state)
            del self.row_cycles[first.rows:]
            for level, saved in zip((self.sync_level, self.offset_level, self.gen_level), first.levels):
                level.restore(saved)
            for entry in window:
                self._sync_beat(entry)
        if fall:
            # without a beat tagged after the change, the hold is made here
            before = len(sync.events)
            sync.hold()
            for event in sync.events[before:]:
                self.gen_level.set(change + 1, event.detail["lock_gen"])
            self.sync_level.set(change + 1, 0)
            self.offset_level.set(change + 1, 0)

    def _derotate(self, cycle, tagged):
        """Frequency recovery takes the beat at s_valid in cycle and its training at m_data."""
        derotated, pilot = self.freq.step(tagged, self.controls.freq_step, cycle, self.banks, collect=False)
        self._push(cycle + M_DATA_CYCLES, self._collect, derotated)
        return derotated, pilot

    def _collect(self, cycle, derotated):
        self.freq.collect(derotated, cycle)

    def _back(self, cycle, tagged, accepted):
        # frame sync may take the beat again until this cycle
        tagged = tagged[0]
        derotated, pilot = self._derotate(cycle, tagged)
        if self.sync.lock_gen != self.lock_gen:
            self.lock_gen = self.sync.lock_gen
            self.kalman.set_lock_gen(self.lock_gen)
        self._push(accepted + STORE_AT, self._store_beat, derotated)
        if pilot is not None:
            records = self.kalman.pilot(pilot.phase_x, pilot.phase_y, pilot.block_seq, pilot.sf,
                                        pilot.epoch, pilot.gen, self.controls.n0_default,
                                        n0_feedback=self.controls.n0_feedback)
            # Windows launched by one pilot wait one cycle each in the launch queue.
            for index, record in enumerate(records):
                self._push(accepted + PILOT_AT + KALMAN_RECORD_DELAY + index, self._store_record, record)
            if self.keep_trace:
                self.trace.pilots.append(pilot)
                self.trace.records.extend(records)
        if self.keep_trace:
            self.trace.tags.append(tagged.tag)

    # -------------------------------------------------------------------------
    # Store
    # -------------------------------------------------------------------------
    def _store_beat(self, cycle, derotated):
        self.timed_store.beat(cycle, derotated)

    def _store_record(self, cycle, record):
        # A record of another generation than lock_gen is dropped by the smoother.
        if record.gen == self.timed_store.lock_gen:
            self.record_log.append((cycle, record.gen, record.block_seq))
        self.timed_store.record(cycle, record)

    def _store_lock_gen(self, cycle):
        store = self.timed_store
        before = len(store.dropped)
        store.set_lock_gen(cycle, self.gen_level.at(cycle))
        self.row_log += [(cycle, row.tag.gen, row.tag.block_seq, False) for row in store.dropped[before:]]

    def _store_cycle(self, cycle):
        """Rows that leave in cycle are at m_valid in the next."""
        for row in self.timed_store.cycle(cycle):
            self._push(cycle + 1, self._row, row)

    def _row(self, cycle, row):
        self.row_log.append((cycle, row.tag.gen, row.tag.block_seq, True))
        while self.alias_restarts and self.alias_restarts[0] <= cycle:
            restart = self.alias_restarts.pop(0)
            if self.alias.running:
                self.alias.restart(restart == cycle)
        fine = self.state_level.at(cycle) == sequencer_model.FINE
        self.alias.set_running(fine, fine and self.state_level.at(cycle - 1) != sequencer_model.FINE)
        word = self.controls.freq_ctrl
        verdicts = len(self.alias.verdicts)
        self.alias.row(row, self.banks, (word >> 8) & 0xF, (word >> 12) & 0xF)
        if len(self.alias.verdicts) > verdicts:
            verdict = self.alias.verdicts[-1]
            self.alias_pulses[cycle + ALIAS_VALID_DELAY] = (verdict.false_lock, verdict.down)
        em_row = self.em.row(row.beat, row.rec_head, row.rec_next, self.banks)
        for phase_row in self.phase_out.row(em_row, self.banks):
            self.last_output = max(cycle + OUTPUT_DECISION_DELAY, self.last_output + 1)
            self._push(self.last_output, self._output_row, phase_row)

    def _output_row(self, cycle, phase_row):
        self.output_busy = cycle
        arrival = cycle - DEMAP_DECISION_AT
        added = arrival + MONITOR_ADD_AT
        self._monitor_clears(added)
        gate = (self.gen_level.at(arrival), self._out_enable(arrival),
                self._enabled_throughout(arrival, added) and phase_row.tag.gen == self.gen_level.at(added))
        self.output.extend(self.demap.row(phase_row, self.banks, self._out_enable(cycle), self.gen_level.at(cycle),
                                          avg_log2=self.controls.mon_avg_log2, monitor_gate=gate))
        self._monitor_events(self.demap.events)

    def _output_event(self, cycle):
        """A cycle with no row at the demapper's decision."""
        self.demap.event(self._out_enable(cycle), self.gen_level.at(cycle))

    def _out_enable(self, cycle):
        """seq_out_enable: LOCKED, or frame lock in MANUAL."""
        state = self.state_level.at(cycle)
        if state == sequencer_model.MANUAL:
            return self.sync_level.at(cycle) == LOCK
        return state == sequencer_model.LOCKED

    def _enabled_throughout(self, first, last):
        points = {first}
        points.update(self.state_level.changes_between(first + 1, last))
        points.update(self.sync_level.changes_between(first + 1, last))
        return all(self._out_enable(point) for point in points)

    def _monitor_clears(self, last):
        """The monitors drop their window in every cycle up to last with out_enable low or a new lock_gen.

        Rows reach the window in stream order, so the cycles since the last
        row's window cycle are taken when the next row gets there.
        """
        first = self.monitor_checked + 1
        if first > last:
            return
        self.monitor_checked = last
        if self.gen_level.changes_between(first, last) or not self._enabled_throughout(first, last):
            self.demap.monitor.empty()

    # -------------------------------------------------------------------------
    # Sequencer
    # -------------------------------------------------------------------------
    def _freq_mode(self, cycle):
        state = self.state_level.at(cycle)
        return state == sequencer_model.FRAME, state in (sequencer_model.FINE, sequencer_model.LOCKED)

    def _freq_ctrl(self, mode):
        freq = self.freq
        freq.ctrl = (freq.ctrl & ~(CTRL_ACQUIRE | CTRL_LOOP)) | (CTRL_ACQUIRE if mode[0] else 0) \
            | (CTRL_LOOP if mode[1] else 0)

    def _cycle_start(self, cycle):
        """Frequency recovery runs the functions of the cycle's state."""
        freq = self.freq
        mode = self._freq_mode(cycle)
        if mode != self.freq_mode:
            acquiring = (self.freq_mode or (False,))[0]
            if mode[0] and not acquiring:
                freq.applied = False
            if acquiring and not mode[0] and freq.pending():
                freq.end_pending(cycle)
            if not mode[1]:
                freq.e_last = 0
            self.freq_mode = mode
        self._freq_ctrl(mode)

    def _freq_writes(self, cycle):
        """Step writes of the cycle before, and whether an estimate was written then."""
        # A step written in cycle w applies from the beat at cycle w + 2, so
        # the writes of the last cycle are taken once that cycle's beat has
        # passed, each under the functions that ran in its own cycle.
        self._freq_ctrl(self._freq_mode(cycle - 1))
        self.freq.flush(until=cycle - 1)
        self._freq_ctrl(self.freq_mode)
        return any(entry[0] == cycle - 1 and entry[2] for entry in self.freq.estimates[-2:])

    def _sequencer_cycle(self, cycle):
        sequencer = self.sequencer
        applied = self._freq_writes(cycle)
        verdict = self.alias_pulses.pop(cycle, None)
        agc_settled, cond_gear = self.cond_level.at(cycle)
        inputs = sequencer_model.SequencerInputs(
            agc_settled=agc_settled, cond_gear=cond_gear,
            sync_state=self.sync_level.at(cycle), sync_xy_offset=self.offset_level.at(cycle),
            tim_lock=self.lock_level.at(cycle), freq_acq_done=applied,
            alias_valid=verdict is not None, alias_false=bool(verdict and verdict[0]),
            alias_down=bool(verdict and verdict[1]),
            restart_write=cycle in self.restart_writes, eq_lanes=self.eq_lanes.pop(cycle, 0),
            eq_converged=self.adapt.eq_converged(cycle))
        sequencer.set_frame_length(self.banks[self.active_epoch].length)
        before = sequencer.state
        out = sequencer.cycle(inputs)
        shown = cycle + 1
        if out.eq_restart:
            self.adapt.seq_restart(shown)
        if out.state != before or out.restart or out.eq_restart:
            enable = self._sync_enable(cycle)
            self.state_level.set(shown, out.state)
            self.adapt.set_seq_state(shown, out.state)
            self.seq_events.append((shown, out.state, out.restart, list(out.events)))
            if self._sync_enable(shown) != enable:
                self._sync_enable_change(shown)
        elif out.events:
            self.seq_events.append((shown, out.state, out.restart, list(out.events)))
        if out.restart:
            self.restart_cycles.append(shown)
            self.adapt.seq_restart(shown)
            self.freq.schedule(shown, "restart")
            self.alias_restarts.append(shown + 1)
            self.lock_level.set(shown + 1, False)
        if out.alias_step:
            self.freq.schedule(shown, "alias", (out.alias_step_down, self.banks))
            self.alias_restarts.append(shown + 1)
        if out.row_shift:
            # pkd_ctrl passes the request in the cycle that shows it and pulses
            # row_shift from a register, one cycle later
            self.adapt.row_shift(shown + ROW_SHIFT_PULSE_DELAY, out.row_shift_symbols)
            self.row_shifts.append((shown + ROW_SHIFT_PULSE_DELAY, out.row_shift_symbols))
        self.status_level.set(shown, sequencer.status())

    def entries(self):
        """(cycle, state) of every state entered, with FINE again after an alias fix and SETTLE after a restart."""
        return [(cycle, state) for cycle, state, restart, events in self.seq_events
                if restart or "ALIAS_FIX" in events or "SEQ_TIMEOUT" in events
                or state != self.state_level.at(cycle - 1)]
