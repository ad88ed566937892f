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
# cosine with no intersymbol interference at the symbol centres. The front
# end's subcarrier filter follows the received subcarrier, so the carrier
# offset is applied after it.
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
    snr_steps: tuple = ()
    linewidth_ts: float = 0.0
    freq_offset_hz: float = 0.0
    jones: np.ndarray = None
    random_jones: bool = False
    timing_offset: float = 0.0
    ppm: float = 0.0
    ppm_drift: float = 0.0
    iq_gain: tuple = (0.0, 0.0)
    iq_phase: tuple = (0.0, 0.0)
    dc: tuple = (0j, 0j)
    adc_rms: float = 32.0
    gain_steps: tuple = ()
    xy_delay: int = 0
    conjugate: bool = False
    scrambled_trainings: tuple = ()
    lanes: int = 16
    change: "FrameChange" = None
    dgd: float = 0.0
    dgd_states: np.ndarray = None
    sop_rate: float = 0.0
    sop_axis: tuple = None
    sop_start: int = 0


@dataclass
class FrameChange:
    """New frame settings from a chosen superframe start of the stream on.

    at_superframe counts the superframe starts of the stream from 0, as
    scrambled_trainings does. A field left at None keeps the old value.
    """

    at_superframe: int
    fmt: int = None
    p: int = None
    m: int = None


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
    formats: np.ndarray = None
    frames: list = field(default_factory=list)
    n0: np.ndarray = None

    def data_bits(self, pol):
        """Transmitted data bits of one polarization in stream order."""
        chosen = self.kinds == frame.KIND_DATA
        if self.formats is None or np.all(self.formats == self.config.fmt):
            width = 2 * BITS_PER_DIM[self.config.fmt]
            return self.labels[pol][chosen][:, :width].ravel()
        widths = 2 * np.asarray(BITS_PER_DIM)[self.formats[chosen]]
        rows = self.labels[pol][chosen]
        keep = np.arange(rows.shape[1])[None, :] < widths[:, None]
        return rows[keep]

    def superframe_starts(self):
        """Whole superframes of the stream as (first symbol, FrameSegment)."""
        found = []
        for start in np.flatnonzero(self.positions == 0):
            segment = segment_at(self.frames, int(start))
            if start + segment.p * segment.m <= len(self.positions):
                found.append((int(start), segment))
        return found

    def packed_beats(self):
        return [one_beat.pack() for one_beat in self.beats]


# =============================================================================
# Frame segments
# =============================================================================
@dataclass(frozen=True)
class FrameSegment:
    """Symbols from first on use this frame and format."""

    first: int
    fmt: int
    p: int
    m: int

    @property
    def length(self):
        return self.p * self.m


def segment_at(frames, symbol):
    chosen = frames[0]
    for segment in frames:
        if segment.first <= symbol:
            chosen = segment
    return chosen


def frame_segments(config):
    """The frame of every part of the stream, with the change at a superframe start."""
    first = FrameSegment(0, config.fmt, config.p, config.m)
    change = config.change
    if change is None:
        return [first]
    offset = config.frame_offset % first.length
    begin = (first.length - offset) % first.length + change.at_superframe * first.length
    if begin >= config.symbols:
        raise ValueError(f"superframe {change.at_superframe} starts past the {config.symbols} symbols")
    second = FrameSegment(
        begin,
        config.fmt if change.fmt is None else change.fmt,
        config.p if change.p is None else change.p,
        config.m if change.m is None else change.m,
    )
    return [first, second]


# =============================================================================
# Transmitter
# =============================================================================
def frame_symbols(config, rng):
    """Symbol stream of both polarizations with labels, kinds and known points."""
    frames = frame_segments(config)
    count = config.symbols
    width = 2 * max(BITS_PER_DIM[segment.fmt] for segment in frames)
    positions = np.zeros(count, dtype=np.int64)
    kinds = np.zeros(count, dtype=np.int8)
    formats = np.zeros(count, dtype=np.int64)
    codes = np.zeros((2, count), dtype=np.int64)
    for number, segment in enumerate(frames):
        last = frames[number + 1].first if number + 1 < len(frames) else count
        span = slice(segment.first, last)
        layout = frame.FrameLayout(segment.p, segment.m)
        # the first segment keeps the frame offset, a later one starts with its training
        shift = config.frame_offset if number == 0 else -segment.first
        positions[span] = (np.arange(segment.first, last) + shift) % layout.length
        kinds[span] = layout.kinds()[positions[span]]
        formats[span] = segment.fmt
        for pol in range(2):
            codes[pol, span] = layout.known_codes(pol)[positions[span]]

    labels = []
    exact = np.zeros((2, count), dtype=complex)
    fixed_i = np.zeros((2, count), dtype=np.int64)
    fixed_q = np.zeros((2, count), dtype=np.int64)
    known = kinds != frame.KIND_DATA
    for pol in range(2):
        bits = rng.integers(0, 2, (count, width))
        bits[known] = 0
        for segment in frames:
            chosen = formats == segment.fmt
            used = 2 * BITS_PER_DIM[segment.fmt]
            bits[chosen, used:] = 0
            exact[pol, chosen] = frame.map_exact(bits[chosen, :used], segment.fmt)
            fixed_i[pol, chosen], fixed_q[pol, chosen] = frame.map_fixed(bits[chosen, :used], segment.fmt)
        labels.append(bits)
        for index in np.flatnonzero(known):
            exact[pol, index] = frame.known_point_exact(int(codes[pol, index]))
            fixed_i[pol, index], fixed_q[pol, index] = frame.known_point(int(codes[pol, index]))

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
    return positions, kinds, labels, exact, fixed_i, fixed_q, formats, frames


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


# =============================================================================
# Polarization
# =============================================================================
# Draws for DGD and drift come from their own generator, so that a config
# without them keeps the data, noise and rotation of earlier runs.
FIBRE_STREAM = 7

# Pauli matrices in the Stokes order s1 (X against Y), s2 (+45), s3 (circular)
PAULI = np.array([
    [[1, 0], [0, -1]],
    [[0, 1], [1, 0]],
    [[0, -1j], [1j, 0]],
], dtype=complex)


def uniform_stokes(rng):
    """Unit Stokes vector uniform on the Poincaré sphere."""
    vector = rng.standard_normal(3)
    return vector / np.linalg.norm(vector)


def stokes_of(field):
    """Normalized Stokes vector of a Jones vector."""
    field = np.asarray(field, dtype=complex)
    power = np.vdot(field, field).real
    return np.array([np.vdot(field, PAULI[k] @ field).real for k in range(3)]) / power


def sphere_rotation(axis, angle):
    """Jones matrix that turns the Poincaré sphere by angle about a Stokes axis."""
    axis = np.asarray(axis, dtype=float)
    axis = axis / np.linalg.norm(axis)
    generator = np.tensordot(axis, PAULI, axes=1)
    return np.cos(angle / 2.0) * np.eye(2) - 1j * np.sin(angle / 2.0) * generator


def jones_to_stokes(stokes, phase=0.0):
    """Unitary matrix that sends X to the state of a Stokes vector.

    phase sets the retardance that the matrix adds about that state, which
    decides where Y lands on the great circle orthogonal to it.
    """
    stokes = np.asarray(stokes, dtype=float)
    stokes = stokes / np.linalg.norm(stokes)
    polar = np.arccos(np.clip(stokes[0], -1.0, 1.0))
    azimuth = np.arctan2(stokes[2], stokes[1])
    first = np.array([np.cos(polar / 2.0), np.sin(polar / 2.0) * np.exp(1j * azimuth)])
    second = np.array([-np.conj(first[1]), np.conj(first[0])])
    return np.stack([first, second * np.exp(1j * phase)], axis=1)


def apply_dgd(waveform, dgd, states):
    """First-order PMD: the first principal state leads the second by dgd symbols.

    states is a unitary matrix whose columns are the principal states in the
    frame of waveform.
    """
    count = waveform.shape[1]
    pad = 64 * TX_OVERSAMPLE
    padded = np.concatenate([np.zeros((2, pad), dtype=complex), waveform,
                             np.zeros((2, pad), dtype=complex)], axis=1)
    states = np.asarray(states, dtype=complex)
    spectrum = np.fft.fft(states.conj().T @ padded, axis=1)
    omega = 2.0 * np.pi * np.fft.fftfreq(padded.shape[1], d=1.0 / TX_OVERSAMPLE)
    spectrum[0] *= np.exp(1j * omega * dgd / 2.0)
    spectrum[1] *= np.exp(-1j * omega * dgd / 2.0)
    delayed = states @ np.fft.ifft(spectrum, axis=1)
    return delayed[:, pad:pad + count]


def apply_sop_drift(waveform, rate, axis, start_symbol=0):
    """Polarization that turns about a Stokes axis at rate radians per symbol from start_symbol on."""
    count = waveform.shape[1]
    time = np.maximum(np.arange(count) / TX_OVERSAMPLE - start_symbol, 0.0)
    angle = rate * time
    axis = np.asarray(axis, dtype=float)
    axis = axis / np.linalg.norm(axis)
    generator = np.tensordot(axis, PAULI, axes=1)
    cosine = np.cos(angle / 2.0)
    sine = np.sin(angle / 2.0)
    turned = cosine[None, :] * waveform - 1j * sine[None, :] * (generator @ waveform)
    return turned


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
    positions, kinds, labels, exact, fixed_i, fixed_q, formats, frames = frame_symbols(config, rng)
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
    fibre_rng = np.random.default_rng([config.seed, FIBRE_STREAM])
    if config.dgd:
        states = config.dgd_states
        if states is None:
            states = random_jones(fibre_rng)
        waveform = apply_dgd(waveform, config.dgd, states)
    if config.sop_rate:
        axis = config.sop_axis
        if axis is None:
            axis = uniform_stokes(fibre_rng)
        waveform = apply_sop_drift(waveform, config.sop_rate, axis, config.sop_start)

    # phase noise
    sample_count = waveform.shape[1]
    variance = 2.0 * np.pi * config.linewidth_ts / TX_OVERSAMPLE
    phase = wiener_phase(rng, sample_count, variance) if config.linewidth_ts > 0 else np.zeros(sample_count)
    waveform = waveform * np.exp(1j * phase)[None, :]

    # noise at Es/N0 after the matched filter
    n0 = noise_density(config, count)
    if config.snr_db is not None:
        sigma2 = np.repeat(n0, TX_OVERSAMPLE)
        noise = rng.standard_normal(waveform.shape) + 1j * rng.standard_normal(waveform.shape)
        waveform = waveform + noise * np.sqrt(sigma2 / 2.0)[None, :]

    # front end matched filter, centred on the received subcarrier
    waveform = np.array([np.convolve(row, pulse, mode="same") for row in waveform])

    # Apply the carrier offset after the filter. A filter held at the nominal
    # frequency would cut one roll-off band at 500 MHz (0.1 of the symbol
    # rate), and with it every symbol-rate component that timing recovery uses.
    ramp = 2.0 * np.pi * config.freq_offset_hz / BAUD / TX_OVERSAMPLE * np.arange(sample_count)
    waveform = waveform * np.exp(1j * ramp)[None, :]

    # receiver clock against the transmitter's symbol rate
    adc_count = int((count - 2 * PULSE_SPAN) * ADC_SAMPLES_PER_SYMBOL)
    adc_count -= adc_count % (4 * config.lanes)
    instants = adc_instants(config, adc_count)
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
        formats=formats,
        frames=frames,
        n0=n0,
    )


def ppm_at_sample(config, sample):
    """Symbol-rate offset at an ADC sample; ppm_drift is the change per 10,000 symbols."""
    return config.ppm + config.ppm_drift * np.asarray(sample) / (10_000 * ADC_SAMPLES_PER_SYMBOL)


def adc_instants(config, count):
    """ADC sampling instants in transmit samples, under the offset and its drift."""
    base = TX_OVERSAMPLE / ADC_SAMPLES_PER_SYMBOL
    if not config.ppm_drift:
        return config.timing_offset * TX_OVERSAMPLE + base * (1.0 + config.ppm * 1e-6) * np.arange(count)
    increments = base * (1.0 + ppm_at_sample(config, np.arange(count)) * 1e-6)
    return config.timing_offset * TX_OVERSAMPLE + np.concatenate([[0.0], np.cumsum(increments[:-1])])


def noise_density(config, count):
    """N0 of every transmitted symbol at the 12-bit symbol scale, zero without noise.

    snr_steps holds (first symbol, Es/N0 in dB) pairs in symbol order. The
    matched filter spreads a step over a few symbols.
    """
    n0 = np.zeros(count)
    if config.snr_db is None:
        return n0
    n0[:] = SYM_RMS**2 / 10.0 ** (config.snr_db / 10.0)
    for first, snr_db in config.snr_steps:
        n0[first:] = SYM_RMS**2 / 10.0 ** (snr_db / 10.0)
    return n0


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
    positions, kinds, labels, exact, fixed_i, fixed_q, _, _ = frame_symbols(config, rng)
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


def beat_of_symbol(config, symbol):
    """Input beat that holds the sample nearest before a symbol's centre."""
    step = TX_OVERSAMPLE / ADC_SAMPLES_PER_SYMBOL * (1.0 + config.ppm * 1e-6)
    sample = (TX_OVERSAMPLE * symbol - config.timing_offset * TX_OVERSAMPLE) / step
    return int(sample) // (2 * config.lanes)
