# =============================================================================
# phase_dd_model.py : derotation, hard decisions and DD error of phase output
# =============================================================================
import math
from functools import lru_cache

SYM_W = 12
SYM_MIN = -(1 << (SYM_W - 1))
SYM_MAX = (1 << (SYM_W - 1)) - 1
PHASE_MASK = 0xFFFF
ERROR_W = 16
ERROR_MIN = -(1 << (ERROR_W - 1))
ERROR_MAX = (1 << (ERROR_W - 1)) - 1
KNOWN_AMP = 362

# Positive levels of each format, 12-bit symbol scale
POSITIVE_LEVELS = {
    0: (362,),
    1: (162, 486),
    2: (79, 237, 395, 553),
    3: (39, 118, 196, 275, 353, 432, 510, 589),
}


def saturate(value, bits):
    return max(-(1 << (bits - 1)), min((1 << (bits - 1)) - 1, value))


# =============================================================================
# Shared modules
# =============================================================================
@lru_cache(maxsize=None)
def quarter_table():
    return tuple(math.floor(2.0**18 * math.sin(math.pi / 2.0 * (k + 0.5) / 1024.0) + 0.5) for k in range(1024))


def sincos(phase, out_w=16):
    """Cosine and sine of a 16-bit phase, 1.0 at 2^(out_w - 1)."""
    table = quarter_table()
    phase &= PHASE_MASK
    quadrant = phase >> 14
    index = (phase >> 4) & 1023
    shift = 19 - out_w
    top = (1 << (out_w - 1)) - 1
    rounding = 1 << (shift - 1) if shift else 0
    magnitude_sin = min((table[index] + rounding) >> shift, top)
    magnitude_cos = min((table[1023 - index] + rounding) >> shift, top)
    return {
        0: (magnitude_cos, magnitude_sin),
        1: (-magnitude_sin, magnitude_cos),
        2: (-magnitude_cos, -magnitude_sin),
        3: (magnitude_sin, -magnitude_cos),
    }[quadrant]


def cmul(a_re, a_im, b_re, b_im, shift, p_w):
    """Complex product, rounded half up at the shift and saturated to p_w bits."""
    rounding = 1 << (shift - 1) if shift else 0
    real = (a_re * b_re - a_im * b_im + rounding) >> shift
    imag = (a_re * b_im + a_im * b_re + rounding) >> shift
    return saturate(real, p_w), saturate(imag, p_w)


# =============================================================================
# Derotation and decisions
# =============================================================================
@lru_cache(maxsize=None)
def levels(fmt):
    positive = POSITIVE_LEVELS[fmt]
    return tuple(-level for level in reversed(positive)) + positive


@lru_cache(maxsize=None)
def ties(fmt):
    """Values exactly between two adjacent levels, where the sum is even."""
    table = levels(fmt)
    return tuple((low + high) // 2 for low, high in zip(table, table[1:]) if (low + high) % 2 == 0)


def derotate(y_i, y_q, neg_phase):
    cosine, sine = sincos(neg_phase)
    return cmul(y_i, y_q, cosine, sine, 15, SYM_W)


def decide(value, fmt):
    """Nearest level, the upper one of two at the same distance."""
    return min(levels(fmt), key=lambda level: (abs(value - level), -level))


# =============================================================================
# Decision-directed error
# =============================================================================
def reference(point, ref_scale):
    return point + ((point * ref_scale + (1 << 8)) >> 9)


def negate_saturated(value):
    return ERROR_MAX if value == ERROR_MIN else -value


def dd_errors(symbols, decisions, phases, reg_phase, grid, grid_codes, hypothesis, ref_scale):
    """Error of each output, in output order, from the regressor lane's values.

    symbols and decisions hold (I, Q) and phases the final phase, one per
    polarization. grid_codes are the {q, i} codes of the X and Y grid points.
    """
    frame = []
    for pol in range(2):
        if grid:
            code = grid_codes[pol]
            point = (KNOWN_AMP if code & 1 else -KNOWN_AMP, KNOWN_AMP if code & 2 else -KNOWN_AMP)
        else:
            point = decisions[pol]
        error_i = symbols[pol][0] - reference(point[0], ref_scale)
        error_q = symbols[pol][1] - reference(point[1], ref_scale)
        assert -(1 << 12) <= error_i < (1 << 12) and -(1 << 12) <= error_q < (1 << 12)
        cosine, sine = sincos((phases[pol] + reg_phase) & PHASE_MASK)
        rotated_i, rotated_q = cmul(error_i, error_q, cosine, sine, 15, ERROR_W)
        if hypothesis & 2:
            rotated_q = negate_saturated(rotated_q)
        frame.append((rotated_i, rotated_q))
    if hypothesis & 1:
        frame.reverse()
    return frame


def pack_errors(frame):
    word = 0
    for output, (error_i, error_q) in enumerate(frame):
        word |= ((error_q & 0xFFFF) << 16 | (error_i & 0xFFFF)) << (32 * output)
    return word


def held_scales(generator, cycles, change_rate):
    """REF_SCALE held from cycle to cycle and changed at random cycles."""
    values = []
    value = generator.getrandbits(6)
    for _ in range(cycles):
        if generator.random() < change_rate:
            value = (value + generator.randrange(1, 64)) % 64
        values.append(value)
    return values
