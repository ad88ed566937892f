# =============================================================================
# test_monitors.py : signal monitors, pilot slips and the N0 switch
# =============================================================================
import numpy as np
import pytest

from pkdmodel import frame, kalman, monitor, phase_out
from pkdmodel.beat import FMT_QAM64, Settings, SymBeat, Tag

LANES = 16
ES = 512**2


# =============================================================================
# Rows
# =============================================================================
def make_row(real, imag, tag, fmt=FMT_QAM64):
    """A phase-output row with hard decisions sliced in one format."""
    real = np.asarray(real, dtype=np.int64)
    imag = np.asarray(imag, dtype=np.int64)
    return phase_out.PhaseRow(SymBeat(real, imag, tag.lane_valid, 0, tag), np.zeros_like(real),
                              phase_out.decide(real, fmt), phase_out.decide(imag, fmt), 1 << 20)


def row_tag(pilot_lane=None, codes=(0, 0), block=0, gen=0, train_mask=0, sync=1):
    tag = Tag(lane_valid=(1 << LANES) - 1, sync=sync, block_seq=block, gen=gen, train_mask=train_mask)
    if pilot_lane is not None:
        tag.grid = 1
        tag.grid_lane = pilot_lane
        tag.grid_sym_x, tag.grid_sym_y = codes
    return tag


def noisy_rows(rng, count, n0, fmt=FMT_QAM64, p=16):
    """Rows of a 64-QAM stream at one N0 with a pilot every p symbols."""
    levels = np.array(frame.FIXED_LEVELS[fmt])
    levels = np.concatenate([-levels[::-1], levels])
    rows = []
    for number in range(count):
        real = rng.choice(levels, (2, LANES)) + rng.normal(0, np.sqrt(n0 / 2), (2, LANES))
        imag = rng.choice(levels, (2, LANES)) + rng.normal(0, np.sqrt(n0 / 2), (2, LANES))
        first = number * LANES
        lane = (-first) % p
        tag = row_tag(block=(first // p) % 1024, gen=0)
        if lane < LANES:
            codes = tuple(int(item) for item in rng.integers(0, 4, 2))
            known_i, known_q = monitor.pilot_point(np.array(codes))
            real[:, lane] = known_i + rng.normal(0, np.sqrt(n0 / 2), 2)
            imag[:, lane] = known_q + rng.normal(0, np.sqrt(n0 / 2), 2)
            tag.grid = 1
            tag.grid_lane = lane
            tag.grid_sym_x, tag.grid_sym_y = codes
        real = np.clip(np.round(real), -2048, 2047)
        imag = np.clip(np.round(imag), -2048, 2047)
        rows.append(make_row(real, imag, tag, fmt))
    return rows


def reference_window(rows, log2):
    """The readings of the first window, from plain Python loops over the rows."""
    pilot = [0, 0]
    amplitude = [0, 0]
    square = [0, 0]
    data = [0, 0]
    pilots = 0
    count = 0
    for row in rows:
        tag = row.tag
        for lane in range(LANES):
            is_pilot = tag.grid and lane == tag.grid_lane
            if (tag.train_mask >> lane) & 1:
                continue
            for pol in range(2):
                z = complex(int(row.beat.i[pol, lane]), int(row.beat.q[pol, lane]))
                if is_pilot:
                    code = (tag.grid_sym_x, tag.grid_sym_y)[pol]
                    x = complex(362 if code & 1 else -362, 362 if code & 2 else -362)
                    pilot[pol] += int(abs(z - x) ** 2 + 0.5)
                    # sqrt(2) times the projection of z on the unit vector of x
                    along = int(round((z * x.conjugate()).real / 362))
                    amplitude[pol] += along
                    square[pol] += along * along
                else:
                    d = complex(int(row.decision_i[pol, lane]), int(row.decision_q[pol, lane]))
                    data[pol] += int(abs(z - d) ** 2 + 0.5)
            if not is_pilot:
                count += 1
        if tag.grid:
            pilots += 1
            if pilots == 1 << log2:
                break
    window = 1 << log2
    variance = [square[pol] - amplitude[pol] ** 2 // window for pol in range(2)]
    power = [amplitude[pol] ** 2 for pol in range(2)]
    return {
        "snr": [min(65535, (power[pol] * 32 // window) // variance[pol]) for pol in range(2)],
        "evm_pilot": [min(65535, total * 65536 // (window * ES)) for total in pilot],
        "evm_data": [min(65535, total * 65536 // (count * ES)) for total in data],
        "n0": max(1, min((1 << 24) - 1, 64 * sum(variance) // (sum(power) // (window * 8192)))),
    }


# =============================================================================
# Readings
# =============================================================================
@pytest.mark.parametrize("log2", [6, 8])
def test_window_against_plain_sums(log2):
    rng = np.random.default_rng(log2)
    rows = noisy_rows(rng, 20 * (1 << log2), ES / 10**1.4)
    unit = monitor.SignalMonitor()
    readings = [unit.row(row, 0, log2).reading for row in rows]
    done = [item for item in readings if item is not None]
    assert len(done) >= 2
    first = done[0]
    want = reference_window(rows, log2)
    assert list(first.snr) == want["snr"]
    assert list(first.evm_pilot) == want["evm_pilot"]
    assert list(first.evm_data) == want["evm_data"]
    assert first.n0 == want["n0"]
    assert [item.count for item in done] == list(range(1, len(done) + 1))


@pytest.mark.parametrize("snr_db", [10.0, 14.0, 20.0])
def test_readings_follow_the_noise(snr_db):
    rng = np.random.default_rng(int(snr_db))
    n0 = ES / 10 ** (snr_db / 10)
    unit = monitor.SignalMonitor()
    for row in noisy_rows(rng, 16 * 4096 // LANES, n0):
        unit.row(row, 0, 10)
    reading = unit.latest
    assert reading is not None
    # 1,024 pilots give a standard deviation of 0.19 dB per polarization for the
    # in-phase error, which has one degree of freedom a pilot
    for pol in range(2):
        assert 10 * np.log10(reading.snr[pol] / 64) == pytest.approx(snr_db, abs=0.45)
        assert 10 * np.log10(reading.evm_pilot[pol] / 65536) == pytest.approx(-snr_db, abs=0.3)
    assert 10 * np.log10(ES / reading.n0) == pytest.approx(snr_db, abs=0.3)


@pytest.mark.parametrize("scale", [0.7, 1.0, 1.25])
def test_readings_do_not_follow_the_scale(scale):
    # the AGC scales signal and noise together, which leaves the SNR unchanged
    rng = np.random.default_rng(int(scale * 100))
    snr_db = 12.0
    n0 = ES / 10 ** (snr_db / 10)
    unit = monitor.SignalMonitor()
    for row in noisy_rows(rng, 16 * 4096 // LANES, n0):
        real = np.clip(np.round(row.beat.i * scale), -2048, 2047).astype(np.int64)
        imag = np.clip(np.round(row.beat.q * scale), -2048, 2047).astype(np.int64)
        unit.row(make_row(real, imag, row.tag), 0, 10)
    reading = unit.latest
    for pol in range(2):
        assert 10 * np.log10(reading.snr[pol] / 64) == pytest.approx(snr_db, abs=0.45)
    assert 10 * np.log10(ES / reading.n0) == pytest.approx(snr_db, abs=0.3)
    # the pilot EVM is taken against the nominal points and does follow the scale
    bias = (1 - scale) ** 2 * ES / 2
    assert reading.evm_pilot[0] / 65536 * ES == pytest.approx(n0 * scale**2 + 2 * bias, rel=0.15)


def test_zero_pilots_give_all_ones_quotients():
    unit = monitor.SignalMonitor()
    for number in range(64):
        tag = row_tag(pilot_lane=3, codes=(number % 4, 3 - number % 4))
        zeros = np.zeros((2, LANES), dtype=np.int64)
        reading = unit.row(make_row(zeros, zeros, tag), 0, 6).reading
    # SU and V are both zero, so both quotients have a zero divisor
    assert reading.snr == (65535, 65535)
    assert reading.n0 == (1 << 24) - 1


@pytest.mark.parametrize("log2", [6, 12])
def test_divider_operands_fit_at_full_scale(log2):
    unit = monitor.SignalMonitor()
    rng = np.random.default_rng(log2)
    for number in range(1 << log2):
        tag = row_tag(pilot_lane=0, codes=(3, 0))
        real = np.full((2, LANES), 2047, dtype=np.int64)
        imag = np.full((2, LANES), 2047, dtype=np.int64)
        # one pilot in eight at the opposite corner keeps the variance large
        if rng.random() < 0.125:
            real[:, 0] = imag[:, 0] = -2048
        reading = unit.row(make_row(real, imag, tag), 0, log2).reading
    assert reading is not None
    assert all(value < 65535 for value in reading.snr)


def test_window_length_limits_and_sampling():
    rng = np.random.default_rng(3)
    rows = noisy_rows(rng, 2000, ES / 100)
    for setting, length in ((0, 64), (5, 64), (7, 128), (12, 4096), (15, 4096)):
        assert monitor.window_log2(setting) == int(np.log2(length))

    # A is taken at a window's first pilot, so a change mid-window waits
    unit = monitor.SignalMonitor()
    done = []
    for number, row in enumerate(rows):
        setting = 6 if number < 40 else 7
        reading = unit.row(row, 0, setting).reading
        if reading is not None:
            done.append(reading)
    assert [item.log2 for item in done[:3]] == [6, 7, 7]


def test_rows_outside_lock_and_generation_changes():
    rng = np.random.default_rng(4)
    rows = noisy_rows(rng, 200, ES / 100)
    unit = monitor.SignalMonitor()
    for row in rows[:40]:
        row.beat.tag.sync = 0
        assert unit.row(row, 0, 6).slip == (0, 0)
    assert unit.pilots == 0 and unit.data_count == 0

    # a row of another generation does not count, and a new lock_gen empties the window
    for row in rows[40:60]:
        unit.row(row, 0, 6)
    assert unit.pilots > 0
    unit.row(rows[60], 1, 6)
    assert unit.pilots == 0 and unit.data_count == 0
    kept = unit.readings[:]
    for row in rows[61:]:
        row.beat.tag.gen = 1
        unit.row(row, 1, 6)
    assert unit.readings[: len(kept)] == kept


def test_empty_data_and_zero_error():
    unit = monitor.SignalMonitor()
    for number in range(64):
        codes = (number % 4, (number + 1) % 4)
        known_i, known_q = monitor.pilot_point(np.array(codes))
        real = np.zeros((2, LANES), dtype=np.int64)
        imag = np.zeros((2, LANES), dtype=np.int64)
        real[:, 0] = known_i
        imag[:, 0] = known_q
        tag = row_tag(pilot_lane=0, codes=codes, train_mask=(1 << LANES) - 2)
        reading = unit.row(make_row(real, imag, tag), 0, 6).reading
    assert reading.snr == (65535, 65535)
    assert reading.evm_pilot == (0, 0)
    assert reading.evm_data == (65535, 65535)
    assert reading.n0 == 1
    assert reading.register("N0_ESTIMATE") == (1 << 31) | 1


# =============================================================================
# Output enable
# =============================================================================
def slipped(row):
    """The row with its pilot turned into the opposite quadrant in both polarizations."""
    real = row.beat.i.copy()
    imag = row.beat.q.copy()
    lane = row.tag.grid_lane
    real[:, lane] = -real[:, lane]
    imag[:, lane] = -imag[:, lane]
    return make_row(real, imag, row.tag)


def assert_reading(reading, rows, log2):
    want = reference_window(rows, log2)
    assert list(reading.snr) == want["snr"]
    assert list(reading.evm_pilot) == want["evm_pilot"]
    assert list(reading.evm_data) == want["evm_data"]
    assert reading.n0 == want["n0"]


def test_rows_count_only_while_the_output_is_enabled():
    rng = np.random.default_rng(5)
    rows = noisy_rows(rng, 200, ES / 100)
    unit = monitor.SignalMonitor()
    for row in rows[:10]:
        assert unit.row(slipped(row), 0, 6, out_enable=False).slip == (0, 0)
    assert unit.pilots == 0 and unit.data_count == 0 and unit.slips == [0, 0]

    # a counted row that misses the window still gives its slips
    assert unit.row(slipped(rows[10]), 0, 6, added=False).slip == (1, 1)
    assert unit.pilots == 0 and unit.data_count == 0 and unit.slips == [1, 1]

    for row in rows[11:75]:
        unit.row(row, 0, 6)
    assert len(unit.readings) == 1
    assert_reading(unit.readings[0], rows[11:75], 6)

    # a row with out_enable low drops the window in progress and keeps the readings
    for row in rows[75:100]:
        unit.row(row, 0, 6)
    assert unit.pilots == 25
    first = unit.readings[0]
    unit.row(rows[100], 0, 6, out_enable=False)
    assert unit.pilots == 0 and unit.data_count == 0
    for row in rows[101:165]:
        unit.row(row, 0, 6)
    assert unit.readings[0] is first and len(unit.readings) == 2
    assert unit.latest.count == 2
    assert_reading(unit.latest, rows[101:165], 6)


def test_demapper_in_manual_counts_in_frame_lock_only():
    from pkdmodel.demap import DemapModel
    rng = np.random.default_rng(6)
    rows = noisy_rows(rng, 100, ES / 100)
    banks = [Settings().with_recip()] * 2
    demap = DemapModel(LANES)
    for row in rows[:20]:
        demap.row(row, banks, out_enable=False, lock_gen=0)
    assert demap.monitor.pilots == 0
    for row in rows[20:30]:
        demap.row(row, banks, out_enable=True, lock_gen=0)
    assert demap.monitor.pilots == 10
    demap.row(rows[30], banks, out_enable=False, lock_gen=0)
    assert demap.monitor.pilots == 0


class MonitorChain:
    """A sequenced chain whose rows reach the demapper at chosen cycles, with out_enable set by hand."""

    def __init__(self):
        from pkdmodel import chain as chain_model
        self.chain_model = chain_model
        self.chain = chain_model.SequencedChain(LANES)

    def set_state(self, cycle, state):
        self.chain.state_level.set(cycle, state)

    def arrive(self, cycle, row):
        """The row at s_valid of the demapper in cycle."""
        self.chain._output_row(cycle + self.chain_model.DEMAP_DECISION_AT, row)
        return self.chain.demap.events

    @property
    def unit(self):
        return self.chain.demap.monitor


def test_sequenced_window_holds_rows_of_locked_only():
    from pkdmodel.sequencer import FINE, LOCKED, RDE
    rng = np.random.default_rng(7)
    rows = noisy_rows(rng, 300, ES / 100)
    rows = [slipped(row) if number < 10 else row for number, row in enumerate(rows)]
    bench = MonitorChain()
    bench.chain.controls.mon_avg_log2 = 6
    rise, fall, again = 1000, 1096, 1200
    bench.set_state(900, FINE)
    bench.set_state(rise, LOCKED)
    bench.set_state(fall, RDE)
    bench.set_state(again, LOCKED)

    # rows that arrive before the rise count for nothing, also when added after it
    for number in range(10):
        assert bench.arrive(rise - 10 + number, rows[number]).slip == (0, 0)
    assert bench.unit.pilots == 0 and bench.unit.slips == [0, 0]

    for number in range(64):
        bench.arrive(rise + number, rows[10 + number])
    assert len(bench.unit.readings) == 1
    assert_reading(bench.unit.readings[0], rows[10:74], 6)

    # the row of fall - 6 is added in fall - 1, and the row of fall - 5 reaches the window after the fall
    for number in range(64, 91):
        bench.arrive(rise + number, rows[10 + number])
    assert rise + 90 == fall - 6 and bench.unit.pilots == 27
    assert bench.arrive(fall - 5, slipped(rows[101])).slip == (1, 1)
    assert bench.unit.pilots == 0 and bench.unit.slips == [1, 1]
    for number, cycle in enumerate(range(fall - 4, again)):
        bench.arrive(cycle, rows[102 + number % 50])
    assert bench.unit.pilots == 0 and len(bench.unit.readings) == 1

    # the next window starts from the first row of LOCKED again
    for number in range(64):
        bench.arrive(again + number, rows[200 + number])
    assert len(bench.unit.readings) == 2 and bench.unit.latest.count == 2
    assert_reading(bench.unit.latest, rows[200:264], 6)


def test_sequenced_window_dropped_by_a_short_fall():
    from pkdmodel.sequencer import FINE, LOCKED
    rng = np.random.default_rng(8)
    rows = noisy_rows(rng, 200, ES / 100)
    bench = MonitorChain()
    bench.chain.controls.mon_avg_log2 = 6
    bench.set_state(500, LOCKED)
    # out_enable is low in one cycle only, between two rows that arrive 20 cycles apart
    bench.set_state(530, FINE)
    bench.set_state(531, LOCKED)
    for number in range(10):
        bench.arrive(500 + number, rows[number])
    assert bench.unit.pilots == 10
    bench.arrive(526, rows[10])
    assert bench.unit.pilots == 0
    bench.arrive(546, rows[11])
    assert bench.unit.pilots == 1
    for number in range(63):
        bench.arrive(547 + number, rows[12 + number])
    assert len(bench.unit.readings) == 1
    assert_reading(bench.unit.readings[0], rows[11:75], 6)


# =============================================================================
# Pilot slips
# =============================================================================
@pytest.mark.parametrize("code", range(4))
def test_pilot_slip_quadrants(code):
    known_i, known_q = (int(item) for item in monitor.pilot_point(np.array(code)))
    cases = [
        ((known_i, known_q), False),
        ((-known_i, known_q), True),
        ((known_i, -known_q), True),
        ((-known_i, -known_q), True),
    ]
    for (z_i, z_q), slipped in cases:
        unit = monitor.SignalMonitor()
        real = np.zeros((2, LANES), dtype=np.int64)
        imag = np.zeros((2, LANES), dtype=np.int64)
        real[0, 5], imag[0, 5] = z_i, z_q
        real[1, 5], imag[1, 5] = known_i, known_q
        events = unit.row(make_row(real, imag, row_tag(pilot_lane=5, codes=(code, code))), 0)
        assert events.slip == (int(slipped), 0)


def test_pilot_slip_zero_is_positive():
    unit = monitor.SignalMonitor()
    real = np.zeros((2, LANES), dtype=np.int64)
    imag = np.zeros((2, LANES), dtype=np.int64)
    # code 3 is (+, +), so zero parts lie in its quadrant; code 0 is (-, -)
    events = unit.row(make_row(real, imag, row_tag(pilot_lane=2, codes=(3, 0))), 0)
    assert events.slip == (0, 1)


# =============================================================================
# N0 switch of the smoother
# =============================================================================
def feed(smoother, settings, first, count, sf_every, epoch=0, gen=0, n0_default=10436, feedback=True):
    """Pilots of consecutive blocks; returns the block of each switch that happened."""
    before = len(smoother.switches)
    for block in range(first, first + count):
        smoother.pilot(0, 0, block % 1024, int(block % sf_every == 0), epoch, gen, n0_default,
                       n0_feedback=feedback)
    return smoother.switches[before:]


def test_estimate_switches_at_first_superframe_after_8192():
    settings = Settings(p=32, m=32, k=2).with_recip()
    smoother = kalman.KalmanModel(bank0=settings, n0_default=10436)
    feed(smoother, settings, 0, 300, 32)
    # the estimate completes at block 250, 49 blocks behind the smoother
    assert smoother.n0_update(5000, 250, 0)
    switches = feed(smoother, settings, 300, 400, 32)
    # 250·32 + 8192 = 16,192 symbols, block 506, and the next superframe start is block 512
    assert switches == [(512, 0, 0, 5000)]
    assert smoother.bound[0].n0 == 5000


def test_estimate_requests_only_after_the_last_switch():
    settings = Settings(p=16, m=64, k=2).with_recip()
    smoother = kalman.KalmanModel(bank0=settings, n0_default=10436)
    feed(smoother, settings, 0, 100, 64)
    assert smoother.n0_update(8000, 90, 0)
    # a second estimate while the first is pending requests nothing
    assert not smoother.n0_update(7000, 99, 0)
    assert feed(smoother, settings, 100, 700, 64) == [(640, 0, 0, 8000)]
    # an estimate of a pilot before the switch requests nothing, one at it does
    assert not smoother.n0_update(7000, 639, 0)
    assert not smoother.n0_update(8000, 700, 0)
    assert smoother.n0_update(7000, 640, 0)
    assert smoother.estimate == 7000


def test_estimate_conditions():
    settings = Settings(p=32, m=32, k=2).with_recip()
    smoother = kalman.KalmanModel(bank0=settings, n0_default=10436)
    # the commit that aresetn implies stays open up to the first pilot
    assert not smoother.n0_update(5000, 0, 0)
    feed(smoother, settings, 0, 40, 32)
    assert not smoother.n0_update(5000, 30, 1), "another lock generation"
    assert not smoother.n0_update(5000, 30, 0, n0_feedback=False)
    assert not smoother.n0_update(10436, 30, 0), "the same N0"

    # an estimate that requests nothing is still the N0 that a commit takes
    assert not smoother.n0_update(7000, 30, 0, n0_feedback=False)
    smoother.commit(1, settings, 10436, n0_feedback=True)
    assert smoother.bound[1].n0 == 7000

    # a commit is open until the first pilot of its epoch
    feed(smoother, settings, 40, 10, 32)
    assert not smoother.n0_update(5000, 45, 0)
    feed(smoother, settings, 50, 2, 32, epoch=1)
    assert smoother.n0_update(6000, 50, 0)
    assert smoother.pending.bank == 1


def test_estimate_position_across_an_epoch_change():
    low = Settings(p=32, m=32, k=2).with_recip()
    high = Settings(p=64, m=16, k=2).with_recip()
    smoother = kalman.KalmanModel(bank0=low, n0_default=10436)
    feed(smoother, low, 0, 64, 32)
    smoother.commit(1, high, 10436)
    # blocks 64 on are of epoch 1 at P = 64
    feed(smoother, high, 64, 20, 16, epoch=1)
    assert smoother.pilot_position(60) == 60 * 32
    assert smoother.pilot_position(70) == 64 * 32 + 6 * 64
    assert smoother.n0_update(5000, 60, 0)
    # 60·32 + 8192 = 10,112 symbols, reached by block 190 at 2,048 + 126·64,
    # so the switch is at the superframe start of block 192
    switches = feed(smoother, high, 84, 200, 16, epoch=1)
    assert switches == [(192, 0, 1, 5000)]


def test_default_change_waits_12288_symbols():
    settings = Settings(p=16, m=64, k=1).with_recip()
    smoother = kalman.KalmanModel(bank0=settings, n0_default=10436)
    feed(smoother, settings, 0, 10, 64, feedback=False)
    switches = feed(smoother, settings, 10, 1000, 64, n0_default=9000, feedback=False)
    # requested at block 10, 10·16 + 12,288 = 12,448 symbols is block 778, next start 832
    assert switches == [(832, 0, 0, 9000)]


def test_feedback_source_ignores_default_once_an_estimate_arrived():
    settings = Settings(p=16, m=64, k=1).with_recip()
    smoother = kalman.KalmanModel(bank0=settings, n0_default=10436)
    feed(smoother, settings, 0, 10, 64)
    smoother.n0_update(10436, 5, 0)
    assert smoother.pending is None
    assert feed(smoother, settings, 10, 1000, 64, n0_default=9000) == []
    smoother.reset(10436)
    assert smoother.estimate is None
