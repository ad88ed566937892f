# =============================================================================
# test_store_timing.py : release cycles of the lookahead store
# =============================================================================
import numpy as np

from pkdmodel.beat import POLS, Record, SymBeat, Tag
from pkdmodel.chain import SequencedChain
from pkdmodel.store import TimedStore

LANES = 4

# The expected cycles below are worked out by hand from the release rules of
# the Lookahead store chapter, section Latency. With reset_cycle 0 the even
# cycles are write cycles and the odd cycles read cycles.


def row_beat(block, grid_lane=None, gen=0):
    """A beat that completes one row of block, touching the next block from grid_lane on."""
    tag = Tag(lane_valid=(1 << LANES) - 1, head_lane=0, sync=1, block_seq=block, gen=gen)
    if grid_lane is not None:
        tag.grid = 1
        tag.grid_lane = grid_lane
    zero = np.zeros((POLS, LANES), dtype=np.int64)
    return SymBeat(zero, zero.copy(), tag.lane_valid, 0, tag)


def record(block, gen=0):
    return Record(block_seq=block, gen=gen)


def run(store, beats=(), records=(), flushes=(), last=80):
    """Cycles in which rows leave, with the blocks of each row and of its records."""
    beats = dict(beats)
    records = dict(records)
    flushes = dict(flushes)
    left = []
    for cycle in range(last):
        if cycle in flushes:
            store.set_lock_gen(cycle, flushes[cycle])
        if cycle in beats:
            store.beat(cycle, beats[cycle])
        if cycle in records:
            store.record(cycle, records[cycle])
        for row in store.cycle(cycle):
            left.append((cycle, row.tag.block_seq, row.rec_head.block_seq, row.rec_next.block_seq))
    return left


def leave_cycles(left):
    return [cycle for cycle, *_ in left]


# =============================================================================
# One entry sets the release cycle
# =============================================================================
def test_row_entering_in_a_read_cycle():
    # record: in 1, written 2, read 3, queued 5
    # row: beat at 11, in 13, written 14, read 15, queued 17, leaves 17,
    # at m_valid 18 (t + 5)
    left = run(TimedStore(LANES), beats={11: row_beat(5)}, records={1: record(5)})
    assert left == [(17, 5, 5, 5)]


def test_row_entering_in_a_write_cycle():
    # row: beat at 10, in 12, written 14, read 15, queued 17, leaves 17,
    # at m_valid 18 (t + 6)
    left = run(TimedStore(LANES), beats={10: row_beat(5)}, records={1: record(5)})
    assert leave_cycles(left) == [17]


def test_record_entering_in_a_read_cycle():
    # Row queued 7. Record in 21, written 22, read 23, queued 25, and the
    # row leaves 25, at m_valid 26 (t + 5).
    left = run(TimedStore(LANES), beats={1: row_beat(5)}, records={21: record(5)})
    assert leave_cycles(left) == [25]


def test_record_entering_in_a_write_cycle():
    # record: in 20, written 22, read 23, queued 25, leaves 25, at m_valid 26 (t + 6)
    left = run(TimedStore(LANES), beats={1: row_beat(5)}, records={20: record(5)})
    assert leave_cycles(left) == [25]


def test_phase_follows_the_reset_cycle():
    # With reset_cycle 1 cycle 13 is a write cycle: written 15, read 16, queued 18
    left = run(TimedStore(LANES, reset_cycle=1), beats={11: row_beat(5)}, records={1: record(5)})
    assert leave_cycles(left) == [18]


def test_slot_0_row_behind_a_row_of_the_cycle_before():
    # records 5, 6, 7 queued from 5, 7 and 9. Row 0 (block 5): in 2,
    # written 4, read 5, queued 7, leaves 7. Row 1 (slot 1): in 20, written
    # 22, read 23, queued 25, leaves 25. Row 2 (slot 0 of the next word): in
    # 21, written 24 because 22 writes row 1's word, read 25, queued 27,
    # so it is at m_valid 28 (t + 7).
    beats = {0: row_beat(5), 18: row_beat(6), 19: row_beat(7)}
    records = {1: record(5), 2: record(6), 3: record(7)}
    left = run(TimedStore(LANES), beats, records)
    assert left == [(7, 5, 5, 5), (25, 6, 6, 6), (27, 7, 7, 7)]


def test_slot_0_record_behind_a_record_of_the_cycle_before():
    # record 3 queued 5 and skipped at 7. Record 4 (slot 1): in 20, written
    # 22, read 23, queued 25, skipped at 25. Record 5 (slot 0): in 21,
    # written 24, read 25, queued 27, so row 5 leaves 27.
    left = run(TimedStore(LANES), beats={0: row_beat(5)}, records={1: record(3), 20: record(4), 21: record(5)})
    assert leave_cycles(left) == [27]


# =============================================================================
# Queued rows and records
# =============================================================================
def test_row_waits_for_the_row_ahead():
    # Records 5 and 6 share a word written 22 and read 23, both queued 25.
    # Row 5 leaves 25 and row 6 a cycle later, skipping record 5 then.
    beats = {0: row_beat(5), 1: row_beat(6)}
    left = run(TimedStore(LANES), beats, {20: record(5), 21: record(6)})
    assert left == [(25, 5, 5, 5), (26, 6, 6, 6)]


def test_read_held_while_four_rows_are_queued():
    # Six rows of block 5 in 2 to 7. Words written 4, 6 and 8, the first
    # two read 5 and 7. The reads of 9 to 25 find four rows queued and are
    # held. The record is queued 25, rows leave one a cycle, and the read of
    # 27 finds two rows left, so rows 4 and 5 are queued 29.
    beats = {cycle: row_beat(5) for cycle in range(6)}
    store = TimedStore(LANES)
    assert run(store, beats, {21: record(5)}, last=25) == []
    assert [entry.read for entry in store.rows.entries] == [5, 5, 7, 7, None, None]
    assert [entry.written for entry in store.rows.entries] == [4, 4, 6, 6, 8, 8]
    left = run(TimedStore(LANES), beats, {21: record(5)})
    assert leave_cycles(left) == [25, 26, 27, 28, 29, 30]


def test_row_of_two_blocks_waits_for_the_later_record():
    # Record 5 queued 5, record 6 in 20, written 22, read 23, queued 25.
    left = run(TimedStore(LANES), beats={0: row_beat(5, grid_lane=2)}, records={1: record(5), 20: record(6)})
    assert left == [(25, 5, 5, 6)]


def test_row_of_two_blocks_takes_its_first_record_along():
    # The row of blocks 5 and 6 leaves 25 and removes record 5, so the next
    # row, of block 6, finds record 6 as R0 and leaves 26.
    beats = {0: row_beat(5, grid_lane=2), 1: row_beat(6)}
    left = run(TimedStore(LANES), beats, {1: record(5), 20: record(6)})
    assert left == [(25, 5, 5, 6), (26, 6, 6, 6)]


def test_record_reads_go_on_with_five_queued():
    # Records 5 to 12 in 1 to 8. Entry 0 is written 2 and read 3, entry 1
    # written 4 and read 5, entries 2 and 3 written 6 and read 7, entries 4
    # and 5 written 8 and read 9, when four records are queued. The read of
    # 11 finds six queued and is held.
    store = TimedStore(LANES)
    records = {cycle: record(4 + cycle) for cycle in range(1, 9)}
    assert run(store, records=records, last=14) == []
    assert [entry.read for entry in store.records.entries] == [3, 5, 7, 7, 9, 9, None, None]
    assert [entry.written for entry in store.records.entries] == [2, 4, 6, 6, 8, 8, 10, 10]


def test_rows_of_two_blocks_leave_one_per_cycle():
    # Records 5 to 10 are queued by 11 as above. Rows of blocks 5 to 8, each
    # touching the next block, enter 22 to 25, are written 24 and 26, read 25
    # and 27 and queued 27 and 29. Rows 5 and 6 leave 27 and 28 and remove
    # records 5 and 6. The read of 29 finds four records queued and reads
    # records 11 and 12, and rows 7 and 8 leave 29 and 30.
    beats = {20 + index: row_beat(5 + index, grid_lane=2) for index in range(4)}
    records = {cycle: record(4 + cycle) for cycle in range(1, 9)}
    left = run(TimedStore(LANES), beats, records, last=40)
    assert left == [(27, 5, 5, 6), (28, 6, 6, 7), (29, 7, 7, 8), (30, 8, 8, 9)]


# =============================================================================
# Flush
# =============================================================================
def test_no_row_leaves_in_the_flush_cycle():
    store = TimedStore(LANES)
    left = run(store, beats={11: row_beat(5)}, records={1: record(5)}, flushes={17: 1})
    assert left == []
    assert [row.tag.block_seq for row in store.dropped] == [5]


def test_row_leaves_in_the_cycle_before_the_flush():
    left = run(TimedStore(LANES), beats={11: row_beat(5)}, records={1: record(5)}, flushes={18: 1})
    assert leave_cycles(left) == [17]


def test_flush_numbers_entries_from_0_again():
    # Before the flush at 30 one record and one row entered. After it,
    # record 8 in 40 and record 9 in 41 are entries 0 and 1 of one word,
    # written 42, read 43 and queued 45. Row 8 leaves 45 and row 9 46.
    beats = {0: row_beat(3), 32: row_beat(8, gen=1), 33: row_beat(9, gen=1)}
    records = {1: record(2), 40: record(8, gen=1), 41: record(9, gen=1)}
    left = run(TimedStore(LANES), beats, records, flushes={30: 1})
    assert left == [(45, 8, 8, 8), (46, 9, 9, 9)]


def test_rows_and_records_of_the_old_generation_are_refused():
    store = TimedStore(LANES)
    left = run(store, beats={31: row_beat(5)}, records={33: record(5)}, flushes={30: 1})
    assert left == [] and not store.rows.entries and not store.records.entries


# =============================================================================
# Sequenced chain
# =============================================================================
def sequenced_rows(flush):
    chain = SequencedChain(LANES)
    chain.gen_level.set(flush, 1)
    beats = {11: row_beat(5), 12: row_beat(6), 13: row_beat(7), 40: row_beat(9)}
    records = {1: record(5), 2: record(6), 3: record(7), 4: record(8), 5: record(9)}
    for cycle, sym_beat in beats.items():
        chain._push(cycle, chain._store_beat, sym_beat)
    for cycle, item in records.items():
        chain._push(cycle, chain._store_record, item)
    chain._run_until(80)
    return [(cycle, block, left) for cycle, _, block, left in chain.row_log]


def test_sequenced_chain_times_rows_by_the_phase_bit():
    # Rows in 13, 14 and 15. Row 5 is written alone 14, read 15, queued 17
    # and leaves 17. Row 6 is written 16, read 17, queued 19, and row 7
    # written 18, read 19, queued 21. Records 8 and 9 are queued 9 and 23
    # behind the held read of 9 to 19. Row 9 enters 42 and is queued 47, and
    # with records 7 and 8 older it leaves 48. Each row is at m_valid the
    # cycle after it leaves.
    assert sequenced_rows(60) == [(18, 5, True), (20, 6, True), (22, 7, True), (49, 9, True)]


def test_sequenced_chain_drops_the_row_of_the_flush_cycle():
    assert sequenced_rows(48) == [(18, 5, True), (20, 6, True), (22, 7, True), (48, 9, False)]
