# =============================================================================
# test_frame_change.py : transmitter frame change and the model across it
# =============================================================================
from dataclasses import replace

import numpy as np
import pytest

from pkdmodel import channel, frame
from pkdmodel.beat import BITS_PER_DIM, FLIP_SYMBOLS, TRAIN_LEN, Settings, SymBeat, Tag
from pkdmodel.chain import Chain, Controls
from pkdmodel.store import StoreModel
from pkdmodel.cond import CondControls
from pkdmodel.sync import LOCK, SyncControls


def changed_stream(symbols=9000, offset=300, ordinal=3, old=(2, 64, 16), new=(1, 32, 32), seed=21, **extra):
    config = channel.ChannelConfig(fmt=old[0], p=old[1], m=old[2], symbols=symbols, frame_offset=offset,
                                   seed=seed, change=channel.FrameChange(ordinal, *new), **extra)
    return channel.generate(config)


def level_set(fmt):
    positive = frame.FIXED_LEVELS[fmt]
    return set(positive) | {-level for level in positive}


# =============================================================================
# Transmitter
# =============================================================================
def test_change_starts_a_superframe_with_training():
    output = changed_stream()
    old = frame.FrameLayout(64, 16)
    new = frame.FrameLayout(32, 32)
    change = 1024 - 300 + 3 * 1024
    assert output.frames[1].first == change
    assert np.array_equal(output.positions[:change], (np.arange(change) + 300) % 1024)
    assert np.array_equal(output.kinds[:change], old.kinds()[output.positions[:change]])
    after = np.arange(change, 9000) - change
    assert np.array_equal(output.positions[change:], after % 1024)
    assert np.array_equal(output.kinds[change:], new.kinds()[after % 1024])

    # training at the change, then pilots from restarted LFSRs on the new grid
    for pol in range(2):
        codes = frame.training_codes(pol)
        for index in range(TRAIN_LEN):
            got = (output.tx_fixed_i[pol, change + index], output.tx_fixed_q[pol, change + index])
            assert got == frame.known_point(codes[index])
        pilots = frame.pilot_codes(pol, 4)
        for number, position in enumerate(range(64, 64 + 4 * 32, 32)):
            symbol = change + position
            assert output.kinds[symbol] == frame.KIND_PILOT
            got = (output.tx_fixed_i[pol, symbol], output.tx_fixed_q[pol, symbol])
            assert got == frame.known_point(pilots[number])


def test_change_of_format_maps_with_each_format():
    output = changed_stream(old=(0, 32, 32), new=(3, 32, 32))
    change = output.frames[1].first
    data = output.kinds == frame.KIND_DATA
    for pol in range(2):
        before = data.copy()
        before[change:] = False
        after = data.copy()
        after[:change] = False
        assert set(output.tx_fixed_i[pol, before]) <= level_set(0)
        assert set(output.tx_fixed_q[pol, after]) == level_set(3)
        # QPSK labels use two of the eight label bits
        assert not output.labels[pol][:change, 2:].any()
        assert output.labels[pol].shape[1] == 8
        assert len(output.data_bits(pol)) == 2 * np.count_nonzero(before) + 8 * np.count_nonzero(after)
    assert np.all(output.formats[:change] == 0) and np.all(output.formats[change:] == 3)


def test_change_data_bits_map_back_to_levels():
    output = changed_stream(old=(2, 64, 16), new=(1, 64, 16))
    change = output.frames[1].first
    for pol in range(2):
        chosen = (output.kinds == frame.KIND_DATA) & (np.arange(len(output.kinds)) >= change)
        expected_i, expected_q = frame.map_fixed(output.labels[pol][chosen][:, :4], 1)
        assert np.array_equal(output.tx_fixed_i[pol, chosen], expected_i)
        assert np.array_equal(output.tx_fixed_q[pol, chosen], expected_q)


def test_change_without_new_values_keeps_the_stream():
    plain = channel.generate(channel.ChannelConfig(symbols=5000, frame_offset=77, seed=22, snr_db=20.0))
    same = channel.generate(channel.ChannelConfig(symbols=5000, frame_offset=77, seed=22, snr_db=20.0,
                                                  change=channel.FrameChange(1)))
    assert np.array_equal(plain.positions, same.positions)
    assert np.array_equal(plain.tx_exact, same.tx_exact)
    assert np.array_equal(plain.adc_i, same.adc_i)
    assert all(np.array_equal(a, b) for a, b in zip(plain.labels, same.labels))


def test_superframe_starts_by_segment():
    output = changed_stream(symbols=12000, offset=0, ordinal=2, old=(2, 64, 16), new=(2, 16, 128))
    starts = output.superframe_starts()
    assert [start for start, _ in starts] == [0, 1024, 2048, 4096, 6144, 8192]
    assert [segment.length for _, segment in starts] == [1024, 1024, 2048, 2048, 2048, 2048]
    assert starts[-1][1].p == 16


def test_change_past_the_stream_is_refused():
    with pytest.raises(ValueError):
        changed_stream(symbols=3000, ordinal=5)


def test_beat_of_symbol_holds_the_symbol_centre():
    config = channel.ChannelConfig(symbols=4000, seed=23, timing_offset=15.0 / 16.0, lanes=4)
    for symbol in (100, 1001, 2500):
        sample = (symbol - config.timing_offset) * channel.ADC_SAMPLES_PER_SYMBOL
        beat = channel.beat_of_symbol(config, symbol)
        assert beat * 8 <= sample < (beat + 1) * 8


# =============================================================================
# Model across the change
# =============================================================================
def test_model_follows_a_change_of_p_and_format():
    """A commit in lock flips at the transmitter's change and the new frame decodes."""
    lanes = 16
    old = Settings(format=0, p=64, m=16, k=2, pn_var=269861).with_recip()
    new = Settings(format=1, p=32, m=32, k=1, pn_var=269861).with_recip()
    change = 1024 - 200 + 19 * 1024
    config = channel.ChannelConfig(fmt=old.format, p=old.p, m=old.m, symbols=change + 2 * 1024 + 800,
                                   frame_offset=200, seed=24, snr_db=22.0, timing_offset=15.0 / 16.0,
                                   lanes=lanes, linewidth_ts=1e-5,
                                   change=channel.FrameChange(19, fmt=new.format, p=new.p, m=new.m))
    output = channel.generate(config)
    assert output.frames[1].first == change
    controls = Controls(cond=CondControls(), sync=SyncControls(), n0_default=int(512**2 / 10**2.2))
    chain = Chain(lanes, Settings().with_recip(), controls, keep_trace=True)
    assert chain.commit(old) == 0
    commit_beat = channel.beat_of_symbol(config, change - FLIP_SYMBOLS - old.length // 2)
    for index, in_beat in enumerate(output.beats):
        if index == commit_beat:
            assert chain.sync.state == LOCK, "not locked at the commit"
            assert chain.commit(new) == 0
        chain.step(in_beat)

    kinds = [event.kind for event in chain.sync.events]
    assert kinds.count("epoch_flip") == 2 and "miss" not in kinds and "lof" not in kinds
    flip = next(index for index, tag in enumerate(chain.trace.tags) if tag.sync and tag.sf_start and tag.epoch == 0)
    assert abs(flip - channel.beat_of_symbol(config, change)) <= 2

    # hard decisions of whole superframes against the transmitted bits
    decoded = {0: 0, 1: 0}
    for superframe in chain.segments()[-1]:
        if not superframe.complete:
            continue
        llr = np.concatenate([beat.llr[:, [lane for lane in range(lanes) if (beat.tuser.lane_valid >> lane) & 1]]
                              for beat in superframe.beats], axis=1)
        matched = None
        for start, segment in output.superframe_starts():
            if segment.fmt != superframe.format or segment.length - TRAIN_LEN != llr.shape[1]:
                continue
            width = 2 * BITS_PER_DIM[segment.fmt]
            span = slice(start + TRAIN_LEN, start + segment.length)
            data = output.kinds[span] == frame.KIND_DATA
            wrong = sum(np.count_nonzero((llr[pol][data][:, :width] < 0) != output.labels[pol][span][data][:, :width])
                        for pol in range(2))
            if wrong <= 0.01 * 2 * width * np.count_nonzero(data):
                matched = segment
        assert matched is not None, f"a {superframe.format} superframe matches no transmitted one"
        decoded[matched.fmt == new.format] += 1
    assert decoded[0] >= 2 and decoded[1] >= 2, decoded


# =============================================================================
# Row epoch at a flip
# =============================================================================
def flip_beats(lanes, old_lanes, new_lanes, sf_lane):
    """Two tagged beats: the last of the old epoch and the flip beat with its superframe start."""
    beats = []
    for epoch, lane_list, start in ((1, old_lanes, None), (0, new_lanes, sf_lane)):
        valid = sum(1 << lane for lane in lane_list)
        tag = Tag(lane_valid=valid, head_lane=lane_list[0], sync=1, epoch=epoch, block_seq=5,
                  block_ofs=3, train_mask=0)
        if start is not None:
            tag.sf_start = 1
            tag.sf_lane = start
            tag.grid = 1
            tag.grid_lane = start
            tag.train_mask = sum(1 << lane for lane in lane_list if (lane - start) % lanes < 16
                                 and lane_list.index(lane) >= lane_list.index(start))
        values = np.zeros((2, lanes), dtype=np.int64)
        beats.append(SymBeat(values, values.copy(), valid, lane_list[0], tag))
    return beats


@pytest.mark.parametrize("old_lanes, new_lanes, sf_lane", [
    ([3, 0], [1, 2, 3], 2),
    ([2, 3, 0], [1, 2, 3, 0], 3),
])
def test_row_with_superframe_start_takes_the_new_epoch(old_lanes, new_lanes, sf_lane):
    """A row whose lane 0 is from the old epoch carries the epoch of its superframe start."""
    lanes = 4
    store = StoreModel(lanes)
    for sym_beat in flip_beats(lanes, old_lanes, new_lanes, sf_lane):
        store.beat(sym_beat)
    row = store.rows[-1] if store.rows else None
    assert row is not None and row.tag.sf_start and row.tag.sf_lane == sf_lane
    assert row.tag.epoch == 0
