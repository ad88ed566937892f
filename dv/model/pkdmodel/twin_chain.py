# =============================================================================
# twin_chain.py : double-precision twin of the receive chain
# =============================================================================
from dataclasses import dataclass, field

import numpy as np

from . import twin
from .frame import KIND_DATA, FrameLayout, known_point_exact, training_codes

SYMBOL_ENERGY = 512.0**2
TRAIN_LEN = 64
TAPS = 15
CENTRE_TAP = 7
TAP_ONE = 16384.0
HOLD_OFF = 8192
OFFSET_ORDER = (-1, 1, -2, 2, -3, 3)

# quadrant index of a known code {q, i}
QUADRANT = {3: 0, 2: 1, 0: 2, 1: 3}


# =============================================================================
# Settings
# =============================================================================
@dataclass
class ConditionSettings:
    enable: int = 0b111
    dc_shift: int = 8
    iq_shift: int = 8
    agc_shift: int = 6
    agc_target: float = 91.0


@dataclass
class SyncSettings:
    enable: int = 1
    threshold: int = 16384
    confirm: int = 8
    miss_limit: int = 3


@dataclass
class TwinConfig:
    """Everything the chain takes besides the samples.

    The steps are the register values (TIM_STEP in input samples per T/2
    sample with 22 fraction bits, FREQ_STEP in 2^-16 turn per symbol), the
    taps are complex in units of 1.0, and pn_var and n0 are in rad^2 and at
    the symbol scale.
    """

    lanes: int = 16
    fmt: int = 2
    p: int = 32
    m: int = 64
    k: int = 2
    em_iter: int = 2
    em_cand: int = 1
    ma_len: int = 7
    eq_taps: int = 15
    pn_var: float = 2.0 * np.pi * 1e-4
    n0: float = SYMBOL_ENERGY / 10**1.4
    tim_step: int = 0x444444
    freq_step: int = 0
    taps: np.ndarray = None
    condition: ConditionSettings = field(default_factory=ConditionSettings)
    sync: SyncSettings = field(default_factory=SyncSettings)
    hold_off_from: int = 0

    @property
    def length(self):
        return self.p * self.m

    def tap_set(self):
        taps = np.zeros((2, 2, TAPS), dtype=complex)
        if self.taps is None:
            taps[0, 0, CENTRE_TAP] = 1.0
            taps[1, 1, CENTRE_TAP] = 1.0
        else:
            taps[...] = self.taps
        half = (self.eq_taps - 1) // 2
        outside = np.ones(TAPS, dtype=bool)
        outside[CENTRE_TAP - half:CENTRE_TAP + half + 1] = False
        taps[..., outside] = 0.0
        return taps

    def carrier(self):
        return twin.CarrierSettings(fmt=self.fmt, p=self.p, k=self.k, em_iter=self.em_iter, em_cand=self.em_cand,
                                    ma_len=self.ma_len, pn_var=self.pn_var, n0=self.n0)


def taps_from_registers(tap_i, tap_q):
    """Tap bank words (S1.14, [output, input, tap]) as complex taps."""
    return (np.asarray(tap_i, dtype=float) + 1j * np.asarray(tap_q, dtype=float)) / TAP_ONE


def samples_from_beats(beats):
    """Complex samples [pol, sample] of a list of input beats in arrival order."""
    real = np.concatenate([item.i for item in beats], axis=1).astype(float)
    imag = np.concatenate([item.q for item in beats], axis=1).astype(float)
    return real + 1j * imag


# =============================================================================
# Input conditioning
# =============================================================================
def condition(samples, lanes, settings):
    """DC removal, Gram-Schmidt I/Q correction and AGC, estimates per beat.

    Beat m is corrected with the estimates formed from beats 0 to m - D - 1,
    the update delay of the hardware loop, which is part of its dynamics.
    The AGC settling detector and the loop gears follow the hardware rule on
    the relative power errors.
    """
    per_beat = 2 * lanes
    delay = 9 if lanes == 16 else 8
    count = samples.shape[1] // per_beat
    raw = samples[:, :count * per_beat].reshape(2, count, per_beat)
    out = np.zeros_like(raw)
    target = float(settings.agc_target) ** 2
    use_dc = bool(settings.enable & 1)
    use_iq = bool(settings.enable & 2)
    use_agc = bool(settings.enable & 4)

    dc = np.zeros(2, dtype=complex)
    skew = np.zeros(2)
    gain_i = np.ones(2)
    gain_q = np.ones(2)
    means = raw.mean(axis=2)
    powers_i = np.zeros((count, 2))
    powers_q = np.zeros((count, 2))
    cross = np.zeros((count, 2))
    averages = np.zeros((2, 2))
    settle_count = 0
    gear = 0
    gear_count = 0
    for index in range(count):
        u = raw[:, index, :] - dc[:, None]
        v_q = u.imag - skew[:, None] * u.real
        y_i = gain_i[:, None] * u.real
        y_q = gain_q[:, None] * v_q
        out[:, index, :] = y_i + 1j * y_q
        powers_i[index] = np.mean(y_i * y_i, axis=1)
        powers_q[index] = np.mean(y_q * y_q, axis=1)
        cross[index] = np.mean(y_i * y_q, axis=1)

        source = index - delay
        if source < 0:
            continue
        dc_step = 2.0 ** -(settings.dc_shift + gear)
        iq_step = 2.0 ** -(settings.iq_shift + gear) / 8192.0
        agc_step = 2.0 ** -(settings.agc_shift + gear) / 8192.0
        in_range = bool(np.all(np.abs(averages) <= 16.0 * target))
        lost = bool(np.any(np.abs(averages) > 32.0 * target))
        settled = settle_count >= 128
        if use_dc:
            dc = dc + dc_step * (means[:, source] - dc)
        if use_iq:
            skew = skew + iq_step * cross[source]
        if use_agc:
            gain_i = np.maximum(gain_i + agc_step * (target - powers_i[source]), 0.0)
            gain_q = np.maximum(gain_q + agc_step * (target - powers_q[source]), 0.0)
            errors = np.stack([target - powers_i[source], target - powers_q[source]], axis=1)
            averages = averages - averages / 64.0 + np.maximum(errors, -target)
        else:
            averages[:] = 0.0
        if lost:
            settle_count = 0
        elif in_range:
            settle_count = min(settle_count + 1, 128)
        elif not settled:
            settle_count = 0
        if lost:
            gear, gear_count = 0, 0
        elif settled and gear < 5:
            gear_count += 1
            if gear_count >= 2 ** (settings.dc_shift + gear):
                gear, gear_count = gear + 1, 0
    return out.reshape(2, count * per_beat)


# =============================================================================
# Timing
# =============================================================================
def timing_positions(sample_count, step):
    """Stream positions of the T/2 outputs at a fixed step.

    Output n lies at input sample n·s - 2. A timing loop will replace the
    fixed step with its own step per beat here.
    """
    step = step / 2.0**22
    count = int(np.ceil(sample_count / step))
    positions = np.arange(count) * step - 2.0
    return positions[positions + 2.0 < sample_count]


def interpolate(samples, positions):
    """Cubic Lagrange interpolation on the samples around each position."""
    base = np.floor(positions).astype(np.int64)
    mu = positions - base
    weights = np.stack([
        -mu * (mu - 1.0) * (mu - 2.0) / 6.0,
        (mu + 1.0) * (mu - 1.0) * (mu - 2.0) / 2.0,
        -(mu + 1.0) * mu * (mu - 2.0) / 2.0,
        (mu + 1.0) * mu * (mu - 1.0) / 6.0,
    ])
    count = samples.shape[1]
    out = np.zeros((2, len(positions)), dtype=complex)
    for offset in range(4):
        index = base - 1 + offset
        inside = (index >= 0) & (index < count)
        value = np.zeros((2, len(positions)), dtype=complex)
        value[:, inside] = samples[:, index[inside]]
        out += weights[offset] * value
    return out


# =============================================================================
# Equalizer
# =============================================================================
def equalize(halves, taps):
    """2x2 butterfly on T/2 samples, one output per symbol, tap 1.0 gives gain 4.

    Output s uses the samples 2s + 1 - k for taps k = 0 to 14, with samples
    before the first taken as zero. The taps are fixed, and adaptation will
    supply a tap set per block here.
    """
    symbols = halves.shape[1] // 2
    out = np.zeros((2, symbols), dtype=complex)
    later = 2 * np.arange(symbols) + 1
    for k in range(TAPS):
        index = later - k
        inside = index >= 0
        for source in range(2):
            value = np.zeros(symbols, dtype=complex)
            value[inside] = halves[source, index[inside]]
            for output in range(2):
                if taps[output, source, k] != 0:
                    out[output] += taps[output, source, k] * value
    return 4.0 * out


# =============================================================================
# Frame sync
# =============================================================================
@dataclass
class Lock:
    """One lock generation, tagged from start until stop (exclusive)."""

    hypothesis: int
    peak: int
    start: int
    stop: int


def quadrant_steps(codes):
    quadrant = np.array([QUADRANT[int(code)] for code in codes])
    return (quadrant[1:] - quadrant[:-1]) % 4


def hard_products(symbols):
    """Differential products turned by 45 degrees and limited to ±1 ± j."""
    product = np.zeros(symbols.shape, dtype=complex)
    product[:, 1:] = symbols[:, 1:] * np.conj(symbols[:, :-1])
    turned = product * (1.0 + 1.0j)
    return np.where(turned.real < 0, -1.0, 1.0) + 1j * np.where(turned.imag < 0, -1.0, 1.0)


def training_passes(symbols, threshold):
    """passes[output, training, conjugate, s]: the correlation ending at s passes."""
    count = symbols.shape[1]
    quantized = hard_products(symbols)
    passes = np.zeros((2, 2, 2, count), dtype=bool)
    if count < TRAIN_LEN:
        return passes
    limit = threshold / 65536.0 * 126.0 * 63.0
    for training in range(2):
        steps = quadrant_steps(training_codes(training))
        plain = (1j) ** (-steps)
        conjugate = (1j) ** steps
        for output in range(2):
            windows = np.lib.stride_tricks.sliding_window_view(quantized[output, 1:], TRAIN_LEN - 1)
            for index, reference in enumerate((plain, conjugate)):
                total = windows @ reference
                # window w covers products 1 + w to 63 + w and ends at symbol 63 + w
                passes[output, training, index, TRAIN_LEN - 1:TRAIN_LEN - 1 + len(total)] = (
                    np.abs(total) ** 2 >= limit)
    passes[..., :TRAIN_LEN] = False
    return passes


def hypothesis_tests(passes, hypothesis):
    """F and G of a hypothesis, as boolean streams."""
    swap = hypothesis & 1
    conjugate = (hypothesis >> 1) & 1
    first = passes[0, swap, conjugate]
    second = passes[1, swap ^ 1, conjugate]
    return first, second


def row_event(passes, row, lanes):
    """Event of a hunt row: (hypothesis, peak, lag) or None."""
    count = passes.shape[-1]
    symbols = range(row * lanes, min((row + 1) * lanes, count))
    for hypothesis in range(4):
        first, second = hypothesis_tests(passes, hypothesis)
        for symbol in symbols:
            if not first[symbol]:
                continue
            if second[symbol]:
                return hypothesis, symbol, 0
            for lag in OFFSET_ORDER:
                if 0 <= symbol + lag < count and second[symbol + lag]:
                    return hypothesis, symbol, lag
    return None


def confirm(symbols, hypothesis, peak, config):
    """Pilot test of the superframe that a matched training peak implies."""
    start = peak - (TRAIN_LEN - 1)
    first_block = -(-TRAIN_LEN // config.p)
    last = start + config.length - 256
    grid = start + config.p * (first_block + np.arange(max(config.sync.confirm, 2)))
    grid = grid[grid <= last]
    if len(grid) < 2 or grid[-1] >= symbols.shape[1]:
        return False, grid
    layout = FrameLayout(config.p, config.m)
    limit = config.sync.threshold / 65536.0
    for pol in range(2):
        received = symbols[pol ^ (hypothesis & 1), grid]
        if hypothesis & 2:
            received = np.conj(received)
        steps = quadrant_steps(layout.known_codes(pol)[grid - start])
        products = received[1:] * np.conj(received[:-1])
        total = np.sum(products * (1j) ** (-steps))
        energy = np.sum(np.abs(products) ** 2)
        if energy <= 0 or np.abs(total) ** 2 < limit * energy * len(products):
            return False, grid
    return True, grid


def frame_sync(symbols, config):
    """Hunt, confirmation, lock and loss of frame over the equalizer outputs.

    Decisions are taken row by row in stream order as the specification's
    lock control takes them. Pipeline delays between a decision and its
    effect are not modelled, so a failed confirmation resumes the hunt at the
    row after its last pilot and a loss of frame ends the generation at the
    missed peak.
    """
    count = symbols.shape[1]
    lanes = config.lanes
    if not config.sync.enable:
        return [], None
    passes = training_passes(symbols, config.sync.threshold)
    any_first = np.zeros(count, dtype=bool)
    for hypothesis in range(4):
        any_first |= hypothesis_tests(passes, hypothesis)[0]
    candidate_rows = np.unique(np.flatnonzero(any_first) // lanes)

    locks = []
    resume_row = 0
    miss_limit = max(config.sync.miss_limit, 1)
    for row in candidate_rows:
        if row < resume_row:
            continue
        event = row_event(passes, row, lanes)
        if event is None:
            continue
        hypothesis, peak, lag = event
        if lag != 0 or peak < config.hold_off_from + HOLD_OFF:
            continue
        passed, grid = confirm(symbols, hypothesis, peak, config)
        if not passed:
            resume_row = (grid[-1] // lanes + 1) if len(grid) else row + 1
            continue

        # lock from the next superframe start until the training goes missing
        start = peak - (TRAIN_LEN - 1) + config.length
        first, second = hypothesis_tests(passes, hypothesis)
        misses = 0
        frame_start = start
        stop = count
        while frame_start + TRAIN_LEN - 1 < count:
            check = frame_start + TRAIN_LEN - 1
            if first[check] and second[check]:
                misses = 0
            else:
                misses += 1
                if misses >= miss_limit:
                    stop = check
                    break
            frame_start += config.length
        locks.append(Lock(hypothesis, peak, start, stop))
        if stop >= count:
            break
        resume_row = stop // lanes + 1
    return locks, passes


def fix_polarization(symbols, hypothesis):
    fixed = symbols[[hypothesis & 1, (hypothesis & 1) ^ 1]]
    return np.conj(fixed) if hypothesis & 2 else fixed.copy()


# =============================================================================
# Frequency
# =============================================================================
def nco_phase(count, step):
    """NCO phase of every symbol at a fixed step; a frequency loop goes here."""
    signed = ((int(step) + 0x8000) & 0xFFFF) - 0x8000
    return 2.0 * np.pi * signed / 65536.0 * np.arange(count)


# =============================================================================
# Whole chain
# =============================================================================
@dataclass
class TwinResult:
    conditioned: np.ndarray
    halves: np.ndarray
    equalized: np.ndarray
    derotated: np.ndarray
    locks: list
    generations: list

    def superframes(self):
        """Every tagged superframe whose payload has a prior, in stream order."""
        return [item for generation in self.generations for item in generation["superframes"]]


def carrier_generation(derotated, lock, config):
    """Kalman, EM, moving average and LLRs over one lock generation."""
    layout = FrameLayout(config.p, config.m)
    span = slice(lock.start, lock.stop)
    fixed = fix_polarization(derotated[:, span], lock.hypothesis)
    count = fixed.shape[1]
    positions = np.arange(count) % config.length
    known = layout.kinds()[positions] != KIND_DATA
    settings = config.carrier()
    recovered = []
    for pol in range(2):
        codes = layout.known_codes(pol)[positions]
        symbol = np.array([known_point_exact(int(code)) if code >= 0 else 0j for code in codes])
        recovered.append(twin.recover(fixed[pol], known, symbol, 0, settings))

    superframes = []
    for first in range(0, count - config.length + 1, config.length):
        payload = slice(first + TRAIN_LEN, first + config.length)
        if not all(item["valid"][payload].all() for item in recovered):
            continue
        superframes.append({
            "symbol": lock.start + first,
            "llr": [item["llr"][payload] for item in recovered],
            "kinds": layout.kinds()[TRAIN_LEN:],
        })
    return {"lock": lock, "symbols": fixed, "recovered": recovered, "superframes": superframes}


def run(samples, config):
    """The chain from 8-bit samples [pol, sample] to LLRs of whole superframes."""
    conditioned = condition(samples, config.lanes, config.condition)
    positions = timing_positions(conditioned.shape[1], config.tim_step)
    halves = interpolate(conditioned, positions)
    equalized = equalize(halves, config.tap_set())
    locks, _ = frame_sync(equalized, config)
    derotated = equalized * np.exp(-1j * nco_phase(equalized.shape[1], config.freq_step))[None, :]
    generations = [carrier_generation(derotated, lock, config) for lock in locks]
    return TwinResult(conditioned, halves, equalized, derotated, locks, generations)
