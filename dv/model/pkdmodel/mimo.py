# =============================================================================
# mimo.py : bit-true model of the 2x2 butterfly equalizer
# =============================================================================
import numpy as np

from .beat import MAX_TAPS, POLS, SymBeat

# =============================================================================
# Formats
# =============================================================================
SPIKE = 16384
CENTRE_TAP = 7
OUT_LIMIT = 2047
HISTORY = MAX_TAPS - 2


def centre_spike():
    tap_i = np.zeros((POLS, POLS, MAX_TAPS), dtype=np.int64)
    tap_q = np.zeros((POLS, POLS, MAX_TAPS), dtype=np.int64)
    tap_i[0, 0, CENTRE_TAP] = SPIKE
    tap_i[1, 1, CENTRE_TAP] = SPIKE
    return tap_i, tap_q


def round_output(total):
    return int(max(-OUT_LIMIT - 1, min(OUT_LIMIT, (int(total) + (1 << 11)) >> 12)))


# =============================================================================
# Model
# =============================================================================
class MimoEq:
    """Filter on the T/2 stream in symbol order, one output per valid lane."""

    def __init__(self, lanes=16):
        self.lanes = lanes
        self.reset()

    def reset(self):
        self.tap_i, self.tap_q = centre_spike()
        self.stream_i = np.zeros((POLS, HISTORY), dtype=np.int64)
        self.stream_q = np.zeros((POLS, HISTORY), dtype=np.int64)

    def load(self, tap_i, tap_q):
        self.tap_i = np.array(tap_i, dtype=np.int64)
        self.tap_q = np.array(tap_q, dtype=np.int64)

    def output(self, window_i, window_q):
        """Both outputs of the symbol whose later half is the window's last sample."""
        # reversed, so index k of the window meets tap k
        recent_i = window_i[:, ::-1][:, :MAX_TAPS]
        recent_q = window_q[:, ::-1][:, :MAX_TAPS]
        result = []
        for output in range(POLS):
            real = 0
            imag = 0
            for source in range(POLS):
                tap_re = self.tap_i[output, source]
                tap_im = self.tap_q[output, source]
                real += int(np.sum(tap_re * recent_i[source] - tap_im * recent_q[source]))
                imag += int(np.sum(tap_re * recent_q[source] + tap_im * recent_i[source]))
            result.append((round_output(real), round_output(imag)))
        return result

    def step(self, half_beat):
        out_i = np.zeros((POLS, self.lanes), dtype=np.int64)
        out_q = np.zeros((POLS, self.lanes), dtype=np.int64)
        for lane in half_beat.symbol_order():
            new_i = half_beat.i[:, lane, :]
            new_q = half_beat.q[:, lane, :]
            window_i = np.concatenate([self.stream_i, new_i], axis=1)
            window_q = np.concatenate([self.stream_q, new_q], axis=1)
            for output, (real, imag) in enumerate(self.output(window_i, window_q)):
                out_i[output, lane] = real
                out_q[output, lane] = imag
            self.stream_i = window_i[:, -HISTORY:]
            self.stream_q = window_q[:, -HISTORY:]
        return SymBeat(out_i, out_q, half_beat.lane_valid, half_beat.head_lane)
