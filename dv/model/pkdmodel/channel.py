# =============================================================================
# channel.py : NumPy transmitter, fibre channel and front end
# =============================================================================
from dataclasses import dataclass, field

import numpy as np

from . import frame
from .beat import BITS_PER_DIM, SYM_RMS, InputBeat

# =============================================================================
# Rates
# =============================================================================
# The transmitter shapes with a root-raised cosine of roll-off 0.1 and the
# front end applies the matched filter, so the end-to-end pulse is a raised
# cosine with no intersymbol interference at the symbol centres.
BAUD = 5.0e9
TX_OVERSAMPLE = 2
ADC_SAMPLES_PER_SYMBOL = 32.0 / 15.0
ROLL_OFF = 0.1
PULSE_SPAN = 32
INTERP_HALF_WIDTH = 16


# =============================================================================
# Settings
# =============================================================================
@dataclass
class ChannelConfig:
    fmt: int = 2
    p: int = 32
    m: int = 64
    symbols: int = 20000
    frame_offset: int = 0
    seed: int = 1
    snr_db: float = None
    linewidth_ts: float = 0.0
    freq_offset_hz: float = 0.0
    jones: np.ndarray = None
    random_jones: bool = False
    timing_offset: float = 0.0
    ppm: float = 0.0
    iq_gain: tuple = (0.0, 0.0)
    iq_phase: tuple = (0.0, 0.0)
    dc: tuple = (0j, 0j)
    adc_rms: float = 32.0
    gain_steps: tuple = ()
    xy_delay: int = 0
    conjugate: bool = False
    scrambled_trainings: tuple = ()
    lanes: int = 16


@dataclass
class ChannelOutput:
    config: ChannelConfig
    positions: np.ndarray
    kinds: np.ndarray
    labels: list
    tx_exact: np.ndarray
    tx_fixed_i: np.ndarray
    tx_fixed_q: np.ndarray
    phase_noise: np.ndarray
    samples: np.ndarray
    adc_i: np.ndarray
    adc_q: np.ndarray
    beats: list = field(default_factory=list)

    def data_bits(self, pol):
        """Transmitted data bits of one polarization in stream order."""
        chosen = self.kinds == frame.KIND_DATA
        return self.labels[pol][chosen].ravel()

    def packed_beats(self):
        return [one_beat.pack() for one_beat in self.beats]


# =============================================================================
# Transmitter
# =============================================================================
def frame_symbols(config, rng):
    """Symbol stream of both polarizations with labels, kinds and known points."""
    layout = frame.FrameLayout(config.p, config.m)
    per_dim = BITS_PER_DIM[config.fmt]
    positions = (np.arange(config.symbols) + config.frame_offset) % layout.length
    kinds = layout.kinds()[positions]
    labels = []
    exact = np.zeros((2, config.symbols), dtype=complex)
    fixed_i = np.zeros((2, config.symbols), dtype=np.int64)
    fixed_q = np.zeros((2, config.symbols), dtype=np.int64)
    for pol in range(2):
        bits = rng.integers(0, 2, (config.symbols, 2 * per_dim))
        codes = layout.known_codes(pol)[positions]
        known = kinds != frame.KIND_DATA
        bits[known] = 0
        labels.append(bits)
        exact[pol] = frame.map_exact(bits, config.fmt)
        fixed_i[pol], fixed_q[pol] = frame.map_fixed(bits, config.fmt)
        for index in np.flatnonzero(known):
            exact[pol, index] = frame.known_point_exact(int(codes[index]))
            fixed_i[pol, index], fixed_q[pol, index] = frame.known_point(int(codes[index]))

    # trainings replaced by random QPSK so that frame sync misses them
    starts = np.flatnonzero(positions == 0)
    for ordinal in config.scrambled_trainings:
        if ordinal >= len(starts):
            continue
        span = slice(starts[ordinal], min(starts[ordinal] + frame.TRAIN_LEN, config.symbols))
        for pol in range(2):
            codes = rng.integers(0, 4, span.stop - span.start)
            exact[pol, span] = [frame.known_point_exact(int(code)) for code in codes]
            points = [frame.known_point(int(code)) for code in codes]
            fixed_i[pol, span] = [point[0] for point in points]
            fixed_q[pol, span] = [point[1] for point in points]
    return positions, kinds, labels, exact, fixed_i, fixed_q


def root_raised_cosine(roll_off, oversample, span):
    """RRC taps at oversample samples per symbol, unit energy."""
    time = np.arange(-span * oversample, span * oversample + 1) / oversample
    taps = np.zeros_like(time)
    for index, t in enumerate(time):
        if abs(t) < 1e-12:
            taps[index] = 1.0 - roll_off + 4.0 * roll_off / np.pi
        elif roll_off > 0 and abs(abs(t) - 1.0 / (4.0 * roll_off)) < 1e-9:
            taps[index] = roll_off / np.sqrt(2.0) * (
                (1 + 2 / np.pi) * np.sin(np.pi / (4 * roll_off))
                + (1 - 2 / np.pi) * np.cos(np.pi / (4 * roll_off))
            )
        else:
            numerator = np.sin(np.pi * t * (1 - roll_off)) + 4 * roll_off * t * np.cos(
                np.pi * t * (1 + roll_off)
            )
            denominator = np.pi * t * (1 - (4 * roll_off * t) ** 2)
            taps[index] = numerator / denominator
    return taps / np.sqrt(np.sum(taps**2))


def random_jones(rng):
    """Random unitary 2x2 matrix, uniform on U(2)."""
    raw = (rng.standard_normal((2, 2)) + 1j * rng.standard_normal((2, 2))) / np.sqrt(2.0)
    unitary, upper = np.linalg.qr(raw)
    diagonal = np.diag(upper)
    return unitary * (diagonal / np.abs(diagonal))


def wiener_phase(rng, count, variance_per_step):
    steps = rng.standard_normal(count) * np.sqrt(variance_per_step)
    return np.cumsum(steps)


# =============================================================================
# Resampling
# =============================================================================
def resample(signal, positions, half_width=INTERP_HALF_WIDTH):
    """Band-limited interpolation at fractional indices, Kaiser-windowed sinc."""
    base = np.floor(positions).astype(np.int64)
    fraction = positions - base
    offsets = np.arange(-half_width + 1, half_width + 1)
    index = base[:, None] + offsets[None, :]
    distance = offsets[None, :] - fraction[:, None]
    window = np.kaiser(2 * half_width + 1, 8.0)
    window_at = np.interp(distance, np.arange(-half_width, half_width + 1), window)
    kernel = np.sinc(distance) * window_at
    padded = np.concatenate([np.zeros(half_width + 1, dtype=complex), signal,
                             np.zeros(half_width + 1, dtype=complex)])
    return np.sum(padded[index + half_width + 1] * kernel, axis=1)


# =============================================================================
# Channel
# =============================================================================
def generate(config):
    """Frames, channel and front end down to 8-bit input beats."""
    rng = np.random.default_rng(config.seed)
    positions, kinds, labels, exact, fixed_i, fixed_q = frame_symbols(config, rng)
    count = config.symbols

    # transmit pulse
    pulse = root_raised_cosine(ROLL_OFF, TX_OVERSAMPLE, PULSE_SPAN)
    upsampled = np.zeros((2, count * TX_OVERSAMPLE), dtype=complex)
    upsampled[:, ::TX_OVERSAMPLE] = exact
    waveform = np.array([np.convolve(row, pulse, mode="same") for row in upsampled])
    if config.xy_delay:
        waveform[1] = np.roll(waveform[1], config.xy_delay * TX_OVERSAMPLE)
        waveform[1, : max(config.xy_delay * TX_OVERSAMPLE, 0)] = 0

    # polarization rotation
    jones = config.jones
    if jones is None:
        jones = random_jones(rng) if config.random_jones else np.eye(2)
    waveform = np.asarray(jones) @ waveform

    # phase noise and frequency offset
    sample_count = waveform.shape[1]
    variance = 2.0 * np.pi * config.linewidth_ts / TX_OVERSAMPLE
    phase = wiener_phase(rng, sample_count, variance) if config.linewidth_ts > 0 else np.zeros(sample_count)
    ramp = 2.0 * np.pi * config.freq_offset_hz / BAUD / TX_OVERSAMPLE * np.arange(sample_count)
    waveform = waveform * np.exp(1j * (phase + ramp))[None, :]

    # noise at Es/N0 after the matched filter
    if config.snr_db is not None:
        sigma2 = SYM_RMS**2 / 10.0 ** (config.snr_db / 10.0)
        noise = rng.standard_normal(waveform.shape) + 1j * rng.standard_normal(waveform.shape)
        waveform = waveform + noise * np.sqrt(sigma2 / 2.0)

    # front end matched filter
    waveform = np.array([np.convolve(row, pulse, mode="same") for row in waveform])

    # receiver clock against the transmitter's symbol rate
    adc_count = int((count - 2 * PULSE_SPAN) * ADC_SAMPLES_PER_SYMBOL)
    adc_count -= adc_count % (4 * config.lanes)
    step = TX_OVERSAMPLE / ADC_SAMPLES_PER_SYMBOL * (1.0 + config.ppm * 1e-6)
    instants = config.timing_offset * TX_OVERSAMPLE + step * np.arange(adc_count)
    adc_count = int(np.count_nonzero(instants < sample_count - INTERP_HALF_WIDTH - 1))
    adc_count -= adc_count % (2 * config.lanes)
    instants = instants[:adc_count]
    samples = np.array([resample(row, instants) for row in waveform])

    # spectral inversion
    if config.conjugate:
        samples = samples.conj()

    # I/Q imbalance and DC
    for pol in range(2):
        gain_error = config.iq_gain[pol]
        skew = config.iq_phase[pol]
        real = samples[pol].real * (1.0 + gain_error / 2.0)
        imag = (samples[pol].imag * np.cos(skew) + samples[pol].real * np.sin(skew)) * (1.0 - gain_error / 2.0)
        samples[pol] = real + 1j * imag

    scale = config.adc_rms / (SYM_RMS / np.sqrt(2.0))
    gain = np.full(adc_count, scale)
    for start_sample, factor in config.gain_steps:
        gain[start_sample:] = gain[start_sample:] * factor
    samples = samples * gain[None, :]
    for pol in range(2):
        samples[pol] = samples[pol] + config.dc[pol]

    adc_i, adc_q = quantize(samples)
    beats = to_beats(adc_i, adc_q, config.lanes)
    return ChannelOutput(
        config=config,
        positions=positions,
        kinds=kinds,
        labels=labels,
        tx_exact=exact,
        tx_fixed_i=fixed_i,
        tx_fixed_q=fixed_q,
        phase_noise=phase[::TX_OVERSAMPLE] + ramp[::TX_OVERSAMPLE],
        samples=samples,
        adc_i=adc_i,
        adc_q=adc_q,
        beats=beats,
    )


def quantize(samples):
    adc_i = np.clip(np.round(samples.real), -128, 127).astype(np.int64)
    adc_q = np.clip(np.round(samples.imag), -128, 127).astype(np.int64)
    return adc_i, adc_q


def to_beats(adc_i, adc_q, lanes):
    per_beat = 2 * lanes
    beats = []
    for start in range(0, adc_i.shape[1] - per_beat + 1, per_beat):
        beats.append(InputBeat(adc_i[:, start:start + per_beat].copy(), adc_q[:, start:start + per_beat].copy()))
    return beats


def compensating_step(ppm):
    """Timing NCO step that matches a symbol-rate offset in ppm."""
    return int(round(2**22 * 16.0 / 15.0 / (1.0 + ppm * 1e-6)))


def raw_beats(rng, count, lanes=16, rms=32.0, dc=(0j, 0j)):
    """Gaussian samples straight into beats, for tests that need no frame."""
    shape = (2, count * 2 * lanes)
    samples = (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) * rms
    samples = samples + np.asarray(dc)[:, None]
    adc_i, adc_q = quantize(samples)
    return to_beats(adc_i, adc_q, lanes)


# =============================================================================
# Symbol-rate channel
# =============================================================================
def symbol_channel(fmt, p, m, symbols, snr_db, linewidth_ts, seed, frame_offset=0):
    """Ideal timing and equalization, phase noise and AWGN at the symbol scale."""
    config = ChannelConfig(fmt=fmt, p=p, m=m, symbols=symbols, frame_offset=frame_offset,
                           seed=seed, snr_db=snr_db, linewidth_ts=linewidth_ts)
    rng = np.random.default_rng(seed)
    positions, kinds, labels, exact, fixed_i, fixed_q = frame_symbols(config, rng)
    phase = np.zeros((2, symbols))
    if linewidth_ts > 0:
        common = wiener_phase(rng, symbols, 2.0 * np.pi * linewidth_ts)
        phase[:] = common[None, :]
    received = exact * np.exp(1j * phase)
    sigma2 = SYM_RMS**2 / 10.0 ** (snr_db / 10.0)
    noise = rng.standard_normal(received.shape) + 1j * rng.standard_normal(received.shape)
    received = received + noise * np.sqrt(sigma2 / 2.0)
    return {
        "positions": positions,
        "kinds": kinds,
        "labels": labels,
        "tx": exact,
        "phase": phase,
        "rx": received,
        "n0": sigma2,
    }
