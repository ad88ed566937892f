# =============================================================================
# test_acquisition_models.py : timing loop, frequency and alias check models
# =============================================================================
import math

import numpy as np

from pkdmodel import channel
from pkdmodel.beat import HalfBeat, Record, Settings, SymBeat, Tag, lane_run
from pkdmodel.cond import CondControls, InputCond
from pkdmodel.frame import known_point, training_codes
from pkdmodel.freq import AliasCheck, FreqRec, TimedPilot, alias_verdict, training_estimate
from pkdmodel.store import StoreRow
from pkdmodel.timing import STEP_MAX, STEP_MIN, STEP_NOMINAL, GardnerLoop, TimingRec, detector_sums


# =============================================================================
# Timing loop
# =============================================================================
def test_detector_sums_by_hand():
    half_i = np.zeros((2, 4, 2), dtype=np.int64)
    half_q = np.zeros((2, 4, 2), dtype=np.int64)
    # lanes 3 then 0 in stream order, X only
    half_i[0, 3] = (100, 40)
    half_q[0, 3] = (-20, 10)
    half_i[0, 0] = (-90, -30)
    half_q[0, 0] = (30, 5)
    previous = np.zeros((2, 4), dtype=np.int64)
    previous[0] = (80, -10, 60, 20)
    beat = HalfBeat(half_i, half_q, lane_run(3, 2, 4), 3)
    error, energy_q, energy_w, last = detector_sums(beat, previous, 4)
    gardner = (80 - 100) * 60 + (-10 + 20) * 20 + (100 + 90) * 40 + (-20 - 30) * 10
    centre = 100**2 + 20**2 + 90**2 + 30**2
    between = 40**2 + 10**2 + 30**2 + 5**2
    assert error == gardner
    assert energy_q == centre - between
    assert energy_w == centre + between
    assert list(last[0]) == [-90, 30, -30, 5]


def test_loop_off_keeps_tim_step():
    loop = GardnerLoop(4)
    assert loop.nco_step(0, 0x430000, running=False) == 0x430000
    assert loop.nco_step(0, 0x430000, running=True) == STEP_MIN
    assert loop.nco_step(0, 0x450000, running=True) == STEP_MAX
    assert loop.status() == 0


def run_loop(ppm, symbols, lanes=4, seed=11):
    config = channel.ChannelConfig(fmt=1, p=32, m=32, symbols=symbols, frame_offset=3, seed=seed, snr_db=24.0,
                                   timing_offset=15 / 16 + 0.25, lanes=lanes, ppm=ppm)
    cond = InputCond(lanes)
    timing = TimingRec(lanes)
    loop = GardnerLoop(lanes)
    for cycle, in_beat in enumerate(channel.generate(config).beats):
        cond_beat = cond.step(in_beat, CondControls())
        half_beat = timing.step(cond_beat, loop.nco_step(cycle, STEP_NOMINAL, True))
        loop.beat(half_beat, cycle, STEP_NOMINAL, True)
    return loop


def test_loop_pulls_in_at_plus_100_ppm():
    loop = run_loop(100.0, 12_000)
    true = 2**22 * 16 / 15 / (1 + 100e-6) - STEP_NOMINAL
    late = [reading.integral for reading in loop.readings[-200:]]
    assert max(abs(value - true) for value in late) <= 30
    assert all(reading.lock for reading in loop.readings[-200:])


def test_loop_delay_is_22_cycles():
    loop = GardnerLoop(4)
    loop.pending.append((22, 100))
    assert loop.nco_step(21, STEP_NOMINAL, True) == STEP_NOMINAL
    assert loop.nco_step(22, STEP_NOMINAL, True) == STEP_NOMINAL + 100


# =============================================================================
# Frequency recovery
# =============================================================================
def test_training_estimate_of_a_clean_ramp():
    # 37.3 phase units per symbol is 9,549 step units
    rate = 37.3
    symbols = []
    for pol in range(2):
        codes = training_codes(pol)
        values = []
        for index in range(64):
            real, imag = known_point(codes[index])
            turned = complex(real, imag) * np.exp(2j * math.pi * (rate * index + 5000 * pol + 900) / 65536)
            values.append((int(round(turned.real)), int(round(turned.imag))))
        symbols.append(values)
    estimate = training_estimate(symbols)
    assert abs(estimate - rate * 256) < 64


def test_fine_loop_update_by_hand():
    model = FreqRec(4)
    model.ctrl = 2
    model.loop_word = 6 << 8
    banks = [Settings(p=64).with_recip()] * 2
    earlier = TimedPilot(100, 1000, 65000, 5, 0, 1)
    later = TimedPilot(116, 1100, 64, 6, 0, 1)
    before = model.nco_step
    assert model._apply_loop(140, (earlier, later, banks, True))
    # D = 100 + 600, e = D * 2^7 / 64, U = e / 64 rounded
    error = (700 * 32768) >> 14
    assert model.loop_updates[-1][1] == error
    assert model.nco_step == before + ((error + 32) >> 6)


def test_fine_loop_skips_a_pair_across_a_step_change():
    model = FreqRec(4)
    model.ctrl = 2
    banks = [Settings(p=64).with_recip()] * 2
    model._write(120, 256, False)
    earlier = TimedPilot(100, 0, 0, 5, 0, 1)
    later = TimedPilot(116, 100, 100, 6, 0, 1)
    assert not model._apply_loop(140, (earlier, later, banks, True))
    assert model.nco_step == 256


def test_alias_lfsr_period():
    check = AliasCheck(16)
    seen = []
    # rows step the LFSR even while the check does not run
    for _ in range(254):
        seen.append(check.lfsr)
        check.row(None, None, 10, 2)
    assert seen[0] == 1 and seen[127] == 1
    assert len(set(seen[:127])) == 127


def first_used_row(row_in_cycle):
    """Number of the first row after a rise of alias_run that enters the average."""
    lanes = 4
    check = AliasCheck(lanes)
    tag = Tag(lane_valid=(1 << lanes) - 1, sync=1)
    zero = np.zeros((2, lanes), dtype=np.int64)
    row = StoreRow(SymBeat(zero, zero.copy(), tag.lane_valid, 0, tag), Record(), Record())
    banks = [Settings().with_recip()] * 2
    check.set_running(True, row_in_cycle)
    for number in range(1, 400):
        check.row(row, banks, 10, 2)
        if check.count:
            return number
    return None


def test_alias_skips_the_row_of_the_restart_cycle_and_256_after():
    # Alias check chapter, section Restart
    assert first_used_row(row_in_cycle=True) == 258
    assert first_used_row(row_in_cycle=False) == 257


def test_alias_verdict_needs_a_margin():
    # sums (S0, S_down, S_up, S_t) of an average of 2^8 rows, S_t = 2·S_a
    power = 1_000_000
    limit = 2 * power
    # clean constellation at the NCO's alias
    assert alias_verdict([400_000, 10_000, -5_000, limit], 8) == (False, True, 400_000 >> 9)
    # clean constellation one alias down: false lock, step down
    assert alias_verdict([5_000, 380_000, -20_000, limit], 8)[:2] == (True, True)
    # one alias up: false lock, step up
    assert alias_verdict([5_000, -20_000, 380_000, limit], 8)[:2] == (True, False)
    # no clean constellation anywhere, as with polarizations still mixed
    assert alias_verdict([100_000, 40_000, 60_000, limit], 8) is None
    assert alias_verdict([10_000, 0, 0, limit], 8) is None
    # the margin decides at its edges, 16·D against S_t
    assert alias_verdict([125_000, 0, 0, limit], 8) == (False, False, 125_000 >> 9)
    assert alias_verdict([124_999, 0, 0, limit], 8) is None
    assert alias_verdict([0, 125_000, 0, limit], 8)[:2] == (True, True)
