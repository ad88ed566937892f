# =============================================================================
# mimo.py : bit-true model of the 2x2 butterfly equalizer
# =============================================================================
import numpy as np
from numpy.lib.stride_tricks import sliding_window_view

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

    def step(self, half_beat):
        out_i = np.zeros((POLS, self.lanes), dtype=np.int64)
        out_q = np.zeros((POLS, self.lanes), dtype=np.int64)
        order = half_beat.symbol_order()
        if not order:
            return SymBeat(out_i, out_q, half_beat.lane_valid, half_beat.head_lane)

        # T/2 stream in symbol order after the held history
        new_i = half_beat.i[:, order, :].reshape(POLS, -1)
        new_q = half_beat.q[:, order, :].reshape(POLS, -1)
        stream_i = np.concatenate([self.stream_i, new_i], axis=1)
        stream_q = np.concatenate([self.stream_q, new_q], axis=1)

        # one window per symbol, its later half last; tap k meets the k-th newest sample
        window_i = sliding_window_view(stream_i, MAX_TAPS, axis=1)[:, 0::2]
        window_q = sliding_window_view(stream_q, MAX_TAPS, axis=1)[:, 0::2]
        tap_re = self.tap_i[..., ::-1]
        tap_im = self.tap_q[..., ::-1]
        real = np.einsum("osk,snk->on", tap_re, window_i) - np.einsum("osk,snk->on", tap_im, window_q)
        imag = np.einsum("osk,snk->on", tap_re, window_q) + np.einsum("osk,snk->on", tap_im, window_i)
        out_i[:, order] = np.minimum(np.maximum((real + (1 << 11)) >> 12, -OUT_LIMIT - 1), OUT_LIMIT)
        out_q[:, order] = np.minimum(np.maximum((imag + (1 << 11)) >> 12, -OUT_LIMIT - 1), OUT_LIMIT)
        self.stream_i = stream_i[:, -HISTORY:]
        self.stream_q = stream_q[:, -HISTORY:]
        return SymBeat(out_i, out_q, half_beat.lane_valid, half_beat.head_lane)
