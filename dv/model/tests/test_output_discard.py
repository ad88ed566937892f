# =============================================================================
# test_output_discard.py : superframes discarded by the output stage
# =============================================================================
import numpy as np

from pkdmodel.beat import FMT_QAM16, FMT_QPSK, POLS, Settings, SymBeat, Tag
from pkdmodel.demap import DemapModel
from pkdmodel.phase_out import PhaseRow

LANES = 4
P = 16
M = 64
ROWS = P * M // LANES
# 64 training symbols fill the first 16 rows, which are not written
PAYLOAD_ROWS = ROWS - 64 // LANES
BANKS = [Settings(format=FMT_QPSK, p=P, m=M), Settings(format=FMT_QAM16, p=P, m=M)]


def phase_row(start=False, epoch=0):
    tag = Tag(lane_valid=(1 << LANES) - 1, sync=1, sf_start=int(start), epoch=epoch)
    value = np.full((POLS, LANES), 100, dtype=np.int64)
    sym_beat = SymBeat(value, value.copy(), tag.lane_valid, 0, tag)
    return PhaseRow(sym_beat, np.zeros(LANES), value, value.copy(), 1 << 20)


def superframe(model, space=True, epoch=0, rows=ROWS):
    """Rows of one superframe from its start, each with the same space."""
    written = []
    for index in range(rows):
        written += model.row(phase_row(index == 0, epoch), BANKS, space=space)
    return written


def is_discard(llr_beat):
    return llr_beat.tuser.discard == 1 and llr_beat.tlast == 1 and llr_beat.tuser.lane_valid == 0


def test_start_without_space_is_flagged_ahead_of_the_next_superframe():
    model = DemapModel(LANES)
    first = superframe(model)
    missed = superframe(model, space=False)
    third = superframe(model)
    assert len(first) == PAYLOAD_ROWS and not any(is_discard(item) for item in first)
    assert missed == []
    assert is_discard(third[0]) and third[0].tuser.format == FMT_QPSK
    assert len(third) == 1 + PAYLOAD_ROWS and not any(is_discard(item) for item in third[1:])
    assert [(item.complete, item.discarded, len(item.beats)) for item in model.superframes] == [
        (True, False, PAYLOAD_ROWS), (False, True, 1), (True, False, PAYLOAD_ROWS)]


def test_start_that_cuts_is_discarded_whole():
    # A start in the middle of the open superframe cuts it, and its own
    # superframe is then owed a discard beat, written with the next row.
    model = DemapModel(LANES)
    written = superframe(model, rows=40)
    written += model.row(phase_row(True), BANKS)
    written += model.row(phase_row(), BANKS)
    assert len(written) == 40 - 64 // LANES + 2
    assert is_discard(written[-2]) and is_discard(written[-1])
    assert [item.discarded for item in model.superframes] == [True, True]
    assert model.open is None


def test_owed_beats_carry_the_latest_format():
    model = DemapModel(LANES)
    superframe(model)
    superframe(model, space=False, epoch=0)
    superframe(model, space=False, epoch=1)
    written = model.row(phase_row(), BANKS)
    assert len(written) == 2 and all(is_discard(item) for item in written)
    assert [item.tuser.format for item in written] == [FMT_QAM16, FMT_QAM16]


def test_no_superframe_opens_while_a_beat_is_owed():
    model = DemapModel(LANES)
    superframe(model)
    superframe(model, space=False)
    # the next start finds no space either, so both are owed and neither opens
    assert superframe(model, space=False) == []
    assert model.open is None and len(model.owed) == 2
