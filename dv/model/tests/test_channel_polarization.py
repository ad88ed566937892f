# =============================================================================
# test_channel_polarization.py : rotation, DGD and drift of the channel
# =============================================================================
import numpy as np
import pytest

from pkdmodel import channel

SYMBOL_STEP = 15
SAMPLE_STEP = 32
X_STATE = np.array([1.0, 0.0])


def rotate_stokes(vector, axis, angle):
    axis = np.asarray(axis, dtype=float) / np.linalg.norm(axis)
    return (vector * np.cos(angle) + np.cross(axis, vector) * np.sin(angle)
            + axis * np.dot(axis, vector) * (1.0 - np.cos(angle)))


def symbol_error_db(received, sent):
    error = received - sent
    return 10 * np.log10(np.mean(np.abs(error) ** 2) / np.mean(np.abs(sent) ** 2))


def on_symbols(output, config):
    # ADC sample 32j falls on symbol 15j when timing and clock are ideal
    scale = config.adc_rms / (512 / np.sqrt(2))
    samples = output.samples[:, ::SAMPLE_STEP] / scale
    count = samples.shape[1]
    symbols = np.arange(count) * SYMBOL_STEP
    return samples, symbols


def test_random_rotation_is_uniform_on_the_sphere():
    rng = np.random.default_rng(20)
    points = np.array([channel.stokes_of(channel.random_jones(rng) @ X_STATE) for _ in range(6000)])
    # Archimedes: every Stokes component of a uniform point is uniform on [-1, 1]
    assert np.all(np.abs(points.mean(axis=0)) < 0.03)
    assert np.allclose(np.var(points, axis=0), 1.0 / 3.0, atol=0.02)
    counts, _ = np.histogram(points[:, 0], bins=10, range=(-1.0, 1.0))
    assert counts.min() > 0.8 * len(points) / 10


def test_uniform_stokes_draws():
    rng = np.random.default_rng(21)
    points = np.array([channel.uniform_stokes(rng) for _ in range(6000)])
    assert np.allclose(np.linalg.norm(points, axis=1), 1.0)
    assert np.allclose(np.var(points, axis=0), 1.0 / 3.0, atol=0.02)


@pytest.mark.parametrize("stokes", [(1, 0, 0), (-1, 0, 0), (0, 1, 0), (0, 0, 1), (0.3, -0.5, 0.81)])
def test_jones_to_stokes_sends_x_to_the_state(stokes):
    jones = channel.jones_to_stokes(stokes, phase=0.7)
    assert np.allclose(jones @ jones.conj().T, np.eye(2))
    target = np.asarray(stokes, dtype=float) / np.linalg.norm(stokes)
    assert np.allclose(channel.stokes_of(jones @ X_STATE), target)
    # Y goes to the antipode
    assert np.allclose(channel.stokes_of(jones @ np.array([0.0, 1.0])), -target)


def test_sphere_rotation_turns_stokes_about_the_axis():
    rng = np.random.default_rng(22)
    for _ in range(20):
        axis = channel.uniform_stokes(rng)
        angle = rng.uniform(-np.pi, np.pi)
        field = channel.random_jones(rng) @ X_STATE
        turned = channel.sphere_rotation(axis, angle) @ field
        expected = rotate_stokes(channel.stokes_of(field), axis, angle)
        assert np.allclose(channel.stokes_of(turned), expected)


@pytest.mark.parametrize("dgd", [0.25, 0.125])
def test_dgd_delays_the_principal_states(dgd):
    # with the principal states on X and Y, X leads by dgd/2 and Y lags by dgd/2
    base = dict(symbols=6000, seed=23, jones=np.eye(2))
    output = channel.generate(channel.ChannelConfig(dgd=dgd, dgd_states=np.eye(2), **base))
    lead = channel.generate(channel.ChannelConfig(timing_offset=dgd / 2.0, **base))
    lag = channel.generate(channel.ChannelConfig(timing_offset=-dgd / 2.0, **base))
    plain = channel.generate(channel.ChannelConfig(**base))
    inner = slice(200, min(output.samples.shape[1], lead.samples.shape[1], lag.samples.shape[1]) - 200)
    assert symbol_error_db(output.samples[0, inner], lead.samples[0, inner]) < -35
    assert symbol_error_db(output.samples[1, inner], lag.samples[1, inner]) < -35
    # and the delay is visible against the channel without DGD
    assert symbol_error_db(output.samples[0, inner], plain.samples[0, inner]) > -25


def test_dgd_on_rotated_states_mixes_the_outputs():
    states = channel.jones_to_stokes((0, 1, 0))
    base = dict(symbols=4000, seed=24, jones=np.eye(2))
    output = channel.generate(channel.ChannelConfig(dgd=0.25, dgd_states=states, **base))
    plain = channel.generate(channel.ChannelConfig(**base))
    inner = slice(200, min(output.samples.shape[1], plain.samples.shape[1]) - 200)
    # undo the states and check each state against its own delay
    lead = channel.generate(channel.ChannelConfig(timing_offset=0.125, **base))
    lag = channel.generate(channel.ChannelConfig(timing_offset=-0.125, **base))
    in_states = states.conj().T @ output.samples[:, inner]
    assert symbol_error_db(in_states[0], (states.conj().T @ lead.samples[:, inner])[0]) < -35
    assert symbol_error_db(in_states[1], (states.conj().T @ lag.samples[:, inner])[1]) < -35
    assert symbol_error_db(output.samples[0, inner], plain.samples[0, inner]) > -25


def test_sop_drift_turns_at_the_rate():
    rate = 2e-3
    axis = (0.2, 0.9, -0.4)
    start = 1000
    config = channel.ChannelConfig(symbols=8000, seed=25, jones=np.eye(2), sop_rate=rate, sop_axis=axis,
                                   sop_start=start)
    output = channel.generate(config)
    samples, symbols = on_symbols(output, config)
    inner = slice(4, samples.shape[1] - 4)
    expected = np.zeros_like(samples)
    for index, symbol in enumerate(symbols):
        turn = channel.sphere_rotation(axis, rate * max(symbol - start, 0))
        expected[:, index] = turn @ output.tx_exact[:, symbol]
    assert symbol_error_db(samples[:, inner], expected[:, inner]) < -33
    # without the turn the late symbols are far off
    late = symbols > start + 1000
    assert symbol_error_db(samples[:, late], output.tx_exact[:, symbols[late]]) > -15


def test_fibre_draws_leave_the_rest_unchanged():
    base = dict(symbols=3000, seed=26, snr_db=15.0, random_jones=True)
    plain = channel.generate(channel.ChannelConfig(**base))
    drifting = channel.generate(channel.ChannelConfig(sop_rate=1e-6, dgd=0.01, **base))
    assert np.array_equal(plain.labels[0], drifting.labels[0])
    assert np.array_equal(plain.tx_exact, drifting.tx_exact)
