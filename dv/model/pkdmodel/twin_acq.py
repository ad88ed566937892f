# =============================================================================
# twin_acq.py : double-precision twin of acquisition and tracking
# =============================================================================
import heapq
from collections import deque
from dataclasses import dataclass, field

import numpy as np

from . import twin, twin_chain
from .frame import KIND_DATA, FrameLayout, known_point_exact

SETTLE, CMA, RDE, FRAME, FINE, LOCKED = range(6)
HELD_STATES = (SETTLE, CMA)
STATE_NAMES = ("SETTLE", "CMA", "RDE", "FRAME", "FINE", "LOCKED")
FROZEN, MODE_CMA, MODE_RDE, MODE_DD = range(4)
HUNT, CONFIRM, LOCK = range(3)

TAPS = 15
CENTRE = 7
SPIKE = 16384.0
OUTPUT_SCALE = 4096.0
REGRESSOR_SCALE = 16.0
TRAIN_LEN = 64
STEP_ONE = 2.0**22
STEP_MIN = 0x43C000
STEP_MAX = 0x44C000
SYMBOL_ENERGY = 512.0**2
TIMER_UNIT = 256
HOLD_OFF = 8192
N0_DISTANCE = 8192
ALIAS_SKIP_ROWS = 256

# Delays in beats from the beat at the equalizer input, one beat a cycle
TIMING_LOOP_DELAY = 22
BLIND_TERM_DELAY = 16
UPDATE_AFTER_TERM = 2
ROW_AFTER_BEAT = 28
ROW_AFTER_PILOT = 62
DD_TERM_AFTER_ROW = 77
MONITOR_AFTER_ROW = 77
WINDOW_AFTER_MONITOR = 5
FINE_STEP_AFTER_PILOT = 26
TRAINING_STEP_AFTER_LAST = 184
ALIAS_VERDICT_AFTER_ROW = 17
RELOAD_DELAY = 9
SING_RELOAD_DELAY = 10
SHIFT_DELAY = 2


# =============================================================================
# Settings
# =============================================================================
@dataclass
class AcqSettings:
    """Register values that the twin follows, at their reset values unless set."""

    tim_step: int = 0x444444
    tim_kp_shift: int = 1
    tim_ki_shift: int = 13
    freq_step: int = 0
    freq_kp: int = 0
    freq_ki: int = 6
    alias_length: int = 8
    alias_threshold: int = 2
    cma_shift: int = 4
    rde_shift: int = 5
    dd_shift: int = 8
    pilot_gain: int = 2
    block: int = 16
    sing_enable: bool = True
    sing_training: bool = True
    sing_log_terms: int = 8
    sing_threshold: int = 128
    conv_log_terms: int = 7
    conv_threshold: int = 84
    conv_hold: int = 4
    conv_settle: int = 4
    conv_ceiling: int = 94
    ref_scale: int = 12
    track_shift: int = 6
    settle: int = 1
    timeout_settle: int = 40
    timeout_cma: int = 192
    timeout_rde: int = 160
    timeout_fine: int = 96
    alias_limit: int = 4
    n0_default: float = 10436.0
    n0_feedback: bool = True
    avg_log2: int = 8


@dataclass
class AcqConfig:
    lanes: int = 16
    fmt: int = 2
    p: int = 32
    m: int = 32
    k: int = 2
    em_iter: int = 2
    em_cand: int = 1
    ma_len: int = 7
    pn_var: float = 2.0 * np.pi * 1e-4
    settings: AcqSettings = field(default_factory=AcqSettings)
    condition: twin_chain.ConditionSettings = field(default_factory=twin_chain.ConditionSettings)
    sync: twin_chain.SyncSettings = field(default_factory=twin_chain.SyncSettings)

    @property
    def length(self):
        return self.p * self.m

    def sync_config(self):
        return twin_chain.TwinConfig(lanes=self.lanes, fmt=self.fmt, p=self.p, m=self.m, k=self.k,
                                     sync=self.sync)

    def carrier(self, n0):
        return twin.CarrierSettings(fmt=self.fmt, p=self.p, k=self.k, em_iter=self.em_iter, em_cand=self.em_cand,
                                    ma_len=self.ma_len, pn_var=self.pn_var, n0=float(n0))


# =============================================================================
# Constellation constants
# =============================================================================
def constellation(fmt):
    levels = twin.dimension_levels(fmt)
    return (levels[:, None] + 1j * levels[None, :]).ravel()


def cma_radius(fmt):
    power = np.abs(constellation(fmt)) ** 2
    return float(np.mean(power**2) / np.mean(power))


def rde_rings(fmt):
    levels = twin.dimension_levels(fmt)
    positive = levels[levels > 0]
    return np.unique(np.round((positive[:, None] ** 2 + positive[None, :] ** 2).ravel(), 6))


def wrap(phase):
    return (phase + np.pi) % (2.0 * np.pi) - np.pi


# =============================================================================
# Twin
# =============================================================================
class AcquiringTwin:
    """The receive chain from reset with the sequencer, every loop in double precision.

    Time is counted in beats at the equalizer input, one beat a cycle, and
    every feedback path takes its delay in beats from the specification's
    latencies, so the loops have the block's dynamics without its arithmetic.
    """

    def __init__(self, config):
        self.config = config
        self.settings = config.settings
        self.layout = FrameLayout(config.p, config.m)
        self.kinds = self.layout.kinds()
        self.codes = [self.layout.known_codes(pol) for pol in range(2)]
        self.known = [np.array([known_point_exact(int(code)) if code >= 0 else 0j for code in codes])
                      for codes in self.codes]
        self.sync_config = config.sync_config()
        self.cma_r2 = cma_radius(config.fmt)
        self.rings = rde_rings(config.fmt)
        self.events = []
        self.event_count = 0
        self.now = 0
        self.state_log = []

    # -------------------------------------------------------------------------
    # Buffers
    # -------------------------------------------------------------------------
    def _allocate(self, beats):
        lanes = self.config.lanes
        symbols = beats * lanes + 64
        self.halves = np.zeros((2, 2 * symbols + 4), dtype=complex)
        self.half_count = 0
        self.outputs = np.zeros((2, symbols), dtype=complex)
        self.fixed = np.zeros((2, symbols), dtype=complex)
        self.derotated = np.zeros((2, symbols), dtype=complex)
        self.nco = np.zeros(symbols)
        self.symbol_beat = np.zeros(symbols, dtype=np.int64)
        self.symbol_lane = np.zeros(symbols, dtype=np.int64)
        self.products = np.zeros((2, symbols), dtype=complex)
        self.passes = np.zeros((2, 2, 2, symbols), dtype=bool)
        self.prior = np.zeros((2, symbols))
        self.em_theta = np.zeros((2, symbols))
        self.phase = np.zeros((2, symbols))
        self.have_phase = np.zeros(symbols, dtype=bool)
        self.tag_gen = np.full(symbols, -1, dtype=np.int64)
        self.tag_position = np.full(symbols, -1, dtype=np.int64)
        self.symbol_count = 0
        self.passes_done = 0
        self.beat_rows = []

    def _push(self, beat, kind, *payload):
        self.event_count += 1
        heapq.heappush(self.events, (max(beat, self.now), self.event_count, kind, payload))

    # -------------------------------------------------------------------------
    # Reset and restarts
    # -------------------------------------------------------------------------
    def _reset(self):
        settings = self.settings
        # timing loop
        self.phi = 0.0
        self.head = 0
        self.carry = None
        self.previous_halves = np.zeros((2, 2), dtype=complex)
        self.step = float(settings.tim_step)
        self.step_queue = deque()
        self._clear_timing_loop()
        # equalizer
        self.taps = np.zeros((2, 2, TAPS), dtype=complex)
        self.taps[0, 0, CENTRE] = SPIKE
        self.taps[1, 1, CENTRE] = SPIKE
        self.mode = FROZEN
        self.clear_epoch = 0
        self._clear_adaptation()
        self.gradient_beats = 0
        self.updates = 0
        self.reloads = 0
        # frame sync
        self.sync_state = HUNT
        self.hypothesis = 0
        self.xy_offset = 0
        self.next_row = 0
        self.confirming = None
        self.lock_gen = 0
        self.lock_start = None
        self.frame_check = None
        self.misses = 0
        self.locks = []
        self.same_training = False
        # frequency
        self.freq = self._register_step(settings.freq_step)
        self.nco_phase = 0.0
        self.step_changes = 0
        self.last_step_change_beat = 0
        self.fine_pending = 0
        self.estimate_pending = False
        self.estimate_taken = None
        self.pending_since = 0
        self.pending_count = 0
        self.freq_done = False
        self.last_pilot = None
        self.e_last = 0.0
        self.training_estimates = []
        # carrier, monitor, alias
        self.gen_pilots = {}
        self.block_done = {}
        self.n0_sets = [(-(1 << 40), float(settings.n0_default))]
        self.n0_estimates = []
        self.monitor = self._empty_monitor()
        self.row_queue = deque()
        self.lfsr = 1
        self.alias_running = False
        self.alias_skip = 0
        self.alias_sums = np.zeros(4)
        self.alias_rows = 0
        self.alias_verdicts = []
        self.alias_averages = []
        self.alias_fixes = 0
        # sequencer
        self.state = None
        self.was_hunt = True
        self.restart_shown = False
        self.timer = 0
        self.shift_waiting = False
        self.restarts = 0
        self.lock_beat = None
        self.lock_symbol = None
        self.locked_since = None
        self._enter(SETTLE, "reset")

    def _register_step(self, word):
        signed = ((int(word) + 0x8000) & 0xFFFF) - 0x8000
        return 2.0 * np.pi * signed / 65536.0

    def _clear_timing_loop(self):
        self.smoothed = 0.0
        self.integrator = 0.0
        self.average_q = 0.0
        self.average_w = 0.0
        self.tim_lock = False
        self.step_queue.clear()
        self.step = float(self.settings.tim_step)

    def _clear_adaptation(self):
        self.accumulator = np.zeros((2, 2, TAPS), dtype=complex)
        self.velocity = np.zeros((2, 2, TAPS), dtype=complex)
        self.term_count = 0
        self.dd_blocks = 0
        self.cost_sum = 0.0
        self.cost_count = 0
        self.cost_run = 0
        self.smooth = 0.0
        self.smooth_low = 0.0
        self.stall = 0
        self.smooth_first = True
        self.sing_sum = np.zeros(TAPS, dtype=complex)
        self.sing_energy = np.zeros(2)
        self.sing_count = 0
        self.sing_skip = False
        self.clear_epoch += 1

    def _restart(self):
        """seq_restart: centre spike, NCO at FREQ_STEP, loops cleared."""
        self.restarts += 1
        self.restart_shown = True
        self._clear_timing_loop()
        self._centre_spike()
        self._clear_adaptation()
        self._set_step(self._register_step(self.settings.freq_step), "restart")
        self.e_last = 0.0
        self.last_pilot = None
        self.freq_done = False
        if self.state == FRAME:
            self._start_pending()

    def _centre_spike(self):
        self.taps[...] = 0
        self.taps[0, 0, CENTRE] = SPIKE
        self.taps[1, 1, CENTRE] = SPIKE

    # -------------------------------------------------------------------------
    # Run
    # -------------------------------------------------------------------------
    def run(self, samples):
        config = self.config
        conditioned = twin_chain.condition(samples, config.lanes, config.condition)
        per_beat = 2 * config.lanes
        beats = conditioned.shape[1] // per_beat
        self.stream = np.concatenate((np.zeros((2, 3), dtype=complex), conditioned), axis=1)
        self._allocate(beats)
        self._reset()
        for beat in range(beats):
            self.now = beat
            self._events_until(beat)
            self._beat(beat)
            self._sequencer(beat)
        self.now = beats + 400
        self._events_until(self.now)
        return self

    def _events_until(self, beat):
        while self.events and self.events[0][0] <= beat:
            when, _, kind, payload = heapq.heappop(self.events)
            getattr(self, "_on_" + kind)(when, *payload)

    def _beat(self, beat):
        halves = self._timing(beat)
        symbols = self._gearbox(beat, halves)
        if len(symbols):
            self._equalize(beat, symbols)
            self._frame_sync(beat)
            self._derotate(beat, symbols)
            self._pilots(beat, symbols)
        self.beat_rows.append(symbols)
        self.row_queue.append(beat)
        self._carrier(beat)
        self._release_rows(beat)

    # -------------------------------------------------------------------------
    # Timing recovery
    # -------------------------------------------------------------------------
    def _timing(self, beat):
        lanes = self.config.lanes
        n = 2 * lanes
        while self.step_queue and self.step_queue[0][0] <= beat:
            self.step = self.step_queue.popleft()[1]
        step = self.step / STEP_ONE
        positions = self.phi + step * np.arange(int(n / step) + 2)
        positions = positions[positions < n]
        self.phi = self.phi + len(positions) * step - n
        # position p of beat j lies at input sample j·N − 2 + p, the stream holds 3 leading zeros
        where = beat * n + 1 + positions
        base = np.floor(where).astype(np.int64)
        mu = where - base
        weights = np.stack([
            -mu * (mu - 1.0) * (mu - 2.0) / 6.0,
            (mu + 1.0) * (mu - 1.0) * (mu - 2.0) / 2.0,
            -(mu + 1.0) * mu * (mu - 2.0) / 2.0,
            (mu + 1.0) * mu * (mu - 1.0) / 6.0,
        ])
        out = np.zeros((2, len(positions)), dtype=complex)
        for offset in range(4):
            out += weights[offset] * self.stream[:, base - 1 + offset]
        return out

    def _gearbox(self, beat, halves):
        if self.carry is not None:
            halves = np.concatenate((self.carry[:, None], halves), axis=1)
        count = halves.shape[1] // 2
        self.carry = halves[:, -1].copy() if halves.shape[1] % 2 else None
        pairs = halves[:, :2 * count]
        first = self.symbol_count
        self.halves[:, 2 * first:2 * (first + count)] = pairs
        self.symbol_beat[first:first + count] = beat
        self.symbol_lane[first:first + count] = (self.head + np.arange(count)) % self.config.lanes
        self.head = (self.head + count) % self.config.lanes
        self.symbol_count += count
        self._detector(beat, pairs.reshape(2, count, 2))
        return np.arange(first, first + count)

    def _detector(self, beat, pairs):
        lanes = self.config.lanes
        settings = self.settings
        early = pairs[:, :, 0]
        late = pairs[:, :, 1]
        previous_early = np.concatenate((self.previous_halves[:, :1], early[:, :-1]), axis=1)
        previous_late = np.concatenate((self.previous_halves[:, 1:], late[:, :-1]), axis=1)
        if pairs.shape[1]:
            self.previous_halves = pairs[:, -1, :].copy()
        gardner = np.sum(((previous_early - early) * np.conj(previous_late)).real)
        centre = np.sum(np.abs(early) ** 2 - np.abs(late) ** 2)
        energy = np.sum(np.abs(early) ** 2 + np.abs(late) ** 2)
        self.smoothed = self.smoothed + gardner - self.smoothed / 8.0
        proportional = self.smoothed / (8.0 * lanes) / 2.0**settings.tim_kp_shift
        self.integrator = self.integrator + gardner * 2.0**16 / 2.0**settings.tim_ki_shift
        correction = proportional + self.integrator / 2.0**16
        step = min(max(settings.tim_step + correction, STEP_MIN), STEP_MAX)
        self.step_queue.append((beat + TIMING_LOOP_DELAY, step))
        self.average_q = self.average_q + centre - self.average_q / 1024.0
        self.average_w = self.average_w + energy - self.average_w / 1024.0
        if 128.0 * self.average_q > self.average_w:
            self.tim_lock = True
        elif 256.0 * self.average_q < self.average_w:
            self.tim_lock = False

    # -------------------------------------------------------------------------
    # Equalizer and adaptation
    # -------------------------------------------------------------------------
    def regressor(self, symbols):
        """u_i[2s + 1 − k] of each symbol, [input, symbol, tap]."""
        index = 2 * np.asarray(symbols)[:, None] + 1 - np.arange(TAPS)[None, :]
        inside = index >= 0
        return np.where(inside[None], self.halves[:, np.maximum(index, 0)], 0)

    def _equalize(self, beat, symbols):
        window = self.regressor(symbols)
        outputs = np.einsum("oik,isk->os", self.taps, window) / OUTPUT_SCALE
        self.outputs[:, symbols] = outputs
        self._blind_term(beat, symbols, window, outputs)

    def _blind_term(self, beat, symbols, window, outputs):
        lane = self.gradient_beats % self.config.lanes
        self.gradient_beats += 1
        if self.mode not in (MODE_CMA, MODE_RDE):
            return
        chosen = np.flatnonzero(self.symbol_lane[symbols] == lane)
        if not len(chosen):
            return
        index = int(chosen[0])
        y = outputs[:, index]
        power = np.abs(y) ** 2
        if self.mode == MODE_CMA:
            radius = np.full(2, self.cma_r2)
        else:
            radius = self.rings[np.argmin(np.abs(power[:, None] - self.rings[None, :]), axis=1)]
        distance = (power - radius) / 1024.0
        error = y * distance / 1024.0
        regressor = window[:, index, :] / REGRESSOR_SCALE
        cost = (distance[0] ** 2 + distance[1] ** 2) / 1024.0 if self.mode == MODE_CMA else None
        sing = self._sing_term(int(symbols[index]))
        self._push(beat + BLIND_TERM_DELAY, "term", self.mode, self.clear_epoch, error, regressor, False, cost,
                   sing)

    def _sing_term(self, symbol):
        if not self.settings.sing_enable or symbol < 14:
            return None
        x = self.outputs[0, symbol - 7]
        y = self.outputs[1, symbol - np.arange(TAPS)]
        correlation = x * np.conj(y[::-1]) / 256.0
        return correlation, np.array([abs(x) ** 2, abs(y[7]) ** 2]) / 256.0

    def _on_term(self, beat, mode, epoch, error, regressor, pilot, cost, sing):
        if mode != self.mode or epoch != self.clear_epoch:
            return
        if pilot:
            error = error * 2.0**self.settings.pilot_gain
        self.accumulator += error[:, None, None] * np.conj(regressor)[None, :, :]
        self.term_count += 1
        if cost is not None:
            self._convergence(cost)
        if sing is not None:
            self._singularity(beat, *sing)
        if self.term_count >= self.settings.block:
            self._block(beat)

    def _block(self, beat):
        settings = self.settings
        total = self.accumulator
        self.accumulator = np.zeros_like(total)
        self.term_count = 0
        velocity_step = np.zeros_like(total)
        if self.mode == MODE_CMA:
            shift = settings.cma_shift
        elif self.mode == MODE_RDE:
            shift = settings.rde_shift
        else:
            shift = settings.dd_shift
            if self.dd_blocks < 16 * settings.settle:
                shift = max(shift - 2, 0)
            if settings.track_shift:
                velocity_step = self.velocity / 256.0
                self.velocity = self.velocity + total / 2.0**settings.track_shift
            self.dd_blocks += 1
        delta = total / 2.0**shift + velocity_step
        self._push(beat + UPDATE_AFTER_TERM, "update", self.clear_epoch, delta)

    def _on_update(self, beat, epoch, delta):
        if epoch != self.clear_epoch:
            return
        self.taps = np.clip((self.taps - delta).real, -32768, 32767) \
            + 1j * np.clip((self.taps - delta).imag, -32768, 32767)
        self.updates += 1

    def _convergence(self, cost):
        settings = self.settings
        self.cost_sum += min(cost, 65535.0)
        self.cost_count += 1
        terms = 2 ** min(max(settings.conv_log_terms, 4), 10)
        if self.cost_count >= terms:
            mean = self.cost_sum / terms
            self.cost_run = min(self.cost_run + 1, 15) if mean <= settings.conv_threshold else 0
            self.cost_sum = 0.0
            self.cost_count = 0
            self._smooth(mean)

    def _smooth(self, mean):
        if self.smooth_first:
            self.smooth = mean
            self.smooth_low = mean
            self.stall = 0
            self.smooth_first = False
            return
        self.smooth += (mean - self.smooth) / 4.0
        if self.smooth <= self.smooth_low - 1.0:
            self.smooth_low = self.smooth
            self.stall = 0
        else:
            self.stall = min(self.stall + 1, 7)

    @property
    def settled(self):
        settings = self.settings
        return self.stall >= max(settings.conv_settle, 1) and self.smooth <= settings.conv_ceiling

    @property
    def converged(self):
        run = self.cost_run >= max(self.settings.conv_hold, 1)
        return self.mode == MODE_CMA and (run or self.settled)

    def _singularity(self, beat, correlation, energy):
        settings = self.settings
        self.sing_sum += correlation
        self.sing_energy += energy
        self.sing_count += 1
        terms = 2 ** min(max(settings.sing_log_terms, 4), 10)
        if self.sing_count < terms:
            return
        mean = self.sing_sum / terms
        power = self.sing_energy / terms
        self.sing_sum[:] = 0
        self.sing_energy[:] = 0
        self.sing_count = 0
        if self.sing_skip:
            self.sing_skip = False
            return
        if np.any(256.0 * np.abs(mean) ** 2 >= settings.sing_threshold * power[0] * power[1]):
            self._push(beat + SING_RELOAD_DELAY, "reload", self.clear_epoch)
            self.sing_skip = True

    def _on_reload(self, beat, epoch):
        first = self.taps[0]
        energy = np.abs(first[0]) ** 2 + np.abs(first[1]) ** 2
        total = energy.sum()
        centre = int(np.floor(np.sum(np.arange(TAPS) * energy) / total + 0.5)) if total > 0 else CENTRE
        centre = min(max(centre, 0), TAPS - 1)
        mirror = 2 * centre - np.arange(TAPS)
        inside = (mirror >= 0) & (mirror < TAPS)
        second = np.zeros((2, TAPS), dtype=complex)
        second[1, inside] = np.conj(first[0, mirror[inside]])
        second[0, inside] = -np.conj(first[1, mirror[inside]])
        self.taps[1] = second
        self.reloads += 1

    def _on_shift(self, beat, symbols):
        shifted = np.zeros((2, TAPS), dtype=complex)
        for k in range(TAPS):
            source = k + 2 * symbols
            if 0 <= source < TAPS:
                shifted[:, k] = self.taps[1, :, source]
        self.taps[1] = shifted
        self.shift_waiting = False

    def _set_mode(self, mode):
        if mode != self.mode:
            self.mode = mode
            self._clear_adaptation()

    # -------------------------------------------------------------------------
    # Frame sync
    # -------------------------------------------------------------------------
    def _frame_sync(self, beat):
        config = self.config
        lanes = config.lanes
        count = self.symbol_count
        self._passes(count)

        while (self.next_row + 1) * lanes + 3 < count:
            row = self.next_row
            self.next_row += 1
            self._same_training(row)
            if self.state in HELD_STATES:
                continue
            if self.sync_state == HUNT:
                self._hunt(row)
            elif self.sync_state == CONFIRM:
                self._confirm(row)
            if self.sync_state == LOCK:
                self._lock_check(row)

    def _passes(self, count):
        done = self.passes_done
        if count <= done:
            return
        start = max(done, 1)
        current = self.outputs[:, start:count]
        previous = self.outputs[:, start - 1:count - 1]
        turned = current * np.conj(previous) * (1.0 + 1.0j)
        self.products[:, start:count] = np.where(turned.real < 0, -1.0, 1.0) + 1j * np.where(turned.imag < 0, -1.0, 1.0)
        self.passes_done = count
        first_end = max(start, TRAIN_LEN)
        if first_end >= count:
            return
        limit = self.config.sync.threshold / 65536.0 * 126.0 * 63.0
        windows = np.lib.stride_tricks.sliding_window_view(
            self.products[:, first_end - (TRAIN_LEN - 2):count], TRAIN_LEN - 1, axis=1)
        for training in range(2):
            steps = twin_chain.quadrant_steps(twin_chain.training_codes(training))
            for conjugate, reference in enumerate(((1j) ** (-steps), (1j) ** steps)):
                total = windows @ reference
                self.passes[:, training, conjugate, first_end:count] = np.abs(total) ** 2 >= limit

    def _same_training(self, row):
        lanes = self.config.lanes
        span = slice(row * lanes, (row + 1) * lanes)
        found = self.passes[0, :, :, span].any(axis=-1) & self.passes[1, :, :, span].any(axis=-1)
        if found.any() and self.mode in (MODE_CMA, MODE_RDE) and self.settings.sing_training:
            self._push(self.now + RELOAD_DELAY, "reload", self.clear_epoch)

    def _hunt(self, row):
        event = twin_chain.row_event(self.passes[..., :self.symbol_count], row, self.config.lanes)
        if event is None:
            return
        hypothesis, peak, lag = event
        self.xy_offset = lag
        if lag != 0 or peak < HOLD_OFF:
            return
        self.hypothesis = hypothesis
        start = peak - (TRAIN_LEN - 1)
        first_block = -(-TRAIN_LEN // self.config.p)
        grid = start + self.config.p * (first_block + np.arange(max(self.config.sync.confirm, 2)))
        grid = grid[grid <= start + self.config.length - 256]
        self.confirming = (hypothesis, peak, grid)
        self.sync_state = CONFIRM

    def _confirm(self, row):
        hypothesis, peak, grid = self.confirming
        if (row + 1) * self.config.lanes <= grid[-1]:
            return
        passed, _ = twin_chain.confirm(self.outputs[:, :self.symbol_count], hypothesis, peak, self.sync_config)
        self.confirming = None
        if not passed:
            self.sync_state = HUNT
            self.next_row = grid[-1] // self.config.lanes + 1
            return
        self.sync_state = LOCK
        self.lock_start = peak - (TRAIN_LEN - 1) + self.config.length
        self.frame_check = self.lock_start
        self.misses = 0
        self.locks.append({"gen": self.lock_gen, "hypothesis": hypothesis, "start": self.lock_start,
                           "beat": self.now, "stop": None})

    def _hold_frame_sync(self):
        """sync_enable low in SETTLE and CMA: hunt with no offset, and a lock ends as loss of frame."""
        if self.sync_state == LOCK:
            self.locks[-1]["stop"] = self.symbol_count
            self.lock_gen = (self.lock_gen + 1) % 8
            self.lock_start = None
        self.sync_state = HUNT
        self.confirming = None
        self.xy_offset = 0

    def _lock_check(self, row):
        lanes = self.config.lanes
        while self.frame_check + TRAIN_LEN - 1 < (row + 1) * lanes:
            check = self.frame_check + TRAIN_LEN - 1
            first, second = twin_chain.hypothesis_tests(self.passes, self.hypothesis)
            if first[check] and second[check]:
                self.misses = 0
            else:
                self.misses += 1
                if self.misses >= max(self.config.sync.miss_limit, 1):
                    self.locks[-1]["stop"] = check
                    self.lock_gen = (self.lock_gen + 1) % 8
                    self.sync_state = HUNT
                    self.lock_start = None
                    self.next_row = check // lanes + 1
                    return
            self.frame_check += self.config.length

    # -------------------------------------------------------------------------
    # Frequency recovery
    # -------------------------------------------------------------------------
    def _derotate(self, beat, symbols):
        hypothesis = self.hypothesis
        fixed = self.outputs[[hypothesis & 1, (hypothesis & 1) ^ 1], symbols[0]:symbols[-1] + 1]
        if hypothesis & 2:
            fixed = np.conj(fixed)
        self.fixed[:, symbols] = fixed
        phase = self.nco_phase + self.freq * np.arange(len(symbols))
        self.nco_phase = wrap(self.nco_phase + self.freq * len(symbols))
        self.nco[symbols] = phase
        self.derotated[:, symbols] = fixed * np.exp(-1j * phase)[None, :]
        if self.lock_start is not None:
            tagged = symbols[symbols >= self.lock_start]
            self.tag_gen[tagged] = self.lock_gen
            self.tag_position[tagged] = (tagged - self.lock_start) % self.config.length

    def _set_step(self, freq, source):
        self.freq = freq
        self.step_changes += 1
        self.last_step_change_beat = self.now
        if source != "loop":
            self.e_last = 0.0
            self._alias_restart()
            self.estimate_taken = None

    def _pilots(self, beat, symbols):
        config = self.config
        positions = self.tag_position[symbols]
        for symbol, position in zip(symbols[positions >= 0], positions[positions >= 0]):
            symbol = int(symbol)
            gen = int(self.tag_gen[symbol])
            if position % config.p == 0:
                self._pilot(beat, symbol, position, gen)
            if position == TRAIN_LEN - 1:
                self._training(beat, symbol - (TRAIN_LEN - 1), gen)

    def _pilot(self, beat, symbol, position, gen):
        config = self.config
        phases = np.array([np.angle(self.derotated[pol, symbol] * np.conj(self.known[pol][position]))
                           for pol in range(2)])
        block = (symbol - self._gen_start(gen)) // config.p
        pilots = self.gen_pilots.setdefault(gen, {})
        pilots[block] = symbol
        previous = self.last_pilot
        self.last_pilot = (gen, block, phases, beat)
        if self.state not in (FINE, LOCKED) or self.estimate_pending:
            self.e_last = 0.0
            return
        if previous is None or previous[0] != gen or previous[1] != block - 1:
            return
        if previous[3] < self.last_step_change_beat or self.fine_pending:
            return
        difference = wrap(phases - previous[2]).sum()
        error = difference / (2.0 * config.p)
        settings = self.settings
        update = 0.0
        if settings.freq_ki:
            update += error / 2.0**settings.freq_ki
        if settings.freq_kp:
            update += (error - self.e_last) / 2.0**settings.freq_kp
        self.e_last = error
        self.fine_pending += 1
        self._push(beat + FINE_STEP_AFTER_PILOT, "fine_step", self.step_changes, update)

    def _on_fine_step(self, beat, changes, update):
        self.fine_pending -= 1
        if changes != self.step_changes or self.state not in (FINE, LOCKED):
            return
        self._set_step(self.freq + update, "loop")

    def _gen_start(self, gen):
        for lock in reversed(self.locks):
            if lock["gen"] == gen:
                return lock["start"]
        return self.lock_start

    def _start_pending(self):
        self.estimate_pending = True
        self.estimate_taken = None
        self.pending_since = self.now + 1

    def _end_pending(self):
        """Leaving FRAME drops the training and an estimate not yet applied."""
        self.estimate_pending = False
        self.estimate_taken = None
        self.pending_count += 1

    def _training(self, beat, start, gen):
        if self.state != FRAME or not self.estimate_pending or self.estimate_taken is not None:
            return
        symbols = np.arange(start, start + TRAIN_LEN)
        if self.symbol_beat[start] < max(self.last_step_change_beat, self.pending_since):
            return
        u = np.stack([self.derotated[pol, symbols] * np.conj(self.known[pol][:TRAIN_LEN]) for pol in range(2)])
        coarse = np.angle(np.sum(u[:, 1:] * np.conj(u[:, :-1])))
        phase = np.angle(u)
        residual = wrap(np.diff(phase, axis=1) - coarse).sum(axis=0)
        t = np.arange(1, TRAIN_LEN)
        estimate = coarse + np.sum(t * (TRAIN_LEN - t) * residual) / 87360.0
        self.estimate_taken = (start, estimate)
        self._push(beat + TRAINING_STEP_AFTER_LAST, "estimate", self.step_changes, self.pending_count, estimate)

    def _on_estimate(self, beat, changes, pending_count, estimate):
        if pending_count != self.pending_count:
            return
        if changes != self.step_changes or self.state != FRAME or not self.estimate_pending:
            self.estimate_taken = None
            return
        self.training_estimates.append((beat, estimate))
        self._set_step(self.freq + estimate, "estimate")
        self.estimate_pending = False
        self.freq_done = True

    # -------------------------------------------------------------------------
    # Kalman, EM and moving average, block by block
    # -------------------------------------------------------------------------
    def n0_at(self, symbol):
        value = self.n0_sets[0][1]
        for start, n0 in self.n0_sets:
            if start <= symbol:
                value = n0
        return value

    def _carrier(self, beat):
        config = self.config
        k = config.k
        for gen, pilots in self.gen_pilots.items():
            done = self.block_done.setdefault(gen, k - 2)
            while (done + 1 + k + 1) in pilots:
                block = done + 1
                self._block_phase(gen, block, pilots)
                self.block_done[gen] = block
                done = block

    def _block_phase(self, gen, block, pilots):
        config = self.config
        k = config.k
        p = config.p
        first = pilots.get(block - k + 1)
        if first is None:
            return
        span = np.arange(first, pilots[block + k + 1] + 1)
        positions = self.tag_position[span]
        known = self.kinds[positions] != KIND_DATA
        settings = config.carrier(self.n0_at(pilots[block]))
        start = pilots[block]
        for pol in range(2):
            symbol = self.known[pol][positions]
            result = twin.recover(self.derotated[pol, span], known, symbol, 0, settings, llr=False)
            inside = result["valid"]
            self.prior[pol, span[inside]] = result["prior"][inside]
            self.em_theta[pol, span[inside]] = result["em"][inside]
        # moving average across the block edges, with the EM phases of the blocks either side
        lag = config.ma_len // 2
        lead = (config.ma_len - 1) // 2
        low = start - lag if block > k - 1 else start
        window = np.arange(low, start + p + lead)
        for pol in range(2):
            average = twin.moving_average(self.em_theta[pol, window], config.ma_len)
            self.phase[pol, start:start + p] = average[start - low:start - low + p]
        self.have_phase[start:start + p] = True

    # -------------------------------------------------------------------------
    # Rows at the store output
    # -------------------------------------------------------------------------
    def _release_rows(self, beat):
        """Rows leave in order once the phases of their tagged symbols exist."""
        config = self.config
        while self.row_queue:
            row_beat = self.row_queue[0]
            symbols = self.beat_rows[row_beat]
            tagged = symbols[self.tag_position[symbols] >= 0] if len(symbols) else symbols
            missing = tagged[~self.have_phase[tagged]] if len(tagged) else tagged
            waiting = bool(len(missing))
            if waiting:
                gen = int(self.tag_gen[missing[-1]])
                block = (int(missing[-1]) - self._gen_start(gen)) // config.p
                if gen == self.lock_gen and self.sync_state == LOCK and block >= config.k - 1:
                    return
            self.row_queue.popleft()
            release = row_beat + ROW_AFTER_BEAT
            if len(tagged) and not waiting:
                release = max(release, beat + ROW_AFTER_PILOT)
            self._push(release, "row", row_beat)

    def _on_row(self, beat, row_beat):
        symbols = self.beat_rows[row_beat]
        lanes = self.config.lanes
        # the alias lane steps at every row
        lane = self.lfsr % lanes
        bit = ((self.lfsr >> 6) ^ (self.lfsr >> 5)) & 1
        self.lfsr = ((self.lfsr << 1) | bit) & 0x7F
        if not len(symbols):
            self._alias_row(beat, None)
            return
        ready = (self.tag_position[symbols] >= 0) & self.have_phase[symbols]
        if not ready.all():
            self._alias_row(beat, None)
            return
        positions = self.tag_position[symbols]
        arrival = beat + MONITOR_AFTER_ROW
        self._push(arrival + WINDOW_AFTER_MONITOR, "window", arrival, symbols, positions)
        if self.mode == MODE_DD:
            self._dd_term(beat, symbols, positions)
        chosen = symbols[self.symbol_lane[symbols] == lane]
        sample = None
        if len(chosen) and not (positions == 0).any():
            symbol = int(chosen[0])
            position = int(self.tag_position[symbol])
            if position >= TRAIN_LEN and position % self.config.p != 0:
                sample = (symbol, position % self.config.p)
        self._alias_row(beat, sample)

    def _dd_term(self, beat, symbols, positions):
        config = self.config
        lanes = config.lanes
        on_grid = symbols[positions % config.p == 0]
        if len(on_grid):
            symbol = int(on_grid[0])
            pilot = True
        else:
            last = symbols[self.symbol_lane[symbols] == lanes - 1]
            if not len(last):
                return
            symbol = int(last[0])
            pilot = False
        position = int(self.tag_position[symbol])
        scale = 1.0 + self.settings.ref_scale / 512.0
        errors = np.zeros(2, dtype=complex)
        for pol in range(2):
            phase = self.phase[pol, symbol]
            z = self.derotated[pol, symbol] * np.exp(-1j * phase)
            point = self.known[pol][position] if pilot else hard_decision(z, config.fmt)
            error = (z - scale * point) * np.exp(1j * (phase + self.nco[symbol]))
            if self.hypothesis & 2:
                error = np.conj(error)
            errors[pol ^ (self.hypothesis & 1)] = error
        regressor = self.regressor([symbol])[:, 0, :] / REGRESSOR_SCALE
        self._push(beat + DD_TERM_AFTER_ROW, "term", MODE_DD, self.clear_epoch, errors, regressor, pilot, None,
                   None)

    # -------------------------------------------------------------------------
    # Signal monitor and N0 feedback
    # -------------------------------------------------------------------------
    def _empty_monitor(self):
        return {"sum": np.zeros(2), "square": np.zeros(2), "count": 0}

    def _on_window(self, beat, arrival, symbols, positions):
        """A row that reached the monitors in LOCKED and stayed in it for the window's delay."""
        if self.locked_since is None or self.locked_since > arrival:
            return
        self._monitor(beat, symbols, positions)

    def _monitor(self, beat, symbols, positions):
        grid = positions % self.config.p == 0
        if not grid.any():
            return
        symbol = int(symbols[grid][0])
        position = int(positions[grid][0])
        monitor = self.monitor
        for pol in range(2):
            z = self.derotated[pol, symbol] * np.exp(-1j * self.phase[pol, symbol])
            x = self.known[pol][position]
            u = (np.sign(x.real) * z.real + np.sign(x.imag) * z.imag)
            monitor["sum"][pol] += u
            monitor["square"][pol] += u * u
        monitor["count"] += 1
        window = 2 ** min(max(self.settings.avg_log2, 6), 12)
        if monitor["count"] < window:
            return
        mean = monitor["sum"] / window
        variance = monitor["square"] / window - mean**2
        n0 = 2.0 * SYMBOL_ENERGY * variance.sum() / np.sum(mean**2)
        self.n0_estimates.append((beat, symbol, n0))
        self.monitor = self._empty_monitor()
        if self.settings.n0_feedback:
            self._n0_change(symbol, n0)

    def _n0_change(self, symbol, n0):
        """The new N0 applies from the first superframe start at least 8,192 symbols after the window's pilot.

        An estimate whose pilot lies before the switch of the last change
        requests nothing, so with windows of 8,192 symbols every other
        estimate is taken.
        """
        if len(self.n0_sets) > 1 and symbol < self.n0_sets[-1][0]:
            return
        gen = int(self.tag_gen[symbol])
        start = self._gen_start(gen)
        length = self.config.length
        earliest = symbol + N0_DISTANCE
        first = start + -(-(earliest - start) // length) * length
        self.n0_sets.append((first, n0))

    # -------------------------------------------------------------------------
    # Alias check
    # -------------------------------------------------------------------------
    def _alias_restart(self):
        self.alias_sums[:] = 0
        self.alias_rows = 0
        self.alias_skip = ALIAS_SKIP_ROWS + 1

    def _alias_row(self, beat, sample):
        running = self.state == FINE
        if running and not self.alias_running:
            self._alias_restart()
        self.alias_running = running
        if not running:
            return
        if self.alias_skip:
            self.alias_skip -= 1
            return
        if sample is None:
            return
        symbol, offset = sample
        p = self.config.p
        v = self.derotated[:, symbol] * np.exp(-1j * self.prior[:, symbol])
        q = v**4
        amplitude = np.abs(v) ** 4
        hypothesis = 8.0 * np.pi * offset / p
        self.alias_sums += [np.sum(-q.real), np.sum(-(q * np.exp(1j * hypothesis)).real),
                            np.sum(-(q * np.exp(-1j * hypothesis)).real),
                            self.settings.alias_threshold * np.sum(amplitude)]
        self.alias_rows += 1
        if self.alias_rows < 2 ** self.settings.alias_length:
            return
        zero, down, up, limit = self.alias_sums
        self.alias_sums[:] = 0
        self.alias_rows = 0
        margin = 16.0 * (zero - max(down, up))
        self.alias_averages.append((beat, margin / limit if limit else 0.0))
        if -limit < margin < limit:
            return
        verdict = (bool(margin < limit), bool(down > up), margin / limit if limit else 0.0)
        self._push(beat + ALIAS_VERDICT_AFTER_ROW, "verdict", verdict)

    def _on_verdict(self, beat, verdict):
        self.alias_verdicts.append((beat, verdict))
        if self.state != FINE:
            return
        false_lock, down, _ = verdict
        if not false_lock:
            self._enter(LOCKED, "verdict")
            return
        if self.alias_fixes >= self.settings.alias_limit:
            self._timeout_restart("alias limit")
            return
        self.alias_fixes += 1
        alias = 2.0 * np.pi / self.config.p
        self._set_step(self.freq - alias if down else self.freq + alias, "alias")
        self._enter(FINE, "alias fix")

    # -------------------------------------------------------------------------
    # Sequencer
    # -------------------------------------------------------------------------
    def _enter(self, state, reason):
        previous = self.state
        self.state = state
        self.timer = 0
        self.state_log.append({"beat": self.now, "symbol": self.symbol_count, "state": STATE_NAMES[state],
                               "reason": reason})
        if state == LOCKED and self.lock_beat is None:
            self.lock_beat = self.now
            self.lock_symbol = self.symbol_count
        if state != LOCKED:
            self.locked_since = None
            self.monitor = self._empty_monitor()
        elif previous != LOCKED:
            self.locked_since = self.now
        if previous == FRAME and state != FRAME and self.estimate_pending:
            self._end_pending()
        if state == FRAME and previous != FRAME:
            self._start_pending()
        if state == FINE and previous == FRAME:
            self.alias_fixes = 0
        mode = {SETTLE: FROZEN, CMA: MODE_CMA, RDE: MODE_RDE, FRAME: MODE_RDE, FINE: MODE_RDE, LOCKED: MODE_DD}[state]
        self._set_mode(mode)
        if state in HELD_STATES:
            self._hold_frame_sync()

    def _timeout_restart(self, reason):
        self._enter(SETTLE, reason)
        self._restart()

    def _sequencer(self, beat):
        lanes_counted = len(self.beat_rows[-1])
        self.timer += lanes_counted
        state = self.state
        found = self.sync_state != HUNT or self.xy_offset != 0
        if self.sync_state == HUNT and not self.was_hunt and state in (FRAME, FINE, LOCKED):
            self.was_hunt = True
            self._enter(RDE, "loss of frame")
            return
        self.was_hunt = self.sync_state == HUNT
        if self.sync_state == HUNT and state == FRAME:
            self.freq_done = False
        # SETTLE is not left in the cycle of the restart pulse.
        settled = self.tim_lock and not self.restart_shown
        self.restart_shown = False
        if state == SETTLE and settled:
            self._enter(CMA, "tim_lock")
        elif state == CMA and self.converged:
            self._enter(RDE, "converged")
        elif state == RDE and found:
            shift = self.sync_state == HUNT and self.xy_offset != 0
            self._enter(FRAME, "training")
            if shift:
                self.shift_waiting = True
                self._push(beat + SHIFT_DELAY, "shift", self.xy_offset)
        elif state == FRAME and self.sync_state == LOCK and self.freq_done and not self.shift_waiting:
            self._enter(FINE, "frame")
        else:
            self._timeouts(state)

    def _timeouts(self, state):
        settings = self.settings
        limits = {SETTLE: settings.timeout_settle, CMA: settings.timeout_cma, RDE: settings.timeout_rde,
                  FRAME: -(-self.config.length // 128) + 16, FINE: settings.timeout_fine}
        limit = limits.get(state, 0)
        if not limit or self.timer < limit * TIMER_UNIT:
            return
        if state in (CMA, RDE):
            self._enter(CMA, "timeout")
            self._centre_spike()
            self._clear_adaptation()
            self.restarts += 1
        else:
            self._timeout_restart("timeout")

    # -------------------------------------------------------------------------
    # Results
    # -------------------------------------------------------------------------
    def superframes(self, after_lock=True):
        """Whole tagged superframes with every payload phase, in stream order.

        With after_lock, only those whose first row leaves the store once
        LOCKED has been entered, as the output stage starts them.
        """
        config = self.config
        length = config.length
        found = []
        if after_lock and self.lock_beat is None:
            return found
        for lock in self.locks:
            start = lock["start"]
            stop = lock["stop"] if lock["stop"] is not None else self.symbol_count
            for first in range(start, stop - length + 1, length):
                payload = np.arange(first + TRAIN_LEN, first + length)
                if payload[-1] >= self.symbol_count or not self.have_phase[payload].all():
                    continue
                if after_lock and self.symbol_beat[first] + ROW_AFTER_BEAT < self.lock_beat:
                    continue
                n0 = self.n0_at(first)
                llr = []
                for pol in range(2):
                    z = self.derotated[pol, payload] * np.exp(-1j * self.phase[pol, payload])
                    llr.append(twin.symbol_llr(z, config.fmt, n0))
                found.append({"symbol": first, "llr": llr, "n0": n0, "kinds": self.kinds[TRAIN_LEN:]})
        return found


def hard_decision(z, fmt):
    levels = twin.dimension_levels(fmt)
    real = levels[np.argmin(np.abs(z.real - levels))]
    imag = levels[np.argmin(np.abs(z.imag - levels))]
    return real + 1j * imag


class AcquiringResult:
    """Superframes of the acquiring twin in the form that pair_superframes takes."""

    def __init__(self, chain):
        self.chain = chain
        self._superframes = chain.superframes()

    def superframes(self):
        return self._superframes


def run(samples, config):
    """The acquiring twin over 8-bit samples [pol, sample]; returns the twin with its traces."""
    return AcquiringTwin(config).run(samples)
