# =============================================================================
# phase_out.py : bit-true model of the moving average and derotation
# =============================================================================
from dataclasses import dataclass
from functools import lru_cache

import numpy as np

from . import frame
from .beat import MAX_LANES, POLS, SymBeat
from .em import clamp, sincos, wrap16

SYM_MIN = -2048
SYM_MAX = 2047


def reciprocal_weight(length):
    return 65535 if length <= 1 else int(np.floor(65536.0 / length + 0.5))


def window_sides(length):
    length = max(int(length), 1)
    return length, length // 2, (length - 1) // 2


def derotate(y_i, y_q, phase):
    """pkd_sincos at -φ and pkd_cmul with SHIFT 15, saturated to 12 bits."""
    cosine, sine = sincos((-np.asarray(phase, dtype=np.int64)) & 0xFFFF)
    real = (y_i * cosine - y_q * sine + (1 << 14)) >> 15
    imag = (y_i * sine + y_q * cosine + (1 << 14)) >> 15
    return clamp(real, SYM_MIN, SYM_MAX), clamp(imag, SYM_MIN, SYM_MAX)


@lru_cache(maxsize=None)
def decision_levels(fmt):
    positive = np.array(frame.FIXED_LEVELS[fmt], dtype=np.int64)
    levels = np.concatenate([-positive[::-1], positive])
    return levels, levels[:-1] + levels[1:]


def decide(value, fmt):
    """Nearest level per axis, a tie going to the upper level."""
    levels, sums = decision_levels(fmt)
    index = (2 * np.asarray(value, dtype=np.int64)[..., None] >= sums).sum(axis=-1)
    return levels[index]


def smooth_track(theta, length):
    """Moving average of one generation's EM phases, ends extended."""
    theta = np.asarray(theta, dtype=np.int64)
    count = len(theta)
    if count == 0:
        return theta
    length, lag, lead = window_sides(length)
    psi = np.concatenate(([0], np.cumsum(wrap16(np.diff(theta)))))
    padded = np.concatenate((np.full(lag, psi[0]), psi, np.full(lead, psi[-1])))
    prefix = np.concatenate(([0], np.cumsum(padded)))
    index = np.arange(count)
    total = prefix[index + lag + lead + 1] - prefix[index]
    residual = total - length * psi
    offset = (residual * reciprocal_weight(length) + (1 << 15)) >> 16
    return (theta + offset) & 0xFFFF


@dataclass
class PhaseRow:
    beat: SymBeat
    phase: np.ndarray
    decision_i: np.ndarray
    decision_q: np.ndarray
    llr_scale: int

    @property
    def tag(self):
        return self.beat.tag


class PhaseOutModel:
    """pkd_phase_out on EM rows, releasing each row after its look-ahead."""

    def __init__(self, lanes=MAX_LANES):
        self.lanes = lanes
        self.lookahead = -(-15 // lanes)
        self.history = max(1, -(-15 // lanes))
        self.reset()

    def reset(self):
        self.rows = []
        self.generation = 0
        self.last_gen = None
        self.last_epoch = None
        self.last_theta = np.zeros(POLS, dtype=np.int64)
        self.psi = np.zeros(POLS, dtype=np.int64)

    def row(self, em_row, banks):
        """Take one EM row and return the rows whose look-ahead is complete."""
        tag = em_row.tag
        new_generation = self.last_gen is None or tag.gen != self.last_gen
        if new_generation:
            self.generation += 1
        self.last_gen = tag.gen

        # unwrapped phase along the stream
        theta = np.asarray(em_row.phase, dtype=np.int64)
        previous = np.concatenate([self.last_theta[:, None], theta[:, :-1]], axis=1)
        psi = self.psi[:, None] + np.cumsum(wrap16(theta - previous), axis=1)
        self.last_theta = theta[:, -1].copy()
        self.psi = psi[:, -1].copy()
        # each lane takes the bank of its own epoch
        epochs = np.full(self.lanes, tag.epoch, dtype=np.int64)
        if tag.sf_start and self.last_epoch is not None and not new_generation:
            epochs[: tag.sf_lane] = self.last_epoch
        self.last_epoch = tag.epoch
        self.rows.append(
            {"em": em_row, "theta": theta, "psi": psi, "gen": self.generation,
             "length": [banks[int(epoch)].ma_len for epoch in epochs],
             "format": [banks[int(epoch)].format for epoch in epochs], "done": False}
        )

        out = []
        pending = [index for index, item in enumerate(self.rows) if not item["done"]]
        for index in pending:
            if len(self.rows) - 1 - index < self.lookahead:
                break
            out.append(self._finish(index))
        self._trim()
        return out

    def _symbols(self, generation):
        """Concatenated ψ of the held rows of one generation, with row offsets."""
        members = [index for index, item in enumerate(self.rows) if item["gen"] == generation]
        psi = np.concatenate([self.rows[index]["psi"] for index in members], axis=1)
        return members, psi

    def _finish(self, index):
        item = self.rows[index]
        em_row = item["em"]
        members, psi = self._symbols(item["gen"])
        base = members.index(index) * self.lanes
        offset = np.zeros((POLS, self.lanes), dtype=np.int64)
        for lane in range(self.lanes):
            length, lag, lead = window_sides(item["length"][lane])
            position = base + lane
            window = clamp(np.arange(position - lag, position + lead + 1), 0, psi.shape[1] - 1)
            residual = psi[:, window].sum(axis=1) - length * psi[:, position]
            offset[:, lane] = (residual * reciprocal_weight(length) + (1 << 15)) >> 16
        phase = (item["theta"] + offset) & 0xFFFF
        real, imag = derotate(em_row.beat.i, em_row.beat.q, phase)
        item["done"] = True
        derotated = SymBeat(real, imag, em_row.beat.lane_valid, em_row.beat.head_lane, em_row.tag)
        decision_i = np.zeros_like(real)
        decision_q = np.zeros_like(imag)
        formats = np.array(item["format"])
        for fmt in set(item["format"]):
            chosen = formats == fmt
            decision_i[:, chosen] = decide(real[:, chosen], fmt)
            decision_q[:, chosen] = decide(imag[:, chosen], fmt)
        return PhaseRow(derotated, phase, decision_i, decision_q, em_row.llr_scale)

    def _trim(self):
        # keep enough finished rows behind the oldest pending one for the lag
        while len(self.rows) > self.history + self.lookahead + 1 and self.rows[0]["done"] and (
            self.rows[self.history]["done"]
        ):
            self.rows.pop(0)
