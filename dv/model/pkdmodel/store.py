# =============================================================================
# store.py : transaction-level model of the lookahead store
# =============================================================================
from dataclasses import dataclass

import numpy as np

from .beat import BSEQ_W, MAX_LANES, POLS, STORE_BEATS, SymBeat, Tag

BLOCK_MOD = 1 << BSEQ_W


def block_older(record_block, row_block):
    return (record_block - row_block) % BLOCK_MOD >= BLOCK_MOD // 2


def block_newer(record_block, row_block):
    return 1 <= (record_block - row_block) % BLOCK_MOD < BLOCK_MOD // 2


# =============================================================================
# Symbols and rows
# =============================================================================
@dataclass
class LaneSymbol:
    i: tuple
    q: tuple
    sf: bool
    grid: bool
    grid_codes: tuple
    train: bool
    train_index: int
    block: int
    offset: int
    epoch: int
    gen: int


@dataclass
class StoreRow:
    """A row leaving the store with the records of the blocks it touches."""

    beat: SymBeat
    rec_head: object
    rec_next: object

    @property
    def tag(self):
        return self.beat.tag


def touches_two(tag):
    return bool(tag.grid) and tag.grid_lane != 0


def beat_symbols(sym_beat, lanes):
    """Per-lane symbols of a tagged beat, in lane order, with their attributes."""
    tag = sym_beat.tag
    head = tag.head_lane
    order = [lane for lane in range(lanes) if (tag.lane_valid >> lane) & 1]

    def position(lane):
        return (lane - head) % lanes

    train_lanes = [lane for lane in order if (tag.train_mask >> lane) & 1]
    first_train = min(train_lanes, key=position) if train_lanes else None
    grid_position = position(tag.grid_lane) if tag.grid else None
    symbols = {}
    for lane in order:
        pos = position(lane)
        if grid_position is not None and 0 < grid_position <= pos:
            block = (tag.block_seq + 1) % BLOCK_MOD
            offset = pos - grid_position
        else:
            block = tag.block_seq
            offset = tag.block_ofs + pos
        train = lane in train_lanes
        symbols[lane] = LaneSymbol(
            i=tuple(int(sym_beat.i[pol, lane]) for pol in range(POLS)),
            q=tuple(int(sym_beat.q[pol, lane]) for pol in range(POLS)),
            sf=bool(tag.sf_start) and lane == tag.sf_lane,
            grid=bool(tag.grid) and lane == tag.grid_lane,
            grid_codes=(tag.grid_sym_x, tag.grid_sym_y),
            train=train,
            train_index=(tag.train_index + (lane - first_train) % lanes) % 64 if train else 0,
            block=block,
            offset=offset,
            epoch=tag.epoch,
            gen=tag.gen,
        )
    return symbols


def build_row(symbols, lanes):
    """Row beat and row tag rebuilt from LANES symbols."""
    real = np.zeros((POLS, lanes), dtype=np.int64)
    imag = np.zeros((POLS, lanes), dtype=np.int64)
    tag = Tag(lane_valid=(1 << lanes) - 1, head_lane=0, sync=1)
    train_lanes = []
    for lane in range(lanes):
        symbol = symbols[lane]
        for pol in range(POLS):
            real[pol, lane] = symbol.i[pol]
            imag[pol, lane] = symbol.q[pol]
        if symbol.sf:
            tag.sf_start = 1
            tag.sf_lane = lane
        if symbol.train:
            tag.train_mask |= 1 << lane
            train_lanes.append(lane)
        if symbol.grid:
            tag.grid = 1
            tag.grid_lane = lane
            tag.grid_sym_x, tag.grid_sym_y = symbol.grid_codes
    if train_lanes:
        tag.train_index = symbols[min(train_lanes)].train_index
    tag.block_ofs = symbols[0].offset
    tag.block_seq = symbols[0].block
    # Lanes before the superframe start may come from a beat of the old epoch.
    tag.epoch = symbols[tag.sf_lane].epoch if tag.sf_start else symbols[0].epoch
    tag.gen = symbols[0].gen
    return SymBeat(real, imag, tag.lane_valid, 0, tag)


# =============================================================================
# Row packer
# =============================================================================
class RowPacker:
    """Fill mask and lanes of the row under construction."""

    def __init__(self, lanes):
        self.lanes = lanes
        self.lanes_held = {}

    def clear(self):
        self.lanes_held = {}

    def beat(self, sym_beat):
        """Add a taken beat and return the rows it completes with every lane set."""
        tag = sym_beat.tag
        lanes = self.lanes
        symbols = beat_symbols(sym_beat, lanes)
        order = sorted(symbols, key=lambda lane: (lane - tag.head_lane) % lanes)
        rows = []
        for lane in order:
            self.lanes_held[lane] = symbols[lane]
            if lane == lanes - 1:
                if len(self.lanes_held) == lanes:
                    rows.append(build_row(self.lanes_held, lanes))
                self.lanes_held = {}
        return rows


def taken(tag, lock_gen):
    return bool(tag.sync) and tag.gen == lock_gen


# =============================================================================
# Release rule
# =============================================================================
LEAVE = "leave"
DROP = "drop"
WAIT = "wait"


def release_decision(row_tag, records):
    """Release rules 1 to 3 for the head row and the first three records.

    Returns the action, whether R0 is skipped, and the candidates E0 and E1.
    """
    block = row_tag.block_seq
    two = touches_two(row_tag)
    skip = bool(records) and block_older(records[0].block_seq, block)
    candidates = records[1:3] if skip else records[:2]
    first = candidates[0] if candidates else None
    second = candidates[1] if len(candidates) > 1 else None
    following = (block + 1) % BLOCK_MOD
    if first is not None and first.block_seq == block and (
        not two or (second is not None and second.block_seq == following)
    ):
        action = LEAVE
    elif first is not None and (
        block_newer(first.block_seq, block)
        or (two and first.block_seq == block and second is not None and second.block_seq != following)
    ):
        action = DROP
    else:
        action = WAIT
    return action, skip, first, second


# =============================================================================
# Store
# =============================================================================
class StoreModel:
    """Packs tagged beats into rows and releases each row with its records."""

    def __init__(self, lanes=MAX_LANES, depth=STORE_BEATS):
        self.lanes = lanes
        self.depth = depth
        self.lock_gen = 0
        self.rows = []
        self.records = []
        self.out = []
        self.dropped = []
        self.packer = RowPacker(lanes)

    def reset(self):
        self.__init__(self.lanes, self.depth)

    def set_lock_gen(self, gen):
        if gen != self.lock_gen:
            self.lock_gen = gen
            self.dropped += self.rows
            self.rows = []
            self.records = []
            self.packer.clear()

    # -------------------------------------------------------------------------
    # Inputs
    # -------------------------------------------------------------------------
    def beat(self, sym_beat):
        if not taken(sym_beat.tag, self.lock_gen):
            self.packer.clear()
            return
        for row in self.packer.beat(sym_beat):
            if len(self.rows) >= self.depth:
                self.dropped.append(self.rows.pop(0))
            self.rows.append(row)
        self._release()

    def record(self, record):
        if record.gen != self.lock_gen:
            return
        self.records.append(record)
        self._release()

    # -------------------------------------------------------------------------
    # Release
    # -------------------------------------------------------------------------
    # Without timing, every record older than the head row is skipped at once.
    def _release(self):
        while self.rows:
            row = self.rows[0]
            while self.records and block_older(self.records[0].block_seq, row.tag.block_seq):
                self.records.pop(0)
            action, _, first, second = release_decision(row.tag, self.records[:3])
            two = touches_two(row.tag)
            if action == LEAVE:
                self.rows.pop(0)
                self.out.append(StoreRow(row, first, second if two else first))
                if two:
                    self.records.pop(0)
            elif action == DROP:
                self.dropped.append(self.rows.pop(0))
            else:
                break

    def take(self):
        """Rows released since the last call, in order."""
        out = self.out
        self.out = []
        return out


# =============================================================================
# Pair FIFO timing
# =============================================================================
ROW_ENTRY_DELAY = 2
QUEUE_DELAY = 2

# A read cycle reads only while the queue holds at most two entries fewer than its size
ROW_QUEUE = 5
RECORD_QUEUE = 7


@dataclass
class Entry:
    item: object
    number: int
    entered: int
    written: int = None
    read: int = None


class PairFifo:
    """Entries of one pair FIFO with the cycles of their RAM write and read."""

    def __init__(self, queue_size):
        self.read_limit = queue_size - 2
        self.clear()

    def clear(self):
        self.entries = []
        self.count = 0

    def push(self, item, cycle):
        self.entries.append(Entry(item, self.count, cycle))
        self.count += 1

    def queue(self, cycle):
        """Entries in the queue that the release logic sees in cycle, oldest first."""
        held = []
        for entry in self.entries:
            if entry.read is None or entry.read + QUEUE_DELAY > cycle:
                break
            held.append(entry)
        return held

    def unread(self):
        return sum(entry.read is None for entry in self.entries)

    def write(self, cycle):
        """A write cycle writes the word of the oldest entry that can be written and has not been."""
        ready = [entry for entry in self.entries if entry.written is None and entry.entered < cycle]
        if not ready:
            return
        word = ready[0].number // 2
        for entry in ready:
            if entry.number // 2 == word:
                entry.written = cycle

    def read(self, cycle):
        """A read cycle with at most read_limit entries queued reads the word of the oldest entry not yet read."""
        if len(self.queue(cycle)) > self.read_limit:
            return
        pending = [entry for entry in self.entries if entry.read is None]
        if not pending or pending[0].written is None or pending[0].written >= cycle:
            return
        oldest = pending[0]
        oldest.read = cycle
        if oldest.number % 2 == 0 and len(pending) > 1:
            partner = pending[1]
            if partner.number == oldest.number + 1 and partner.written is not None and partner.written < cycle:
                partner.read = cycle

    def remove(self, entry):
        for index, held in enumerate(self.entries):
            if held is entry:
                del self.entries[index]
                return
        raise ValueError("entry not in the FIFO")


# =============================================================================
# Store with its cycle timing
# =============================================================================
class TimedStore:
    """The lookahead store cycle by cycle, with the release timing of its pair FIFOs.

    Inputs of a cycle are given before cycle() is called for it. The phase
    bit is 0 in reset_cycle, the first cycle with aresetn high.
    """

    def __init__(self, lanes=MAX_LANES, reset_cycle=0, depth=STORE_BEATS):
        self.lanes = lanes
        self.reset_cycle = reset_cycle
        self.depth = depth
        self.lock_gen = 0
        self.flush_cycle = None
        self.packer = RowPacker(lanes)
        self.arriving = []
        self.rows = PairFifo(ROW_QUEUE)
        self.records = PairFifo(RECORD_QUEUE)
        self.dropped = []
        self.refused = []

    def write_cycle(self, cycle):
        return (cycle - self.reset_cycle) % 2 == 0

    # -------------------------------------------------------------------------
    # Inputs
    # -------------------------------------------------------------------------
    def set_lock_gen(self, cycle, gen):
        """lock_gen from cycle on. A change flushes the store in that cycle."""
        if gen == self.lock_gen:
            return
        self.lock_gen = gen
        self.flush_cycle = cycle
        self.dropped += [entry.item for entry in self.rows.entries] + [row for _, row in self.arriving]
        self.rows.clear()
        self.records.clear()
        self.arriving = []
        self.packer.clear()

    def beat(self, cycle, sym_beat):
        """A beat at s_valid in cycle; the rows it completes enter the row FIFO two cycles later."""
        if not taken(sym_beat.tag, self.lock_gen):
            self.packer.clear()
            return
        for row in self.packer.beat(sym_beat):
            self.arriving.append((cycle + ROW_ENTRY_DELAY, row))

    def record(self, cycle, record):
        """A record at rec_valid in cycle."""
        if record.gen == self.lock_gen:
            self.records.push(record, cycle)

    # -------------------------------------------------------------------------
    # Cycle
    # -------------------------------------------------------------------------
    def cycle(self, cycle):
        """Runs one cycle and returns the rows that leave in it, at m_valid in the next."""
        for fifo in (self.rows, self.records):
            if self.write_cycle(cycle):
                fifo.write(cycle)
            else:
                fifo.read(cycle)

        leaving = []
        if cycle != self.flush_cycle:
            self._release(cycle, leaving)

        while self.arriving and self.arriving[0][0] <= cycle:
            _, row = self.arriving.pop(0)
            self._enter(cycle, row)
        return leaving

    def _release(self, cycle, leaving):
        rows = self.rows.queue(cycle)
        if not rows:
            return
        head = rows[0]
        records = self.records.queue(cycle)[:3]
        action, skip, first, second = release_decision(head.item.tag, [entry.item for entry in records])
        if skip:
            self.records.remove(records.pop(0))
        if action == WAIT:
            return
        self.rows.remove(head)
        if action == DROP:
            self.dropped.append(head.item)
            return
        two = touches_two(head.item.tag)
        leaving.append(StoreRow(head.item, first, second if two else first))
        if two:
            self.records.remove(records[0])

    # The full rule and the refusals act only outside legal operation. The
    # full rule finds the store one row short when its head has just moved.
    def _enter(self, cycle, row):
        if self.rows.unread() > self.depth - 2:
            self.refused.append(row)
            return
        if len(self.rows.entries) >= self.depth:
            queued = self.rows.queue(cycle)
            if not queued:
                self.refused.append(row)
                return
            self.rows.remove(queued[0])
            self.dropped.append(queued[0].item)
        self.rows.push(row, cycle)
