# =============================================================================
# test_beat.py : bus layouts against the shared include file
# =============================================================================
import re
from pathlib import Path

import numpy as np
import pytest

from pkdmodel import beat

DEFINES = Path(__file__).resolve().parents[3] / "rtl" / "pkd_defines.vh"


def read_defines():
    table = {}
    for line in DEFINES.read_text().splitlines():
        found = re.match(r"`define\s+PKD_(\w+)\s+(\S+)", line)
        if found:
            table[found.group(1)] = found.group(2)
    return table


def field_range(text):
    if ":" in text:
        high, low = text.split(":")
        return int(high), int(low)
    return int(text), int(text)


@pytest.mark.parametrize(
    "record, prefix, width_name",
    [
        (beat.Tag, "TAG_", "TAG_W"),
        (beat.Settings, "CFG_", "CFG_W"),
        (beat.Record, "REC_", "REC_W"),
        (beat.Tuser, "TUSER_", "TUSER_W"),
    ],
)
def test_layout_matches_include(record, prefix, width_name):
    defines = read_defines()
    assert record.width() == int(defines[width_name])
    offsets = record.offsets()
    named = {key[len(prefix):].lower(): value for key, value in defines.items()
             if key.startswith(prefix) and not key.endswith("_W")}
    assert set(named) == set(offsets)
    for name, text in named.items():
        assert offsets[name] == field_range(text), name
    # a field width macro, where the include has one, agrees with its range
    for key, value in defines.items():
        if key.startswith(prefix) and key.endswith("_W") and key != width_name:
            matches = [name for name in offsets if (prefix + name.upper()).startswith(key[:-2])]
            assert any(offsets[name][0] - offsets[name][1] + 1 == int(value) for name in matches), key


def test_scalar_constants_match_include():
    defines = read_defines()
    for name in ("IN_W", "SMP_W", "SYM_W", "PHASE_W", "LLR_W", "LLR_SLOTS", "LLR_MAX",
                 "TAP_W", "MAX_TAPS", "SYM_RMS", "QPSK_AMP", "TRAIN_LEN", "FLIP_SYMBOLS",
                 "BSEQ_W", "GEN_W", "STORE_BEATS", "P_MIN", "P_MAX", "L_MAX", "MAX_LANES"):
        assert getattr(beat, name) == int(defines[name]), name


def test_record_round_trip():
    rng = np.random.default_rng(3)
    for record in (beat.Tag, beat.Settings, beat.Record, beat.Tuser):
        for _ in range(50):
            word = int(rng.integers(0, 2**62)) | (int(rng.integers(0, 2**62)) << 62)
            word |= int(rng.integers(0, 2**62)) << 124
            word |= int(rng.integers(0, 2**62)) << 186
            word &= beat.mask(record.width())
            assert record.unpack(word).pack() == word


def test_record_signed_phases():
    record = beat.Record(mean_x=-1, delta_y=-32768)
    word = record.pack()
    assert (word >> 14) & 0xFFFF == 0xFFFF
    back = beat.Record.unpack(word)
    assert back.mean_x == -1 and back.delta_y == -32768


def test_settings_recip():
    assert beat.Settings(p=32).with_recip().recip_p == 65536
    assert beat.Settings(p=17).with_recip().recip_p == round(2**21 / 17)
    assert beat.Settings(p=16).with_recip().recip_p == 131072


@pytest.mark.parametrize("lanes", [4, 16])
def test_beat_offsets(lanes):
    rng = np.random.default_rng(lanes)
    raw_i = rng.integers(-128, 128, (2, 2 * lanes))
    raw_q = rng.integers(-128, 128, (2, 2 * lanes))
    word = beat.InputBeat(raw_i, raw_q).pack()
    assert word < 1 << beat.input_width(lanes)
    for pol in range(2):
        for sample in range(2 * lanes):
            offset = (pol * 2 * lanes + sample) * 16
            assert beat.to_signed(word >> offset, 8) == raw_i[pol, sample]
            assert beat.to_signed(word >> (offset + 8), 8) == raw_q[pol, sample]
    back = beat.InputBeat.unpack(word, lanes)
    assert np.array_equal(back.i, raw_i) and np.array_equal(back.q, raw_q)

    half_i = rng.integers(-512, 512, (2, lanes, 2))
    half_q = rng.integers(-512, 512, (2, lanes, 2))
    word = beat.HalfBeat(half_i, half_q).pack()
    for pol in range(2):
        for lane in range(lanes):
            for half in range(2):
                offset = ((pol * lanes + lane) * 2 + half) * 20
                assert beat.to_signed(word >> offset, 10) == half_i[pol, lane, half]
                assert beat.to_signed(word >> (offset + 10), 10) == half_q[pol, lane, half]

    sym_i = rng.integers(-2048, 2048, (2, lanes))
    sym_q = rng.integers(-2048, 2048, (2, lanes))
    word = beat.SymBeat(sym_i, sym_q).pack()
    for pol in range(2):
        for lane in range(lanes):
            offset = (pol * lanes + lane) * 24
            assert beat.to_signed(word >> offset, 12) == sym_i[pol, lane]
            assert beat.to_signed(word >> (offset + 12), 12) == sym_q[pol, lane]

    llr = rng.integers(-15, 16, (2, lanes, 8))
    word = beat.LlrBeat(llr).pack()
    for pol in range(2):
        for lane in range(lanes):
            for slot in range(8):
                offset = ((pol * lanes + lane) * 8 + slot) * 5
                assert beat.to_signed(word >> offset, 5) == llr[pol, lane, slot]


def test_tap_offsets():
    rng = np.random.default_rng(9)
    tap_i = rng.integers(-32768, 32768, (2, 2, 15))
    tap_q = rng.integers(-32768, 32768, (2, 2, 15))
    word = beat.pack_taps(tap_i, tap_q)
    assert word < 1 << 1920
    for output in range(2):
        for source in range(2):
            for tap in range(15):
                offset = ((output * 2 + source) * 15 + tap) * 32
                assert beat.to_signed(word >> offset, 16) == tap_i[output, source, tap]
                assert beat.to_signed(word >> (offset + 16), 16) == tap_q[output, source, tap]


def test_lane_run():
    assert beat.lane_run(14, 4) == 0b1100000000000011
    assert beat.lanes_in_order(14, 0b1100000000000011) == [14, 15, 0, 1]
    assert beat.is_lane_run(14, 0b1100000000000011)
    assert not beat.is_lane_run(0, 0b1100000000000011)
    assert beat.lane_run(3, 3, lanes=4) == 0b1011
