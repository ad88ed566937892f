# =============================================================================
# frame.py : superframe, known symbols and Gray constellations
# =============================================================================
from dataclasses import dataclass
from functools import lru_cache

import numpy as np

from .beat import BITS_PER_DIM, QPSK_AMP, SYM_RMS, TRAIN_LEN

# =============================================================================
# Sequence constants
# =============================================================================
# Training codes, bit 2t the I bit and bit 2t + 1 the Q bit of symbol t
TRAIN_BITS = (
    0xFF45D75305EB902BEB33CB7763957D82,
    0x652B32FCB78D898683F800461DEC91A1,
)
PILOT_SEED = (0x1A5, 0x0F3)
PILOT_LFSR_W = 9

KIND_DATA = 0
KIND_TRAIN = 1
KIND_PILOT = 2

FIXED_LEVELS = (
    (362,),
    (162, 486),
    (79, 237, 395, 553),
    (39, 118, 196, 275, 353, 432, 510, 589),
)


# =============================================================================
# Known sequences
# =============================================================================
def lfsr_bits(seed, width, tap_high, tap_low, count):
    """New bits of a Fibonacci LFSR, b = s[tap_high] ^ s[tap_low], shifted in at the bottom."""
    state = seed
    bits = []
    for _ in range(count):
        new_bit = ((state >> tap_high) ^ (state >> tap_low)) & 1
        state = ((state << 1) | new_bit) & ((1 << width) - 1)
        bits.append(new_bit)
    return bits


def codes_from_bits(bits):
    """Pairs of new bits, i first, as 2-bit codes {q, i}."""
    return [bits[2 * index] | (bits[2 * index + 1] << 1) for index in range(len(bits) // 2)]


@lru_cache(maxsize=None)
def training_codes(pol):
    bits = [(TRAIN_BITS[pol] >> index) & 1 for index in range(2 * TRAIN_LEN)]
    return tuple(codes_from_bits(bits))


@lru_cache(maxsize=None)
def pilot_codes(pol, count):
    bits = lfsr_bits(PILOT_SEED[pol], PILOT_LFSR_W, 8, 4, 2 * count)
    return tuple(codes_from_bits(bits))


def known_point(code):
    """Fixed-point QPSK point of a 2-bit code {q, i}."""
    real = QPSK_AMP if code & 1 else -QPSK_AMP
    imag = QPSK_AMP if code & 2 else -QPSK_AMP
    return real, imag


def known_point_exact(code):
    amplitude = SYM_RMS / np.sqrt(2.0)
    real = amplitude if code & 1 else -amplitude
    imag = amplitude if code & 2 else -amplitude
    return complex(real, imag)


# =============================================================================
# Constellations
# =============================================================================
def gray_to_binary(gray):
    value = gray
    shift = gray >> 1
    while shift:
        value ^= shift
        shift >>= 1
    return value


def binary_to_gray(value):
    return value ^ (value >> 1)


def level_spacing(fmt):
    """Exact level spacing d at RMS amplitude 512."""
    bits = BITS_PER_DIM[fmt]
    return SYM_RMS * np.sqrt(3.0 / (2.0 * (2 ** (2 * bits) - 1)))


def level_index_of_group(group_bits):
    """Level index i of a group of bits, MSB first, read as a Gray code."""
    gray = 0
    for bit in group_bits:
        gray = (gray << 1) | int(bit)
    return gray_to_binary(gray)


@lru_cache(maxsize=None)
def level_tables(fmt):
    """Per-dimension level by Gray group value, exact and fixed."""
    bits = BITS_PER_DIM[fmt]
    size = 1 << bits
    spacing = level_spacing(fmt)
    fixed_positive = FIXED_LEVELS[fmt]
    exact = np.zeros(size)
    fixed = np.zeros(size, dtype=np.int64)
    for gray in range(size):
        index = gray_to_binary(gray)
        exact[gray] = (2 * index - size + 1) * spacing
        magnitude = abs(2 * index - size + 1) // 2
        fixed[gray] = fixed_positive[magnitude] if index >= size // 2 else -fixed_positive[magnitude]
    return exact, fixed


def group_values(bits, fmt):
    """Gray group values of the I and Q halves of labels, bits shaped [..., 2m]."""
    per_dim = BITS_PER_DIM[fmt]
    bits = np.asarray(bits, dtype=np.int64)
    weights = 1 << np.arange(per_dim - 1, -1, -1)
    group_i = (bits[..., :per_dim] * weights).sum(axis=-1)
    group_q = (bits[..., per_dim:] * weights).sum(axis=-1)
    return group_i, group_q


def map_exact(bits, fmt):
    exact, _ = level_tables(fmt)
    group_i, group_q = group_values(bits, fmt)
    return exact[group_i] + 1j * exact[group_q]


def map_fixed(bits, fmt):
    _, fixed = level_tables(fmt)
    group_i, group_q = group_values(bits, fmt)
    return fixed[group_i], fixed[group_q]


def constellation_exact(fmt):
    """Every point of a format, indexed by label value with b0 as the MSB."""
    per_dim = BITS_PER_DIM[fmt]
    count = 1 << (2 * per_dim)
    labels = ((np.arange(count)[:, None] >> np.arange(2 * per_dim - 1, -1, -1)) & 1)
    return map_exact(labels, fmt), labels


# =============================================================================
# Superframe layout
# =============================================================================
@dataclass(frozen=True)
class FrameLayout:
    p: int
    m: int

    @property
    def length(self):
        return self.p * self.m

    @property
    def grid_points(self):
        return self.m

    def kinds(self):
        return _layout_tables(self.p, self.m)[0]

    def known_codes(self, pol):
        return _layout_tables(self.p, self.m)[1 + pol]

    def pilot_positions(self):
        return np.arange(0, self.length, self.p)

    def data_positions(self):
        return np.flatnonzero(self.kinds() == KIND_DATA)

    def data_count(self):
        return int(np.count_nonzero(self.kinds() == KIND_DATA))


@lru_cache(maxsize=32)
def _layout_tables(p, m):
    length = p * m
    kinds = np.zeros(length, dtype=np.int8)
    kinds[:TRAIN_LEN] = KIND_TRAIN
    outside = [position for position in range(0, length, p) if position >= TRAIN_LEN]
    kinds[outside] = KIND_PILOT
    codes = []
    for pol in range(2):
        table = np.full(length, -1, dtype=np.int64)
        table[:TRAIN_LEN] = training_codes(pol)
        table[outside] = pilot_codes(pol, len(outside))
        codes.append(table)
    kinds.setflags(write=False)
    for table in codes:
        table.setflags(write=False)
    return kinds, codes[0], codes[1]
