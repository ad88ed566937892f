# =============================================================================
# timing.py : bit-true model of timing recovery and the gearbox
# =============================================================================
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
