# =============================================================================
# llr_scale.py : N0 that a set of output LLRs was scaled for
# =============================================================================
import numpy as np

from pkdmodel import demap

LLR_LIMIT = 15
SYMBOL_LIMIT = 2048
ES = 512**2
# Fit grid in dB of N0 at the symbol scale, from far above Es down to the
# smallest N0 whose scale still has a nonzero mantissa.
GRID_LOW_DB = 10.0
GRID_HIGH_DB = 75.0
COARSE_STEP_DB = 0.25
FINE_STEP_DB = 0.01


# =============================================================================
# LLRs by the demapper's definition
# =============================================================================
def bits_format(bits):
    return {1: 0, 2: 1, 3: 2, 4: 3}[bits]


def axis_differences(value, bits):
    """Max-log differences D_j of every group bit for integer parts y, shape [..., bits]."""
    return demap.axis_differences(value, bits_format(bits))


def scale_of(n0):
    """Scale of the product step, floor(REC_LLR_SCALE / 256), for an N0 at the symbol scale."""
    return int(round(2**34 / n0)) // 256


def quantized(difference, scale):
    """LLR of D_j at a scale, by the four steps of the demapper."""
    return demap.quantize_llr(difference, 16 * int(scale))


# =============================================================================
# Fit
# =============================================================================
class AxisCurve:
    """LLR groups that an axis can carry at a scale, over every 12-bit part."""

    def __init__(self, bits):
        self.bits = bits
        self.differences = axis_differences(np.arange(-SYMBOL_LIMIT, SYMBOL_LIMIT), bits)
        self.cache = {}

    def groups(self, scale):
        if scale not in self.cache:
            self.cache[scale] = np.unique(quantized(self.differences, scale), axis=0)
        return self.cache[scale]


def group_counts(llrs, bits):
    """Distinct LLR groups of one axis and how often each occurs, from LLRs [..., 2·bits]."""
    rows = np.asarray(llrs, dtype=np.int64).reshape(-1, 2 * bits)
    groups = np.concatenate([rows[:, :bits], rows[:, bits:]])
    return np.unique(groups, axis=0, return_counts=True)


def misfit(curve, groups, counts, n0_db):
    """Summed squared distance of the groups from the nearest group the axis carries at N0."""
    reachable = curve.groups(scale_of(10 ** (n0_db / 10.0)))
    distance = ((groups[:, None, :] - reachable[None, :, :]) ** 2).sum(axis=-1).min(axis=1)
    return float((distance * counts).sum())


class ScaleFit:
    """N0 interval whose scale carries the LLR groups best."""

    def __init__(self, low_db, high_db, misfit_value, groups):
        self.low_db = low_db
        self.high_db = high_db
        self.misfit = misfit_value
        self.groups = groups

    @property
    def centre_db(self):
        return 0.5 * (self.low_db + self.high_db)

    def below_db(self, reference):
        """dB of the interval's lower edge over an N0."""
        return self.low_db - 10.0 * np.log10(reference)

    def holds(self, n0, margin_db):
        value = 10.0 * np.log10(n0)
        return self.low_db - margin_db <= value <= self.high_db + margin_db


def fit_scale(curve, llrs):
    """Scale fit of LLRs [..., 2·bits] of one format; None when every LLR is zero.

    A coarse grid finds the best N0 and a fine grid around it finds the
    interval of equal misfit, whose edges bound the N0 of the scale.
    """
    groups, counts = group_counts(llrs, curve.bits)
    if not np.any(groups):
        return None
    coarse = np.arange(GRID_LOW_DB, GRID_HIGH_DB, COARSE_STEP_DB)
    values = np.array([misfit(curve, groups, counts, db) for db in coarse])
    best = coarse[int(np.argmin(values))]
    fine = np.arange(best - 2 * COARSE_STEP_DB, best + 2 * COARSE_STEP_DB, FINE_STEP_DB)
    values = np.array([misfit(curve, groups, counts, db) for db in fine])
    lowest = values.min()
    chosen = fine[values <= lowest + 1e-9]
    return ScaleFit(float(chosen.min()), float(chosen.max()), float(lowest), len(groups))


# =============================================================================
# Bound
# =============================================================================
def gmi_at(bits, snr_db, offset_db, samples=200_000, seed=7):
    """GMI per axis of the demapper's LLRs for Gaussian noise at an SNR, scaled for N0 offset_db above it."""
    rng = np.random.default_rng(seed)
    levels, level_labels = demap.axis_tables(bits_format(bits))
    index = rng.integers(0, len(levels), samples)
    n0 = ES / 10 ** (snr_db / 10.0)
    received = np.clip(np.round(levels[index] + rng.normal(0.0, np.sqrt(n0 / 2), samples)),
                       -SYMBOL_LIMIT, SYMBOL_LIMIT - 1)
    labels = level_labels[index]
    llr = quantized(axis_differences(received.astype(np.int64), bits), scale_of(n0 * 10 ** (offset_db / 10.0)))
    # half a nat a step, positive for a likely 0
    nats = 0.5 * llr * (1 - 2 * labels)
    return float(np.sum(1.0 - np.mean(np.logaddexp(0.0, -nats), axis=0) / np.log(2.0)))


def half_information_offset(bits, snr_db, step_db=0.25, limit_db=30.0):
    """Smallest N0 offset above the channel's at which the GMI falls to half of that at the channel's N0."""
    full = gmi_at(bits, snr_db, 0.0)
    offset = 0.0
    while offset < limit_db:
        offset += step_db
        if gmi_at(bits, snr_db, offset) <= 0.5 * full:
            return offset
    return limit_db
