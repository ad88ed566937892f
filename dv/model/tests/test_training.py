# =============================================================================
# test_training.py : frame sync response to the X and Y training sequences
# =============================================================================
import numpy as np
import pytest

from pkdmodel import beat, channel, frame
from pkdmodel.sync import FrameSync
from test_sync_freq_models import symbol_beats

STEPS = 63
PEAK_POWER = 126 * 63
QUADRANT = {0b11: 0, 0b10: 1, 0b00: 2, 0b01: 3}
SETTINGS = beat.Settings(p=32, m=32).with_recip()


# =============================================================================
# Correlator arithmetic on the training alone
# =============================================================================
def quantized_products(pol, conjugated):
    """q(k) of training products 1 to 63, with the 7-bit reduction and 45° slicer."""
    points = np.array([frame.known_point(code) for code in frame.training_codes(pol)])
    a_re = points[:, 0] >> 5
    a_im = (-points[:, 1] if conjugated else points[:, 1]) >> 5
    d_re = a_re[1:] * a_re[:-1] + a_im[1:] * a_im[:-1]
    d_im = a_im[1:] * a_re[:-1] - a_re[1:] * a_im[:-1]
    u_re = d_re - d_im
    u_im = d_re + d_im
    return np.where(u_re < 0, -1, 1) + 1j * np.where(u_im < 0, -1, 1)


def reference(pol, conjugate):
    codes = frame.training_codes(pol)
    steps = [(QUADRANT[codes[k]] - QUADRANT[codes[k - 1]]) % 4 for k in range(1, 64)]
    sign = 1 if conjugate else -1
    return np.array([1j ** (sign * step) for step in steps])


def response_powers(received, looked_for):
    """|S|² by lag, where lag l pairs received product k + l with reference step k."""
    powers = {}
    for lag in range(-(STEPS - 1), STEPS):
        total = 0j
        for k in range(STEPS):
            if 0 <= k + lag < STEPS:
                total += received[k + lag] * looked_for[k]
        powers[lag] = round(total.real) ** 2 + round(total.imag) ** 2
    return powers


@pytest.mark.parametrize("sent_pol", [0, 1])
@pytest.mark.parametrize("sent_conjugated", [False, True])
@pytest.mark.parametrize("hypothesis", [0, 1, 2, 3])
@pytest.mark.parametrize("output", [0, 1])
def test_response_below_half_peak(sent_pol, sent_conjugated, hypothesis, output):
    tested_pol = output ^ (hypothesis & 1)
    conjugate = bool(hypothesis & 2)
    powers = response_powers(quantized_products(sent_pol, sent_conjugated), reference(tested_pol, conjugate))
    true_peak = sent_pol == tested_pol and sent_conjugated == conjugate
    for lag, power in powers.items():
        if true_peak and lag == 0:
            assert power == PEAK_POWER
        else:
            # half the peak in amplitude is a quarter in power
            assert 4 * power <= PEAK_POWER, f"lag {lag}: {np.sqrt(power / PEAK_POWER):.3f} of the peak"


# =============================================================================
# Hunt on both outputs carrying one polarization
# =============================================================================
def stream(seed, symbols=3000, offset=500):
    result = channel.symbol_channel(beat.FMT_QAM64, SETTINGS.p, SETTINGS.m, symbols, 30.0, 0.0,
                                    seed=seed, frame_offset=offset)
    rx = result["rx"]
    return np.clip(np.round(rx.real), -2048, 2047) + 1j * np.clip(np.round(rx.imag), -2048, 2047)


def hunt_events(rx):
    model = FrameSync(16, banks=[SETTINGS, SETTINGS])
    for sym_beat, _ in symbol_beats(rx, np.random.default_rng(1)):
        model.step(sym_beat)
    return [event for event in model.events if event.kind in ("offset", "match_held_off", "confirm")]


def test_two_polarizations_match():
    # the same stream with both polarizations gives a match at every training
    events = hunt_events(stream(seed=11))
    assert [event.kind for event in events] == ["match_held_off"] * 3


@pytest.mark.parametrize("pol", [0, 1])
@pytest.mark.parametrize("delay", range(-16, 17))
def test_one_polarization_never_matches(pol, delay):
    rx = stream(seed=11)
    rx[1 - pol] = np.roll(rx[pol], delay)
    assert hunt_events(rx) == []
