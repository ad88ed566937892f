# =============================================================================
# test_channel.py : channel generator statistics
# =============================================================================
import numpy as np
import pytest

from pkdmodel import beat, channel, frame

SYMBOL_STEP = 15
SAMPLE_STEP = 32


def symbol_instants(output, scale):
    # ADC sample 32j falls exactly on symbol 15j when timing and clock are ideal
    samples = output.samples[:, ::SAMPLE_STEP] / scale
    count = samples.shape[1]
    return samples, output.tx_exact[:, : count * SYMBOL_STEP : SYMBOL_STEP][:, :count]


def test_clean_channel_hits_symbols():
    config = channel.ChannelConfig(symbols=6000, seed=4)
    output = channel.generate(config)
    scale = config.adc_rms / (512 / np.sqrt(2))
    received, sent = symbol_instants(output, scale)
    inner = slice(4, received.shape[1] - 4)
    error = received[:, inner] - sent[:, inner]
    evm_db = 10 * np.log10(np.mean(np.abs(error) ** 2) / 512**2)
    assert evm_db < -35


@pytest.mark.parametrize("snr_db", [10.0, 16.0])
def test_snr_at_symbol_instants(snr_db):
    config = channel.ChannelConfig(symbols=30000, seed=5, snr_db=snr_db)
    output = channel.generate(config)
    scale = config.adc_rms / (512 / np.sqrt(2))
    received, sent = symbol_instants(output, scale)
    inner = slice(4, received.shape[1] - 4)
    error = received[:, inner] - sent[:, inner]
    measured = 10 * np.log10(512**2 / np.mean(np.abs(error) ** 2))
    assert measured == pytest.approx(snr_db, abs=0.3)



def test_snr_step_in_mid_stream():
    config = channel.ChannelConfig(symbols=30000, seed=8, snr_db=12.0, snr_steps=((15000, 18.0),))
    output = channel.generate(config)
    scale = config.adc_rms / (512 / np.sqrt(2))
    received, sent = symbol_instants(output, scale)
    error = np.abs(received - sent) ** 2
    symbol = np.arange(received.shape[1]) * SYMBOL_STEP
    for low, high, snr_db in ((100, 14900, 12.0), (15100, 29000, 18.0)):
        chosen = (symbol >= low) & (symbol < high)
        measured = 10 * np.log10(512**2 / np.mean(error[:, chosen]))
        assert measured == pytest.approx(snr_db, abs=0.3)
    assert output.n0[14999] == pytest.approx(512**2 / 10**1.2)
    assert output.n0[15000] == pytest.approx(512**2 / 10**1.8)

def test_symbol_rms_and_frame():
    config = channel.ChannelConfig(symbols=8192, seed=6, fmt=beat.FMT_QAM16, p=64, m=16, frame_offset=100)
    output = channel.generate(config)
    assert np.sqrt(np.mean(np.abs(output.tx_exact) ** 2)) == pytest.approx(512, rel=0.03)
    layout = frame.FrameLayout(64, 16)
    assert np.array_equal(output.kinds, layout.kinds()[(np.arange(8192) + 100) % 1024])
    train_start = 1024 - 100
    for pol in range(2):
        codes = frame.training_codes(pol)
        for index in range(64):
            expected = frame.known_point(codes[index])
            got = (output.tx_fixed_i[pol, train_start + index], output.tx_fixed_q[pol, train_start + index])
            assert got == expected


def test_data_bits_round_trip():
    config = channel.ChannelConfig(symbols=2000, seed=7, fmt=beat.FMT_QAM256, p=16, m=64)
    output = channel.generate(config)
    for pol in range(2):
        data = output.kinds == frame.KIND_DATA
        points = output.tx_exact[pol, data]
        spacing = frame.level_spacing(beat.FMT_QAM256)
        levels = np.arange(-15, 16, 2) * spacing
        index_i = np.argmin(np.abs(points.real[:, None] - levels[None, :]), axis=1)
        index_q = np.argmin(np.abs(points.imag[:, None] - levels[None, :]), axis=1)
        gray_i = index_i ^ (index_i >> 1)
        gray_q = index_q ^ (index_q >> 1)
        bits = output.labels[pol][data]
        weights = np.array([8, 4, 2, 1])
        assert np.array_equal(bits[:, :4] @ weights, gray_i)
        assert np.array_equal(bits[:, 4:] @ weights, gray_q)
        assert len(output.data_bits(pol)) == 8 * np.count_nonzero(data)


def test_wiener_increments():
    config = channel.ChannelConfig(symbols=40000, seed=8, linewidth_ts=1e-4)
    output = channel.generate(config)
    steps = np.diff(output.phase_noise)
    assert np.var(steps) == pytest.approx(2 * np.pi * 1e-4, rel=0.05)


def test_frequency_offset_ramp():
    config = channel.ChannelConfig(symbols=4000, seed=9, freq_offset_hz=250e6)
    output = channel.generate(config)
    slope = np.mean(np.diff(output.phase_noise))
    assert slope == pytest.approx(2 * np.pi * 250e6 / 5e9)


def test_jones_is_unitary():
    rng = np.random.default_rng(10)
    for _ in range(20):
        jones = channel.random_jones(rng)
        assert np.allclose(jones @ jones.conj().T, np.eye(2))


def raised_cosine(time, roll_off):
    time = np.asarray(time, dtype=float)
    out = np.sinc(time) * np.cos(np.pi * roll_off * time)
    denominator = 1 - (2 * roll_off * time) ** 2
    singular = np.abs(denominator) < 1e-9
    out = np.where(singular, np.pi / 4 * np.sinc(1 / (2 * roll_off)), out / np.where(singular, 1, denominator))
    return out


@pytest.mark.parametrize("ppm, offset", [(100.0, 0.0), (-100.0, 0.3), (0.0, 0.5)])
def test_clock_offset_against_raised_cosine(ppm, offset):
    # the clean chain is a raised cosine per symbol, sampled at n * 15/32 * (1 + ppm) + offset symbols
    config = channel.ChannelConfig(symbols=12000, seed=11, ppm=ppm, timing_offset=offset)
    output = channel.generate(config)
    scale = config.adc_rms / (512 / np.sqrt(2))
    count = output.samples.shape[1]
    chosen = np.arange(count - 400, count - 200)
    instants = chosen * (15.0 / 32.0) * (1 + ppm * 1e-6) + offset
    expected = np.zeros((2, len(chosen)), dtype=complex)
    for index, instant in enumerate(instants):
        nearest = np.arange(int(instant) - 40, int(instant) + 41)
        weights = raised_cosine(instant - nearest, channel.ROLL_OFF)
        expected[:, index] = output.tx_exact[:, nearest] @ weights
    error = output.samples[:, chosen] / scale - expected
    evm_db = 10 * np.log10(np.mean(np.abs(error) ** 2) / 512**2)
    assert evm_db < -30


def test_iq_imbalance_and_dc():
    config = channel.ChannelConfig(symbols=20000, seed=12, snr_db=20.0, iq_gain=(0.2, 0.0),
                                   iq_phase=(0.0, 0.1), dc=(3 + 2j, -4j))
    output = channel.generate(config)
    config.dc = (0j, 0j)
    reference = channel.generate(config)
    x_samples = output.adc_i[0] + 1j * output.adc_q[0]
    y_samples = output.adc_i[1] + 1j * output.adc_q[1]
    x_shift = np.mean(x_samples) - np.mean(reference.adc_i[0] + 1j * reference.adc_q[0])
    y_shift = np.mean(y_samples) - np.mean(reference.adc_i[1] + 1j * reference.adc_q[1])
    assert x_shift == pytest.approx(3 + 2j, abs=0.05)
    assert y_shift == pytest.approx(-4j, abs=0.05)
    ratio = np.std(output.adc_i[0]) / np.std(output.adc_q[0])
    assert ratio == pytest.approx(1.1 / 0.9, rel=0.03)
    centred = y_samples - np.mean(y_samples)
    correlation = np.mean(centred.real * centred.imag) / (np.std(centred.real) * np.std(centred.imag))
    assert correlation == pytest.approx(np.sin(0.1), abs=0.02)


def test_beats_pack_samples_in_order():
    config = channel.ChannelConfig(symbols=1500, seed=13)
    output = channel.generate(config)
    word = output.beats[1].pack()
    back = beat.InputBeat.unpack(word)
    assert np.array_equal(back.i[0], output.adc_i[0, 32:64])
    assert np.array_equal(back.q[1], output.adc_q[1, 32:64])
    assert np.all(np.abs(output.adc_i) <= 128)


def test_symbol_channel_snr_and_phase():
    result = channel.symbol_channel(beat.FMT_QAM64, 32, 64, 50000, 14.0, 1e-4, seed=14)
    error = result["rx"] - result["tx"] * np.exp(1j * result["phase"])
    measured = 10 * np.log10(512**2 / np.mean(np.abs(error) ** 2))
    assert measured == pytest.approx(14.0, abs=0.1)
    assert np.var(np.diff(result["phase"][0])) == pytest.approx(2 * np.pi * 1e-4, rel=0.05)
