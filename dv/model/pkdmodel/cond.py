# =============================================================================
# cond.py : bit-true model of input conditioning
# =============================================================================
from collections import deque
from dataclasses import dataclass

import numpy as np

from .beat import POLS, CondBeat

# =============================================================================
# Formats
# =============================================================================
DC_RESET = 0
PHASE_RESET = 0
GAIN_RESET = 1 << 23
PHASE_LIMIT = 1 << 23
GAIN_LIMIT = (1 << 27) - 1
OUT_LIMIT = 511

# AGC settling detector and loop gears
AVERAGE_SHIFT = 6
RANGE_SHIFT = 4
LOSS_SHIFT = 5
SETTLED_UPDATES = 128
GEAR_TOP = 5

ENABLE_DC = 1
ENABLE_IQ = 2
ENABLE_AGC = 4


@dataclass
class CondControls:
    enable: int = 0b111
    dc_shift: int = 8
    iq_shift: int = 8
    agc_shift: int = 6
    agc_target: int = 91


def update_delay(lanes):
    return 9 if lanes == 16 else 8


def saturate(values, limit=OUT_LIMIT):
    return np.minimum(np.maximum(values, -limit), limit)


# =============================================================================
# Model
# =============================================================================
class InputCond:
    """One conditioned beat per input beat, estimates per polarization."""

    def __init__(self, lanes=16):
        self.lanes = lanes
        self.samples = 2 * lanes
        self.log2_samples = int(np.log2(self.samples))
        self.delay = update_delay(lanes)
        self.reset()

    def reset(self):
        self.dc_i = [DC_RESET] * POLS
        self.dc_q = [DC_RESET] * POLS
        self.phase = [PHASE_RESET] * POLS
        self.gain_i = [GAIN_RESET] * POLS
        self.gain_q = [GAIN_RESET] * POLS
        self.error_average = [[0, 0] for _ in range(POLS)]
        self.settle_count = 0
        self.gear = 0
        self.gear_count = 0
        self.statistics = deque()
        self.beats_seen = 0

    @property
    def agc_settled(self):
        return self.settle_count >= SETTLED_UPDATES

    @property
    def track(self):
        return self.gear > 0

    def status(self):
        """AGC_SETTLED and COND_GEAR as the sequencer sees them."""
        return self.agc_settled, self.gear

    def _hold_disabled(self, enable):
        for pol in range(POLS):
            if not enable & ENABLE_DC:
                self.dc_i[pol] = DC_RESET
                self.dc_q[pol] = DC_RESET
            if not enable & ENABLE_IQ:
                self.phase[pol] = PHASE_RESET
            if not enable & ENABLE_AGC:
                self.gain_i[pol] = GAIN_RESET
                self.gain_q[pol] = GAIN_RESET
                self.error_average[pol] = [0, 0]

    def correct(self, raw_i, raw_q):
        """Corrected samples [pol, sample] of both polarizations."""
        raw_i = np.asarray(raw_i, dtype=np.int64)
        raw_q = np.asarray(raw_q, dtype=np.int64)
        dc_i = (np.array(self.dc_i, dtype=np.int64)[:, None] + (1 << 11)) >> 12
        dc_q = (np.array(self.dc_q, dtype=np.int64)[:, None] + (1 << 11)) >> 12
        phase = np.array(self.phase, dtype=np.int64)[:, None] >> 8
        gain_i = np.array(self.gain_i, dtype=np.int64)[:, None] >> 12
        gain_q = np.array(self.gain_q, dtype=np.int64)[:, None] >> 12
        u_i = 16 * raw_i - dc_i
        u_q = 16 * raw_q - dc_q
        v_q = u_q - ((phase * u_i + (1 << 13)) >> 14)
        y_i = saturate((gain_i * u_i + (1 << 14)) >> 15)
        y_q = saturate((gain_q * v_q + (1 << 14)) >> 15)
        return y_i, y_q

    def _update(self, stats, controls):
        shift = self.log2_samples
        target = self.samples * controls.agc_target * controls.agc_target
        dc_shift = controls.dc_shift + self.gear
        iq_shift = controls.iq_shift + self.gear
        agc_shift = controls.agc_shift + self.gear

        # The phase decision uses the averages held before this update.
        averages = [value for pol in range(POLS) for value in self.error_average[pol]]
        in_range = all(abs(value) <= target << RANGE_SHIFT for value in averages)
        lost = any(abs(value) > target << LOSS_SHIFT for value in averages)

        for pol in range(POLS):
            sum_i, sum_q, power_i, power_q, cross = stats[pol]
            if controls.enable & ENABLE_DC:
                # Each term is shifted on its own before the sum.
                self.dc_i[pol] = (self.dc_i[pol] - (self.dc_i[pol] >> dc_shift)
                                  + ((sum_i << (16 - shift)) >> dc_shift))
                self.dc_q[pol] = (self.dc_q[pol] - (self.dc_q[pol] >> dc_shift)
                                  + ((sum_q << (16 - shift)) >> dc_shift))
            if controls.enable & ENABLE_IQ:
                step = (cross << (9 - shift)) >> iq_shift
                self.phase[pol] = min(max(self.phase[pol] + step, -PHASE_LIMIT), PHASE_LIMIT - 1)
            if controls.enable & ENABLE_AGC:
                error_i = target - power_i
                error_q = target - power_q
                step_i = (error_i << (10 - shift)) >> agc_shift
                step_q = (error_q << (10 - shift)) >> agc_shift
                self.gain_i[pol] = min(max(self.gain_i[pol] + step_i, 0), GAIN_LIMIT)
                self.gain_q[pol] = min(max(self.gain_q[pol] + step_q, 0), GAIN_LIMIT)
                for component, error in enumerate((error_i, error_q)):
                    average = self.error_average[pol][component]
                    self.error_average[pol][component] = average - (average >> AVERAGE_SHIFT) + max(error, -target)
            else:
                self.error_average[pol] = [0, 0]

        # Each gear lasts one time constant of the DC loop at that gear.
        settled = self.agc_settled
        if lost:
            self.settle_count = 0
        elif in_range:
            self.settle_count = min(self.settle_count + 1, SETTLED_UPDATES)
        elif not settled:
            self.settle_count = 0
        if lost:
            self.gear = 0
            self.gear_count = 0
        elif settled and self.gear < GEAR_TOP:
            if self.gear_count + 1 >= 1 << (controls.dc_shift + self.gear):
                self.gear += 1
                self.gear_count = 0
            else:
                self.gear_count += 1

    def step(self, in_beat, controls=None):
        """Condition one beat with the controls in force at its arrival."""
        controls = controls or CondControls()
        self._hold_disabled(controls.enable)
        out_i = np.zeros_like(in_beat.i)
        out_q = np.zeros_like(in_beat.q)
        out_i[...], out_q[...] = self.correct(in_beat.i, in_beat.q)
        stats = list(zip(
            np.sum(in_beat.i, axis=1).tolist(),
            np.sum(in_beat.q, axis=1).tolist(),
            np.sum(out_i * out_i, axis=1).tolist(),
            np.sum(out_q * out_q, axis=1).tolist(),
            np.sum(out_i * out_q, axis=1).tolist(),
        ))

        # statistics of beat k update the estimates at the arrival of beat k + D, after its correction
        if self.beats_seen >= self.delay:
            self._update(self.statistics.popleft(), controls)
        self.statistics.append(stats)
        self.beats_seen += 1
        return CondBeat(out_i, out_q)

    def estimates(self, pol):
        return {
            "dc_i": self.dc_i[pol],
            "dc_q": self.dc_q[pol],
            "phase": self.phase[pol],
            "gain_i": self.gain_i[pol],
            "gain_q": self.gain_q[pol],
            "error_i": self.error_average[pol][0],
            "error_q": self.error_average[pol][1],
        }
