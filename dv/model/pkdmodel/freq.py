# =============================================================================
# freq.py : bit-true model of frequency recovery
# =============================================================================
import math
from dataclasses import dataclass
from functools import lru_cache

import numpy as np

from .beat import POLS, SymBeat, to_signed

# =============================================================================
# Shared arithmetic
# =============================================================================
PHASE_MOD = 1 << 16
CORDIC_STEPS = 15
CORDIC_ANGLES = (32768, 19344, 10221, 5188, 2604, 1303, 652, 326, 163, 81, 41, 20, 10, 5, 3)
CORDIC_GAIN_INVERSE = 39797
SYM_MIN = -2048
SYM_MAX = 2047


@lru_cache(maxsize=None)
def sine_table():
    return tuple(int(math.floor(2**18 * math.sin(math.pi / 2 * (index + 0.5) / 1024) + 0.5))
                 for index in range(1024))


def sincos(phase, out_w=16):
    """pkd_sincos: (cos_out, sin_out) of a 16-bit phase."""
    table = sine_table()
    phase = int(phase) % PHASE_MOD
    quadrant = phase >> 14
    index = (phase >> 4) & 0x3FF
    drop = 19 - out_w
    top = (1 << (out_w - 1)) - 1
    half = (1 << (drop - 1)) if drop > 0 else 0
    magnitude_sin = min((table[index] + half) >> drop, top)
    magnitude_cos = min((table[1023 - index] + half) >> drop, top)
    if quadrant == 0:
        return magnitude_cos, magnitude_sin
    if quadrant == 1:
        return -magnitude_sin, magnitude_cos
    if quadrant == 2:
        return -magnitude_cos, -magnitude_sin
    return magnitude_sin, -magnitude_cos


def cordic(real, imag, in_w=13):
    """pkd_cordic: (out_phase, out_mag) of an integer complex input."""
    real = int(real)
    imag = int(imag)
    if real < 0:
        x, y, z = -real, -imag, 1 << 17
    else:
        x, y, z = real, imag, 0
    x <<= 5
    y <<= 5
    for step in range(CORDIC_STEPS):
        if y >= 0:
            x, y, z = x + (y >> step), y - (x >> step), z + CORDIC_ANGLES[step]
        else:
            x, y, z = x - (y >> step), y + (x >> step), z - CORDIC_ANGLES[step]
    z %= 1 << 18
    phase = ((z + 2) >> 2) % PHASE_MOD
    magnitude = ((x >> 5) * CORDIC_GAIN_INVERSE + (1 << 15)) >> 16
    return phase, magnitude


# =============================================================================
# Model
# =============================================================================
@dataclass
class PilotPhase:
    phase_x: int
    phase_y: int
    block_seq: int
    sf: int
    epoch: int
    gen: int


def known_signs(code):
    return 2 * (code & 1) - 1, 2 * ((code >> 1) & 1) - 1


class FreqRec:
    """NCO derotator and pilot phase measurement, one beat at a time."""

    def __init__(self, lanes=16):
        self.lanes = lanes
        self.reset()

    def reset(self):
        self.phase = 0

    def lane_phases(self, sym_beat, step):
        phases = {}
        for position, lane in enumerate(sym_beat.symbol_order()):
            phases[lane] = (self.phase + position * step) % PHASE_MOD
        return phases

    def step(self, sym_beat, freq_step=0):
        step = to_signed(freq_step, 16)
        phases = self.lane_phases(sym_beat, step)
        out_i = np.zeros_like(sym_beat.i)
        out_q = np.zeros_like(sym_beat.q)
        for lane, phase in phases.items():
            cosine, sine = sincos((-phase) % PHASE_MOD)
            for pol in range(POLS):
                y_re = int(sym_beat.i[pol, lane])
                y_im = int(sym_beat.q[pol, lane])
                real = (y_re * cosine - y_im * sine + (1 << 14)) >> 15
                imag = (y_re * sine + y_im * cosine + (1 << 14)) >> 15
                out_i[pol, lane] = min(max(real, SYM_MIN), SYM_MAX)
                out_q[pol, lane] = min(max(imag, SYM_MIN), SYM_MAX)

        pilot = None
        tag = sym_beat.tag
        if tag is not None and tag.sync and tag.grid:
            lane = tag.grid_lane
            measured = []
            for pol, code in enumerate((tag.grid_sym_x, tag.grid_sym_y)):
                sign_i, sign_q = known_signs(code)
                y_re = int(sym_beat.i[pol, lane])
                y_im = int(sym_beat.q[pol, lane])
                u_re = sign_i * y_re + sign_q * y_im
                u_im = sign_i * y_im - sign_q * y_re
                angle, _ = cordic(u_re, u_im, 13)
                measured.append((angle - phases[lane]) % PHASE_MOD)
            block = (tag.block_seq + 1) % 1024 if tag.block_ofs else tag.block_seq
            pilot = PilotPhase(measured[0], measured[1], block, tag.sf_start, tag.epoch, tag.gen)

        self.phase = (self.phase + len(phases) * step) % PHASE_MOD
        return SymBeat(out_i, out_q, sym_beat.lane_valid, sym_beat.head_lane, tag), pilot
