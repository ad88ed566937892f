# =============================================================================
# test_stream_check.py : the top-level output check on made-up streams
# =============================================================================
import sys
from pathlib import Path

import numpy as np

from pkdmodel.beat import LlrBeat, Tuser
from pkdmodel.demap import Superframe

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from top.stream_check import compare_streams, lane_run_errors  # noqa: E402


def make_superframe(rng, beats):
    frame = Superframe(gen=0, format=2)
    for index in range(beats):
        llr = rng.integers(-15, 16, (2, 16, 8))
        frame.beats.append(LlrBeat(llr, Tuser(lane_valid=0xFFFF, format=2), int(index == beats - 1)))
    frame.complete = True
    return frame


def discard_beat():
    return LlrBeat(np.zeros((2, 16, 8), dtype=np.int64), Tuser(format=2, discard=1), 1)


def model_stream(seed=1, count=4, beats=6):
    rng = np.random.default_rng(seed)
    return [make_superframe(rng, beats) for _ in range(count)]


def test_identical_stream_passes():
    frames = model_stream()
    got = [item for frame in frames for item in frame.beats]
    result = compare_streams(got, frames, backpressure=False)
    assert not result.errors and result.superframes == 4 and result.beats == 24


def test_changed_llr_fails():
    frames = model_stream()
    got = [LlrBeat(item.llr.copy(), item.tuser, item.tlast) for frame in frames for item in frame.beats]
    got[8].llr[1, 3, 2] += 1
    assert compare_streams(got, frames, backpressure=False).errors


def test_lost_beat_fails():
    frames = model_stream()
    got = [item for frame in frames for item in frame.beats]
    del got[9]
    assert compare_streams(got, frames, backpressure=False).errors


def test_cut_and_flagged_superframes_pass():
    frames = model_stream()
    got = frames[0].beats + frames[1].beats[:3] + [discard_beat(), discard_beat()] + frames[3].beats
    result = compare_streams(got, frames, backpressure=True)
    assert not result.errors and result.discards == 2 and result.skipped == 0 and result.superframes == 4


def test_superframe_missing_under_backpressure_fails():
    frames = model_stream()
    got = frames[0].beats + frames[1].beats[:3] + [discard_beat()] + frames[3].beats
    result = compare_streams(got, frames, backpressure=True)
    assert result.errors and result.skipped == 1


def test_cut_without_backpressure_fails():
    frames = model_stream()
    got = frames[0].beats + frames[1].beats[:3] + [discard_beat()] + frames[2].beats + frames[3].beats
    assert compare_streams(got, frames, backpressure=False).errors


def test_skip_without_cut_or_backpressure_fails():
    frames = model_stream()
    got = frames[0].beats + frames[2].beats
    assert compare_streams(got, frames, backpressure=False).errors


def test_whole_delivery_of_a_cut_superframe_fails():
    frames = model_stream()
    frames[1].discarded = True
    frames[1].beats = frames[1].beats[:2] + [discard_beat()]
    got = frames[0].beats + frames[1].beats[:2]
    got[-1] = LlrBeat(got[-1].llr, got[-1].tuser, 1)
    assert compare_streams(got, frames, backpressure=False).errors


def lock_loss_stream(seed=2):
    """Generation 0 ends with superframe 2, which the model cuts at the loss of lock."""
    frames = model_stream(seed, count=5)
    for frame in frames[3:]:
        frame.gen = 1
    lost = frames[2]
    lost.beats = lost.beats[:2] + [discard_beat()]
    lost.complete = False
    lost.discarded = True
    lost.lock_lost = True
    return frames


def test_earlier_cut_at_loss_of_lock_passes():
    frames = lock_loss_stream()
    got = frames[0].beats + frames[1].beats[:3] + [discard_beat()] + frames[3].beats + frames[4].beats
    result = compare_streams(got, frames, backpressure=False)
    assert not result.errors and result.lost_to_lock == 1 and result.discards == 1 and result.superframes == 4


def test_generation_tail_left_out_at_loss_of_lock_passes():
    frames = lock_loss_stream()
    got = frames[0].beats + frames[1].beats + frames[3].beats + frames[4].beats
    result = compare_streams(got, frames, backpressure=False)
    assert not result.errors and result.lost_to_lock == 1 and result.skipped == 0


def test_generation_continued_after_cut_at_loss_of_lock_fails():
    frames = lock_loss_stream()
    got = (frames[0].beats + frames[1].beats[:3] + [discard_beat()] + frames[2].beats
           + frames[3].beats + frames[4].beats)
    assert compare_streams(got, frames, backpressure=False).errors


def test_loss_of_lock_excuses_no_superframe_of_the_next_generation():
    frames = lock_loss_stream()
    got = frames[0].beats + frames[1].beats[:3] + [discard_beat()] + frames[4].beats
    result = compare_streams(got, frames, backpressure=False)
    assert result.errors and result.skipped == 1


def test_skip_before_a_cut_by_backpressure_still_fails():
    frames = model_stream(count=5)
    frames[2].beats = frames[2].beats[:2] + [discard_beat()]
    frames[2].discarded = True
    got = frames[0].beats + frames[1].beats[:3] + [discard_beat()] + frames[3].beats + frames[4].beats
    result = compare_streams(got, frames, backpressure=True)
    assert result.errors and result.skipped == 1


def test_unfinished_tail_is_compared():
    frames = model_stream()
    got = frames[0].beats + [LlrBeat(frames[1].beats[0].llr + 1, frames[1].beats[0].tuser, 0)]
    assert compare_streams(got, frames, backpressure=False).errors


# =============================================================================
# Lane rule
# =============================================================================
def run_beats(first_lane, counts, lanes=16):
    beats = []
    head = first_lane
    for index, count in enumerate(counts):
        mask = sum(1 << ((head + offset) % lanes) for offset in range(count))
        tuser = Tuser(lane_valid=mask, sf_start=int(index == 0), sf_lane=first_lane if index == 0 else 0)
        beats.append(LlrBeat(np.zeros((2, lanes, 8), dtype=np.int64), tuser, 0))
        head = (head + count) % lanes
    return beats


def test_lane_runs_that_follow_on_pass():
    assert lane_run_errors(run_beats(13, [3, 16, 16, 5]), 16) == []
    assert lane_run_errors(run_beats(2, [2, 4, 4, 1], lanes=4), 4) == []
    assert lane_run_errors(run_beats(5, [16, 16, 2]), 16) == []


def test_lane_run_faults_are_found():
    gap = run_beats(13, [3, 16, 5])
    gap[2].tuser.lane_valid = 0b11011
    assert lane_run_errors(gap, 16)

    skipped = run_beats(13, [3, 16, 5])
    skipped[2].tuser.lane_valid <<= 1
    assert lane_run_errors(skipped, 16)

    wrong_start = run_beats(13, [3, 16])
    wrong_start[0].tuser.sf_lane = 12
    assert lane_run_errors(wrong_start, 16)
