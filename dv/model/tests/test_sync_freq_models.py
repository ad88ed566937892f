# =============================================================================
# test_sync_freq_models.py : frame sync and frequency models on known frames
# =============================================================================
import math

import numpy as np
import pytest

from pkdmodel import beat, channel, frame
from pkdmodel.freq import FreqRec, cordic, sincos
from pkdmodel.sync import LOCK, FrameSync, SyncControls

SETTINGS = beat.Settings(p=32, m=64).with_recip()


def symbol_beats(rx, rng, lanes=16):
    """Split a [pol, n] integer symbol stream into beats of 14 to 16 symbols."""
    beats = []
    head = 0
    start = 0
    count_total = rx.shape[1]
    while start < count_total:
        count = int(rng.choice([14, 15, 16]))
        count = min(count, count_total - start)
        sym_i = np.zeros((2, lanes), dtype=np.int64)
        sym_q = np.zeros((2, lanes), dtype=np.int64)
        for index in range(count):
            lane = (head + index) % lanes
            sym_i[:, lane] = rx[:, start + index].real
            sym_q[:, lane] = rx[:, start + index].imag
        beats.append((beat.SymBeat(sym_i, sym_q, beat.lane_run(head, count, lanes), head), start))
        head = (head + count) % lanes
        start += count
    return beats


def impaired_stream(hypothesis, seed, offset=700, symbols=16000, snr_db=20.0):
    result = channel.symbol_channel(beat.FMT_QAM16, SETTINGS.p, SETTINGS.m, symbols, snr_db, 0.0,
                                    seed=seed, frame_offset=offset)
    rx = result["rx"].copy()
    if hypothesis & 1:
        rx = rx[::-1]
    if hypothesis & 2:
        rx = rx.conj()
    rx = np.clip(np.round(rx.real), -2048, 2047) + 1j * np.clip(np.round(rx.imag), -2048, 2047)
    return result, rx


@pytest.mark.parametrize("hypothesis", [0, 1, 2, 3])
def test_sync_locks_and_tags(hypothesis):
    result, rx = impaired_stream(hypothesis, seed=20 + hypothesis)
    rng = np.random.default_rng(hypothesis)
    model = FrameSync(16, banks=[SETTINGS, SETTINGS])
    positions = result["positions"]
    length = SETTINGS.length
    tagged = 0
    first_block = None
    for sym_beat, start in symbol_beats(rx, rng):
        out = model.step(sym_beat, SyncControls())
        tag = out.tag
        if not tag.sync:
            continue
        tagged += 1
        order = out.symbol_order()
        head_position = positions[start]
        assert tag.block_ofs == head_position % SETTINGS.p
        if first_block is None:
            first_block = (tag.block_seq, start)
        if tag.sf_start:
            assert positions[start + order.index(tag.sf_lane)] == 0
        if tag.grid:
            index = order.index(tag.grid_lane)
            position = positions[start + index]
            assert position % SETTINGS.p == 0
            for pol, code in enumerate((tag.grid_sym_x, tag.grid_sym_y)):
                assert frame.known_point(code) == (int(result["tx"][pol, start + index].real > 0) * 724 - 362,
                                                   int(result["tx"][pol, start + index].imag > 0) * 724 - 362)
        for lane, position in zip(order, positions[start:start + len(order)]):
            assert bool((tag.train_mask >> lane) & 1) == (position < 64)
        # data come out with swap and conjugation undone
        for pol in range(2):
            for index, lane in enumerate(order):
                expected = result["rx"][pol, start + index]
                assert abs(complex(out.i[pol, lane], out.q[pol, lane]) - expected) < 1.5
    assert model.state == LOCK and model.hypothesis == hypothesis
    assert tagged > 100
    # the lock start is the superframe after the first one past the hold-off
    lock_events = [event for event in model.events if event.kind == "lock"]
    assert len(lock_events) == 1
    assert positions[lock_events[0].symbol] == 0
    assert lock_events[0].symbol >= 8192 + 63 - length


def test_sync_offset_event_for_lagging_y():
    result, rx = impaired_stream(0, seed=30)
    rx[1] = np.roll(rx[1], 2)
    model = FrameSync(16, banks=[SETTINGS, SETTINGS])
    for sym_beat, _ in symbol_beats(rx, np.random.default_rng(5)):
        model.step(sym_beat)
    assert model.state != LOCK
    assert model.xy_offset == 2
    assert any(event.kind == "offset" and event.detail["delta"] == 2 for event in model.events)


def test_sync_loss_of_frame_and_relock():
    result, rx = impaired_stream(0, seed=40, symbols=30000)
    # destroy two trainings after lock so that the miss count reaches 2
    positions = result["positions"]
    starts = np.flatnonzero(positions == 0)
    for start in starts[5:7]:
        rx[:, start:start + 64] = 0
    model = FrameSync(16, banks=[SETTINGS, SETTINGS])
    controls = SyncControls(miss_limit=2)
    generations = []
    for sym_beat, _ in symbol_beats(rx, np.random.default_rng(6)):
        out = model.step(sym_beat, controls)
        generations.append((out.tag.sync, out.tag.gen))
    kinds = [event.kind for event in model.events]
    assert "lof" in kinds
    assert model.lock_gen == 1
    assert model.state == LOCK
    assert (1, 0) in generations and (1, 1) in generations


def test_sincos_accuracy():
    for phase in range(0, 65536, 37):
        cosine, sine = sincos(phase, 16)
        angle = 2 * math.pi * phase / 65536
        assert abs(cosine - 32768 * math.cos(angle)) <= 32768 * math.sin(math.pi / 4096) + 1
        assert abs(sine - 32768 * math.sin(angle)) <= 32768 * math.sin(math.pi / 4096) + 1


def test_cordic_accuracy_and_zero():
    rng = np.random.default_rng(7)
    worst = 0.0
    for _ in range(3000):
        angle = rng.uniform(-math.pi, math.pi)
        real = int(round(700 * math.cos(angle)))
        imag = int(round(700 * math.sin(angle)))
        phase, magnitude = cordic(real, imag, 13)
        exact = math.atan2(imag, real) * 65536 / (2 * math.pi)
        error = (phase - exact + 32768) % 65536 - 32768
        worst = max(worst, abs(error))
        assert abs(magnitude - math.hypot(real, imag)) <= 2
    assert worst <= 2.5
    assert cordic(0, 0, 13) == (18182, 0)


def test_freq_derotates_a_known_ramp():
    rng = np.random.default_rng(8)
    model = FreqRec(16)
    step = 300
    symbol = 0
    head = 0
    for _ in range(50):
        count = int(rng.choice([14, 15, 16]))
        sym_i = np.zeros((2, 16), dtype=np.int64)
        sym_q = np.zeros((2, 16), dtype=np.int64)
        for index in range(count):
            lane = (head + index) % 16
            angle = 2 * math.pi * step * (symbol + index) / 65536
            sym_i[:, lane] = round(1000 * math.cos(angle))
            sym_q[:, lane] = round(1000 * math.sin(angle))
        in_beat = beat.SymBeat(sym_i, sym_q, beat.lane_run(head, count), head, beat.Tag())
        out, pilot = model.step(in_beat, step)
        assert pilot is None
        for index in range(count):
            lane = (head + index) % 16
            assert abs(out.i[0, lane] - 1000) <= 2 and abs(out.q[0, lane]) <= 2
        symbol += count
        head = (head + count) % 16


def test_freq_pilot_phase():
    model = FreqRec(16)
    tag = beat.Tag(lane_valid=0xFFFF, head_lane=0, sync=1, grid=1, grid_lane=5, grid_sym_x=0b01,
                   grid_sym_y=0b10, block_ofs=3, block_seq=1023, epoch=1, gen=2)
    sym_i = np.zeros((2, 16), dtype=np.int64)
    sym_q = np.zeros((2, 16), dtype=np.int64)
    # X pilot 362 - 362j turned by +0.3 rad, Y pilot -362 + 362j turned by -0.2 rad
    for pol, (point, turn) in enumerate(((362 - 362j, 0.3), (-362 + 362j, -0.2))):
        value = point * np.exp(1j * turn)
        sym_i[pol, 5] = round(value.real)
        sym_q[pol, 5] = round(value.imag)
    _, pilot = model.step(beat.SymBeat(sym_i, sym_q, 0xFFFF, 0, tag), 0)
    assert pilot.block_seq == 0 and pilot.epoch == 1 and pilot.gen == 2
    assert abs(beat.to_signed(pilot.phase_x, 16) - 0.3 * 65536 / (2 * math.pi)) <= 3
    assert abs(beat.to_signed(pilot.phase_y, 16) + 0.2 * 65536 / (2 * math.pi)) <= 3


def test_sync_row_of_a_missed_peak_is_decided_in_hunt():
    result, rx = impaired_stream(0, seed=41, symbols=30000)
    # Y two symbols late from the sixth superframe on, well after lock
    starts = np.flatnonzero(result["positions"] == 0)
    cut = starts[6] - 200
    rx[1, cut:] = np.roll(rx[1, cut:], 2)
    model = FrameSync(16, banks=[SETTINGS, SETTINGS])
    controls = SyncControls(miss_limit=1)
    for sym_beat, _ in symbol_beats(rx, np.random.default_rng(7)):
        model.step(sym_beat, controls)
    kinds = [event.kind for event in model.events]
    assert "lock" in kinds and "lof" in kinds
    miss = next(event for event in model.events if event.kind == "miss")
    assert miss.symbol == starts[6] + 63
    # loss of frame comes before the decision of the row that holds the
    # missed peak, so that row already gives the offset event
    after = model.events[kinds.index("miss"):]
    offset = next(event for event in after if event.kind == "offset")
    assert offset.symbol == miss.symbol and offset.detail["delta"] == 2
    assert model.xy_offset == 2 and model.state != LOCK
