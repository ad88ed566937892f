# =============================================================================
# timing.py : bit-true model of timing recovery and the gearbox
# =============================================================================
from collections import deque
from dataclasses import dataclass

import numpy as np

from .beat import POLS, HalfBeat, lane_run

# =============================================================================
# Formats
# =============================================================================
POSITION_FRAC = 22
STEP_NOMINAL = 0x444444
STEP_MIN = 0x43C000
STEP_MAX = 0x44C000
HISTORY = 3
ONE_TWELFTH = 10923
OUT_LIMIT = 511


def farrow(taps, mu):
    """Cubic Lagrange value at W[base + 1] + mu / 2^12, taps [..., output, 4] W[base] to W[base + 3]."""
    w_m1, w_0, w_1, w_2 = (taps[..., offset] for offset in range(4))
    branch0 = w_0
    branch1 = -2 * w_m1 - 3 * w_0 + 6 * w_1 - w_2
    branch2 = 3 * w_m1 - 6 * w_0 + 3 * w_1
    branch3 = -w_m1 + 3 * w_0 - 3 * w_1 + w_2
    h3 = 2 * branch3
    h2 = ((h3 * mu + (1 << 11)) >> 12) + 2 * branch2
    h1 = ((h2 * mu + (1 << 11)) >> 12) + 2 * branch1
    twelve_times = (h1 * mu + (1 << 11)) >> 12
    value = branch0 + ((twelve_times * ONE_TWELFTH + (1 << 16)) >> 17)
    return np.minimum(np.maximum(value, -OUT_LIMIT), OUT_LIMIT)


# =============================================================================
# Model
# =============================================================================
class TimingRec:
    """Timing NCO, Farrow interpolator and gearbox, one T/2 beat per beat."""

    def __init__(self, lanes=16):
        self.lanes = lanes
        self.samples = 2 * lanes
        self.max_outputs = (15 * self.samples) // 16
        self.reset()

    def reset(self):
        self.phase = 0
        self.head_lane = 0
        self.carry = None
        self.history = np.zeros((POLS, 2, HISTORY), dtype=np.int64)
        self.symbols_out = 0

    def instants(self, step):
        """Bases and fractional delays of this beat's outputs, and the next start phase."""
        limit = self.samples << POSITION_FRAC
        positions = [self.phase + index * step for index in range(self.max_outputs + 1)]
        positions = [position for position in positions if position < limit]
        bases = [position >> POSITION_FRAC for position in positions]
        fractions = [(position >> 10) & 0xFFF for position in positions]
        next_phase = self.phase + len(positions) * step - limit
        return bases, fractions, next_phase

    def step(self, cond_beat, step=STEP_NOMINAL):
        bases, fractions, next_phase = self.instants(step)
        window = np.concatenate([self.history, np.stack([cond_beat.i, cond_beat.q], axis=1)], axis=2)
        taps = window[..., np.asarray(bases, dtype=np.int64)[:, None] + np.arange(4)]
        outputs = farrow(taps, np.asarray(fractions, dtype=np.int64))
        self.history = window[..., -HISTORY:].copy()
        self.phase = next_phase
        return self._gearbox(outputs)

    def _gearbox(self, outputs):
        if self.carry is not None:
            stream = np.concatenate([self.carry, outputs], axis=2)
        else:
            stream = outputs
        total = stream.shape[2]
        symbols = total // 2
        half_i = np.zeros((POLS, self.lanes, 2), dtype=np.int64)
        half_q = np.zeros((POLS, self.lanes, 2), dtype=np.int64)
        for index in range(symbols):
            lane = (self.head_lane + index) % self.lanes
            for half in range(2):
                half_i[:, lane, half] = stream[:, 0, 2 * index + half]
                half_q[:, lane, half] = stream[:, 1, 2 * index + half]
        head_lane = self.head_lane
        out = HalfBeat(half_i, half_q, lane_run(head_lane, symbols, self.lanes), head_lane)
        self.head_lane = (self.head_lane + symbols) % self.lanes
        self.carry = stream[:, :, -1:].copy() if total % 2 else None
        self.symbols_out += symbols
        return out


# =============================================================================
# Gardner loop
# =============================================================================
LOOP_DELAY_CYCLES = 22
SMOOTH_SHIFT = 3
LOCK_SHIFT = 10
F_W = 30
I_W = 32
U_W = 16
AVERAGE_W = 36
TIM_KP_RESET = 1
TIM_KI_RESET = 13


def wrap_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def saturate(value, width):
    top = (1 << (width - 1)) - 1
    return min(max(value, -top - 1), top)


def detector_sums(half_beat, previous, lanes):
    """Beat sums E, Q and W of the detector, and the last symbol of the beat per polarization.

    previous holds (a_I, a_Q, b_I, b_Q) of the symbol before the beat, shape [POLS, 4].
    """
    order = [(half_beat.head_lane + offset) % lanes for offset in range(lanes)
             if (half_beat.lane_valid >> ((half_beat.head_lane + offset) % lanes)) & 1]
    if not order:
        return 0, 0, 0, previous
    index = np.asarray(order)
    a_i = half_beat.i[:, index, 0]
    a_q = half_beat.q[:, index, 0]
    b_i = half_beat.i[:, index, 1]
    b_q = half_beat.q[:, index, 1]
    last_a_i = np.concatenate([previous[:, 0:1], a_i[:, :-1]], axis=1)
    last_a_q = np.concatenate([previous[:, 1:2], a_q[:, :-1]], axis=1)
    last_b_i = np.concatenate([previous[:, 2:3], b_i[:, :-1]], axis=1)
    last_b_q = np.concatenate([previous[:, 3:4], b_q[:, :-1]], axis=1)
    gardner = (last_a_i - a_i) * last_b_i + (last_a_q - a_q) * last_b_q
    centre = a_i * a_i + a_q * a_q
    between = b_i * b_i + b_q * b_q
    last = np.stack([a_i[:, -1], a_q[:, -1], b_i[:, -1], b_q[:, -1]], axis=1)
    return int(gardner.sum()), int((centre - between).sum()), int((centre + between).sum()), last


@dataclass
class LoopReading:
    """Loop state after one beat: the NCO step it produces and TIM_STATUS."""

    cycle: int
    step: int
    integral: int
    lock: bool


class GardnerLoop:
    """Detector, smoothed PI filter and lock indicator of the timing loop."""

    def __init__(self, lanes=16):
        self.lanes = lanes
        self.lanes_shift = lanes.bit_length() - 1
        self.previous = np.zeros((POLS, 4), dtype=np.int64)
        self.readings = []
        self.clear()

    def clear(self):
        self.smoothed = 0
        self.integrator = 0
        self.output = 0
        self.average_q = 0
        self.average_w = 0
        self.lock = False
        self.pending = deque()
        self.loop_output = 0

    def status(self):
        """TIM_STATUS as the register shows it."""
        return ((self.integrator >> 16) & 0xFFFF) << 16 | int(self.lock)

    def nco_step(self, cycle, tim_step, running):
        """Step of a beat entering in cycle: the newest result at least LOOP_DELAY_CYCLES old."""
        if not running:
            return tim_step
        while self.pending and self.pending[0][0] <= cycle:
            self.loop_output = self.pending.popleft()[1]
        return min(max(tim_step + self.loop_output, STEP_MIN), STEP_MAX)

    def beat(self, half_beat, cycle, tim_step, running, kp_shift=TIM_KP_RESET, ki_shift=TIM_KI_RESET):
        error, energy_q, energy_w, self.previous = detector_sums(half_beat, self.previous, self.lanes)
        if not running:
            self.clear()
            return
        self.smoothed = wrap_signed(self.smoothed + error - (self.smoothed >> SMOOTH_SHIFT), F_W)
        proportional = (self.smoothed >> (SMOOTH_SHIFT + self.lanes_shift)) >> kp_shift
        self.integrator = saturate(self.integrator + ((error << 16) >> ki_shift), I_W)
        self.output = saturate(proportional + (self.integrator >> 16), U_W)
        step = min(max(tim_step + self.output, STEP_MIN), STEP_MAX)
        self.pending.append((cycle + LOOP_DELAY_CYCLES, self.output))

        self.average_q = wrap_signed(self.average_q + energy_q - (self.average_q >> LOCK_SHIFT), AVERAGE_W)
        self.average_w = (self.average_w + energy_w - (self.average_w >> LOCK_SHIFT)) & ((1 << AVERAGE_W) - 1)
        if 128 * self.average_q > self.average_w:
            self.lock = True
        elif 256 * self.average_q < self.average_w:
            self.lock = False
        self.readings.append(LoopReading(cycle, step, self.integrator >> 16, self.lock))
