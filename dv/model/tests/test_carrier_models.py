# =============================================================================
# test_carrier_models.py : row models against the stream path
# =============================================================================
import numpy as np
import pytest

from pkdmodel import beat, channel, demap, em, frame, kalman, phase_out
from pkdmodel.beat import Settings, SymBeat, Tag
from pkdmodel.store import StoreModel

LANES = 16


def stream(fmt, p, m, symbols, seed):
    samples = channel.symbol_channel(fmt, p, m, symbols, 14.0, 1e-4, seed=seed, frame_offset=3)
    real = np.clip(np.round(samples["rx"].real), -2048, 2047).astype(np.int64)
    imag = np.clip(np.round(samples["rx"].imag), -2048, 2047).astype(np.int64)
    return samples["positions"], real, imag


def beat_tags(positions, p, lanes_valid, head, block, offset, layout, epoch=0, gen=0):
    """Tag of one gearbox beat whose valid lanes hold the given positions."""
    tag = Tag(lane_valid=lanes_valid, head_lane=head, sync=1, epoch=epoch, gen=gen)
    tag.block_seq = block % 1024
    tag.block_ofs = offset
    lanes = beat.lanes_in_order(head, lanes_valid, LANES)
    train = [lane for lane, position in zip(lanes, positions) if position < beat.TRAIN_LEN]
    for lane in train:
        tag.train_mask |= 1 << lane
    if train:
        tag.train_index = int(positions[lanes.index(train[0])])
    for lane, position in zip(lanes, positions):
        if position == 0:
            tag.sf_start = 1
            tag.sf_lane = lane
        if position % p == 0:
            tag.grid = 1
            tag.grid_lane = lane
            tag.grid_sym_x = int(layout.known_codes(0)[position])
            tag.grid_sym_y = int(layout.known_codes(1)[position])
    return tag


@pytest.mark.parametrize("p, fmt, length", [(32, 2, 7), (20, 1, 31), (37, 3, 4), (16, 0, 1)])
def test_rows_match_stream(p, fmt, length):
    """Gearbox beats through the store, EM and phase output against the stream functions."""
    m = -(-1024 // p)
    settings = Settings(format=fmt, p=p, m=m, k=2, ma_len=length, pn_var=2698608).with_recip()
    layout = frame.FrameLayout(p, m)
    symbols = 6000
    positions, real, imag = stream(fmt, p, m, symbols, seed=p)
    rng = np.random.default_rng(p)

    # beats of 14 to 16 symbols under the lane rule
    grid = np.flatnonzero(positions % p == 0)
    block = np.searchsorted(grid, np.arange(symbols), side="right") - 1
    first = grid[0]
    store = StoreModel(LANES)
    smoother = kalman.KalmanModel(bank0=settings, n0_default=10436)
    start = first - first % LANES
    index = start
    rows = []
    while index + 16 <= symbols:
        count = int(rng.integers(14, 17))
        chosen = np.arange(index, index + count)
        head = index % LANES
        mask = beat.lane_run(head, count, LANES)
        sym_i = np.zeros((2, LANES), dtype=np.int64)
        sym_q = np.zeros((2, LANES), dtype=np.int64)
        for offset, symbol in enumerate(chosen):
            sym_i[:, symbol % LANES] = real[:, symbol]
            sym_q[:, symbol % LANES] = imag[:, symbol]
        if block[index] < 0:
            index += count
            continue
        offset = int(index - grid[block[index]])
        tag = beat_tags(positions[chosen], p, mask, head, int(block[index]), offset, layout)
        store.beat(SymBeat(sym_i, sym_q, mask, head, tag))
        for symbol in chosen:
            if positions[symbol] % p == 0:
                phases = []
                for pol in range(2):
                    angle = np.angle(real[pol, symbol] + 1j * imag[pol, symbol])
                    phases.append(int(kalman.phase_units(angle)))
                for record in smoother.pilot(phases[0], phases[1], int(block[symbol]) % 1024,
                                             int(positions[symbol] == 0), 0, 0):
                    store.record(record)
        rows += store.take()
        index += count
    assert len(rows) > 200

    # rows are 16 consecutive symbols from a row boundary, in order
    em_model = em.EmModel(LANES)
    phase_model = phase_out.PhaseOutModel(LANES)
    out = []
    for row in rows:
        out += phase_model.row(em_model.row(row.beat, row.rec_head, row.rec_next, (settings, settings)),
                               (settings, settings))
    base = None
    for start_symbol in range(start, symbols, LANES):
        if np.array_equal(real[:, start_symbol:start_symbol + LANES], rows[0].beat.i):
            base = start_symbol
            break
    assert base is not None
    for number, row in enumerate(rows):
        span = slice(base + number * LANES, base + (number + 1) * LANES)
        assert np.array_equal(row.beat.i, real[:, span]) and np.array_equal(row.beat.q, imag[:, span])

    # stream path over the same symbols
    count = len(rows) * LANES
    span = slice(base, base + count)
    records = {}
    for row in rows:
        records[row.rec_head.block_seq] = row.rec_head
        records[row.rec_next.block_seq] = row.rec_next
    own = block[span] % 1024
    offset = np.arange(base, base + count) - grid[block[span]]

    def field(name):
        return np.array([getattr(records[item], name) for item in own], dtype=np.int64)

    known = positions[span] % p == 0
    known |= positions[span] < beat.TRAIN_LEN
    expected_phase = np.zeros((2, count), dtype=np.int64)
    for pol, suffix in enumerate(("x", "y")):
        codes = np.where(known, layout.known_codes(pol)[positions[span]], 0)
        known_i, known_q = em.known_levels(codes)
        mu, am, a_shift, b = em.prior(offset, field(f"mean_{suffix}"), field(f"delta_{suffix}"), field("j0"),
                                      field("j1"), field("v0"), field("v1"), field("v2"))
        k_scale, k_shift = em.ratio_scale(field("llr_scale"), fmt)
        theta = em.em_iterations(real[pol, span], imag[pol, span], known, known_i, known_q, mu, am, a_shift, b,
                                 k_scale, k_shift, fmt, settings.em_cand, settings.em_iter)
        expected_phase[pol] = phase_out.smooth_track(theta, length)

    # the last row waits for its look-ahead
    got = np.concatenate([item.phase for item in out], axis=1)
    finished = got.shape[1]
    assert finished == count - LANES
    expected_phase = expected_phase[:, :finished]
    assert np.array_equal(got, expected_phase)

    # LLRs of the derotated rows
    got_i = np.concatenate([item.beat.i for item in out], axis=1)
    got_q = np.concatenate([item.beat.q for item in out], axis=1)
    for pol in range(2):
        want_i, want_q = phase_out.derotate(real[pol, span][:finished], imag[pol, span][:finished],
                                            expected_phase[pol])
        assert np.array_equal(got_i[pol], want_i) and np.array_equal(got_q[pol], want_q)
    demapper = demap.DemapModel(LANES)
    llr = demapper.row_llrs(out[5], (settings, settings))
    width = 2 * beat.BITS_PER_DIM[fmt]
    for pol in range(2):
        want = demap.symbol_llrs(out[5].beat.i[pol], out[5].beat.q[pol], fmt, out[5].llr_scale)
        assert np.array_equal(llr[pol, :, :width], want)
        assert not llr[pol, :, width:].any()
