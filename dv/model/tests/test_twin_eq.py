# =============================================================================
# test_twin_eq.py : double-precision DD equalizer of the twin
# =============================================================================
import numpy as np
import pytest

from pkdmodel import chain, channel, eq_adapt, twin_eq
from pkdmodel.mimo import CENTRE_TAP, MimoEq


def front(seed, symbols=3000, lanes=4, **changes):
    config = channel.ChannelConfig(symbols=symbols, seed=seed, snr_db=20.0, timing_offset=15.0 / 16.0,
                                   lanes=lanes, **changes)
    output = channel.generate(config)
    return output, chain.front_half_beats(output.beats, lanes)


@pytest.mark.parametrize("lanes", [4, 16])
def test_filter_matches_the_equalizer_model(lanes):
    _, half_beats = front(31, lanes=lanes)
    rng = np.random.default_rng(lanes)
    tap_i = rng.integers(-3000, 3000, (2, 2, 15))
    tap_q = rng.integers(-3000, 3000, (2, 2, 15))
    mimo = MimoEq(lanes)
    mimo.load(tap_i, tap_q)
    fixed = []
    for half_beat in half_beats:
        out = mimo.step(half_beat)
        order = half_beat.symbol_order()
        fixed.append(out.i[:, order] + 1j * out.q[:, order])
    fixed = np.concatenate(fixed, axis=1)
    stream = twin_eq.t2_stream(half_beats)
    exact = twin_eq.equalize(tap_i + 1j * tap_q, twin_eq.regressors(stream, 0, fixed.shape[1]))
    # rounding only, away from saturation
    inside = (np.abs(exact.real) < 2000) & (np.abs(exact.imag) < 2000)
    assert inside.mean() > 0.99
    assert np.abs(exact.real - fixed.real)[inside].max() <= 0.5
    assert np.abs(exact.imag - fixed.imag)[inside].max() <= 0.5


def test_offset_and_inverse_taps_give_the_channel_symbols():
    jones = channel.random_jones(np.random.default_rng(5))
    output, half_beats = front(32, symbols=8000, jones=jones)
    tap_i, tap_q = eq_adapt.inverse_rows(jones)
    stream = twin_eq.t2_stream(half_beats)
    outputs = twin_eq.equalize(tap_i + 1j * tap_q, twin_eq.regressors(stream, 0, 7000))
    offset = twin_eq.symbol_offset(outputs[:, :3000], output.tx_exact)
    assert offset == -(CENTRE_TAP - 1) // 2

    # without phase noise the outputs are the transmitted symbols at 20 dB, once the AGC has settled
    error = outputs[:, 4000:7000] - output.tx_exact[:, 4000 + offset:7000 + offset]
    snr = 10 * np.log10(np.mean(np.abs(output.tx_exact) ** 2) / np.mean(np.abs(error) ** 2))
    assert snr > 18.5


def test_hard_decision_takes_the_nearest_level():
    levels = twin_eq.twin.dimension_levels(2)
    values = np.array([levels[0] - 50 + 1j * levels[3], levels[5] + 0.4 * (levels[6] - levels[5]) + 1j * levels[7] + 9j])
    decided = twin_eq.hard_decision(values, 2)
    assert decided[0] == levels[0] + 1j * levels[3]
    assert decided[1] == levels[5] + 1j * levels[7]


def test_dd_follows_a_turning_polarization():
    jones = channel.random_jones(np.random.default_rng(6))
    output, half_beats = front(33, symbols=16000, jones=jones, fmt=1, sop_rate=1e-4, sop_start=4000)
    tap_i, tap_q = eq_adapt.inverse_rows(jones)
    stream = twin_eq.t2_stream(half_beats)
    carrier = twin_eq.twin.CarrierSettings(fmt=1, p=32, k=2, pn_var=0.0, n0=512**2 / 100.0)
    residual = {}
    for label, dd in (("frozen", twin_eq.DdSettings(dd_shift=30, track_shift=0)), ("adapting", twin_eq.DdSettings())):
        model = twin_eq.AdaptiveTwin(stream, tap_i + 1j * tap_q, carrier, dd, output, -3)
        outputs = model.run(4000, 15000)
        x = output.tx_exact[:, 13000 - 3:15000 - 3]
        y = outputs[:, 13000:15000]
        # carrier recovery takes out a common phase, so each output gets its own complex gain
        gain = [np.vdot(x[pol], y[pol]) / np.vdot(x[pol], x[pol]) for pol in range(2)]
        residual[label] = max(np.mean(np.abs(y[pol] - gain[pol] * x[pol]) ** 2) / np.mean(np.abs(x[pol]) ** 2)
                              for pol in range(2))
        if label == "adapting":
            assert model.updates > 100
    # 1.1 rad of rotation by the end leaves frozen taps far off, while LMS keeps up
    assert residual["frozen"] > 0.1
    assert residual["adapting"] < 0.03
