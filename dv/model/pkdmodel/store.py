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
        self.packer = {}

    def reset(self):
        self.__init__(self.lanes, self.depth)

    def set_lock_gen(self, gen):
        if gen != self.lock_gen:
            self.lock_gen = gen
            self.dropped += self.rows
            self.rows = []
            self.records = []
            self.packer = {}

    # -------------------------------------------------------------------------
    # Inputs
    # -------------------------------------------------------------------------
    def beat(self, sym_beat):
        tag = sym_beat.tag
        if not tag.sync or tag.gen != self.lock_gen:
            self.packer = {}
            return
        lanes = self.lanes
        symbols = beat_symbols(sym_beat, lanes)
        order = sorted(symbols, key=lambda lane: (lane - tag.head_lane) % lanes)
        for lane in order:
            self.packer[lane] = symbols[lane]
            if lane == lanes - 1:
                self._complete()
        self._release()

    def _complete(self):
        if len(self.packer) == self.lanes:
            row = build_row(self.packer, self.lanes)
            if len(self.rows) >= self.depth:
                self.dropped.append(self.rows.pop(0))
            self.rows.append(row)
        self.packer = {}

    def record(self, record):
        if record.gen != self.lock_gen:
            return
        self.records.append(record)
        self._release()

    # -------------------------------------------------------------------------
    # Release
    # -------------------------------------------------------------------------
    def _release(self):
        while self.rows:
            row = self.rows[0]
            block = row.tag.block_seq
            two = touches_two(row.tag)
            while self.records and block_older(self.records[0].block_seq, block):
                self.records.pop(0)
            first = self.records[0] if self.records else None
            second = self.records[1] if len(self.records) > 1 else None
            following = (block + 1) % BLOCK_MOD
            if first is not None and first.block_seq == block and (
                not two or (second is not None and second.block_seq == following)
            ):
                self.rows.pop(0)
                self.out.append(StoreRow(row, first, second if two else first))
                if two:
                    self.records.pop(0)
            elif first is not None and (
                block_newer(first.block_seq, block)
                or (two and first.block_seq == block and second is not None
                    and second.block_seq != following)
            ):
                self.dropped.append(self.rows.pop(0))
            else:
                break

    def take(self):
        """Rows released since the last call, in order."""
        out = self.out
        self.out = []
        return out
