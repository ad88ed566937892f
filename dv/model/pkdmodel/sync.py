# =============================================================================
# sync.py : transaction-level model of frame sync
# =============================================================================
from dataclasses import dataclass, field

import numpy as np

from . import frame
from .beat import BSEQ_W, FLIP_SYMBOLS, GEN_W, POLS, TRAIN_LEN, SymBeat, Tag

# =============================================================================
# Constants
# =============================================================================
HUNT = 0
CONFIRM = 1
LOCK = 2

WINDOW = TRAIN_LEN - 1
CUTOFF = 256
ENERGY_PRODUCT = 126 * 63
OFFSET_ORDER = (-1, 1, -2, 2, -3, 3)
CONFIRM_BLIND = 8
# Decision cycles after the beat that completes a row, for rows x and r_g
HUNT_DECISION = (1, 6)
CHECK_DECISION = (0, 6)
VERDICT_DECISION = (7, 8)
BLOCK_MOD = 1 << BSEQ_W
GEN_MOD = 1 << GEN_W
SYM_LIMIT = 2047
MAX_GRID = 2048

# quadrant index e of a known code {q, i}
QUADRANT = {0b11: 0, 0b10: 1, 0b00: 2, 0b01: 3}
J_POWER = (1 + 0j, 1j, -1 + 0j, -1j)


def reference_steps(codes):
    return [(QUADRANT[codes[k]] - QUADRANT[codes[k - 1]]) % 4 for k in range(1, len(codes))]


def training_references():
    plain = []
    conjugate = []
    for pol in range(POLS):
        steps = reference_steps(frame.training_codes(pol))
        plain.append(np.array([J_POWER[(-step) % 4] for step in steps]))
        conjugate.append(np.array([J_POWER[step % 4] for step in steps]))
    return plain, conjugate


REF_PLAIN, REF_CONJ = training_references()
# columns in the order [train, plain or conjugate]
REF_ALL = np.stack([REF_PLAIN[0], REF_CONJ[0], REF_PLAIN[1], REF_CONJ[1]], axis=1)


def peak_floor(threshold):
    return (threshold * ENERGY_PRODUCT + 65535) >> 16


def reduce7(value):
    return np.asarray(value, dtype=np.int64) >> 5


@dataclass
class SyncControls:
    enable: int = 1
    threshold: int = 16384
    confirm: int = 8
    miss_limit: int = 3


@dataclass
class SyncEvent:
    kind: str
    symbol: int
    detail: dict = field(default_factory=dict)


# =============================================================================
# Symbol history
# =============================================================================
class History:
    """Growing per-symbol arrays of both outputs."""

    def __init__(self):
        self.size = 0
        self.capacity = 4096
        self.a_re = np.zeros((POLS, self.capacity), dtype=np.int64)
        self.a_im = np.zeros((POLS, self.capacity), dtype=np.int64)
        self.q = np.zeros((POLS, self.capacity), dtype=complex)
        # passes[o, t, c, s]: output o against training t, c = 0 plain, 1 conjugate
        self.passes = np.zeros((POLS, POLS, 2, self.capacity), dtype=bool)

    def _grow(self, needed):
        while self.capacity < needed:
            self.capacity *= 2
        for name in ("a_re", "a_im", "q", "passes"):
            old = getattr(self, name)
            new = np.zeros(old.shape[:-1] + (self.capacity,), dtype=old.dtype)
            new[..., : self.size] = old[..., : self.size]
            setattr(self, name, new)

    def append(self, sym_i, sym_q, floor):
        """Add symbols [pol, n] in stream order and evaluate their peak tests."""
        count = sym_i.shape[1]
        start = self.size
        end = start + count
        if end > self.capacity:
            self._grow(end)
        self.a_re[:, start:end] = reduce7(sym_i)
        self.a_im[:, start:end] = reduce7(sym_q)

        # differential quadrant of each symbol against the one before
        first = max(start, 1)
        if first < end:
            re_now = self.a_re[:, first:end]
            im_now = self.a_im[:, first:end]
            re_old = self.a_re[:, first - 1 : end - 1]
            im_old = self.a_im[:, first - 1 : end - 1]
            d_re = re_now * re_old + im_now * im_old
            d_im = im_now * re_old - re_now * im_old
            u_re = d_re - d_im
            u_im = d_re + d_im
            self.q[:, first:end] = np.where(u_re < 0, -1, 1) + 1j * np.where(u_im < 0, -1, 1)
        self.size = end

        # peak tests of every window that ends at a new symbol
        first_window = max(start, TRAIN_LEN)
        if first_window >= end:
            return
        index = np.arange(first_window - WINDOW + 1, end - WINDOW + 1)[:, None] + np.arange(WINDOW)
        sums = self.q[:, index] @ REF_ALL
        power = np.round(sums.real) ** 2 + np.round(sums.imag) ** 2
        self.passes[..., first_window:end] = np.moveaxis(power >= floor, 1, -1).reshape(POLS, POLS, 2, -1)

    def passes_under(self, hypothesis, output, symbol):
        if symbol < TRAIN_LEN or symbol >= self.size:
            return False
        train = output ^ (hypothesis & 1)
        return bool(self.passes[output, train, (hypothesis >> 1) & 1, symbol])


# =============================================================================
# Model
# =============================================================================
class FrameSync:
    """Frame sync on beats, in symbol terms.

    A hunt row is decided when the next row is complete, and the peak check of
    a row when the row itself is complete. Loss of frame clears TAG_SYNC from
    the third beat after the one that completed the row, which is the cycle
    rule of the unit for a stream without gaps. The lock control is in hunt
    before the decision of the row whose check declared it, so that row and
    every later one are decided in hunt. Rows decided while a confirmation
    runs, up to CONFIRM_BLIND rows past the last pilot, are ignored.

    An owner that counts cycles can set enabled_at(row, delay), which says
    whether sync_enable is high in the cycle delay cycles after the beat
    that completes row. A decision is then taken only if it is high in the
    decision's own cycle. Without it, controls.enable of the beat decides.
    """

    def __init__(self, lanes=16, banks=None, lof_delay_beats=3):
        self.lanes = lanes
        self.lof_delay_beats = lof_delay_beats
        # shared with the owner, so commits reach frame sync
        self.banks = banks
        self.enabled_at = None
        self.reset()

    def reset(self):
        self.history = History()
        self.state = HUNT
        self.hypothesis = 0
        self.xy_offset = 0
        self.lock_gen = 0
        self.epoch = 0
        self.hold_from = 0
        self.rows_decided = 0
        self.confirmation = None
        self.lock_start = None
        self.tagging = False
        self.position = None
        self.block = 0
        self.pilot_index = 0
        self.sf_length = None
        self.sf_p = None
        self.misses = 0
        self.pending_checks = []
        self.lof_at_beat = None
        self.hunt_from_row = None
        self.commit_count = None
        self.commit_seen_low = True
        self.beats = 0
        self.events = []
        self.floor = peak_floor(16384)

    def bank(self, epoch):
        return self.banks[epoch]

    def snapshot(self):
        """Every field but the banks, with the history and events as their lengths."""
        saved = {name: (list(value) if isinstance(value, list) else dict(value) if isinstance(value, dict)
                        else value)
                 for name, value in vars(self).items() if name not in ("history", "events", "banks")}
        return saved, self.history.size, len(self.events)

    def restore(self, snapshot):
        """Back to a snapshot; the history is appended to only, so its arrays are kept."""
        saved, size, events = snapshot
        for name, value in saved.items():
            setattr(self, name, list(value) if isinstance(value, list) else dict(value)
                    if isinstance(value, dict) else value)
        self.history.size = size
        del self.events[events:]

    # -------------------------------------------------------------------------
    # Commits, as seen by frame sync
    # -------------------------------------------------------------------------
    def commit_pending(self):
        """commit_pending seen high before the next beat; outside lock the flip is immediate."""
        if not self.commit_seen_low:
            return
        if self.state == LOCK:
            if self.commit_count is None:
                self.commit_count = 0
            return
        self._flip()
        self.commit_seen_low = False
        self.confirmation = None
        if self.state == CONFIRM:
            self.state = HUNT
        self.hold_from = self.history.size

    def commit_released(self):
        self.commit_seen_low = True

    def _flip(self):
        self.epoch ^= 1
        self.events.append(SyncEvent("epoch_flip", self.history.size, {"epoch": self.epoch}))

    # -------------------------------------------------------------------------
    # Hunt, confirmation and lock
    # -------------------------------------------------------------------------
    def _complete_rows(self):
        return self.history.size // self.lanes

    def _decide_rows(self, controls):
        while self.rows_decided + 1 < self._complete_rows():
            row = self.rows_decided
            self.rows_decided += 1
            first = row * self.lanes
            last = first + self.lanes - 1
            if self.hunt_from_row is not None and row >= self.hunt_from_row:
                self._end_lock()
            hunting = self.lock_start is None or self.lof_at_beat is not None
            if self.state == HUNT and hunting and self._taken(controls, row, HUNT_DECISION):
                self._hunt_row(first, last, controls)
            elif self.state == CONFIRM and row >= self.confirmation["decide_row"]:
                last_pilot_row = self.confirmation["points"][-1] // self.lanes
                if self._taken(controls, last_pilot_row, VERDICT_DECISION):
                    self._finish_confirmation(controls)
                else:
                    self.state = HUNT
                    self.confirmation = None

    def _taken(self, controls, row, decision):
        if self.enabled_at is None:
            return bool(controls.enable)
        rows_after, delay = decision
        return self.enabled_at(row + rows_after, delay)

    def _hunt_row(self, first, last, controls):
        history = self.history
        chosen = None
        for hypothesis in range(4):
            for symbol in range(first, last + 1):
                if not history.passes_under(hypothesis, 0, symbol):
                    continue
                if history.passes_under(hypothesis, 1, symbol):
                    chosen = (hypothesis, symbol, 0)
                    break
                delta = next((step for step in OFFSET_ORDER
                              if history.passes_under(hypothesis, 1, symbol + step)), None)
                if delta is not None:
                    chosen = (hypothesis, symbol, delta)
                    break
            if chosen is not None:
                break
        if chosen is None:
            return
        hypothesis, symbol, delta = chosen
        self.xy_offset = delta
        if delta:
            self.events.append(SyncEvent("offset", symbol, {"hypothesis": hypothesis, "delta": delta}))
            return
        if symbol < self.hold_from + FLIP_SYMBOLS:
            self.events.append(SyncEvent("match_held_off", symbol, {"hypothesis": hypothesis}))
            return
        self._start_confirmation(hypothesis, symbol, controls)

    def _start_confirmation(self, hypothesis, peak, controls):
        bank = self.bank(self.epoch)
        start = peak - WINDOW
        length = bank.p * bank.m
        first_k = -(-TRAIN_LEN // bank.p)
        limit = max(controls.confirm, 2)
        points = []
        index = 0
        while len(points) < limit:
            point = start + (first_k + index) * bank.p
            if point > start + length - CUTOFF:
                break
            points.append(point)
            index += 1
        self.state = CONFIRM
        self.hypothesis = hypothesis
        self.confirmation = {
            "hypothesis": hypothesis,
            "start": start,
            "points": points,
            "length": length,
            "decide_row": points[-1] // self.lanes + CONFIRM_BLIND,
        }
        self.events.append(SyncEvent("confirm", peak, {"hypothesis": hypothesis, "start": start}))

    def _finish_confirmation(self, controls):
        info = self.confirmation
        hypothesis = info["hypothesis"]
        passed = all(self._confirm_pol(pol, hypothesis, info["points"], controls.threshold)
                     for pol in range(POLS))
        self.confirmation = None
        if passed:
            self.state = LOCK
            self.lock_start = info["start"] + info["length"]
            self.misses = 0
            self.events.append(SyncEvent("lock", self.lock_start, {"hypothesis": hypothesis}))
        else:
            self.state = HUNT
            self.events.append(SyncEvent("confirm_failed", info["start"]))

    def _confirm_pol(self, pol, hypothesis, points, threshold):
        output = pol ^ (hypothesis & 1)
        codes = frame.pilot_codes(pol, MAX_GRID)
        received = []
        for point in points:
            real = int(self.history.a_re[output, point])
            imag = int(self.history.a_im[output, point])
            if hypothesis & 2:
                imag = -imag
            received.append((real, imag))
        total = 0j
        energy = 0
        for index in range(1, len(points)):
            re_now, im_now = received[index]
            re_old, im_old = received[index - 1]
            z_re = (re_now * re_old + im_now * im_old) >> 4
            z_im = (im_now * re_old - re_now * im_old) >> 4
            step = (QUADRANT[codes[index]] - QUADRANT[codes[index - 1]]) % 4
            total += complex(z_re, z_im) * J_POWER[(-step) % 4]
            energy += z_re * z_re + z_im * z_im
        terms = len(points) - 1
        power = int(round(total.real)) ** 2 + int(round(total.imag)) ** 2
        return 8 * power >= threshold * ((energy * terms) >> 13)

    def _lock_checks(self, row_last, controls):
        remaining = []
        for peak in self.pending_checks:
            if peak > row_last:
                remaining.append(peak)
                continue
            if not self._taken(controls, row_last // self.lanes, CHECK_DECISION):
                continue
            found = all(self.history.passes_under(self.hypothesis, output, peak) for output in range(POLS))
            if found:
                self.misses = 0
            else:
                self.misses += 1
                limit = controls.miss_limit or 1
                if self.misses >= limit and self.lof_at_beat is None:
                    self.lof_at_beat = self.beats + self.lof_delay_beats
                    self.hunt_from_row = row_last // self.lanes
            self.events.append(SyncEvent("peak" if found else "miss", peak))
        self.pending_checks = remaining

    def _end_lock(self):
        """Loss of frame in the lock control, which hunts from then on."""
        self.state = HUNT
        self.pending_checks = []
        self.misses = 0
        self.commit_count = None
        self.hunt_from_row = None

    def _loss_of_frame(self, held=False):
        if self.state == LOCK or self.hunt_from_row is not None:
            self._end_lock()
        self.lock_gen = (self.lock_gen + 1) % GEN_MOD
        self.lock_start = None
        self.tagging = False
        self.position = None
        self.lof_at_beat = None
        self.events.append(SyncEvent("lof", self.history.size, {"lock_gen": self.lock_gen, "held": held}))

    def hold(self):
        """sync_enable low: hunt with sync_xy_offset 0, and a lock ends as loss of frame."""
        if self.state != HUNT and (self.state == LOCK or self.lock_start is not None):
            self._loss_of_frame(held=True)
        self.state = HUNT
        self.confirmation = None
        self.xy_offset = 0

    # -------------------------------------------------------------------------
    # Tags
    # -------------------------------------------------------------------------
    def _begin_superframe(self):
        bank = self.bank(self.epoch)
        self.sf_p = bank.p
        self.sf_length = bank.p * bank.m
        self.position = 0
        self.pilot_index = 0

    def _tag(self, sym_beat, head_symbol):
        lanes = self.lanes
        order = sym_beat.symbol_order()
        tag = Tag(lane_valid=sym_beat.lane_valid, head_lane=sym_beat.head_lane, epoch=self.epoch,
                  gen=self.lock_gen)
        if self.lock_start is None or head_symbol + len(order) <= self.lock_start:
            return tag

        if not self.tagging:
            self.tagging = True
            self.sf_p = self.bank(self.epoch).p
            # lanes before the lock start close block 1023
            self.position = None
            self.block = BLOCK_MOD - 1

        tag.sync = 1
        offsets = []
        blocks = []
        for index, lane in enumerate(order):
            symbol = head_symbol + index
            if symbol < self.lock_start:
                offset = self.sf_p - (self.lock_start - symbol)
                offsets.append(offset)
                blocks.append(BLOCK_MOD - 1)
                continue
            if self.position is None or self.position == self.sf_length:
                self.block = 0 if symbol == self.lock_start else (self.block + 1) % BLOCK_MOD
                if self.commit_count is not None and self.commit_count >= FLIP_SYMBOLS:
                    self._flip()
                    self.commit_count = None
                    self.commit_seen_low = False
                    tag.epoch = self.epoch
                self._begin_superframe()
                if self.state == LOCK:
                    self.pending_checks.append(symbol + WINDOW)
                tag.sf_start = 1
                tag.sf_lane = lane
            elif self.position % self.sf_p == 0:
                self.block = (self.block + 1) % BLOCK_MOD
            position = self.position
            offset = position % self.sf_p
            if position < TRAIN_LEN:
                if not tag.train_mask:
                    tag.train_index = position
                tag.train_mask |= 1 << lane
            if offset == 0:
                tag.grid = 1
                tag.grid_lane = lane
                if position < TRAIN_LEN:
                    tag.grid_sym_x = frame.training_codes(0)[position]
                    tag.grid_sym_y = frame.training_codes(1)[position]
                else:
                    tag.grid_sym_x = frame.pilot_codes(0, MAX_GRID)[self.pilot_index]
                    tag.grid_sym_y = frame.pilot_codes(1, MAX_GRID)[self.pilot_index]
                    self.pilot_index += 1
            offsets.append(offset)
            blocks.append(self.block)
            self.position += 1
        tag.block_ofs = offsets[0]
        tag.block_seq = blocks[0]
        return tag

    # -------------------------------------------------------------------------
    # Output fix
    # -------------------------------------------------------------------------
    def fix(self, sym_beat):
        swap = self.hypothesis & 1
        conjugate = (self.hypothesis >> 1) & 1
        out_i = np.zeros_like(sym_beat.i)
        out_q = np.zeros_like(sym_beat.q)
        for pol in range(POLS):
            source = pol ^ swap
            out_i[pol] = sym_beat.i[source]
            out_q[pol] = np.minimum(-sym_beat.q[source], SYM_LIMIT) if conjugate else sym_beat.q[source]
        return out_i, out_q

    # -------------------------------------------------------------------------
    # Beats
    # -------------------------------------------------------------------------
    def step(self, sym_beat, controls=None):
        controls = controls or SyncControls()
        self.floor = peak_floor(controls.threshold)
        if not controls.enable:
            self.hold()

        if self.lof_at_beat is not None and self.beats >= self.lof_at_beat:
            self._loss_of_frame()

        head_symbol = self.history.size
        order = sym_beat.symbol_order()
        tag = self._tag(sym_beat, head_symbol)
        if self.commit_count is not None and self.state == LOCK:
            self.commit_count += len(order)

        rows_before = self._complete_rows()
        self.history.append(sym_beat.i[:, order], sym_beat.q[:, order], self.floor)
        for row in range(rows_before, self._complete_rows()):
            self._lock_checks((row + 1) * self.lanes - 1, controls)
        self._decide_rows(controls)

        out_i, out_q = self.fix(sym_beat)
        self.beats += 1
        return SymBeat(out_i, out_q, sym_beat.lane_valid, sym_beat.head_lane, tag)

    def status(self):
        return {
            "state": self.state,
            "hypothesis": self.hypothesis,
            "xy_offset": self.xy_offset,
            "lock_gen": self.lock_gen,
        }
