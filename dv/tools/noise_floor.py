#!/usr/bin/env python3
# =============================================================================
# noise_floor.py : receiver noise floor on a noiseless channel
# =============================================================================
import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from pkdmodel import accuracy, channel, twin_chain  # noqa: E402
from pkdmodel import demap as demap_module  # noqa: E402
from pkdmodel.beat import Settings  # noqa: E402
from pkdmodel.chain import Chain, Controls  # noqa: E402
from pkdmodel.cond import CondControls, InputCond  # noqa: E402
from pkdmodel.monitor import pilot_point  # noqa: E402
from pkdmodel.sync import SyncControls  # noqa: E402
from pkdmodel.timing import STEP_NOMINAL  # noqa: E402

FRONT_SYMBOLS = 40_000
FRONT_FROM = 15_000
MONITOR_SYMBOLS = 40_000
MONITOR_SKIP_PILOTS = 200
TIMING_OFFSET = 15.0 / 16.0

# (label, COND_CTRL.ENABLE), every case at the reset shifts
FRONT_CASES = (
    ("cubic interpolation, loops off", 0),
    ("DC loop alone", 1),
    ("AGC alone", 4),
    ("I/Q loop alone", 2),
    ("all loops", 7),
)


def db(value):
    return 10.0 * np.log10(value)


# =============================================================================
# Front end, bit-true conditioning and double-precision interpolation
# =============================================================================
def condition_bit_true(beats, lanes, enable):
    """Conditioned samples [pol, sample] and the beat at which the track phase began."""
    cond = InputCond(lanes)
    controls = CondControls(enable=enable)
    parts = []
    track_from = None
    for index, in_beat in enumerate(beats):
        out = cond.step(in_beat, controls)
        parts.append(out.i.astype(float) + 1j * out.q.astype(float))
        if track_from is None and cond.track:
            track_from = index
    return np.concatenate(parts, axis=1), track_from


def front_floor(lanes, seed):
    """Error power over signal power at the interpolator's symbol centres, X and Y."""
    config = channel.ChannelConfig(fmt=2, p=32, m=32, symbols=FRONT_SYMBOLS, seed=seed, snr_db=None,
                                   timing_offset=TIMING_OFFSET, lanes=lanes)
    output = channel.generate(config)
    positions = None
    rows = []
    for label, enable in FRONT_CASES:
        conditioned, track_from = condition_bit_true(output.beats, lanes, enable)
        if positions is None:
            positions = twin_chain.timing_positions(conditioned.shape[1], STEP_NOMINAL)
        centres = twin_chain.interpolate(conditioned, positions)[:, ::2]
        floors = []
        for pol in range(2):
            stop = min(centres.shape[1], output.tx_exact.shape[1]) - 50
            received = centres[pol, FRONT_FROM:stop]
            sent = output.tx_exact[pol, FRONT_FROM:stop]
            gain = np.vdot(sent, received) / np.vdot(sent, sent)
            floors.append(db(np.mean(np.abs(received - gain * sent) ** 2) / np.mean(np.abs(gain * sent) ** 2)))
        track_symbol = None if track_from is None else track_from * 15 * lanes // 16
        rows.append((label, floors, track_symbol))
    return rows


def loop_share(total, alone):
    """Power of a loop's own noise from the floor with it and the floor without it, in dB.

    None where the floor with the loop is not above the floor without it.
    """
    rest = 10.0 ** (total / 10.0) - 10.0 ** (alone / 10.0)
    return db(rest) if rest > 0 else None


def share_text(value):
    return "  none" if value is None else f"{value:6.1f}"


# =============================================================================
# Monitor, bit-true chain
# =============================================================================
def monitor_floor(lanes, seed, cond):
    """mean(u)^2 / (2 var(u)) of the pilots at the demapper input, X and Y, as a floor in dB."""
    config = channel.ChannelConfig(fmt=2, p=16, m=64, symbols=MONITOR_SYMBOLS, seed=seed, snr_db=None,
                                   timing_offset=TIMING_OFFSET, lanes=lanes, linewidth_ts=1e-4,
                                   jones=accuracy.ROTATION, frame_offset=123)
    output = channel.generate(config)
    settings = Settings(format=2, p=16, m=64, k=2, pn_var=accuracy.pn_var_register(1e-4))
    controls = Controls(cond=cond, sync=SyncControls(), n0_default=accuracy.n0_register(30.0))
    rows = []
    original = demap_module.DemapModel.row

    def recording_row(self, phase_row, *args, **kwargs):
        rows.append(phase_row)
        return original(self, phase_row, *args, **kwargs)

    demap_module.DemapModel.row = recording_row
    try:
        chain = Chain(lanes, settings, controls)
        for (out, source, tap), (real, imag) in accuracy.rotation_taps().items():
            chain.write_tap(out, source, tap, real, imag)
        chain.run(output.beats)
    finally:
        demap_module.DemapModel.row = original

    along = [[], []]
    for phase_row in rows:
        tag = phase_row.tag
        if not tag.sync or not tag.grid or not (tag.lane_valid >> tag.grid_lane) & 1:
            continue
        codes = np.array([tag.grid_sym_x, tag.grid_sym_y])
        known_i, known_q = pilot_point(codes)
        for pol in range(2):
            z_i = float(phase_row.beat.i[pol, tag.grid_lane])
            z_q = float(phase_row.beat.q[pol, tag.grid_lane])
            along[pol].append(np.sign(known_i[pol]) * z_i + np.sign(known_q[pol]) * z_q)
    floors = []
    for pol in range(2):
        values = np.array(along[pol][MONITOR_SKIP_PILOTS:])
        if len(values) < 100:
            raise RuntimeError(f"only {len(values)} pilots at the demapper, the chain did not lock")
        floors.append(-db(values.mean() ** 2 / (2.0 * values.var())))
    return floors


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lanes", type=int, action="append")
    parser.add_argument("--seed", type=int, default=5)
    parser.add_argument("--front-only", action="store_true")
    args = parser.parse_args()
    for lanes in args.lanes or [4, 16]:
        rows = front_floor(lanes, args.seed)
        base = rows[0][1]
        for label, floors, track_symbol in rows:
            phase = "no track phase" if track_symbol is None else f"track from symbol {track_symbol}"
            print(f"LANES = {lanes:2d}  front end, {label:32s} {floors[0]:6.1f} {floors[1]:6.1f} dB  ({phase})")
        for label, floors, _ in rows[1:]:
            shares = [loop_share(floors[pol], base[pol]) for pol in range(2)]
            print(f"LANES = {lanes:2d}  share of {label:33s} {share_text(shares[0])} {share_text(shares[1])} dB")
        if args.front_only:
            continue
        for label, cond in (("reset controls", CondControls()),):
            floors = monitor_floor(lanes, args.seed, cond)
            print(f"LANES = {lanes:2d}  monitor, {label:35s} {floors[0]:6.1f} {floors[1]:6.1f} dB")


if __name__ == "__main__":
    main()
