# =============================================================================
# twin.py : double-precision twin of carrier recovery
# =============================================================================
from dataclasses import dataclass

import numpy as np

SYMBOL_RMS = 512.0
SYMBOL_ENERGY = SYMBOL_RMS**2
BITS_PER_DIM = {0: 1, 1: 2, 2: 3, 3: 4}
CANDIDATES = {0: 1, 1: 2, 2: 3}


# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
@dataclass
class CarrierSettings:
    fmt: int = 2
    p: int = 32
    k: int = 2
    em_iter: int = 2
    em_cand: int = 1
    ma_len: int = 7
    pn_var: float = 2.0 * np.pi * 1e-4
    n0: float = SYMBOL_ENERGY / 10**1.4

    @property
    def r(self):
        return self.n0 / (2.0 * SYMBOL_ENERGY)

    @property
    def q(self):
        return self.pn_var * self.p


def wrap(phase):
    return (phase + np.pi) % (2.0 * np.pi) - np.pi


# -----------------------------------------------------------------------------
# Constellation
# -----------------------------------------------------------------------------
def level_spacing(fmt):
    m = BITS_PER_DIM[fmt]
    return SYMBOL_RMS * np.sqrt(3.0 / (2.0 * (2 ** (2 * m) - 1)))


def dimension_levels(fmt):
    m = BITS_PER_DIM[fmt]
    index = np.arange(2**m)
    return (2 * index - 2**m + 1) * level_spacing(fmt)


def dimension_labels(fmt):
    # Row i holds the m bits, MSB first, of the Gray label of level index i.
    m = BITS_PER_DIM[fmt]
    index = np.arange(2**m)
    gray = index ^ (index >> 1)
    shifts = np.arange(m - 1, -1, -1)
    return (gray[:, None] >> shifts[None, :]) & 1


# -----------------------------------------------------------------------------
# Kalman windows
# -----------------------------------------------------------------------------
def window_gains(settings):
    """Forward variances, forward gains and backward gains of one window."""
    two_k = 2 * settings.k
    r = settings.r
    q = settings.q
    variance = np.zeros(two_k)
    gain = np.zeros(two_k)
    variance[0] = r
    for step in range(1, two_k):
        predicted = variance[step - 1] + q
        gain[step] = predicted / (predicted + r)
        variance[step] = (1.0 - gain[step]) * predicted
    smooth_variance = np.zeros(two_k)
    smooth_gain = np.zeros(two_k)
    smooth_variance[two_k - 1] = variance[two_k - 1]
    for step in range(two_k - 2, settings.k - 1, -1):
        smooth_gain[step] = variance[step] / (variance[step] + q)
        smooth_variance[step] = variance[step] + smooth_gain[step] ** 2 * (
            smooth_variance[step + 1] - variance[step] - q
        )
    return variance, gain, smooth_gain, smooth_variance


def kalman_windows(pilot_phase, settings):
    """Run every window over a stream of pilot phases of one polarization.

    Window w covers pilots w to w + 2K - 1 and serves block w + K - 1, the block
    that starts at its pilot pK. Returns m_K and the wrapped difference between
    the smoothed mean at pK+1 and m_K for each window.
    """
    two_k = 2 * settings.k
    count = len(pilot_phase) - two_k + 1
    if count <= 0:
        return np.zeros(0), np.zeros(0)
    variance, gain, smooth_gain, _ = window_gains(settings)
    windows = np.lib.stride_tricks.sliding_window_view(pilot_phase, two_k)[:count]

    # forward pass
    mean = np.zeros((count, two_k))
    mean[:, 0] = windows[:, 0]
    for step in range(1, two_k):
        innovation = wrap(windows[:, step] - mean[:, step - 1])
        mean[:, step] = wrap(mean[:, step - 1] + gain[step] * innovation)

    # backward pass
    smooth = mean[:, two_k - 1].copy()
    for step in range(two_k - 2, settings.k - 1, -1):
        smooth = wrap(mean[:, step] + smooth_gain[step] * wrap(smooth - mean[:, step]))

    forward_mean = mean[:, settings.k - 1]
    return forward_mean, wrap(smooth - forward_mean)


def prior_coefficients(settings):
    """Slope and variance terms of the prior, in rad and rad squared."""
    variance, _, _, smooth_variance = window_gains(settings)
    v_k = variance[settings.k - 1]
    v_s = smooth_variance[settings.k]
    span = v_k + settings.p * settings.pn_var
    return v_k, v_s, span


def prior(offset, settings):
    """Prior mean weight Jn and variance of a symbol offset positions after pK."""
    v_k, v_s, span = prior_coefficients(settings)
    weight = (v_k + offset * settings.pn_var) / span
    variance = v_k + offset * settings.pn_var - weight**2 * (span - v_s)
    return weight, variance


# -----------------------------------------------------------------------------
# EM
# -----------------------------------------------------------------------------
def soft_dimension(value, fmt, candidates, n0):
    levels = dimension_levels(fmt)
    count = min(candidates, len(levels))
    position = (value / level_spacing(fmt) + len(levels) - 1) / 2.0
    start = np.clip(np.floor(position - (count - 1) / 2.0 + 0.5), 0, len(levels) - count)
    index = start.astype(np.int64)[..., None] + np.arange(count)
    points = levels[index]
    metric = -((value[..., None] - points) ** 2) / n0
    metric -= metric.max(axis=-1, keepdims=True)
    weight = np.exp(metric)
    return (weight * points).sum(axis=-1) / weight.sum(axis=-1)


def em_phase(y, mean, variance, known, known_symbol, settings):
    """Refine every symbol's phase from its prior by Newton-step EM."""
    candidates = CANDIDATES[settings.em_cand]
    half_n0 = settings.n0 / 2.0
    theta = mean.copy()
    for _ in range(settings.em_iter):
        u = y * np.exp(-1j * theta)
        soft = soft_dimension(u.real, settings.fmt, candidates, settings.n0) + 1j * soft_dimension(
            u.imag, settings.fmt, candidates, settings.n0
        )
        soft = np.where(known, known_symbol, soft)
        correlation = u * np.conj(soft)
        numerator = variance * correlation.imag - half_n0 * wrap(theta - mean)
        # negative curvature is dropped so the step keeps the gradient's sign
        denominator = variance * np.maximum(correlation.real, 0.0) + half_n0
        theta = wrap(theta + numerator / denominator)
    return theta


# -----------------------------------------------------------------------------
# Moving average
# -----------------------------------------------------------------------------
def moving_average(theta, length):
    """Average over lag = L/2 symbols before and (L - 1)/2 after, ends extended."""
    length = max(int(length), 1)
    if length == 1:
        return theta.copy()
    track = theta[0] + np.concatenate(([0.0], np.cumsum(wrap(np.diff(theta)))))
    lag = length // 2
    lead = (length - 1) // 2
    padded = np.concatenate((np.full(lag, track[0]), track, np.full(lead, track[-1])))
    prefix = np.concatenate(([0.0], np.cumsum(padded)))
    index = np.arange(len(theta))
    return wrap((prefix[index + length] - prefix[index]) / length)


# -----------------------------------------------------------------------------
# LLRs
# -----------------------------------------------------------------------------
def dimension_llr(value, fmt, n0):
    levels = dimension_levels(fmt)
    labels = dimension_labels(fmt)
    distance = (value[..., None] - levels) ** 2
    llr = []
    for bit in range(labels.shape[1]):
        zero = np.where(labels[:, bit] == 0, distance, np.inf).min(axis=-1)
        one = np.where(labels[:, bit] == 1, distance, np.inf).min(axis=-1)
        llr.append((one - zero) / n0)
    return np.stack(llr, axis=-1)


def symbol_llr(u, fmt, n0):
    """Exact max-log LLRs in nats, label order b0 to b(2m-1), positive for 0."""
    return np.concatenate([dimension_llr(u.real, fmt, n0), dimension_llr(u.imag, fmt, n0)], axis=-1)


# -----------------------------------------------------------------------------
# Whole recovery
# -----------------------------------------------------------------------------
def recover(y, known, known_symbol, first_grid, settings, llr=True):
    """Carrier recovery of one polarization.

    y, known and known_symbol are per-symbol arrays. Grid points lie at
    first_grid + b·P and hold known symbols. Returns the final phase, the
    derotated symbols, the LLRs and a mask of the symbols that have a prior
    (blocks with K pilots on each side).
    """
    y = np.asarray(y, dtype=complex)
    count = len(y)
    grid = np.arange(first_grid, count, settings.p)
    pilot_phase = np.angle(y[grid] * np.conj(known_symbol[grid]))
    forward_mean, delta = kalman_windows(pilot_phase, settings)

    # prior per symbol
    mean = np.zeros(count)
    variance = np.ones(count)
    valid = np.zeros(count, dtype=bool)
    offset = np.arange(settings.p)
    weight, spread = prior(offset, settings)
    for window in range(len(forward_mean)):
        start = grid[window + settings.k - 1]
        stop = min(start + settings.p, count)
        span = stop - start
        mean[start:stop] = wrap(forward_mean[window] + weight[:span] * delta[window])
        variance[start:stop] = spread[:span]
        valid[start:stop] = True

    theta = np.zeros(count)
    theta[valid] = em_phase(
        y[valid], mean[valid], variance[valid], known[valid], known_symbol[valid], settings
    )
    final = np.zeros(count)
    final[valid] = moving_average(theta[valid], settings.ma_len)
    derotated = y * np.exp(-1j * final)
    return {
        "prior": mean,
        "em": theta,
        "phase": final,
        "derotated": derotated,
        "llr": symbol_llr(derotated, settings.fmt, settings.n0) if llr else None,
        "valid": valid,
    }
