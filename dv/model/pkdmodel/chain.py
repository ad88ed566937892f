# =============================================================================
# chain.py : the whole receiver model in datapath order
# =============================================================================
from dataclasses import dataclass, field, replace

import numpy as np

from .beat import Settings, lanes_in_order
from .cond import CondControls, InputCond
from .demap import DemapModel
from .em import EmModel
from .eq_adapt import EqAdapt, window_mask
from .freq import CTRL_ALIAS, CTRL_STEP_ALIAS, CTRL_STEP_DOWN, FREQ_CTRL_RESET, FREQ_LOOP_RESET, AliasCheck, FreqRec
from .kalman import KalmanModel
from .mimo import MimoEq, centre_spike
from .phase_out import PhaseOutModel
from .regs import commit_errors
from .store import StoreModel
from .sync import LOCK, FrameSync, SyncControls
from .timing import STEP_NOMINAL, TIM_KI_RESET, TIM_KP_RESET, GardnerLoop, TimingRec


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
