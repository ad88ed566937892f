# =============================================================================
# em.py : bit-true model of prior interpolation and EM
# =============================================================================
from dataclasses import dataclass
from functools import lru_cache

import numpy as np

from . import frame
from .beat import MAX_LANES, POLS

LATENCY = 58
ITERATION_STAGES = 3
KNOWN_LEVEL = 2896
SPACING = (724, 324, 158, 79)
TWO_OVER_PI = 41722
# m_llr_scale carries REC_LLR_SCALE / 16
LLR_SCALE_SHIFT = 4


# =============================================================================
# Shared tables
# =============================================================================
@lru_cache(maxsize=None)
def sincos_table():
    index = np.arange(1024)
    return np.floor(2.0**18 * np.sin(np.pi / 2.0 * (index + 0.5) / 1024.0) + 0.5).astype(np.int64)


def sincos(phase, out_w=16):
    """pkd_sincos: cosine and sine of 16-bit phases, 1.0 at 2^(out_w - 1)."""
    phase = np.asarray(phase, dtype=np.int64) & 0xFFFF
    table = sincos_table()
    shift = 19 - out_w
    top = (1 << (out_w - 1)) - 1
    quadrant = phase >> 14
    index = (phase >> 4) & 1023
    rounding = (1 << (shift - 1)) if shift > 0 else 0
    sine = np.minimum((table[index] + rounding) >> shift, top)
    cosine = np.minimum((table[1023 - index] + rounding) >> shift, top)
    first = quadrant == 0
    second = quadrant == 1
    third = quadrant == 2
    cos_out = np.where(first, cosine, np.where(second, -sine, np.where(third, -cosine, sine)))
    sin_out = np.where(first, sine, np.where(second, cosine, np.where(third, -sine, -cosine)))
    return cos_out, sin_out


def recip_shift_width(in_w):
    for limit, width in ((4, 2), (8, 3), (16, 4), (32, 5)):
        if in_w <= limit:
            return width
    raise ValueError("pkd_recip takes at most 32 bits")


@lru_cache(maxsize=None)
def recip_table(mantissa_w):
    fraction = np.arange(512, dtype=np.int64)
    divisor = 1024 + 2 * fraction + 1
    return ((1 << (mantissa_w + 11)) + divisor) // (2 * divisor)


def recip(value, in_w=19, out_w=20):
    """pkd_recip: leading-one position e and mantissa of 1/value."""
    mantissa_w = out_w - recip_shift_width(in_w)
    value = np.maximum(np.asarray(value, dtype=np.int64), 1)
    exponent = np.floor(np.log2(value.astype(np.float64))).astype(np.int64)
    # log2 of a float can land one off near powers of two, so settle it exactly
    exponent = np.where((1 << exponent) > value, exponent - 1, exponent)
    exponent = np.where((1 << (exponent + 1)) <= value, exponent + 1, exponent)
    fraction = np.where(
        exponent >= 9,
        (value >> np.maximum(exponent - 9, 0)) & 511,
        (value << np.maximum(9 - exponent, 0)) & 511,
    )
    return exponent, recip_table(mantissa_w)[fraction]


@lru_cache(maxsize=None)
def weight_table():
    index = np.arange(1024)
    return np.floor(2.0**15 * np.exp(-(index + 0.5) / 64.0) + 0.5).astype(np.int64)


@lru_cache(maxsize=None)
def normalizer_table():
    half = 513 + 2 * np.arange(512, dtype=np.int64)
    return ((1 << 25) + half) // (2 * half)


@lru_cache(maxsize=None)
def axis_levels(fmt):
    positive = np.array(frame.FIXED_LEVELS[fmt], dtype=np.int64)
    return np.concatenate([-positive[::-1], positive])


@lru_cache(maxsize=None)
def thresholds(fmt):
    levels = axis_levels(fmt)
    midpoints = 4 * (levels[:-1] + levels[1:])
    values = np.empty(2 * len(levels) - 1, dtype=np.int64)
    values[0::2] = 8 * levels
    values[1::2] = midpoints
    return values, midpoints


def clamp(value, low, high):
    return np.minimum(np.maximum(value, low), high)


def sat16(value):
    return clamp(value, -32768, 32767)


def wrap16(value):
    return ((np.asarray(value, dtype=np.int64) + 32768) & 0xFFFF) - 32768


POWERS_OF_TWO = np.left_shift(np.int64(1), np.arange(63, dtype=np.int64))


def bit_length(value):
    """Position of the leading one plus one, zero for zero, elementwise."""
    return np.searchsorted(POWERS_OF_TWO, np.asarray(value, dtype=np.int64), side="right")


def mantissa(value, width):
    """value >> h and h, with h = max(0, bitlength(value) - width)."""
    value = np.asarray(value, dtype=np.int64)
    shift = np.maximum(bit_length(value) - width, 0)
    return value >> shift, shift


# =============================================================================
# Row constants and prior
# =============================================================================
def ratio_scale(llr_scale, fmt):
    """Mantissa Kc and shift hK of K, which is close to 2^20·D/N0."""
    ls = np.minimum((np.asarray(llr_scale, dtype=np.int64) + 128) >> 8, (1 << 20) - 1)
    return mantissa((ls * SPACING[fmt] + 32) >> 6, 16)


def prior(n, mean, delta, j0, j1, v0, v1, v2):
    """Prior mean μp, the variance mantissa am and shift ea, and b, per lane."""
    n = np.asarray(n, dtype=np.int64)
    j = j0 + n * j1
    jq = np.minimum((j + 256) >> 9, 65535)
    mu = (mean + ((jq * delta + (1 << 14)) >> 15)) & 0xFFFF
    jsq = np.minimum((jq * jq + (1 << 14)) >> 15, 65535)
    v2m, v2_shift = mantissa((np.asarray(v2, dtype=np.int64) + 128) >> 8, 16)
    an19 = v0 + n * v1 - ((((jsq * v2m) << v2_shift) + 64) >> 7)
    a = np.minimum(np.maximum((an19 + 128) >> 8, 0), (1 << 20) - 1)
    am, a_shift = mantissa(a, 15)
    b = (am * TWO_OVER_PI + (1 << 15)) >> 16
    return mu, am, a_shift, b


# =============================================================================
# Iteration
# =============================================================================
def soft_axis(u, k_scale, k_shift, fmt, candidates):
    """Soft symbol on one axis, S12.3, from derotated values u in S12.3."""
    levels = axis_levels(fmt)
    count = len(levels)
    steps, midpoints = thresholds(fmt)
    p = np.searchsorted(steps, u, side="right")
    nearest = p >> 1
    below = (p + 1) >> 1

    def ratio(j):
        j = clamp(j, 0, count - 2)
        return clamp((u * k_scale - midpoints[j] * k_scale) >> (16 - k_shift), -65536, 65535)

    size = {0: 1, 1: 2, 2: 3, 3: 3}[candidates]
    if count == 2:
        size = min(size, 2)
    # the other candidates and their distance ratios, none for a size of 1
    others = []
    if size == 2:
        pair = clamp(below - 1, 0, count - 2)
        other = np.where(pair == nearest, pair + 1, pair)
        z = ratio(pair)
        others.append((other, np.where(other > nearest, -z, z)))
    elif size == 3:
        inside = (nearest > 0) & (nearest < count - 1)
        low = nearest == 0
        z_low = ratio(nearest - 1)
        z_at = ratio(nearest)
        z0 = ratio(np.zeros_like(nearest))
        z1 = ratio(np.ones_like(nearest))
        z_top = ratio(np.full_like(nearest, count - 2))
        z_next = ratio(np.full_like(nearest, count - 3))
        others.append((np.where(inside, nearest - 1, np.where(low, 1, count - 2)),
                       np.where(inside, z_low, np.where(low, -z0, z_top))))
        others.append((np.where(inside, nearest + 1, np.where(low, 2, count - 3)),
                       np.where(inside, -z_at, np.where(low, -z0 - z1, z_top + z_next))))

    weights = weight_table()
    weight_sum = 0
    weighted = 0
    for other, value in others:
        weight = weights[clamp(value, 0, 1023)]
        weight_sum = weight_sum + weight
        weighted = weighted + (levels[other] - levels[nearest]) * weight
    qs = (weighted + (1 << 11)) >> 12
    inverse = normalizer_table()[weight_sum >> 7]
    return 8 * levels[nearest] + ((qs * inverse + (1 << 14)) >> 15)


def em_iterations(y_i, y_q, known, known_i, known_q, mu, am, a_shift, b, k_scale, k_shift, fmt, candidates,
                  iterations):
    """θ after the three iteration stages, for arrays of lanes of one format."""
    y_i = np.asarray(y_i, dtype=np.int64)
    y_q = np.asarray(y_q, dtype=np.int64)
    theta = np.asarray(mu, dtype=np.int64) & 0xFFFF
    for stage in range(1, ITERATION_STAGES + 1):
        if stage > iterations:
            break
        d = wrap16(theta - mu)
        cosine, sine = sincos(theta)
        u_i = (y_i * cosine + y_q * sine + (1 << 11)) >> 12
        u_q = (y_q * cosine - y_i * sine + (1 << 11)) >> 12

        soft_i = soft_axis(u_i, k_scale, k_shift, fmt, candidates)
        soft_q = soft_axis(u_q, k_scale, k_shift, fmt, candidates)
        soft_i = np.where(known, known_i, soft_i)
        soft_q = np.where(known, known_q, soft_q)

        cr = u_i * soft_i + u_q * soft_q
        ci = u_q * soft_i - u_i * soft_q
        r = sat16((cr + (1 << 11)) >> 12)
        s = sat16((ci + (1 << 11)) >> 12)
        denominator = ((1 << 23) + ((am * np.maximum(r, 0)) << a_shift) + (1 << 11)) >> 12
        numerator = ((b * s) << a_shift) - 512 * d
        exponent, inverse = recip(denominator, 24, 20)
        scaled = sat16(numerator >> (exponent - 2))
        theta = (theta + ((scaled * inverse + (1 << 14)) >> 15)) & 0xFFFF
    return theta


# =============================================================================
# Rows
# =============================================================================
def known_levels(code):
    code = np.asarray(code, dtype=np.int64)
    return np.where(code & 1, KNOWN_LEVEL, -KNOWN_LEVEL), np.where(code & 2, KNOWN_LEVEL, -KNOWN_LEVEL)


@dataclass
class EmRow:
    beat: object
    phase: np.ndarray
    llr_scale: int

    @property
    def tag(self):
        return self.beat.tag


def lane_records(tag, lanes):
    """Record index (0 head, 1 next) and position n of every lane."""
    lane = np.arange(lanes)
    use_next = np.zeros(lanes, dtype=bool)
    if tag.grid and tag.grid_lane != 0:
        use_next = lane >= tag.grid_lane
    return use_next, np.where(use_next, lane - tag.grid_lane, (tag.block_ofs + lane) % 256)


def lane_epochs(tag, previous, lanes):
    """Epoch of every lane; lanes before a superframe start keep the previous row's."""
    epochs = np.full(lanes, tag.epoch, dtype=np.int64)
    if tag.sf_start and previous is not None and previous[1] == tag.gen:
        epochs[: tag.sf_lane] = previous[0]
    return epochs


def row_known(tag, lanes):
    """Known flag and codes [pol, lane] of a row's training and pilot lanes."""
    known = np.zeros(lanes, dtype=bool)
    codes = np.zeros((POLS, lanes), dtype=np.int64)
    train_lanes = [lane for lane in range(lanes) if (tag.train_mask >> lane) & 1]
    lowest = min(train_lanes) if train_lanes else 0
    for lane in range(lanes):
        if lane in train_lanes:
            index = (tag.train_index + lane - lowest) % 64
            known[lane] = True
            for pol in range(POLS):
                codes[pol, lane] = frame.training_codes(pol)[index]
        elif tag.grid and lane == tag.grid_lane:
            known[lane] = True
            codes[0, lane] = tag.grid_sym_x
            codes[1, lane] = tag.grid_sym_y
    return known, codes


class EmModel:
    """pkd_em on rows released by the store."""

    def __init__(self, lanes=MAX_LANES):
        self.lanes = lanes
        self.previous = None

    def row(self, sym_beat, rec_head, rec_next, banks):
        tag = sym_beat.tag
        lanes = self.lanes
        epochs = lane_epochs(tag, self.previous, lanes)
        self.previous = (tag.epoch, tag.gen)
        use_next, n = lane_records(tag, lanes)
        known, codes = row_known(tag, lanes)

        def field(name):
            return np.where(use_next, getattr(rec_next, name), getattr(rec_head, name)).astype(np.int64)

        # D and the midpoints follow the format of each record's lanes
        head_format = banks[int(epochs[0])].format
        next_format = banks[tag.epoch].format
        next_scale, next_shift = ratio_scale(rec_next.llr_scale, next_format)
        head_scale, head_shift = ratio_scale(rec_head.llr_scale, head_format)
        k_scale = np.where(use_next, next_scale, head_scale)
        k_shift = np.where(use_next, next_shift, head_shift)
        mean = np.stack([field("mean_x"), field("mean_y")])
        delta = np.stack([field("delta_x"), field("delta_y")])
        mu, am, a_shift, b = prior(n, mean, delta, field("j0"), field("j1"), field("v0"), field("v1"),
                                   field("v2"))
        known_i, known_q = known_levels(codes)

        # both polarizations at once, one call per epoch
        phase = np.zeros((POLS, lanes), dtype=np.int64)
        for epoch in (0, 1):
            chosen = epochs == epoch
            if not chosen.any():
                continue
            settings = banks[epoch]
            phase[:, chosen] = em_iterations(
                sym_beat.i[:, chosen], sym_beat.q[:, chosen], known[chosen], known_i[:, chosen],
                known_q[:, chosen], mu[:, chosen], am[chosen], a_shift[chosen], b[chosen], k_scale[chosen],
                k_shift[chosen], settings.format, settings.em_cand, settings.em_iter,
            )
        return EmRow(sym_beat, phase, int(rec_head.llr_scale) >> LLR_SCALE_SHIFT)
