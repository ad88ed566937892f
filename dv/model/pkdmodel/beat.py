# =============================================================================
# beat.py : beats, tags, settings banks, records and bus packing
# =============================================================================
from dataclasses import dataclass, field, fields
from functools import lru_cache
from typing import ClassVar

import numpy as np

# =============================================================================
# Sizes
# =============================================================================
POLS = 2
MAX_LANES = 16
LANE_W = 4
IN_W = 8
SMP_W = 10
SYM_W = 12
PHASE_W = 16
LLR_W = 5
LLR_SLOTS = 8
LLR_MAX = 15
TAP_W = 16
MAX_TAPS = 15
SYM_RMS = 512
QPSK_AMP = 362
TRAIN_LEN = 64
FLIP_SYMBOLS = 8192
BSEQ_W = 10
GEN_W = 3
STORE_BEATS = 128
P_MIN = 16
P_MAX = 256
L_MAX = 32768

FMT_QPSK = 0
FMT_QAM16 = 1
FMT_QAM64 = 2
FMT_QAM256 = 3
BITS_PER_DIM = (1, 2, 3, 4)


# =============================================================================
# Integer helpers
# =============================================================================
def mask(width):
    return (1 << width) - 1


def to_signed(value, width):
    value &= mask(width)
    return value - (1 << width) if value >> (width - 1) else value


def to_unsigned(value, width):
    return int(value) & mask(width)


def wrap_phase(value):
    return to_signed(int(value), PHASE_W)


@lru_cache(maxsize=None)
def bit_weights(width):
    return np.int64(1) << np.arange(width, dtype=np.int64)


def pack_elements(values, width):
    values = np.asarray(values, dtype=np.int64).ravel()
    if width in (8, 16, 32):
        raw = values.astype(f"<u{width // 8}").tobytes()
    else:
        bits = (values[:, None] >> np.arange(width)) & 1
        raw = np.packbits(bits.astype(np.uint8).ravel(), bitorder="little").tobytes()
    return int.from_bytes(raw, "little")


def unpack_elements(word, width, count, signed=True):
    total = width * count
    raw = (int(word) & mask(total)).to_bytes((total + 7) // 8, "little")
    if width in (8, 16, 32):
        kind = "i" if signed else "u"
        return np.frombuffer(raw, dtype=f"<{kind}{width // 8}").astype(np.int64)
    bits = np.unpackbits(np.frombuffer(raw, dtype=np.uint8), bitorder="little", count=total)
    out = bits.reshape(count, width).astype(np.int64) @ bit_weights(width)
    if signed:
        out -= (out >> (width - 1)) << width
    return out


def pack_complex(real, imag, width):
    # {Q, I} with I in the low half
    real = np.asarray(real, dtype=np.int64).ravel()
    imag = np.asarray(imag, dtype=np.int64).ravel()
    flat = np.empty(2 * min(len(real), len(imag)), dtype=np.int64)
    flat[0::2] = real[: len(flat) // 2]
    flat[1::2] = imag[: len(flat) // 2]
    return pack_elements(flat, width)


def unpack_complex(word, width, count):
    flat = unpack_elements(word, width, 2 * count, signed=True)
    return flat[0::2].copy(), flat[1::2].copy()


# =============================================================================
# Lane rule
# =============================================================================
def lane_run(head_lane, count, lanes=MAX_LANES):
    """Mask of count consecutive lanes from head_lane, wrapping at lanes."""
    run = 0
    for offset in range(count):
        run |= 1 << ((head_lane + offset) % lanes)
    return run


def lanes_in_order(head_lane, lane_valid, lanes=MAX_LANES):
    """Valid lanes in symbol order, earliest first."""
    order = []
    for offset in range(lanes):
        lane = (head_lane + offset) % lanes
        if (lane_valid >> lane) & 1:
            order.append(lane)
    return order


def is_lane_run(head_lane, lane_valid, lanes=MAX_LANES):
    count = bin(lane_valid).count("1")
    return count > 0 and lane_valid == lane_run(head_lane, count, lanes)


# =============================================================================
# Bit-field records
# =============================================================================
class BitRecord:
    """Dataclass base whose fields are packed LSB first in declaration order."""

    LAYOUT = ()
    SIGNED = ()

    @classmethod
    def width(cls):
        return sum(bits for _, bits in cls.LAYOUT)

    @classmethod
    def offsets(cls):
        table = {}
        position = 0
        for name, bits in cls.LAYOUT:
            table[name] = (position + bits - 1, position)
            position += bits
        return table

    def pack(self):
        word = 0
        position = 0
        for name, bits in self.LAYOUT:
            value = int(getattr(self, name))
            if name not in self.SIGNED and not 0 <= value <= mask(bits):
                raise ValueError(f"{type(self).__name__}.{name}={value} does not fit {bits} bits")
            if name in self.SIGNED and not -(1 << (bits - 1)) <= value < (1 << bits):
                raise ValueError(f"{type(self).__name__}.{name}={value} does not fit {bits} bits")
            word |= (value & mask(bits)) << position
            position += bits
        return word

    @classmethod
    def unpack(cls, word):
        word = int(word)
        values = {}
        position = 0
        for name, bits in cls.LAYOUT:
            value = (word >> position) & mask(bits)
            if name in cls.SIGNED:
                value = to_signed(value, bits)
            values[name] = value
            position += bits
        return cls(**values)

    def replace(self, **changes):
        values = {item.name: getattr(self, item.name) for item in fields(self)}
        values.update(changes)
        return type(self)(**values)


# =============================================================================
# Frame tag
# =============================================================================
@dataclass
class Tag(BitRecord):
    lane_valid: int = 0
    head_lane: int = 0
    sync: int = 0
    sf_start: int = 0
    sf_lane: int = 0
    train_mask: int = 0
    train_index: int = 0
    grid: int = 0
    grid_lane: int = 0
    grid_sym_x: int = 0
    grid_sym_y: int = 0
    block_ofs: int = 0
    block_seq: int = 0
    epoch: int = 0
    gen: int = 0

    LAYOUT = (
        ("lane_valid", 16),
        ("head_lane", 4),
        ("sync", 1),
        ("sf_start", 1),
        ("sf_lane", 4),
        ("train_mask", 16),
        ("train_index", 6),
        ("grid", 1),
        ("grid_lane", 4),
        ("grid_sym_x", 2),
        ("grid_sym_y", 2),
        ("block_ofs", 8),
        ("block_seq", 10),
        ("epoch", 1),
        ("gen", 3),
    )

    def defined(self):
        """Copy with only the fields that hold while sync is low."""
        if self.sync:
            return self
        return Tag(
            lane_valid=self.lane_valid,
            head_lane=self.head_lane,
            epoch=self.epoch,
            gen=self.gen,
        )


TAG_W = Tag.width()


# =============================================================================
# Settings bank
# =============================================================================
@dataclass
class Settings(BitRecord):
    format: int = FMT_QAM64
    p: int = 32
    m: int = 64
    k: int = 2
    em_iter: int = 2
    em_cand: int = 1
    ma_len: int = 7
    eq_taps: int = 15
    pn_var: int = 2698608
    recip_p: int = 65536

    LAYOUT = (
        ("format", 2),
        ("p", 9),
        ("m", 12),
        ("k", 3),
        ("em_iter", 2),
        ("em_cand", 2),
        ("ma_len", 5),
        ("eq_taps", 4),
        ("pn_var", 24),
        ("recip_p", 18),
    )

    @property
    def length(self):
        return self.m * self.p

    @property
    def bits_per_dim(self):
        return BITS_PER_DIM[self.format]

    def with_recip(self):
        """Copy with RECIP_P as the commit computes it, round(2^21 / P)."""
        if self.p == 0:
            # a refused set, whose quotient is never stored
            return self.replace(recip_p=0)
        return self.replace(recip_p=min(((1 << 22) // self.p + 1) >> 1, (1 << 18) - 1))


CFG_W = Settings.width()


# =============================================================================
# Kalman record
# =============================================================================
@dataclass
class Record(BitRecord):
    block_seq: int = 0
    gen: int = 0
    epoch: int = 0
    mean_x: int = 0
    delta_x: int = 0
    mean_y: int = 0
    delta_y: int = 0
    j0: int = 0
    j1: int = 0
    v0: int = 0
    v1: int = 0
    v2: int = 0
    llr_scale: int = 0

    LAYOUT = (
        ("block_seq", 10),
        ("gen", 3),
        ("epoch", 1),
        ("mean_x", 16),
        ("delta_x", 16),
        ("mean_y", 16),
        ("delta_y", 16),
        ("j0", 24),
        ("j1", 24),
        ("v0", 24),
        ("v1", 24),
        ("v2", 30),
        ("llr_scale", 28),
    )
    SIGNED = ("mean_x", "delta_x", "mean_y", "delta_y")


REC_W = Record.width()


# =============================================================================
# Output tuser
# =============================================================================
@dataclass
class Tuser(BitRecord):
    lane_valid: int = 0
    pilot: int = 0
    sf_start: int = 0
    sf_lane: int = 0
    format: int = 0
    discard: int = 0

    LAYOUT = (
        ("lane_valid", 16),
        ("pilot", 16),
        ("sf_start", 1),
        ("sf_lane", 4),
        ("format", 2),
        ("discard", 1),
    )


TUSER_W = Tuser.width()


# =============================================================================
# Input and conditioned beats
# =============================================================================
@dataclass
class SampleBeat:
    """2·LANES samples per polarization, index [pol, sample]."""

    WIDTH: ClassVar[int] = IN_W

    i: np.ndarray
    q: np.ndarray

    @property
    def lanes(self):
        return self.i.shape[1] // 2

    def pack(self):
        return pack_complex(self.i, self.q, self.WIDTH)

    @classmethod
    def unpack(cls, word, lanes=MAX_LANES):
        count = POLS * 2 * lanes
        real, imag = unpack_complex(word, cls.WIDTH, count)
        return cls(real.reshape(POLS, 2 * lanes), imag.reshape(POLS, 2 * lanes))


@dataclass
class InputBeat(SampleBeat):
    """Raw input samples."""

    WIDTH: ClassVar[int] = IN_W

    def to_bytes(self):
        return self.pack().to_bytes(POLS * 2 * self.lanes * 2, "little")


@dataclass
class CondBeat(SampleBeat):
    """Conditioned samples."""

    WIDTH: ClassVar[int] = SMP_W


# =============================================================================
# T/2 and symbol beats
# =============================================================================
@dataclass
class HalfBeat:
    """T/2 samples, index [pol, lane, half], half 0 the earlier."""

    i: np.ndarray
    q: np.ndarray
    lane_valid: int = 0
    head_lane: int = 0

    @property
    def lanes(self):
        return self.i.shape[1]

    def pack(self):
        return pack_complex(self.i, self.q, SMP_W)

    @classmethod
    def unpack(cls, word, lane_valid=0, head_lane=0, lanes=MAX_LANES):
        count = POLS * lanes * 2
        real, imag = unpack_complex(word, SMP_W, count)
        return cls(
            real.reshape(POLS, lanes, 2),
            imag.reshape(POLS, lanes, 2),
            lane_valid,
            head_lane,
        )

    def symbol_order(self):
        return lanes_in_order(self.head_lane, self.lane_valid, self.lanes)


@dataclass
class SymBeat:
    """Symbols, index [pol, lane], with the lane run and an optional tag."""

    i: np.ndarray
    q: np.ndarray
    lane_valid: int = 0
    head_lane: int = 0
    tag: Tag = None

    @property
    def lanes(self):
        return self.i.shape[1]

    def pack(self):
        return pack_complex(self.i, self.q, SYM_W)

    @classmethod
    def unpack(cls, word, lane_valid=0, head_lane=0, lanes=MAX_LANES, tag=None):
        count = POLS * lanes
        real, imag = unpack_complex(word, SYM_W, count)
        return cls(real.reshape(POLS, lanes), imag.reshape(POLS, lanes), lane_valid, head_lane, tag)

    def symbol_order(self):
        return lanes_in_order(self.head_lane, self.lane_valid, self.lanes)

    def masked(self):
        """Copy with the lanes outside lane_valid cleared, for comparison."""
        keep = np.array([(self.lane_valid >> lane) & 1 for lane in range(self.lanes)], dtype=bool)
        return SymBeat(
            np.where(keep, self.i, 0),
            np.where(keep, self.q, 0),
            self.lane_valid,
            self.head_lane,
            self.tag,
        )


# =============================================================================
# Phase and LLR beats
# =============================================================================
def pack_phases(phase):
    """Phase beat, index [pol, lane]."""
    return pack_elements(np.asarray(phase).ravel(), PHASE_W)


def unpack_phases(word, lanes=MAX_LANES):
    return unpack_elements(word, PHASE_W, POLS * lanes, signed=True).reshape(POLS, lanes)


@dataclass
class LlrBeat:
    """LLRs, index [pol, lane, slot], with tuser and tlast."""

    llr: np.ndarray
    tuser: Tuser = field(default_factory=Tuser)
    tlast: int = 0

    @property
    def lanes(self):
        return self.llr.shape[1]

    def pack(self):
        return pack_elements(self.llr.ravel(), LLR_W)

    @classmethod
    def unpack(cls, word, tuser=0, tlast=0, lanes=MAX_LANES):
        llr = unpack_elements(word, LLR_W, POLS * lanes * LLR_SLOTS, signed=True)
        return cls(llr.reshape(POLS, lanes, LLR_SLOTS), Tuser.unpack(tuser), int(tlast))


# =============================================================================
# Equalizer tap bus
# =============================================================================
def pack_taps(tap_i, tap_q):
    """Tap bus, index [output, input, tap] with 0 for X and 1 for Y."""
    return pack_complex(tap_i, tap_q, TAP_W)


def unpack_taps(word):
    real, imag = unpack_complex(word, TAP_W, POLS * POLS * MAX_TAPS)
    return real.reshape(POLS, POLS, MAX_TAPS), imag.reshape(POLS, POLS, MAX_TAPS)


TAPS_W = POLS * POLS * MAX_TAPS * 2 * TAP_W


# =============================================================================
# Bus widths
# =============================================================================
def input_width(lanes):
    return POLS * 2 * lanes * 2 * IN_W


def cond_width(lanes):
    return POLS * 2 * lanes * 2 * SMP_W


def half_width(lanes):
    return POLS * lanes * 2 * 2 * SMP_W


def sym_width(lanes):
    return POLS * lanes * 2 * SYM_W


def phase_width(lanes):
    return POLS * lanes * PHASE_W


def llr_width(lanes):
    return POLS * lanes * LLR_SLOTS * LLR_W
