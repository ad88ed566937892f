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

        # T/2 stream in symbol order after the held history, I and Q stacked
        new = np.stack([half_beat.i[:, order, :], half_beat.q[:, order, :]]).reshape(2, POLS, -1)
        stream = np.concatenate([np.stack([self.stream_i, self.stream_q]), new], axis=2)

        # one window per symbol, its later half last; tap k meets the k-th newest sample
        index = 2 * np.arange(len(order))[:, None] + np.arange(MAX_TAPS)[::-1]
        tap_i = self.tap_i
        tap_q = self.tap_q
        # [real, imag] from [I, Q] samples
        taps = np.array([[tap_i, -tap_q], [tap_q, tap_i]])
        total = np.einsum("rcosk,csnk->ron", taps, stream[:, :, index])
        out = np.minimum(np.maximum((total + (1 << 11)) >> 12, -OUT_LIMIT - 1), OUT_LIMIT)
        out_i[:, order] = out[0]
        out_q[:, order] = out[1]
        self.stream_i = stream[0, :, -HISTORY:]
        self.stream_q = stream[1, :, -HISTORY:]
        return SymBeat(out_i, out_q, half_beat.lane_valid, half_beat.head_lane)
