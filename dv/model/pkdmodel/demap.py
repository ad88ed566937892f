# =============================================================================
# demap.py : bit-true model of the demapper and output stage
# =============================================================================
from dataclasses import dataclass, field

import numpy as np

from . import frame
from .beat import BITS_PER_DIM, LLR_MAX, LLR_SLOTS, MAX_LANES, POLS, TRAIN_LEN, LlrBeat, Tuser
from .em import clamp, mantissa
from .monitor import AVG_LOG2_RESET, SignalMonitor

LLR_STEP_NATS = 0.5
INT64_MAX = np.iinfo(np.int64).max


# =============================================================================
# LLRs
# =============================================================================
def axis_tables(fmt):
    """Signed levels in index order and the Gray group bits of each level."""
    bits = BITS_PER_DIM[fmt]
    positive = np.array(frame.FIXED_LEVELS[fmt], dtype=np.int64)
    levels = np.concatenate([-positive[::-1], positive])
    index = np.arange(len(levels))
    gray = index ^ (index >> 1)
    labels = (gray[:, None] >> np.arange(bits - 1, -1, -1)[None, :]) & 1
    return levels, labels


def axis_differences(value, fmt):
    """D_j of every group bit, shape [..., m]."""
    levels, labels = axis_tables(fmt)
    distance = (np.asarray(value, dtype=np.int64)[..., None] - levels) ** 2
    big = INT64_MAX
    out = []
    for bit in range(labels.shape[1]):
        one = np.where(labels[:, bit] == 1, distance, big).min(axis=-1)
        zero = np.where(labels[:, bit] == 0, distance, big).min(axis=-1)
        out.append(one - zero)
    return np.stack(out, axis=-1)


def quantize_llr(difference, llr_scale):
    """LLR of D_j with s_llr_scale, which is REC_LLR_SCALE / 16."""
    d = clamp(np.floor_divide(difference, 32), -32768, 32767)
    s, shift = mantissa(np.asarray(llr_scale, dtype=np.int64) // 16, 16)
    return clamp((d * s + (np.int64(1) << (19 - shift))) >> (20 - shift), -LLR_MAX, LLR_MAX)


def symbol_llrs(real, imag, fmt, llr_scale):
    """LLRs of label bits b0 to b(2m-1), last axis, for arrays of symbols."""
    scale = np.asarray(llr_scale, dtype=np.int64)[..., None]
    return np.concatenate(
        [quantize_llr(axis_differences(real, fmt), scale), quantize_llr(axis_differences(imag, fmt), scale)],
        axis=-1,
    )


def llr_nats(llr):
    return np.asarray(llr, dtype=float) * LLR_STEP_NATS


# =============================================================================
# Output stage
# =============================================================================
@dataclass
class Superframe:
    """Beats written to the FIFO for one superframe, in order."""

    gen: int
    format: int
    beats: list = field(default_factory=list)
    complete: bool = False
    discarded: bool = False
    lock_lost: bool = False


class DemapModel:
    """pkd_demap: LLRs of every row and the output stage's superframe rule.

    The FIFO occupancy depends on m_axis_tready cycle by cycle, so the caller
    passes whether a row finds space. With space always given the model gives
    the complete output stream. Owed discard beats are written as soon as a
    call finds space with the stage idle, which keeps the order the FEC sees.
    """

    def __init__(self, lanes=MAX_LANES):
        self.lanes = lanes
        self.reset()

    def reset(self):
        self.open = None
        self.owed = []
        self.position = 0
        self.length = 0
        self.previous_epoch = 0
        self.previous_gen = None
        self.written = []
        self.superframes = []
        self.out_epoch = 0
        self.monitor = SignalMonitor()
        self.events = None

    # -------------------------------------------------------------------------
    # LLRs of a row
    # -------------------------------------------------------------------------
    def row_llrs(self, phase_row, banks):
        tag = phase_row.tag
        lanes = self.lanes
        llr = np.zeros((POLS, lanes, LLR_SLOTS), dtype=np.int64)
        epochs = np.full(lanes, tag.epoch)
        # The first row after reset or of a new generation has no row before.
        if tag.sf_start and self.previous_gen == tag.gen:
            epochs[: tag.sf_lane] = self.previous_epoch
        for epoch in (0, 1):
            chosen = epochs == epoch
            if not chosen.any():
                continue
            fmt = banks[epoch].format
            width = 2 * BITS_PER_DIM[fmt]
            llr[:, chosen, :width] = symbol_llrs(
                phase_row.beat.i[:, chosen], phase_row.beat.q[:, chosen], fmt, phase_row.llr_scale
            )
        self.previous_epoch = tag.epoch
        self.previous_gen = tag.gen
        self.out_epoch = tag.epoch
        return llr

    # -------------------------------------------------------------------------
    # Stage decisions
    # -------------------------------------------------------------------------
    def _discard_beat(self, fmt):
        return LlrBeat(np.zeros((POLS, self.lanes, LLR_SLOTS), dtype=np.int64), Tuser(format=fmt, discard=1), 1)

    def _cut(self, lock_lost=False):
        beat = self._discard_beat(self.open.format)
        self.open.beats.append(beat)
        self.open.discarded = True
        self.open.lock_lost = lock_lost
        self.written.append(beat)
        self.superframes.append(self.open)
        self.open = None

    def _discard_whole(self, tag, banks):
        """A due start that does not open owes one discard beat."""
        self.owed.append(Superframe(tag.gen, banks[tag.epoch].format, discarded=True))

    def _write_owed(self):
        # every owed beat carries the format of the latest superframe discarded whole
        if self.open is not None or not self.owed:
            return
        latest = self.owed[-1].format
        for superframe in self.owed:
            beat = self._discard_beat(latest)
            superframe.beats.append(beat)
            self.written.append(beat)
            self.superframes.append(superframe)
        self.owed = []

    def event(self, out_enable=True, lock_gen=None, space=True):
        """A cycle without a row: out_enable low or a new lock_gen cuts, and owed beats find space."""
        if self.open is not None and (not out_enable or (lock_gen is not None and lock_gen != self.open.gen)):
            self._cut(lock_lost=True)
        if space:
            self._write_owed()

    def row(self, phase_row, banks, out_enable=True, lock_gen=None, space=True, avg_log2=AVG_LOG2_RESET,
            monitor_gate=None):
        """Take one row from phase output and return the beats written.

        monitor_gate holds lock_gen and out_enable at s_valid and whether the
        row reaches the monitors' window, and defaults to the stage's own
        lock_gen and out_enable. The monitors' slips and completed window of
        the row are left in events.
        """
        tag = phase_row.tag
        lanes = self.lanes
        before = len(self.written)
        llr = self.row_llrs(phase_row, banks)
        lock_gen = tag.gen if lock_gen is None else lock_gen
        gate = monitor_gate if monitor_gate is not None else (lock_gen, out_enable, out_enable)
        self.events = self.monitor.row(phase_row, gate[0], avg_log2, out_enable=gate[1], added=gate[2])

        due = bool(tag.sf_start and tag.sync and tag.gen == lock_gen and out_enable)

        # cut conditions
        if self.open is not None:
            ends_here = self.position + lanes > self.length - 1 and self.position <= self.length - 1
            last_lane = self.length - 1 - self.position
            bad_start = tag.sf_start and not (ends_here and last_lane == tag.sf_lane - 1)
            lock_lost = not out_enable or lock_gen != self.open.gen or not tag.sync or tag.gen != self.open.gen
            if lock_lost or bad_start:
                self._cut(lock_lost)
                if due:
                    self._discard_whole(tag, banks)
                return self.written[before:]

        # owed discard beats
        if space:
            self._write_owed()

        # opening
        ends_here = self.open is not None and self.position + lanes > self.length - 1
        idle = self.open is None
        if (idle or ends_here) and due:
            if not space or self.owed:
                if ends_here:
                    self._cut()
                self._discard_whole(tag, banks)
                return self.written[before:]
            if ends_here:
                self._write(phase_row, llr)
            settings = banks[tag.epoch]
            self.open = Superframe(tag.gen, settings.format)
            self.length = settings.m * settings.p
            self.position = -tag.sf_lane
            self._write(phase_row, llr)
            return self.written[before:]
        if self.open is None:
            return self.written[before:]

        if not space and self._has_content(phase_row):
            self._cut()
            return self.written[before:]
        self._write(phase_row, llr)
        return self.written[before:]

    def _has_content(self, phase_row):
        valid, last = self._markers(phase_row)
        return valid != 0 or last

    def _markers(self, phase_row):
        tag = phase_row.tag
        valid = 0
        last = False
        for lane in range(self.lanes):
            position = self.position + lane
            if position == self.length - 1:
                last = True
            if ((tag.lane_valid >> lane) & 1 and not (tag.train_mask >> lane) & 1
                    and TRAIN_LEN <= position < self.length):
                valid |= 1 << lane
        return valid, last

    def _write(self, phase_row, llr):
        tag = phase_row.tag
        valid, last = self._markers(phase_row)
        tuser = Tuser(format=self.open.format, lane_valid=valid)
        if tag.grid and (valid >> tag.grid_lane) & 1:
            tuser.pilot = 1 << tag.grid_lane
        start = TRAIN_LEN - self.position
        if 0 <= start < self.lanes:
            tuser.sf_start = 1
            tuser.sf_lane = start
        keep = np.array([(valid >> lane) & 1 for lane in range(self.lanes)], dtype=bool)
        data = np.where(keep[None, :, None], llr, 0)
        if valid or last:
            beat = LlrBeat(data, tuser, int(last))
            self.open.beats.append(beat)
            self.written.append(beat)
        self.position += self.lanes
        if last:
            self.open.complete = True
            self.superframes.append(self.open)
            self.open = None

    def take(self):
        out = self.written
        self.written = []
        return out
