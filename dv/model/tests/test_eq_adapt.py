# =============================================================================
# test_eq_adapt.py : equalizer adaptation model
# =============================================================================
from fractions import Fraction

import numpy as np
import pytest

from pkdmodel import chain, channel, eq_adapt, frame
from pkdmodel.eq_adapt import CMA, DD, FROZEN, RDE

# CMA constants as the specification's table gives them
CMA_TABLE = {0: 262088, 1: 346421, 2: 361978, 3: 365523}
RING_COUNTS = {0: 1, 1: 3, 2: 9, 3: 36}
LENGTH_ONE = 0


def half_beats_of(config, lanes=16):
    output = channel.generate(config)
    return output, chain.front_half_beats(output.beats, lanes)


def run_model(model, half_beats, first_cycle=10):
    outputs = []
    for number, half_beat in enumerate(half_beats):
        outputs.append(model.beat(first_cycle + number, half_beat))
    return outputs


# =============================================================================
# Error arithmetic
# =============================================================================
@pytest.mark.parametrize("fmt", [0, 1, 2, 3])
def test_cma_constant_from_levels(fmt):
    levels = frame.FIXED_LEVELS[fmt]
    points = [(a, b) for a in levels + tuple(-level for level in levels)
              for b in levels + tuple(-level for level in levels)]
    fourth = sum(Fraction((a * a + b * b) ** 2) for a, b in points)
    second = sum(Fraction(a * a + b * b) for a, b in points)
    ratio = fourth / second
    assert int(ratio + Fraction(1, 2)) == CMA_TABLE[fmt]
    assert eq_adapt.cma_radius(fmt) == CMA_TABLE[fmt]


@pytest.mark.parametrize("fmt", [0, 1, 2, 3])
def test_rde_rings_and_ties(fmt):
    rings = eq_adapt.rde_rings(fmt)
    assert len(rings) == RING_COUNTS[fmt]
    for lower, upper in zip(rings[:-1], rings[1:]):
        middle = -(-(lower + upper) // 2)
        assert eq_adapt.nearest_ring(np.array([middle - 1]), rings)[0] == lower
        assert eq_adapt.nearest_ring(np.array([middle]), rings)[0] == upper
    assert eq_adapt.nearest_ring(np.array([0]), rings)[0] == rings[0]
    assert eq_adapt.nearest_ring(np.array([8 * 2048**2]), rings)[0] == rings[-1]


def test_blind_error_against_integers():
    rng = np.random.default_rng(1)
    values = np.concatenate([rng.integers(-2048, 2048, (2, 2000)), [[-2048, 2047, 0, -2048], [-2048, 2047, 0, 2047]]],
                            axis=1)
    radius = 361978
    err_i, err_q = eq_adapt.blind_error(values[0], values[1], radius)
    for y_i, y_q, got_i, got_q in zip(values[0], values[1], err_i, err_q):
        power = int(y_i) ** 2 + int(y_q) ** 2
        distance = (power - radius + 512) // 1024
        assert -(1 << 14) <= distance < (1 << 14)
        assert got_i == (int(y_i) * distance + 512) // 1024
        assert got_q == (int(y_q) * distance + 512) // 1024
        assert -(1 << 15) <= got_i < (1 << 15) and -(1 << 15) <= got_q < (1 << 15)


def test_regressor_and_error_words_round_trip():
    rng = np.random.default_rng(2)
    reg_i = rng.integers(-32, 32, (2, 15))
    reg_q = rng.integers(-32, 32, (2, 15))
    word = eq_adapt.pack_regressor(reg_i, reg_q)
    assert word < (1 << 360)
    # r_i[k] at (i * 15 + k) * 12, I in the low six bits
    assert (word >> ((1 * 15 + 4) * 12)) & 0x3F == reg_i[1, 4] & 0x3F
    assert (word >> ((1 * 15 + 4) * 12 + 6)) & 0x3F == reg_q[1, 4] & 0x3F
    back_i, back_q = eq_adapt.unpack_regressor(word)
    assert np.array_equal(back_i, reg_i) and np.array_equal(back_q, reg_q)
    err_i = np.array([-32768, 1234])
    err_q = np.array([32767, -5])
    word = eq_adapt.pack_error(err_i, err_q)
    assert word & 0xFFFF == 0x8000 and (word >> 48) & 0xFFFF == (-5) & 0xFFFF
    back_i, back_q = eq_adapt.unpack_error(word)
    assert np.array_equal(back_i, err_i) and np.array_equal(back_q, err_q)


def test_regressor_quantization():
    samples = np.array([-512, -521, -520, -9, -8, -7, 0, 7, 8, 495, 496, 511])
    expected = [max(min((int(value) + 8) // 16, 31), -32) for value in samples]
    assert eq_adapt.quantize_regressor(samples).tolist() == expected


def test_gradient_is_error_times_conjugate_regressor():
    rng = np.random.default_rng(3)
    err_i, err_q = rng.integers(-32768, 32768, 2), rng.integers(-32768, 32768, 2)
    reg_i, reg_q = rng.integers(-32, 32, (2, 15)), rng.integers(-32, 32, (2, 15))
    g_re, g_im = eq_adapt.gradient(err_i, err_q, reg_i, reg_q)
    for output in range(2):
        for source in range(2):
            for tap in range(15):
                value = complex(err_i[output], err_q[output]) * complex(reg_i[source, tap], -reg_q[source, tap])
                assert g_re[output, source, tap] == value.real and g_im[output, source, tap] == value.imag
    assert np.abs(g_re).max() < (1 << 22)


@pytest.mark.parametrize("shift", [0, 1, 4, 13])
def test_update_rounding(shift):
    values = np.array([-(1 << 33), -7, -1, 0, 1, 7, 8, (1 << 33) - 1])
    got = eq_adapt.update_step(values, shift)
    for value, step in zip(values, got):
        fine = int(value) * 256
        expected = fine if shift == 0 else (fine + (1 << (shift - 1))) // (1 << shift)
        assert step == expected


@pytest.mark.parametrize("ctrl, state, mode", [
    (0, 0, FROZEN), (0, 1, CMA), (0, 2, RDE), (0, 3, RDE), (0, 4, RDE), (0, 5, DD), (0, 6, FROZEN), (0, 7, FROZEN),
    (1, 7, CMA), (2, 0, RDE), (3, 1, DD), (0x11, 1, FROZEN), (0x13, 5, FROZEN), (0x10, 5, FROZEN),
])
def test_mode_table(ctrl, state, mode):
    assert eq_adapt.effective_mode(ctrl, state) == mode


# =============================================================================
# Timing
# =============================================================================
def small_stream(seed=4, symbols=3000, lanes=16):
    config = channel.ChannelConfig(symbols=symbols, seed=seed, snr_db=20.0, timing_offset=15.0 / 16.0,
                                   random_jones=True, lanes=lanes)
    return half_beats_of(config, lanes)


def test_update_shows_eighteen_cycles_after_its_beat():
    _, half_beats = small_stream()
    model = eq_adapt.EqAdapt(16)
    model.set_eq_ctrl(0, CMA)
    model.set_eq_block(0, LENGTH_ONE)
    model.set_eq_sing(0, 0)
    first = 10
    # one beat with a term, then quiet
    model.beat(first, half_beats[0])
    before = model.bus(first + 17)
    after = model.bus(first + 18)
    assert model.taps_load(first + 18) == 1
    assert not any(model.taps_load(cycle) for cycle in range(first + 1, first + 18))
    # the beat's gradient symbol is lane 0, whose regressor and output give the step
    lane = 0
    order = half_beats[0].symbol_order()
    position = order.index(lane)
    mimo = eq_adapt.TapBank().bus(0)
    from pkdmodel.mimo import MimoEq
    filt = MimoEq(16)
    filt.load(*mimo)
    out = filt.step(half_beats[0])
    y = [complex(out.i[pol, lane], out.q[pol, lane]) for pol in range(2)]
    history = np.zeros((2, 13), dtype=complex)
    stream = np.concatenate([history, np.stack([
        (half_beats[0].i[:, order, :] + 1j * half_beats[0].q[:, order, :]).reshape(2, -1)]).reshape(2, -1)], axis=1)
    newest = 13 + 2 * position + 1
    shift = 4
    for output in range(2):
        power = int(y[output].real) ** 2 + int(y[output].imag) ** 2
        distance = (power - 361978 + 512) // 1024
        error = complex((int(y[output].real) * distance + 512) // 1024, (int(y[output].imag) * distance + 512) // 1024)
        for source in range(2):
            for tap in range(15):
                sample = stream[source, newest - tap]
                quantized = complex(min(max((int(sample.real) + 8) // 16, -32), 31),
                                    min(max((int(sample.imag) + 8) // 16, -32), 31))
                value = error * quantized.conjugate()
                step = complex((int(value.real) + 8) // 16, (int(value.imag) + 8) // 16)
                old = complex(before[0][output, source, tap], before[1][output, source, tap])
                new = complex(after[0][output, source, tap], after[1][output, source, tap])
                want = old - step
                want = complex(min(max(want.real, -32768), 32767), min(max(want.imag, -32768), 32767))
                assert new == want, (output, source, tap)
    assert (model.status(first + 18) >> 16) == 1 and model.status(first + 18) & 3 == CMA


def test_block_of_sixteen_terms_and_lane_choice():
    _, half_beats = small_stream()
    model = eq_adapt.EqAdapt(16)
    model.set_eq_ctrl(0, CMA)
    model.set_eq_sing(0, 0)
    first = 10
    run_model(model, half_beats[:40], first)
    model.advance(first + 60)
    # beat n has a term when lane n mod 16 is valid
    with_term = [number for number, half_beat in enumerate(half_beats[:40]) if (half_beat.lane_valid >> (number % 16)) & 1]
    updates = [cycle for cycle in range(first, first + 60) if model.taps_load(cycle)]
    expected = [first + with_term[15] + 18, first + with_term[31] + 18]
    assert updates == expected


def test_mode_change_clears_and_cancels():
    _, half_beats = small_stream()
    model = eq_adapt.EqAdapt(16)
    model.set_eq_ctrl(0, CMA)
    model.set_eq_block(0, LENGTH_ONE)
    model.set_eq_sing(0, 0)
    first = 10
    # RDE from cycle first + 14 on, so the mode changes in first + 16
    model.set_eq_ctrl(first + 15, RDE)
    run_model(model, half_beats[:6], first)
    model.advance(first + 40)
    loads = [cycle for cycle in range(first, first + 40) if model.taps_load(cycle)]
    # beat 0 completes a block in first + 15, which shows in first + 18, but the
    # clear in first + 16 cancels it. Beat 1 in first + 1 was formed in CMA and
    # is dropped in RDE, and so are the rest, so nothing shows.
    assert loads == []
    assert model.status(first + 40) & 3 == RDE


def test_frozen_accumulates_nothing():
    _, half_beats = small_stream()
    model = eq_adapt.EqAdapt(16)
    run_model(model, half_beats[:60])
    model.advance(100)
    assert model.terms_added == 0 and model.update_count == 0
    assert not any(model.taps_load(cycle) for cycle in range(1, 100))


def test_pilot_term_gain_and_dd_timing():
    model = eq_adapt.EqAdapt(16)
    model.set_eq_ctrl(0, DD)
    model.set_eq_block(0, LENGTH_ONE)
    model.set_eq_step(0, (2 << 24) | (3 << 16))
    model.set_eq_dd_settle(0, 0)
    rng = np.random.default_rng(5)
    reg_i, reg_q = rng.integers(-32, 32, (2, 15)), rng.integers(-32, 32, (2, 15))
    err_i, err_q = np.array([10000, -300]), np.array([-20000, 40])
    model.dd_term(20, True, eq_adapt.pack_error(err_i, err_q), eq_adapt.pack_regressor(reg_i, reg_q))
    before = model.fine(25)
    after = model.fine(26)
    assert model.taps_load(26) and not model.taps_load(25)
    gained_i = np.clip(err_i * 4, -32768, 32767)
    gained_q = np.clip(err_q * 4, -32768, 32767)
    g_re, g_im = eq_adapt.gradient(gained_i, gained_q, reg_i, reg_q)
    keep = eq_adapt.window_mask(15)
    lowest, highest = -32768 * 256, 32767 * 256 + 255
    want_i = np.where(keep, np.clip(before[0] - ((g_re * 256 + 4) >> 3), lowest, highest), 128)
    want_q = np.where(keep, np.clip(before[1] - ((g_im * 256 + 4) >> 3), lowest, highest), 128)
    assert np.array_equal(after[0], want_i) and np.array_equal(after[1], want_q)
    # the bus carries the fine value rounded to a tap LSB
    bus = model.bus(26)
    assert np.array_equal(bus[0], want_i >> 8) and np.array_equal(bus[1], want_q >> 8)


# =============================================================================
# DD tracking
# =============================================================================
def floor_div(value, divisor):
    return int(Fraction(int(value), divisor).__floor__())


def test_tracking_step_against_integers():
    rng = np.random.default_rng(21)
    velocity = rng.integers(-(1 << 23), 1 << 23, 200)
    block_sum = rng.integers(-(1 << 33), 1 << 33, 200)
    for shift in (1, 5, 8, 20):
        nu, after = eq_adapt.tracking_step(velocity, block_sum, shift)
        for index in range(200):
            v, a = int(velocity[index]), int(block_sum[index])
            assert nu[index] == v
            want = v + floor_div(a + (1 << (shift - 1)), 1 << shift)
            assert after[index] == min(max(want, -(1 << 23)), (1 << 23) - 1)
    nu, after = eq_adapt.tracking_step(velocity, block_sum, 0)
    assert not nu.any() and not after.any()


def dd_block_model(track_shift=4, dd_shift=6, settle=0, error_divisor=1):
    model = eq_adapt.EqAdapt(16)
    model.set_eq_ctrl(0, DD)
    model.set_eq_block(0, LENGTH_ONE)
    model.set_eq_step(0, dd_shift << 16)
    model.set_eq_dd_track(0, track_shift)
    model.set_eq_dd_settle(0, settle)
    rng = np.random.default_rng(8)
    reg_i, reg_q = rng.integers(-32, 32, (2, 15)), rng.integers(-32, 32, (2, 15))
    err_i, err_q = np.array([3000, -1200]) // error_divisor, np.array([-2500, 800]) // error_divisor
    term = (False, eq_adapt.pack_error(err_i, err_q), eq_adapt.pack_regressor(reg_i, reg_q))
    block_sum = eq_adapt.gradient(err_i, err_q, reg_i, reg_q)
    return model, term, np.stack(block_sum)


def tap_step(model, cycle):
    """What the update showing in cycle took off every tap part, in units of 2^-8 LSB."""
    before, after = model.fine(cycle - 1), model.fine(cycle)
    keep = eq_adapt.window_mask(15)
    return np.stack([(before[0] - after[0]) * keep, (before[1] - after[1]) * keep])


def test_velocity_adds_to_each_dd_update():
    model, term, block_sum = dd_block_model()
    for cycle in (20, 40, 60, 80):
        model.dd_term(cycle, *term)
    velocity = np.zeros_like(block_sum)
    keep = eq_adapt.window_mask(15)
    for cycle in (20, 40, 60, 80):
        delta = np.array([[floor_div(value * 256 + 32, 64) for value in row] for row in block_sum.reshape(2, -1)])
        want = (delta.reshape(block_sum.shape) + velocity) * keep
        # a DD term at dd_valid in t shows in t + 6
        assert np.array_equal(tap_step(model, cycle + 6), want)
        velocity = velocity + np.array([[floor_div(value + 8, 16) for value in row]
                                        for row in block_sum.reshape(2, -1)]).reshape(block_sum.shape)
    assert np.array_equal(model.velocity, velocity)


def test_track_shift_is_read_with_the_update_shift():
    # the term at 20 is added in 23, so U is read in 23
    late = dd_block_model(track_shift=0)
    late[0].set_eq_dd_track(24, 4)
    early = dd_block_model(track_shift=0)
    early[0].set_eq_dd_track(23, 4)
    for model, term, _ in (late, early):
        model.dd_term(20, *term)
        model.dd_term(40, *term)
        model.advance(50)
    block_sum = early[2]
    keep = eq_adapt.window_mask(15)
    delta = (block_sum * 256 + 32) >> 6
    increment = (block_sum + 8) >> 4
    assert np.array_equal(late[0].velocity, increment)
    assert np.array_equal(tap_step(late[0], 46), delta * keep)
    assert np.array_equal(early[0].velocity, 2 * increment)
    assert np.array_equal(tap_step(early[0], 46), (delta + increment) * keep)


def test_track_shift_zero_clears_the_velocity():
    model, term, block_sum = dd_block_model()
    model.dd_term(20, *term)
    model.set_eq_dd_track(43, 0)
    model.dd_term(40, *term)
    model.set_eq_dd_track(63, 4)
    model.dd_term(60, *term)
    model.advance(70)
    keep = eq_adapt.window_mask(15)
    delta = ((block_sum * 256 + 32) >> 6) * keep
    assert np.array_equal(tap_step(model, 46), delta)
    assert np.array_equal(tap_step(model, 66), delta)
    assert np.array_equal(model.velocity, (block_sum + 8) >> 4)


@pytest.mark.parametrize("request_cycle", [43, 44])
def test_clear_empties_the_velocity(request_cycle):
    model, term, block_sum = dd_block_model()
    model.dd_term(20, *term)
    model.dd_term(40, *term)
    # the block of the term at 40 forms V' in 44, and the registered bank
    # reset of a request in 43 clears in that same cycle
    model.bank_reset(request_cycle)
    model.dd_term(60, *term)
    model.advance(70)
    keep = eq_adapt.window_mask(15)
    assert np.array_equal(tap_step(model, 66), ((block_sum * 256 + 32) >> 6) * keep)
    assert np.array_equal(model.velocity, (block_sum + 8) >> 4)


def dd_steps(model, term, terms_at):
    for cycle in terms_at:
        model.dd_term(cycle, *term)
    model.advance(terms_at[-1] + 10)
    return [tap_step(model, cycle + 6) for cycle in terms_at]


@pytest.mark.parametrize("dd_shift", [6, 1])
def test_settle_blocks_take_the_larger_step(dd_shift):
    model, term, block_sum = dd_block_model(track_shift=0, dd_shift=dd_shift, settle=1, error_divisor=500)
    steps = dd_steps(model, term, list(range(20, 20 + 18 * 10, 10)))
    keep = eq_adapt.window_mask(15)
    settle_shift = max(dd_shift - 2, 0)
    fine = block_sum * 256
    large = (fine if settle_shift == 0 else (fine + (1 << (settle_shift - 1))) >> settle_shift) * keep
    small = ((fine + (1 << (dd_shift - 1))) >> dd_shift) * keep
    assert all(np.array_equal(step, large) for step in steps[:16])
    assert all(np.array_equal(step, small) for step in steps[16:])


def test_clear_restarts_the_settle_count():
    model, term, block_sum = dd_block_model(track_shift=0, settle=1, error_divisor=20)
    first = list(range(20, 20 + 17 * 10, 10))
    for cycle in first:
        model.dd_term(cycle, *term)
    model.bank_reset(first[-1] + 8)
    steps = dd_steps(model, term, [first[-1] + 30, first[-1] + 40])
    large = ((block_sum * 256 + 8) >> 4) * eq_adapt.window_mask(15)
    assert all(np.array_equal(step, large) for step in steps)


def test_settle_is_read_with_the_shift():
    # 16 blocks at SETTLE 1; SETTLE raised to 2 in the cycle that reads it for the 17th block
    model, term, block_sum = dd_block_model(track_shift=0, settle=1, error_divisor=20)
    terms_at = list(range(20, 20 + 17 * 10, 10))
    model.set_eq_dd_settle(terms_at[-1] + 3, 2)
    steps = dd_steps(model, term, terms_at)
    assert np.array_equal(steps[-1], ((block_sum * 256 + 8) >> 4) * eq_adapt.window_mask(15))


def test_blind_blocks_keep_velocity_and_take_no_step():
    model, _, _ = dd_block_model()
    model.set_eq_ctrl(0, CMA)
    model.set_eq_step(0, 4 | (6 << 16))
    model.advance(30)
    model.velocity[:] = 1 << 12
    blind_sum = np.full_like(model.velocity, 640)
    model._accumulate(30, CMA, (blind_sum[0], blind_sum[1]))
    model.advance(40)
    assert np.array_equal(tap_step(model, 33), np.where(eq_adapt.window_mask(15), 40 * 256, 0) * np.ones_like(blind_sum))
    assert (model.velocity == 1 << 12).all()


def test_dd_term_outside_dd_is_ignored():
    model = eq_adapt.EqAdapt(16)
    model.set_eq_ctrl(0, CMA)
    model.set_eq_block(0, LENGTH_ONE)
    model.dd_term(20, False, eq_adapt.pack_error(np.array([9000, 9000]), np.array([0, 0])),
                  eq_adapt.pack_regressor(np.ones((2, 15), dtype=int), np.zeros((2, 15), dtype=int)))
    model.advance(40)
    assert not any(model.taps_load(cycle) for cycle in range(3, 40))


# =============================================================================
# Singularity
# =============================================================================
def singular_run(lag_symbols, seed, enable_training=False, lanes=16, symbols=6000, threshold=128):
    jones = channel.jones_to_stokes((0.3, 0.7, -0.65), phase=0.4)
    config = channel.ChannelConfig(symbols=symbols, seed=seed, snr_db=18.0, timing_offset=15.0 / 16.0,
                                   jones=jones, lanes=lanes)
    _, half_beats = half_beats_of(config, lanes)
    model = eq_adapt.EqAdapt(lanes)
    tap_i, tap_q = eq_adapt.singular_rows(jones, lag_symbols)
    write_taps(model, 1, tap_i, tap_q)
    model.set_eq_ctrl(0, CMA)
    # a step small enough that CMA holds the singular point for the test
    model.set_eq_step(0, 15 | (15 << 8) | (15 << 16))
    model.set_eq_sing(0, 1 | (int(enable_training) << 1) | (6 << 4) | (threshold << 8))
    run_model(model, half_beats, 200)
    model.advance(200 + len(half_beats) + 40)
    return model, jones, tap_i, tap_q


def write_taps(model, first_cycle, tap_i, tap_q):
    cycle = first_cycle
    for output in range(2):
        for source in range(2):
            for tap in range(15):
                word = (int(tap_i[output, source, tap]) & 0xFFFF) | ((int(tap_q[output, source, tap]) & 0xFFFF) << 16)
                model.tap_write(cycle, (output << 5) | (source << 4) | tap, word)
                cycle += 1
    return cycle


@pytest.mark.parametrize("lag_symbols, lag", [(0, 0), (1, -1), (-1, 1)])
def test_singular_outputs_are_detected_and_reloaded(lag_symbols, lag):
    model, jones, tap_i, tap_q = singular_run(lag_symbols, seed=6 + lag_symbols)
    assert model.sing_pulses, "no detection"
    first = model.sing_pulses[0]
    detection = model.status_log[0]
    assert detection[0] + 9 == first and detection[1] == lag and detection[2] == 0
    # the second row after the reload is the conjugate-reversed complement about the centroid
    row_i, row_q = model.bus(first)
    assert eq_adapt.centroid(tap_i, tap_q) == 7
    for tap in range(15):
        mirror = 14 - tap
        assert row_i[1, 1, tap] == row_i[0, 0, mirror] and row_q[1, 1, tap] == eq_adapt.negate(row_q[0, 0, mirror])
        assert row_i[1, 0, tap] == eq_adapt.negate(row_i[0, 1, mirror]) and row_q[1, 0, tap] == row_q[0, 1, mirror]
    # the second row is then orthogonal to the first, so no second detection follows
    assert len(model.sing_pulses) == 1


def test_separate_outputs_are_not_detected():
    jones = channel.jones_to_stokes((0.3, 0.7, -0.65), phase=0.4)
    config = channel.ChannelConfig(symbols=6000, seed=9, snr_db=18.0, timing_offset=15.0 / 16.0, jones=jones)
    _, half_beats = half_beats_of(config)
    model = eq_adapt.EqAdapt(16)
    write_taps(model, 1, *eq_adapt.inverse_rows(jones))
    model.set_eq_ctrl(0, CMA)
    model.set_eq_step(0, 15 | (15 << 8) | (15 << 16))
    model.set_eq_sing(0, 1 | (6 << 4) | (128 << 8))
    run_model(model, half_beats, 200)
    model.advance(200 + len(half_beats) + 40)
    assert model.sing_pulses == []


def test_training_rule_detects_next_cycle():
    model = eq_adapt.EqAdapt(16)
    model.set_eq_ctrl(0, RDE)
    model.same_training(30)
    model.same_training(80)
    model.set_eq_sing(60, 1)
    model.advance(120)
    assert model.sing_pulses == [40]
    assert model.status(120) & (1 << 12)


def test_statistic_term_lags():
    rng = np.random.default_rng(10)
    x = rng.integers(-600, 600, 2)
    y = rng.integers(-600, 600, (2, 15))
    corr_re, corr_im, energy_x, energy_y = eq_adapt.statistic_term(x[0], x[1], y[0], y[1])
    for index, lag in enumerate(range(-7, 8)):
        value = complex(x[0], x[1]) * complex(y[0, 7 + lag], -y[1, 7 + lag])
        assert corr_re[index] == (int(value.real) + 128) // 256
        assert corr_im[index] == (int(value.imag) + 128) // 256
    assert energy_x == (int(x[0]) ** 2 + int(x[1]) ** 2 + 128) // 256
    assert energy_y == (int(y[0, 7]) ** 2 + int(y[1, 7]) ** 2 + 128) // 256


# =============================================================================
# Convergence with the reset steps
# =============================================================================
@pytest.mark.parametrize("seed", [11, 12])
def test_cma_converges_from_the_centre_spike(seed):
    config = channel.ChannelConfig(symbols=40000, seed=seed, snr_db=14.0, timing_offset=15.0 / 16.0,
                                   random_jones=True)
    output, half_beats = half_beats_of(config)
    model = eq_adapt.EqAdapt(16, keep_history=False)
    model.set_eq_ctrl(0, CMA)
    outs = run_model(model, half_beats)
    # least-squares fit of each output on both transmitted streams at the end
    received = [np.concatenate([[complex(item.i[pol, lane], item.q[pol, lane]) for lane in item.symbol_order()]
                                for item in outs]) for pol in range(2)]
    count = len(received[0])
    tail = np.arange(count - 6000, count)
    for pol in range(2):
        fits = []
        for delay in range(-4, 24):
            sent = output.tx_exact[:, tail - delay]
            coefficients = np.linalg.lstsq(sent.T, received[pol][tail], rcond=None)[0]
            error = received[pol][tail] - sent.T @ coefficients
            snr = 10 * np.log10(np.mean(np.abs(sent.T @ coefficients) ** 2) / np.mean(np.abs(error) ** 2))
            fits.append((snr, np.min(np.abs(coefficients)) / np.max(np.abs(coefficients))))
        snr, ratio = max(fits)
        assert snr > 8.0, f"output {pol}: {snr:.1f} dB after CMA"
        crosstalk_db = 20 * np.log10(ratio)
        assert crosstalk_db < -15.0, f"output {pol}: crosstalk {crosstalk_db:.1f} dB"


def test_shift_result_replaces_an_update_of_the_second_row():
    model = eq_adapt.EqAdapt(16)
    model.set_eq_ctrl(0, DD)
    model.set_eq_block(0, LENGTH_ONE)
    model.set_eq_step(0, 0)
    reg_i = np.ones((2, 15), dtype=int)
    reg_q = np.zeros((2, 15), dtype=int)
    model.dd_term(20, False, eq_adapt.pack_error(np.array([100, 100]), np.array([0, 0])),
                  eq_adapt.pack_regressor(reg_i, reg_q))
    # the shift requested in 24 reads the bus of 25 and shows in 26 with the update
    model.row_shift(24, 1)
    before = model.bus(25)
    after = model.bus(26)
    assert np.array_equal(after[0][0], before[0][0] - 100 * eq_adapt.window_mask(15))
    assert np.array_equal(after[0][1], eq_adapt.shift_row(before[0][1], 1))


def test_block_lowered_below_its_count_ends_at_the_next_term():
    model = eq_adapt.EqAdapt(16)
    model.set_eq_ctrl(0, DD)
    term = (False, eq_adapt.pack_error(np.array([5, 5]), np.array([0, 0])),
            eq_adapt.pack_regressor(np.ones((2, 15), dtype=int), np.zeros((2, 15), dtype=int)))
    for number in range(10):
        model.dd_term(20 + number, *term)
    # ten terms of a 16-term block are in when B drops to 4
    model.set_eq_block(35, 3)
    model.dd_term(40, *term)
    model.advance(60)
    loads = [cycle for cycle in range(20, 60) if model.taps_load(cycle)]
    assert loads == [46]


def test_clear_keeps_a_detection_made_in_its_cycle():
    model = eq_adapt.EqAdapt(16)
    model.set_eq_ctrl(0, CMA)
    model.set_eq_sing(0, 2)
    model.same_training(30)
    # the mode changes in 31, which is a clear in the cycle of the detection
    model.set_eq_ctrl(30, RDE)
    model.advance(60)
    assert model.sing_pulses == [40]
    assert (model.status(32) >> 8) & 0x1F == 0x10 and (model.status(31) >> 12) & 1 == 0


# =============================================================================
# Convergence measure, settled rule
# =============================================================================
def conv_word(log_terms=4, threshold=84, hold=4, settle=4, ceiling=94):
    return log_terms | (threshold << 8) | (hold << 16) | (settle << 20) | (ceiling << 24)


def measure_blocks(model, first_cycle, means, terms=16):
    """Blocks of constant cost terms, one term a cycle; returns the cycle of each block's last term."""
    cycle = first_cycle
    last = []
    for mean in means:
        for _ in range(terms):
            cycle += 1
            model._measure(cycle, mean)
        last.append(cycle)
    return last


def test_reset_word_of_the_measure():
    fields = (eq_adapt.EQ_CONV_RESET >> 20) & 0x7, (eq_adapt.EQ_CONV_RESET >> 24) & 0xFF
    assert fields == (4, 94)
    assert eq_adapt.EQ_CONV_RESET == conv_word(log_terms=7)


def test_smoothed_mean_low_mark_and_stall_series():
    model = eq_adapt.EqAdapt(4, keep_history=False)
    model.set_eq_conv(0, conv_word(threshold=10, settle=2))
    last = measure_blocks(model, 100, [100] + [80] * 11)
    # V, F and S worked by hand from V' = V + floor((16m - V) / 4)
    expected = [(1600, 1600, 0), (1520, 1520, 0), (1460, 1460, 0), (1415, 1415, 0), (1381, 1381, 0),
                (1355, 1355, 0), (1336, 1336, 0), (1322, 1336, 1), (1311, 1311, 0), (1303, 1311, 1),
                (1297, 1311, 2), (1292, 1292, 0)]
    assert [entry[1:] for entry in model.settle_log] == expected
    # the block's last term is in the sum from c = term + 1, and V, F, S hold from c + 2
    assert [entry[0] for entry in model.settle_log] == [cycle + 3 for cycle in last]
    for cycle, (smooth, _, stall) in zip(last, expected):
        status = model.conv_status(cycle + 3)
        assert (status >> 21) & 0x7 == stall
        assert status >> 24 == smooth // 16
        assert (status >> 16) & 0xF == 0
    # S reaches SETTLE = 2 with block 11 only, and block 12 makes a new low
    converged = [model.eq_converged(cycle + 3) for cycle in last]
    assert converged == [False] * 10 + [True, False]
    assert not model.eq_converged(last[10] + 2)


def test_settled_part_rises_a_cycle_after_the_run_rule():
    runs = eq_adapt.EqAdapt(4, keep_history=False)
    runs.set_eq_conv(0, conv_word(threshold=10, hold=5, settle=4, ceiling=0))
    last = measure_blocks(runs, 100, [9] * 5)[-1]
    assert not runs.eq_converged(last + 1) and runs.eq_converged(last + 2)

    settles = eq_adapt.EqAdapt(4, keep_history=False)
    settles.set_eq_conv(0, conv_word(threshold=10, hold=15, settle=4, ceiling=9))
    last = measure_blocks(settles, 100, [9] * 5)[-1]
    assert not settles.eq_converged(last + 2) and settles.eq_converged(last + 3)
    assert settles.conv_status(last + 3) == 9 | (5 << 16) | (1 << 20) | (4 << 21) | (9 << 24)


def test_ceiling_and_settle_are_read_in_each_cycle():
    model = eq_adapt.EqAdapt(4, keep_history=False)
    model.set_eq_conv(0, conv_word(settle=4, ceiling=94))
    # a constant mean of 95 never makes a new low, and V = 1520 lies above 16 * 94
    last = measure_blocks(model, 100, [95] * 9)
    assert [entry[3] for entry in model.settle_log] == [0, 1, 2, 3, 4, 5, 6, 7, 7]
    assert not any(model.eq_converged(cycle + 3) for cycle in last)
    end = last[-1] + 3
    model.set_eq_conv(end + 5, conv_word(settle=4, ceiling=95))
    model.set_eq_conv(end + 8, conv_word(settle=0, ceiling=95))
    model.set_eq_conv(end + 10, conv_word(settle=0, ceiling=94))
    assert [model.eq_converged(cycle) for cycle in range(end + 4, end + 11)] == \
        [False, True, True, True, True, True, False]
    assert model.conv_status(end) >> 24 == 95


def test_settle_zero_acts_as_one():
    model = eq_adapt.EqAdapt(4, keep_history=False)
    model.set_eq_conv(0, conv_word(settle=0, ceiling=90))
    last = measure_blocks(model, 100, [90, 90])
    assert not model.eq_converged(last[0] + 3) and model.eq_converged(last[1] + 3)


def test_clear_returns_the_settled_rule_to_its_first_block():
    model = eq_adapt.EqAdapt(4, keep_history=False)
    model.set_eq_conv(0, conv_word(threshold=10, settle=4, ceiling=94))
    last = measure_blocks(model, 100, [90] * 5)
    assert model.eq_converged(last[-1] + 3)
    # one more block ends in the cycle before a clear, so its mean shows with
    # the clear and its smoothed result is dropped
    end = measure_blocks(model, last[-1], [90])[-1]
    clear = end + 1
    model._measure_clear(clear)
    assert model.eq_converged(clear)
    assert not model.eq_converged(clear + 1)
    assert model.conv_status(clear + 1) == 90
    assert model.conv_status(clear + 2) == 90 and model.settle_level.at(clear + 2) == (0, 0, 0)
    # the first block after the clear sets V = 16 m again
    after = measure_blocks(model, clear + 4, [50, 50])
    assert model.settle_log[-2][1:] == (800, 800, 0) and model.settle_log[-1][1:] == (800, 800, 1)
    assert model.settle_level.at(after[0] + 3) == (800, 800, 0)


def test_clear_drops_a_smoothed_result_due_in_the_next_cycle():
    model = eq_adapt.EqAdapt(4, keep_history=False)
    model.set_eq_conv(0, conv_word(threshold=10, settle=1, ceiling=94))
    last = measure_blocks(model, 100, [90, 90])
    assert model.eq_converged(last[-1] + 3)
    # a block whose V would hold from the cycle after the clear
    end = measure_blocks(model, last[-1], [40])[-1]
    model._measure_clear(end + 2)
    assert model.settle_level.at(end + 3) == (0, 0, 0)
    assert model.eq_converged(end + 2) and not model.eq_converged(end + 3)
    assert model.conv_status(end + 3) == 40
